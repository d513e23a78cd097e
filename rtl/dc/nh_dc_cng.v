// Group of eight decoder check nodes, the unit that layout takes at a time
module nh_dc_cng #(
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
    s3_zmask,
    s3_fail,
    s4_sgnq,
    s4_move,
    s4_prod,
    s4_new_mag,
    s4_msg
);

  `include "nh_defs.vh"

  localparam NODES = 8;

  input wire clk;

  // The column buses keep the eight entries of one column together, at
  // c * NODES + n for node n, because the decoder then links a column slice
  // and a group with one part-select per bus.
  input wire [NODES*MSG_W-1:0] s1_msg;
  input wire [COL_W*NB_MAX-1:0] s1_move;
  output wire [NB_MAX*NODES-1:0] s1_old_sign;
  output wire [NB_MAX*NODES*MAG_W-1:0] s1_old_mag;

  input wire [NB_MAX*NODES*MIN_W-1:0] s2_mag;
  input wire [NB_MAX*NODES-1:0] s2_sgnq;
  input wire [NB_MAX*NODES-1:0] s2_sgnp;

  input wire [NODES-1:0] s3_zmask;
  output wire s3_fail;

  input wire [NB_MAX*NODES-1:0] s4_sgnq;
  input wire [COL_W*NB_MAX-1:0] s4_move;
  output wire [NODES-1:0] s4_prod;
  output wire [NB_MAX*NODES*MAG_W-1:0] s4_new_mag;
  output wire [NODES*MSG_W-1:0] s4_msg;

  wire [NODES-1:0] parity_s3;

  genvar n;
  genvar c;

  for (n = 0; n < NODES; n = n + 1) begin : g_node
    wire [NB_MAX-1:0] old_sign;
    wire [NB_MAX*MAG_W-1:0] old_mag;
    wire [NB_MAX*MIN_W-1:0] mag;
    wire [NB_MAX-1:0] sgnq;
    wire [NB_MAX-1:0] sgnp;
    wire [NB_MAX-1:0] sgnq4;
    wire [NB_MAX*MAG_W-1:0] new_mag;

    // node view of the column buses
    for (c = 0; c < NB_MAX; c = c + 1) begin : g_col
      localparam AT = c * NODES + n;

      assign s1_old_sign[AT] = old_sign[c];
      assign s1_old_mag[AT*MAG_W+:MAG_W] = old_mag[c*MAG_W+:MAG_W];
      assign mag[c*MIN_W+:MIN_W] = s2_mag[AT*MIN_W+:MIN_W];
      assign sgnq[c] = s2_sgnq[AT];
      assign sgnp[c] = s2_sgnp[AT];
      assign sgnq4[c] = s4_sgnq[AT];
      assign s4_new_mag[AT*MAG_W+:MAG_W] = new_mag[c*MAG_W+:MAG_W];
    end

    nh_dc_cnode #(
        .ZMAX(ZMAX)
    ) u_cnode (
        .clk        (clk),
        .s1_msg     (s1_msg[n*MSG_W+:MSG_W]),
        .s1_move    (s1_move),
        .s1_old_sign(old_sign),
        .s1_old_mag (old_mag),
        .s2_mag     (mag),
        .s2_sgnq    (sgnq),
        .s2_sgnp    (sgnp),
        .s3_parity  (parity_s3[n]),
        .s4_sgnq    (sgnq4),
        .s4_move    (s4_move),
        .s4_prod    (s4_prod[n]),
        .s4_new_mag (new_mag),
        .s4_msg     (s4_msg[n*MSG_W+:MSG_W])
    );
  end

  // unsatisfied checks among the lifted check nodes in use
  assign s3_fail = |(parity_s3 & s3_zmask);

endmodule
