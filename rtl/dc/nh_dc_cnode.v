// One check node of the decoder across all 64 block columns.
// Stage 1 unpacks the old message into a signed value per column. Stages 2 and
// 3 find the two smallest magnitudes and the index of the first over six
// compare-select levels, with the sign product and the parity of the signs as
// read. Stage 4 applies the offset, hands each column its new magnitude and
// packs the compressed message for the message memory.
module nh_dc_cnode #(
    parameter ZMAX = 64
) (
    clk,
    s1_msg,
    s1_move,
    s1_old_sign,
    s1_old_mag,
    s2_mag,
    s2_sgnq,
    s2_sgnp,
    s3_parity,
    s4_sgnq,
    s4_move,
    s4_prod,
    s4_new_mag,
    s4_msg
);

  `include "nh_defs.vh"

  // compressed message fields
  localparam M1_LSB = 0;
  localparam M2_LSB = M1_LSB + MAG_W;
  localparam IDX_LSB = M2_LSB + MAG_W;
  localparam SIGN_LSB = IDX_LSB + COL_W;

  // two-minimum record: min1, min2, index of min1
  localparam REC_W = 2 * MIN_W + COL_W;
  localparam LEAVES = NB_MAX;
  localparam LEVELS_S2 = 3;
  localparam LEVELS_S3 = COL_W - LEVELS_S2;
  localparam MID = LEAVES >> LEVELS_S2;
  localparam [MIN_W-1:0] MAG_SAT = P_MAX;
  localparam [MAG_W-1:0] MAG_OFFSET = OFFSET;

  input wire clk;

  input wire [MSG_W-1:0] s1_msg;
  input wire [COL_W*NB_MAX-1:0] s1_move;
  output wire [NB_MAX-1:0] s1_old_sign;
  output wire [NB_MAX*MAG_W-1:0] s1_old_mag;

  input wire [NB_MAX*MIN_W-1:0] s2_mag;
  input wire [NB_MAX-1:0] s2_sgnq;
  input wire [NB_MAX-1:0] s2_sgnp;
  output reg s3_parity;

  input wire [NB_MAX-1:0] s4_sgnq;
  input wire [COL_W*NB_MAX-1:0] s4_move;
  output reg s4_prod;
  output wire [NB_MAX*MAG_W-1:0] s4_new_mag;
  output wire [MSG_W-1:0] s4_msg;

  genvar k;
  genvar c;

  function [REC_W-1:0] merge;
    input [REC_W-1:0] low;
    input [REC_W-1:0] high;
    reg [MIN_W-1:0] low_min1;
    reg [MIN_W-1:0] low_min2;
    reg [MIN_W-1:0] high_min1;
    reg [MIN_W-1:0] high_min2;
    reg [MIN_W-1:0] min2;
    begin
      low_min1  = low[0+:MIN_W];
      low_min2  = low[MIN_W+:MIN_W];
      high_min1 = high[0+:MIN_W];
      high_min2 = high[MIN_W+:MIN_W];
      // ties go to the lower column
      if (low_min1 <= high_min1) begin
        min2  = (low_min2 < high_min1) ? low_min2 : high_min1;
        merge = {low[2*MIN_W+:COL_W], min2, low_min1};
      end else begin
        min2  = (high_min2 < low_min1) ? high_min2 : low_min1;
        merge = {high[2*MIN_W+:COL_W], min2, high_min1};
      end
    end
  endfunction

  function [MAG_W-1:0] offset;
    input [MIN_W-1:0] min;
    begin
      if (min <= OFFSET) offset = {MAG_W{1'b0}};
      else if (min > MAG_MAX + OFFSET) offset = MAG_MAX;
      else offset = min[MAG_W-1:0] - MAG_OFFSET;
    end
  endfunction

  // stage 1 unpack
  // The edge signs sit in column order at the enabled columns' ranks. The
  // expand network undoes the pack steps from the widest move down, so level
  // k holds the signs before pack step k.
  for (k = 0; k <= COL_W; k = k + 1) begin : g_expand
    wire [NB_MAX-1:0] sign;

    if (k == COL_W) begin : g_packed
      assign sign = {{(NB_MAX - RW_MAX) {1'b0}}, s1_msg[SIGN_LSB+:RW_MAX]};
    end else begin : g_step
      for (c = 0; c < NB_MAX; c = c + 1) begin : g_col
        if (c >= (1 << k)) begin : g_move
          wire moved = s1_move[k*NB_MAX+c];

          assign sign[c] = moved ? g_expand[k+1].sign[c-(1<<k)] : g_expand[k+1].sign[c];
        end else begin : g_stay
          assign sign[c] = g_expand[k+1].sign[c];
        end
      end
    end
  end

  assign s1_old_sign = g_expand[0].sign;

  for (c = 0; c < NB_MAX; c = c + 1) begin : g_old_mag
    assign s1_old_mag[c*MAG_W+:MAG_W] = (s1_msg[IDX_LSB+:COL_W] == c) ?
        s1_msg[M2_LSB+:MAG_W] : s1_msg[M1_LSB+:MAG_W];
  end

  // stage 2: three tree levels, sign product, parity
  // level l holds LEAVES >> l records, record n of it merges records 2n and
  // 2n + 1 of the level below
  for (k = 0; k <= LEVELS_S2; k = k + 1) begin : g_low
    wire [(LEAVES>>k)*REC_W-1:0] rec;

    for (c = 0; c < (LEAVES >> k); c = c + 1) begin : g_rec
      if (k == 0) begin : g_leaf
        localparam [COL_W-1:0] COL = c;

        assign rec[c*REC_W+:REC_W] = {COL, MAG_SAT, s2_mag[c*MIN_W+:MIN_W]};
      end else begin : g_merge
        assign rec[c*REC_W+:REC_W] = merge(
            g_low[k-1].rec[2*c*REC_W+:REC_W], g_low[k-1].rec[(2*c+1)*REC_W+:REC_W]
        );
      end
    end
  end

  reg [MID*REC_W-1:0] mid_s3;
  reg prod_s3;

  always @(posedge clk) begin
    mid_s3 <= g_low[LEVELS_S2].rec;
    prod_s3 <= ^s2_sgnq;
    s3_parity <= ^s2_sgnp;
  end

  // stage 3: three tree levels
  for (k = 0; k <= LEVELS_S3; k = k + 1) begin : g_high
    wire [(MID>>k)*REC_W-1:0] rec;

    if (k == 0) begin : g_mid
      assign rec = mid_s3;
    end else begin : g_merge
      for (c = 0; c < (MID >> k); c = c + 1) begin : g_rec
        assign rec[c*REC_W+:REC_W] = merge(
            g_high[k-1].rec[2*c*REC_W+:REC_W], g_high[k-1].rec[(2*c+1)*REC_W+:REC_W]
        );
      end
    end
  end

  reg [REC_W-1:0] rec_s4;

  always @(posedge clk) begin
    rec_s4  <= g_high[LEVELS_S3].rec;
    s4_prod <= prod_s3;
  end

  // stage 4 offset and new magnitudes
  wire [MAG_W-1:0] m1 = offset(rec_s4[0+:MIN_W]);
  wire [MAG_W-1:0] m2 = offset(rec_s4[MIN_W+:MIN_W]);
  wire [COL_W-1:0] idx = rec_s4[2*MIN_W+:COL_W];

  for (c = 0; c < NB_MAX; c = c + 1) begin : g_new_mag
    assign s4_new_mag[c*MAG_W+:MAG_W] = (idx == c) ? m2 : m1;
  end

  // stage 4 pack of the edge signs
  // Disabled columns carry a positive Q sign, so the signs of Q are packed and
  // the sign product is applied afterwards. Positions past the row weight are
  // never unpacked.
  for (k = 0; k <= COL_W; k = k + 1) begin : g_pack
    localparam STEP = (1 << k) >> 1;

    wire [NB_MAX-1:0] sign;

    if (k == 0) begin : g_in
      assign sign = s4_sgnq;
    end else begin : g_step
      for (c = 0; c < NB_MAX; c = c + 1) begin : g_col
        wire stay = g_pack[k-1].sign[c] && !s4_move[(k-1)*NB_MAX+c];

        if (c + STEP < NB_MAX) begin : g_arrive
          assign sign[c] = stay || (g_pack[k-1].sign[c+STEP] && s4_move[(k-1)*NB_MAX+c+STEP]);
        end else begin : g_edge
          assign sign[c] = stay;
        end
      end
    end
  end

  wire unused_pack = |g_pack[COL_W].sign[NB_MAX-1:RW_MAX];

  assign s4_msg[M1_LSB+:MAG_W] = m1;
  assign s4_msg[M2_LSB+:MAG_W] = m2;
  assign s4_msg[IDX_LSB+:COL_W] = idx;
  assign s4_msg[SIGN_LSB+:RW_MAX] = g_pack[COL_W].sign[RW_MAX-1:0] ^ {RW_MAX{s4_prod}};

endmodule
