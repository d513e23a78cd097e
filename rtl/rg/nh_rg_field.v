// One saturating counter per ONU, taking one event per cycle and an APB read
// or clear in any cycle. The counters sit eight to a row of a two-port RAM and
// each event is a three-stage read-modify-write of its row, with the last row
// written forwarded to the two events behind it. A second copy of the RAM takes
// the same writes and serves APB reads, and a clear only sets the ONU's zero
// flag, which the next event or read of that ONU honours instead of the RAM.
module nh_rg_field #(
    parameter ONU_W = 8,
    parameter PACK_W = 3,
    parameter CNT_W = 32,
    parameter AMOUNT_W = 16
) (
    input  wire                clk,
    input  wire                rst_n,
    // events
    input  wire                event_valid,
    input  wire [   ONU_W-1:0] event_onu,
    input  wire [AMOUNT_W-1:0] event_amount,
    // APB side
    input  wire                clear_valid,
    input  wire                read_valid,
    input  wire [   ONU_W-1:0] op_onu,
    output wire [   CNT_W-1:0] read_data
);

  localparam ONU_N = 1 << ONU_W;
  localparam LANES = 1 << PACK_W;
  localparam ROW_W = ONU_W - PACK_W;
  localparam ROWS = 1 << ROW_W;
  localparam DATA_W = LANES * CNT_W;
  localparam SUM_W = ((CNT_W > AMOUNT_W) ? CNT_W : AMOUNT_W) + 1;
  localparam [CNT_W-1:0] CNT_MAX = {CNT_W{1'b1}};

  // zero flags
  // A flag set means the counter is zero whatever its RAM lane holds. Reset
  // sets every flag, so the RAMs need no clearing sweep.
  reg [ONU_N-1:0] zero_q;

  // stage 0: read of the event row
  wire [ROW_W-1:0] row_s0 = event_onu[ONU_W-1:PACK_W];

  // stage 1: row from the RAM
  reg valid_s1;
  reg [ONU_W-1:0] onu_s1;
  reg [AMOUNT_W-1:0] amount_s1;

  // stage 2: modify and write
  reg valid_s2;
  reg [ONU_W-1:0] onu_s2;
  reg [AMOUNT_W-1:0] amount_s2;
  reg [DATA_W-1:0] row_data_s2;
  reg [CNT_W-1:0] old_s2;
  reg zero_s2;
  reg row_fwd_s2;
  reg onu_fwd_s2;

  // stage 3: last row written
  reg valid_s3;
  reg [ROW_W-1:0] row_s3;
  reg [DATA_W-1:0] row_data_s3;
  reg [CNT_W-1:0] value_s3;

  wire [ROW_W-1:0] row_s1 = onu_s1[ONU_W-1:PACK_W];
  wire [PACK_W-1:0] lane_s1 = onu_s1[PACK_W-1:0];
  wire [ROW_W-1:0] row_s2 = onu_s2[ONU_W-1:PACK_W];
  wire [PACK_W-1:0] lane_s2 = onu_s2[PACK_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
      valid_s3 <= 1'b0;
    end else begin
      valid_s1 <= event_valid;
      valid_s2 <= valid_s1;
      valid_s3 <= valid_s2;
    end
  end

  // stage 1
  // The RAM read missed the write of the event two ahead, which stage 3 holds
  // now, and the event one ahead writes at the end of this cycle, so stage 2
  // takes that one from stage 3 in the next cycle.
  wire [DATA_W-1:0] ram_a_rdata;
  wire from_s3_at_s1 = valid_s3 && (row_s3 == row_s1);
  wire [DATA_W-1:0] row_data_s1 = from_s3_at_s1 ? row_data_s3 : ram_a_rdata;
  wire clear_hits_s1 = clear_valid && (op_onu == onu_s1);
  wire event_hits_s1 = valid_s2 && (onu_s2 == onu_s1);

  always @(posedge clk) begin
    onu_s1 <= event_onu;
    amount_s1 <= event_amount;
    onu_s2 <= onu_s1;
    amount_s2 <= amount_s1;
    row_data_s2 <= row_data_s1;
    old_s2 <= row_data_s1[lane_s1*CNT_W+:CNT_W];
    zero_s2 <= (zero_q[onu_s1] && !event_hits_s1) || clear_hits_s1;
    row_fwd_s2 <= valid_s2 && (row_s2 == row_s1);
    onu_fwd_s2 <= event_hits_s1;
  end

  // stage 2
  wire [CNT_W-1:0] old_value = zero_s2 ? {CNT_W{1'b0}} : onu_fwd_s2 ? value_s3 : old_s2;
  wire [SUM_W-1:0] sum = {{(SUM_W - CNT_W) {1'b0}}, old_value} + {{(SUM_W - AMOUNT_W) {1'b0}}, amount_s2};
  wire [CNT_W-1:0] new_value = (sum[SUM_W-1:CNT_W] != {(SUM_W - CNT_W) {1'b0}}) ? CNT_MAX : sum[CNT_W-1:0];

  reg [DATA_W-1:0] write_data;

  always @(*) begin
    write_data = row_fwd_s2 ? row_data_s3 : row_data_s2;
    write_data[lane_s2*CNT_W+:CNT_W] = new_value;
  end

  always @(posedge clk) begin
    row_s3 <= row_s2;
    row_data_s3 <= write_data;
    value_s3 <= new_value;
  end

  // A clear in the cycle of the write of its ONU wins, so it takes that event too.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      zero_q <= {ONU_N{1'b1}};
    end else begin
      if (valid_s2) zero_q[onu_s2] <= 1'b0;
      if (clear_valid) zero_q[op_onu] <= 1'b1;
    end
  end

  // event copy
  nh_ram_1r1w #(
      .DEPTH(ROWS),
      .WIDTH(DATA_W)
  ) u_ram_a (
      .clk  (clk),
      .re   (event_valid),
      .raddr(row_s0),
      .rdata(ram_a_rdata),
      .we   (valid_s2),
      .waddr(row_s2),
      .wdata(write_data)
  );

  // read copy
  wire [DATA_W-1:0] ram_b_rdata;

  nh_ram_1r1w #(
      .DEPTH(ROWS),
      .WIDTH(DATA_W)
  ) u_ram_b (
      .clk  (clk),
      .re   (read_valid),
      .raddr(op_onu[ONU_W-1:PACK_W]),
      .rdata(ram_b_rdata),
      .we   (valid_s2),
      .waddr(row_s2),
      .wdata(write_data)
  );

  // read answer
  // The read sees the rows written up to its own cycle, so the row written in
  // that cycle comes from stage 3.
  reg read_valid_q;
  reg [ONU_W-1:0] read_onu_q;
  reg [CNT_W-1:0] read_data_q;

  wire [ROW_W-1:0] read_row = read_onu_q[ONU_W-1:PACK_W];
  wire [PACK_W-1:0] read_lane = read_onu_q[PACK_W-1:0];
  wire [DATA_W-1:0] read_row_data = (valid_s3 && (row_s3 == read_row)) ? row_data_s3 : ram_b_rdata;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q <= 1'b0;
    end else begin
      read_valid_q <= read_valid;
    end
  end

  always @(posedge clk) begin
    if (read_valid) read_onu_q <= op_onu;
    if (read_valid_q) begin
      read_data_q <= zero_q[read_onu_q] ? {CNT_W{1'b0}} : read_row_data[read_lane*CNT_W+:CNT_W];
    end
  end

  assign read_data = read_data_q;

endmodule
