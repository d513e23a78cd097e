// Checker for the code table, bound into every nh_ct
// The checker takes every port of its unit, so unused inputs are expected.
/* verilator lint_off UNUSEDSIGNAL */
module nh_ct_sva #(
    parameter ZMAX = 64
) (
    input wire         clk,
    input wire         rst_n,
    input wire         rg_ct_req,
    input wire         rg_ct_write,
    input wire [ 11:0] rg_ct_addr,
    input wire [ 31:0] rg_ct_wdata,
    input wire         ct_rg_ack,
    input wire [ 31:0] ct_rg_rdata,
    input wire         ct_rg_err,
    input wire         ct_rg_refused,
    input wire         gs_ct_acquire_valid,
    input wire         gs_ct_acquire_slot,
    input wire         gs_ct_release_valid,
    input wire         gs_ct_release_slot,
    input wire [  1:0] ct_slot_valid,
    input wire [ 31:0] ct_slot_n,
    input wire [ 31:0] ct_slot_k,
    input wire [  7:0] ct_slot_zlog,
    input wire [  7:0] ct_slot_mb,
    input wire [ 13:0] ct_slot_nb,
    input wire         dc_ct_rd_valid,
    input wire         dc_ct_rd_slot,
    input wire [  3:0] dc_ct_rd_row,
    input wire [ 63:0] ct_dc_row_en,
    input wire [511:0] ct_dc_row_shift,
    // write port of the row RAM
    input wire         do_row_s2,
    input wire         slot_s2
);

  `include "nh_defs.vh"

  // Checks wait for the unit's first reset, because until then its flops hold
  // random start-up values. The flag is set at a clock edge inside the reset,
  // because the prove flow of the pdr engine turned an asynchronous set of it
  // into a latch and left every property vacuous.
  reg armed_q = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) armed_q <= 1'b1;
  end

  wire on = rst_n && armed_q;

  localparam USE_W = 8;
  localparam [11:0] ADDR_CMD = 12'h000;
  localparam [1:0] CMD_OPEN = 2'd1;
  localparam [1:0] CMD_WRITE_ROW = 2'd3;

  // requests in flight, and the open and write-row commands among them
  reg [1:0] pending_q;
  reg [2:0] req_age_q;
  reg [2:0] open_age_q;
  reg [2:0] row_age_q;
  reg [2:0] slot_age_q;

  wire cmd_write = rg_ct_req && rg_ct_write && (rg_ct_addr[11:2] == ADDR_CMD[11:2]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q  <= 2'd0;
      req_age_q  <= 3'd0;
      open_age_q <= 3'd0;
      row_age_q  <= 3'd0;
      slot_age_q <= 3'd0;
    end else begin
      pending_q  <= pending_q + {1'b0, rg_ct_req} - {1'b0, ct_rg_ack};
      req_age_q  <= {req_age_q[1:0], rg_ct_req};
      open_age_q <= {open_age_q[1:0], cmd_write && (rg_ct_wdata[1:0] == CMD_OPEN)};
      row_age_q  <= {row_age_q[1:0], cmd_write && (rg_ct_wdata[1:0] == CMD_WRITE_ROW)};
      slot_age_q <= {slot_age_q[1:0], rg_ct_wdata[4]};
    end
  end

  a_ct_one_request :
  assert property (@(posedge clk) disable iff (!on) !rg_ct_req || (pending_q == 2'd0));

  a_ct_ack_answers :
  assert property (@(posedge clk) disable iff (!on) ct_rg_ack == req_age_q[2]);

  a_ct_ack_only_pending :
  assert property (@(posedge clk) disable iff (!on) !ct_rg_ack || (pending_q != 2'd0));

  a_ct_refused_is_error :
  assert property (@(posedge clk) disable iff (!on) !ct_rg_refused || (ct_rg_ack && ct_rg_err));

  // the grant sequencer takes a use of a valid slot only
  a_ct_acquire_valid_slot :
  assert property (@(posedge clk) disable iff (!on)
      !gs_ct_acquire_valid || ct_slot_valid[gs_ct_acquire_slot]);

  // shadow use counts
  genvar s;

  for (s = 0; s < CSLOT_N; s = s + 1) begin : g_slot
    wire acquire = gs_ct_acquire_valid && (gs_ct_acquire_slot == s);
    wire release_use = gs_ct_release_valid && (gs_ct_release_slot == s);
    reg [USE_W:0] uses_q;
    reg valid_q;
    reg idle_q;
    reg [CW_W-1:0] n_q;
    reg [CW_W-1:0] k_q;
    reg [ZLOG_W-1:0] zlog_q;
    reg [ROW_W-1:0] mb_q;
    reg [NB_W-1:0] nb_q;

    wire idle = (uses_q == 0) && !acquire;

    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        uses_q  <= {(USE_W + 1) {1'b0}};
        valid_q <= 1'b0;
        idle_q  <= 1'b0;
      end else begin
        uses_q  <= uses_q + {{USE_W{1'b0}}, acquire} - {{USE_W{1'b0}}, release_use};
        valid_q <= ct_slot_valid[s];
        idle_q  <= idle;
      end
    end

    always @(posedge clk) begin
      n_q <= ct_slot_n[s*CW_W+:CW_W];
      k_q <= ct_slot_k[s*CW_W+:CW_W];
      zlog_q <= ct_slot_zlog[s*ZLOG_W+:ZLOG_W];
      mb_q <= ct_slot_mb[s*ROW_W+:ROW_W];
      nb_q <= ct_slot_nb[s*NB_W+:NB_W];
    end

    a_ct_use_no_underflow :
    assert property (@(posedge clk) disable iff (!on) !release_use || (uses_q != 0) || acquire);

    a_ct_use_fits :
    assert property (@(posedge clk) disable iff (!on) uses_q <= BT_DEPTH);

    // An open or row write is applied one cycle before its answer, and a use
    // taken in that cycle counts as held.
    a_ct_no_open_while_used :
    assert property (@(posedge clk) disable iff (!on) !valid_q || ct_slot_valid[s] || idle_q);

    a_ct_open_only_unused :
    assert property (@(posedge clk) disable iff (!on)
        !(ct_rg_ack && !ct_rg_err && open_age_q[2] && (slot_age_q[2] == s)) || idle_q);

    a_ct_row_write_only_unused :
    assert property (@(posedge clk) disable iff (!on) !(do_row_s2 && (slot_s2 == s)) || idle);

    a_ct_row_answer_only_unused :
    assert property (@(posedge clk) disable iff (!on)
        !(ct_rg_ack && !ct_rg_err && row_age_q[2] && (slot_age_q[2] == s)) || idle_q);

    a_ct_used_slot_valid :
    assert property (@(posedge clk) disable iff (!on) (uses_q == 0) || ct_slot_valid[s]);

    a_ct_geometry_stable :
    assert property (@(posedge clk) disable iff (!on)
        !(valid_q && ct_slot_valid[s]) || ((n_q == ct_slot_n[s*CW_W+:CW_W]) &&
        (k_q == ct_slot_k[s*CW_W+:CW_W]) && (zlog_q == ct_slot_zlog[s*ZLOG_W+:ZLOG_W]) &&
        (mb_q == ct_slot_mb[s*ROW_W+:ROW_W]) && (nb_q == ct_slot_nb[s*NB_W+:NB_W])));

    c_ct_acquire_with_open :
    cover property (@(posedge clk) disable iff (!on) acquire && uses_q == 0 && ct_slot_valid[s]);
  end

endmodule
/* verilator lint_on UNUSEDSIGNAL */

bind nh_ct nh_ct_sva #(.ZMAX(ZMAX)) u_ct_sva (.*);
