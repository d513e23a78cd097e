// Hamming-distance correlators on the sign bits, one per end lane, with the
// first match found per group of lanes.
module nh_co_corr #(
    parameter ZMAX = 64
) (
    input  wire         clk,
    input  wire [206:0] window_s3,
    input  wire [ 63:0] pattern_s3,
    input  wire [ 63:0] mask_s3,
    input  wire [  6:0] max_err_s3,
    output reg  [  8:0] group_hit_s6,
    output reg  [ 35:0] group_first_s6
);

  `include "nh_defs.vh"

  localparam DELIM_W = 64;
  localparam HALF_W = DELIM_W / 2;
  localparam COUNT_W = 6;
  localparam DIST_W = 7;
  localparam GROUP_LANES = 16;
  localparam GROUPS = LANES / GROUP_LANES;
  localparam FIRST_W = 4;

  // Adder tree, so the count has log depth rather than a chain of increments.
  function [COUNT_W-1:0] count_ones;
    input [HALF_W-1:0] bits;
    reg [31:0] level1;
    reg [23:0] level2;
    reg [15:0] level3;
    reg [9:0] level4;
    integer n;
    begin
      for (n = 0; n < 16; n = n + 1) begin
        level1[2*n+:2] = {1'b0, bits[2*n]} + {1'b0, bits[2*n+1]};
      end
      for (n = 0; n < 8; n = n + 1) begin
        level2[3*n+:3] = {1'b0, level1[4*n+:2]} + {1'b0, level1[4*n+2+:2]};
      end
      for (n = 0; n < 4; n = n + 1) begin
        level3[4*n+:4] = {1'b0, level2[6*n+:3]} + {1'b0, level2[6*n+3+:3]};
      end
      for (n = 0; n < 2; n = n + 1) begin
        level4[5*n+:5] = {1'b0, level3[8*n+:4]} + {1'b0, level3[8*n+4+:4]};
      end
      count_ones = {1'b0, level4[4:0]} + {1'b0, level4[9:5]};
    end
  endfunction

  genvar j, g;

  // distance halves
  reg [LANES*COUNT_W-1:0] count_lo_s4;
  reg [LANES*COUNT_W-1:0] count_hi_s4;
  reg [DIST_W-1:0] max_err_s4;

  for (j = 0; j < LANES; j = j + 1) begin : g_count
    wire [DELIM_W-1:0] diff = (window_s3[j+:DELIM_W] ^ pattern_s3) & mask_s3;

    always @(posedge clk) begin
      count_lo_s4[j*COUNT_W+:COUNT_W] <= count_ones(diff[HALF_W-1:0]);
      count_hi_s4[j*COUNT_W+:COUNT_W] <= count_ones(diff[DELIM_W-1:HALF_W]);
    end
  end

  always @(posedge clk) max_err_s4 <= max_err_s3;

  // threshold
  reg [LANES-1:0] hit_s5;

  for (j = 0; j < LANES; j = j + 1) begin : g_hit
    wire [DIST_W-1:0] distance = {1'b0, count_lo_s4[j*COUNT_W+:COUNT_W]} +
        {1'b0, count_hi_s4[j*COUNT_W+:COUNT_W]};

    always @(posedge clk) hit_s5[j] <= (distance <= max_err_s4);
  end

  // first hit per group
  for (g = 0; g < GROUPS; g = g + 1) begin : g_group
    wire    [GROUP_LANES-1:0] hits = hit_s5[g*GROUP_LANES+:GROUP_LANES];
    reg     [    FIRST_W-1:0] first;
    integer                   n;

    always @(*) begin
      first = {FIRST_W{1'b0}};
      for (n = GROUP_LANES - 1; n >= 0; n = n - 1) begin
        if (hits[n]) first = n[FIRST_W-1:0];
      end
    end

    always @(posedge clk) begin
      group_hit_s6[g] <= |hits;
      group_first_s6[g*FIRST_W+:FIRST_W] <= first;
    end
  end

endmodule
