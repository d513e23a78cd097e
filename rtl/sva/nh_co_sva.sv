// Checker for the correlator and aligner, bound into every nh_co
// The checker takes every port of its unit, so unused inputs are expected.
/* verilator lint_off UNUSEDSIGNAL */
module nh_co_sva #(
    parameter ZMAX = 64
) (
    input wire         clk,
    input wire         rst_n,
    input wire         in_valid_s1,
    input wire [575:0] in_llr_s1,
    input wire         gs_co_valid,
    input wire         gs_co_open,
    input wire         gs_co_search,
    input wire [  6:0] gs_co_tag,
    input wire [ 63:0] gs_co_delim,
    input wire [  6:0] gs_co_delim_len,
    input wire [  6:0] gs_co_max_err,
    input wire [ 15:0] gs_co_words,
    input wire [120:0] gs_co_ctx,
    input wire [127:0] gs_tag_aborted,
    input wire         co_gs_evt_valid,
    input wire [  1:0] co_gs_evt_kind,
    input wire [  6:0] co_gs_evt_tag,
    input wire         co_ig_valid,
    input wire [575:0] co_ig_llr,
    input wire [  6:0] co_ig_tag,
    input wire         co_ig_first,
    input wire         co_ig_last,
    input wire [120:0] co_ig_ctx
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

  // payload burst on the output
  reg                burst_open_q;
  reg [   TAG_W-1:0] burst_tag_q;
  reg                burst_killed_q;
  reg [BT_DEPTH-1:0] reported_q;
  reg                in_valid_q;
  reg [BT_DEPTH-1:0] aborted_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      burst_open_q <= 1'b0;
      burst_tag_q <= {TAG_W{1'b0}};
      burst_killed_q <= 1'b0;
      reported_q <= {BT_DEPTH{1'b0}};
      in_valid_q <= 1'b0;
      aborted_q <= {BT_DEPTH{1'b0}};
    end else begin
      in_valid_q <= in_valid_s1;
      aborted_q  <= gs_tag_aborted;
      if (co_ig_valid && co_ig_first) begin
        burst_open_q <= !co_ig_last;
        burst_tag_q <= co_ig_tag;
        burst_killed_q <= 1'b0;
      end else if (co_ig_valid && co_ig_last) begin
        burst_open_q <= 1'b0;
      end
      if ((co_gs_evt_valid && co_gs_evt_tag == burst_tag_q) || gs_tag_aborted[burst_tag_q])
        burst_killed_q <= 1'b1;
      if (gs_co_valid && gs_co_open) reported_q[gs_co_tag] <= 1'b0;
      if (co_gs_evt_valid) reported_q[co_gs_evt_tag] <= 1'b1;
    end
  end

  // sequencer timing
  a_co_ctl_follows_word :
  assert property (@(posedge clk) disable iff (!on) gs_co_valid == in_valid_q);

  a_co_open_valid :
  assert property (@(posedge clk) disable iff (!on) gs_co_open |-> gs_co_valid);

  // events
  a_co_evt_kind :
  assert property (@(posedge clk) disable iff (!on)
    co_gs_evt_valid |-> (co_gs_evt_kind == CO_EVT_MISS || co_gs_evt_kind == CO_EVT_COLLISION));

  a_co_evt_once_per_burst :
  assert property (@(posedge clk) disable iff (!on)
    co_gs_evt_valid |-> !reported_q[co_gs_evt_tag]);

  a_co_evt_not_aborted :
  assert property (@(posedge clk) disable iff (!on) co_gs_evt_valid |-> !aborted_q[co_gs_evt_tag]);

  // payload words
  a_co_first_valid :
  assert property (@(posedge clk) disable iff (!on) co_ig_first |-> co_ig_valid);

  a_co_last_valid :
  assert property (@(posedge clk) disable iff (!on) co_ig_last |-> co_ig_valid);

  a_co_word_in_burst :
  assert property (@(posedge clk) disable iff (!on)
    co_ig_valid && !co_ig_first |-> burst_open_q && co_ig_tag == burst_tag_q);

  a_co_first_after_end :
  assert property (@(posedge clk) disable iff (!on)
    co_ig_valid && co_ig_first |-> !burst_open_q || burst_killed_q);

  a_co_no_word_after_abort :
  assert property (@(posedge clk) disable iff (!on) co_ig_valid |-> !aborted_q[co_ig_tag]);

  c_co_lock_and_last :
  cover property (@(posedge clk) disable iff (!on) co_ig_valid && co_ig_first && co_ig_last);

  c_co_collision :
  cover property (@(posedge clk) disable iff (!on)
    co_gs_evt_valid && co_gs_evt_kind == CO_EVT_COLLISION);

endmodule
/* verilator lint_on UNUSEDSIGNAL */

bind nh_co nh_co_sva #(.ZMAX(ZMAX)) u_co_sva (.*);
