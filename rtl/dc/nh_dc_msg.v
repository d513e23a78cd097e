// Decoder message memory: one single-port bank per slot, addressed by row. A
// bank word holds the compressed messages of one row for every check node and
// the row's burst tag once. The read of a row is set up from the code table
// request (p3), issued in p2 and held for stage 1. The write of stage 4 is
// registered and lands in stage 5. Slots take turns, so the read and the write
// of a cycle always belong to different banks.
module nh_dc_msg #(
    parameter ZMAX = 64
) (
    clk,
    rst_n,
    p3_read,
    p3_slot,
    p3_row,
    p1_slot,
    p1_zero,
    s1_msg,
    s1_msg_tag,
    s4_write,
    s4_slot,
    s4_row,
    s4_tag,
    s4_msg,
    bank_read,
    bank_write
);

  `include "nh_defs.vh"

  localparam MSGS_W = ZMAX * MSG_W;
  localparam BANK_W = MSGS_W + TAG_W;

  input wire clk;
  input wire rst_n;

  input wire p3_read;
  input wire [DSLOT_W-1:0] p3_slot;
  input wire [ROW_W-1:0] p3_row;
  input wire [DSLOT_W-1:0] p1_slot;
  input wire p1_zero;
  output reg [MSGS_W-1:0] s1_msg;
  output reg [TAG_W-1:0] s1_msg_tag;

  input wire s4_write;
  input wire [DSLOT_W-1:0] s4_slot;
  input wire [ROW_W-1:0] s4_row;
  input wire [TAG_W-1:0] s4_tag;
  input wire [MSGS_W-1:0] s4_msg;

  output wire [DEC_SLOTS-1:0] bank_read;
  output wire [DEC_SLOTS-1:0] bank_write;

  genvar b;

  // Bank requests are registered per bank, so flops and not gates drive the
  // macro pins. A bank's pins fan out to every macro of the bank.
  reg [DEC_SLOTS-1:0] bank_ce_q;
  reg [DEC_SLOTS-1:0] bank_we_q;
  reg [ROW_W-1:0] bank_addr_q[0:DEC_SLOTS-1];
  reg [BANK_W-1:0] s5_entry_q;

  wire [BANK_W-1:0] rd_data[0:DEC_SLOTS-1];

  for (b = 0; b < DEC_SLOTS; b = b + 1) begin : g_bank
    wire read = p3_read && (p3_slot == b);
    wire write = s4_write && (s4_slot == b);

    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        bank_ce_q[b] <= 1'b0;
        bank_we_q[b] <= 1'b0;
      end else begin
        bank_ce_q[b] <= read || write;
        bank_we_q[b] <= write;
      end
    end

    always @(posedge clk) begin
      bank_addr_q[b] <= write ? s4_row : p3_row;
    end

    assign bank_read[b]  = bank_ce_q[b] && !bank_we_q[b];
    assign bank_write[b] = bank_we_q[b];

    nh_ram_sp #(
        .DEPTH(MB_MAX),
        .WIDTH(BANK_W)
    ) u_bank (
        .clk  (clk),
        .ce   (bank_ce_q[b]),
        .we   (bank_we_q[b]),
        .addr (bank_addr_q[b]),
        .wdata(s5_entry_q),
        .rdata(rd_data[b])
    );
  end

  // write data
  always @(posedge clk) begin
    s5_entry_q <= {s4_tag, s4_msg};
  end

  // holding register, zero in a codeword's first iteration
  wire [BANK_W-1:0] rd_slot = rd_data[p1_slot];

  always @(posedge clk) begin
    s1_msg <= p1_zero ? {MSGS_W{1'b0}} : rd_slot[MSGS_W-1:0];
    s1_msg_tag <= p1_zero ? {TAG_W{1'b0}} : rd_slot[MSGS_W+:TAG_W];
  end

endmodule
