// Lane rotator from one line word into the positions of one RAM word.
// Lane i of the input lands on offset (i + shift) mod ING_POS. The low shift
// bits move lanes without wrapping and are registered, the high bits rotate
// in the following cycle.
module nh_ig_rot #(
    parameter ZMAX = 64
) (
    clk,
    rot_lanes,
    rot_shift,
    rot_out
);

  `include "nh_defs.vh"

  localparam POS_LOG = ZLOG_MAX + 2;
  localparam SPLIT = POS_LOG / 2;
  localparam LANE_BITS = LLR_W + 1;
  localparam MID = LANES + (1 << SPLIT) - 1;
  localparam HIGH = POS_LOG - SPLIT;

  input wire clk;
  input wire [LANES*LANE_BITS-1:0] rot_lanes;
  input wire [POS_LOG-1:0] rot_shift;
  output wire [ING_POS*LANE_BITS-1:0] rot_out;

  genvar k;

  // low shift stages
  wire [MID*LANE_BITS-1:0] low_stage[0:SPLIT];

  assign low_stage[0] = {{((MID - LANES) * LANE_BITS) {1'b0}}, rot_lanes};

  generate
    for (k = 0; k < SPLIT; k = k + 1) begin : g_low
      assign low_stage[k+1] = rot_shift[k] ?
          {low_stage[k][(MID-(1<<k))*LANE_BITS-1:0], {((1 << k) * LANE_BITS) {1'b0}}} :
          low_stage[k];
    end
  endgenerate

  reg [MID*LANE_BITS-1:0] rot_low_s1;
  reg [HIGH-1:0] rot_high_s1;

  always @(posedge clk) begin
    rot_low_s1  <= low_stage[SPLIT];
    rot_high_s1 <= rot_shift[POS_LOG-1:SPLIT];
  end

  // high rotate stages
  wire [ING_POS*LANE_BITS-1:0] high_stage[0:HIGH];

  assign high_stage[0] = {{((ING_POS - MID) * LANE_BITS) {1'b0}}, rot_low_s1};

  generate
    for (k = 0; k < HIGH; k = k + 1) begin : g_high
      localparam STEP = (1 << (SPLIT + k)) * LANE_BITS;
      assign high_stage[k+1] = rot_high_s1[k] ?
          {high_stage[k][ING_POS*LANE_BITS-STEP-1:0],
           high_stage[k][ING_POS*LANE_BITS-1:ING_POS*LANE_BITS-STEP]} :
          high_stage[k];
    end
  endgenerate

  assign rot_out = high_stage[HIGH];

endmodule
