// Per-ONU counters of corrected bits, failed codewords and delimiter misses.
// Each counter has its own engine, so a record and a miss in the same cycle
// never compete, and every engine takes one event per cycle without a queue.
// An APB read or clear reaches the engines two cycles after it is accepted,
// which lines it up with the events that reached the ports before it.
module nh_rg_onu #(
    parameter ZMAX   = 64,
    parameter CNT_W  = 32,
    parameter PACK_W = 3
) (
    input  wire        clk,
    input  wire        rst_n,
    // record updates
    input  wire        rec_valid,
    input  wire [ 7:0] rec_onu,
    input  wire        rec_failed,
    input  wire [15:0] rec_corr_bits,
    // delimiter misses
    input  wire        miss_valid,
    input  wire [ 7:0] miss_onu,
    // APB read or clear
    input  wire        op_valid,
    input  wire        op_clear,
    input  wire [ 7:0] op_onu,
    input  wire [ 1:0] op_field,
    output wire        rd_valid,
    output wire [31:0] rd_data
);

  `include "nh_defs.vh"

  localparam CORR_W = 16;
  localparam FIELDS = 3;

  // fields, in the order of the register map
  localparam FIELD_CORR = 0;
  localparam FIELD_FAILED = 1;
  localparam FIELD_MISS = 2;

  // event register
  reg corr_valid_s1;
  reg failed_valid_s1;
  reg miss_valid_s1;
  reg [ONU_W-1:0] rec_onu_s1;
  reg [CORR_W-1:0] corr_bits_s1;
  reg [ONU_W-1:0] miss_onu_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      corr_valid_s1   <= 1'b0;
      failed_valid_s1 <= 1'b0;
      miss_valid_s1   <= 1'b0;
    end else begin
      corr_valid_s1   <= rec_valid && !rec_failed && (rec_corr_bits != {CORR_W{1'b0}});
      failed_valid_s1 <= rec_valid && rec_failed;
      miss_valid_s1   <= miss_valid;
    end
  end

  always @(posedge clk) begin
    rec_onu_s1   <= rec_onu[ONU_W-1:0];
    corr_bits_s1 <= rec_corr_bits;
    miss_onu_s1  <= miss_onu[ONU_W-1:0];
  end

  // APB operation, two stages
  reg op_valid_s1;
  reg op_valid_s2;
  reg op_clear_s1;
  reg op_clear_s2;
  reg [ONU_W-1:0] op_onu_s1;
  reg [ONU_W-1:0] op_onu_s2;
  reg [1:0] op_field_s1;
  reg [1:0] op_field_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_valid_s1 <= 1'b0;
      op_valid_s2 <= 1'b0;
    end else begin
      op_valid_s1 <= op_valid;
      op_valid_s2 <= op_valid_s1;
    end
  end

  always @(posedge clk) begin
    op_clear_s1 <= op_clear;
    op_onu_s1   <= op_onu[ONU_W-1:0];
    op_field_s1 <= op_field;
    op_clear_s2 <= op_clear_s1;
    op_onu_s2   <= op_onu_s1;
    op_field_s2 <= op_field_s1;
  end

  // engines
  wire [FIELDS-1:0] event_valid = {miss_valid_s1, failed_valid_s1, corr_valid_s1};
  wire [FIELDS*ONU_W-1:0] event_onu = {miss_onu_s1, rec_onu_s1, rec_onu_s1};
  wire [FIELDS*CNT_W-1:0] field_data;

  genvar f;

  generate
    for (f = 0; f < FIELDS; f = f + 1) begin : g_field
      localparam AMOUNT_W = (f == FIELD_CORR) ? CORR_W : 1;

      wire this_op = op_valid_s2 && (op_field_s2 == f);
      wire [AMOUNT_W-1:0] amount;

      if (f == FIELD_CORR) begin : g_bits
        assign amount = corr_bits_s1;
      end else begin : g_one
        assign amount = 1'b1;
      end

      nh_rg_field #(
          .ONU_W   (ONU_W),
          .PACK_W  (PACK_W),
          .CNT_W   (CNT_W),
          .AMOUNT_W(AMOUNT_W)
      ) u_field (
          .clk         (clk),
          .rst_n       (rst_n),
          .event_valid (event_valid[f]),
          .event_onu   (event_onu[f*ONU_W+:ONU_W]),
          .event_amount(amount),
          .clear_valid (this_op && op_clear_s2),
          .read_valid  (this_op && !op_clear_s2),
          .op_onu      (op_onu_s2),
          .read_data   (field_data[f*CNT_W+:CNT_W])
      );
    end
  endgenerate

  // read answer, two cycles after the engine read
  reg read_s3;
  reg read_s4;
  reg [1:0] read_field_s3;
  reg [1:0] read_field_s4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_s3 <= 1'b0;
      read_s4 <= 1'b0;
    end else begin
      read_s3 <= op_valid_s2 && !op_clear_s2;
      read_s4 <= read_s3;
    end
  end

  always @(posedge clk) begin
    read_field_s3 <= op_field_s2;
    read_field_s4 <= read_field_s3;
  end

  reg [31:0] read_value;

  always @(*) begin
    read_value = 32'd0;
    case (read_field_s4)
      FIELD_CORR: read_value[CNT_W-1:0] = field_data[FIELD_CORR*CNT_W+:CNT_W];
      FIELD_FAILED: read_value[CNT_W-1:0] = field_data[FIELD_FAILED*CNT_W+:CNT_W];
      default: read_value[CNT_W-1:0] = field_data[FIELD_MISS*CNT_W+:CNT_W];  // miss
    endcase
  end

  assign rd_valid = read_s4;
  assign rd_data  = read_value;

endmodule
