// Decoder message memory: one single-port bank per slot, addressed by row.
// The old message of a row is read two cycles before the row issues and held
// for stage 1, while stage 4 writes the new one. In any cycle the read and the
// write belong to different slots, so each bank sees one access at most.
module nh_dc_msg #(
    parameter ZMAX = 64
) (
    clk,
    p2_read,
    p2_slot,
    p2_row,
    p1_slot,
    p1_zero,
    s1_msg,
    s4_write,
    s4_slot,
    s4_row,
    s4_tag,
    s4_msg,
    bank_read,
    bank_write
);

  `include "nh_defs.vh"

  localparam ENTRY_W = MSG_W + TAG_W;
  localparam BANK_W = ZMAX * ENTRY_W;

  input wire clk;

  input wire p2_read;
  input wire [DSLOT_W-1:0] p2_slot;
  input wire [ROW_W-1:0] p2_row;
  input wire [DSLOT_W-1:0] p1_slot;
  input wire p1_zero;
  output reg [BANK_W-1:0] s1_msg;

  input wire s4_write;
  input wire [DSLOT_W-1:0] s4_slot;
  input wire [ROW_W-1:0] s4_row;
  input wire [TAG_W-1:0] s4_tag;
  input wire [ZMAX*MSG_W-1:0] s4_msg;

  output wire [DEC_SLOTS-1:0] bank_read;
  output wire [DEC_SLOTS-1:0] bank_write;

  genvar b;
  genvar z;

  // entries carry the burst tag
  wire [BANK_W-1:0] wr_data;

  for (z = 0; z < ZMAX; z = z + 1) begin : g_entry
    assign wr_data[z*ENTRY_W+:ENTRY_W] = {s4_tag, s4_msg[z*MSG_W+:MSG_W]};
  end

  // banks
  wire [BANK_W-1:0] rd_data[0:DEC_SLOTS-1];

  for (b = 0; b < DEC_SLOTS; b = b + 1) begin : g_bank
    assign bank_read[b]  = p2_read && (p2_slot == b);
    assign bank_write[b] = s4_write && (s4_slot == b);

    nh_ram_sp #(
        .DEPTH(MB_MAX),
        .WIDTH(BANK_W)
    ) u_bank (
        .clk  (clk),
        .ce   (bank_read[b] || bank_write[b]),
        .we   (bank_write[b]),
        .addr (bank_write[b] ? s4_row : p2_row),
        .wdata(wr_data),
        .rdata(rd_data[b])
    );
  end

  // holding register, zero in a codeword's first iteration
  wire [BANK_W-1:0] rd_slot = rd_data[p1_slot];
  wire [BANK_W-1:0] hold_next;

  for (z = 0; z < ZMAX; z = z + 1) begin : g_hold
    assign hold_next[z*ENTRY_W+:ENTRY_W] = p1_zero ? {ENTRY_W{1'b0}} : rd_slot[z*ENTRY_W+:ENTRY_W];
  end

  always @(posedge clk) begin
    s1_msg <= hold_next;
  end

endmodule
