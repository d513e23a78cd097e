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

  input wire [NODES*MSG_W-1:0] s1_msg;
  input wire [COL_W*NB_MAX-1:0] s1_move;
  output wire [NODES*NB_MAX-1:0] s1_old_sign;
  output wire [NODES*NB_MAX*MAG_W-1:0] s1_old_mag;

  input wire [NODES*NB_MAX*MIN_W-1:0] s2_mag;
  input wire [NODES*NB_MAX-1:0] s2_sgnq;
  input wire [NODES*NB_MAX-1:0] s2_sgnp;

  input wire [NODES-1:0] s3_zmask;
  output wire s3_fail;

  input wire [NODES*NB_MAX-1:0] s4_sgnq;
  input wire [COL_W*NB_MAX-1:0] s4_move;
  output wire [NODES-1:0] s4_prod;
  output wire [NODES*NB_MAX*MAG_W-1:0] s4_new_mag;
  output wire [NODES*MSG_W-1:0] s4_msg;

  wire [NODES-1:0] parity_s3;

  genvar n;

  for (n = 0; n < NODES; n = n + 1) begin : g_node
    nh_dc_cnode #(
        .ZMAX(ZMAX)
    ) u_cnode (
        .clk        (clk),
        .s1_msg     (s1_msg[n*MSG_W+:MSG_W]),
        .s1_move    (s1_move),
        .s1_old_sign(s1_old_sign[n*NB_MAX+:NB_MAX]),
        .s1_old_mag (s1_old_mag[n*NB_MAX*MAG_W+:NB_MAX*MAG_W]),
        .s2_mag     (s2_mag[n*NB_MAX*MIN_W+:NB_MAX*MIN_W]),
        .s2_sgnq    (s2_sgnq[n*NB_MAX+:NB_MAX]),
        .s2_sgnp    (s2_sgnp[n*NB_MAX+:NB_MAX]),
        .s3_parity  (parity_s3[n]),
        .s4_sgnq    (s4_sgnq[n*NB_MAX+:NB_MAX]),
        .s4_move    (s4_move),
        .s4_prod    (s4_prod[n]),
        .s4_new_mag (s4_new_mag[n*NB_MAX*MAG_W+:NB_MAX*MAG_W]),
        .s4_msg     (s4_msg[n*MSG_W+:MSG_W])
    );
  end

  // unsatisfied checks among the lifted check nodes in use
  assign s3_fail = |(parity_s3 & s3_zmask);

endmodule
