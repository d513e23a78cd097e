// Checker of the registers unit, bound into nh_rg and nh_rg_onu
module nh_rg_sva (
    input wire         clk,
    input wire         rst_n,
    input wire         psel,
    input wire         penable,
    input wire         pwrite,
    input wire         pready,
    input wire         pslverr,
    input wire         irq,
    input wire         sel_ct,
    input wire         sel_onu,
    input wire         rg_ct_req,
    input wire         ct_rg_ack,
    input wire         ct_wait_q,
    input wire         rg_frame_load,
    input wire [  5:0] irq_status_q,
    input wire [  5:0] irq_enable_q,
    input wire         wr_prf,
    input wire [  2:0] prf_num,
    input wire [  2:0] prf_reg,
    input wire [927:0] rg_prof_active
);

  localparam PRF_W = 116;
  localparam PRF_REG_COMMIT = 3'd5;

  default clocking cb @(posedge clk);
  endclocking

  // The simulator does not abort an attempt when the reset arrives between its
  // two sampling edges, so properties whose consequent a reset can break
  // accept the reset there too.
  default disable iff (!rst_n);

  // APB master rules
  apb_setup_to_access :
  assume property (psel && !penable |=> psel && penable || !rst_n);

  apb_hold_until_ready :
  assume property (psel && penable && !pready |=> psel && penable && $stable(pwrite) || !rst_n);

  // APB slave rules
  ready_only_in_access :
  assert property (pready |-> psel && penable);

  error_only_with_ready :
  assert property (pslverr |-> pready);

  ready_is_one_cycle :
  assert property (pready |=> !pready);

  write_without_wait :
  assert property (psel && !penable && pwrite && !sel_ct && !sel_onu |=> pready || !rst_n);

  read_waits :
  assert property (psel && !penable && !pwrite |=> !pready);

  // code table window
  ct_req_is_pulse :
  assert property (rg_ct_req |=> !rg_ct_req);

  ct_req_while_waiting :
  assert property (rg_ct_req |-> ct_wait_q);

  ct_ack_expected :
  assert property (ct_rg_ack |-> ct_wait_q);

  ct_ready_after_ack :
  assert property (ct_wait_q && ct_rg_ack |=> pready || !rst_n);

  // frame load and interrupt
  frame_load_is_pulse :
  assert property (rg_frame_load |=> !rg_frame_load);

  irq_level :
  assert property (irq == |(irq_status_q & irq_enable_q));

  // A commit copies the whole shadow, so the profile changes only in the
  // cycle after a commit write and never in the cycle after a shadow write.
  // The previous value is kept in a reset flop rather than taken with
  // $stable, so that a reset between two edges does not count as a change.
  genvar n;

  generate
    for (n = 0; n < 8; n = n + 1) begin : g_prf
      wire commit_this = wr_prf && (prf_num == n) && (prf_reg == PRF_REG_COMMIT);
      wire [PRF_W-1:0] active = rg_prof_active[n*PRF_W+:PRF_W];

      reg seen_q;
      reg commit_q;
      reg [PRF_W-1:0] active_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          seen_q   <= 1'b0;
          commit_q <= 1'b0;
          active_q <= {PRF_W{1'b0}};
        end else begin
          seen_q   <= 1'b1;
          commit_q <= commit_this;
          active_q <= active;
        end
      end

      profile_changes_on_commit_only :
      assert property (seen_q && !commit_q |-> active == active_q);
    end
  endgenerate

endmodule

// Checker of the per-ONU counter engine
module nh_rg_onu_sva (
    input wire       clk,
    input wire       rst_n,
    input wire       queue_drop,
    input wire [4:0] queue_level_q,
    input wire       init_q,
    input wire       busy_q,
    input wire       issue,
    input wire       op_valid,
    input wire       op_ready,
    input wire       slot_valid_q,
    input wire [4:0] slot_ahead_q,
    input wire       ram_ce,
    input wire       ram_we,
    input wire       rd_valid
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Every update must find room in the queue, or a count would be lost.
  no_update_lost :
  assert property (!queue_drop);

  queue_level_bound :
  assert property (queue_level_q <= 5'd16);

  slot_ahead_bound :
  assert property (slot_valid_q |-> slot_ahead_q <= queue_level_q);

  op_only_when_ready :
  assert property (op_valid |-> op_ready);

  // one RAM access per cycle: read on issue, write in the next cycle
  issue_not_in_write :
  assert property (issue |-> !busy_q && !init_q);

  write_after_read :
  assert property (ram_we && !init_q |-> busy_q);

  ram_idle_otherwise :
  assert property (ram_ce |-> init_q || issue || busy_q);

  read_answers_slot :
  assert property (rd_valid |-> $past(slot_valid_q));

endmodule

// The proofs read this file, and these checkers are not in their form.
`ifndef FORMAL

bind nh_rg nh_rg_sva u_rg_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .psel          (psel),
    .penable       (penable),
    .pwrite        (pwrite),
    .pready        (pready),
    .pslverr       (pslverr),
    .irq           (irq),
    .sel_ct        (sel_ct),
    .sel_onu       (sel_onu),
    .rg_ct_req     (rg_ct_req),
    .ct_rg_ack     (ct_rg_ack),
    .ct_wait_q     (ct_wait_q),
    .rg_frame_load (rg_frame_load),
    .irq_status_q  (irq_status_q),
    .irq_enable_q  (irq_enable_q),
    .wr_prf        (wr_prf),
    .prf_num       (prf_num),
    .prf_reg       (prf_reg),
    .rg_prof_active(rg_prof_active)
);

bind nh_rg_onu nh_rg_onu_sva u_onu_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .queue_drop   (queue_drop),
    .queue_level_q(queue_level_q),
    .init_q       (init_q),
    .busy_q       (busy_q),
    .issue        (issue),
    .op_valid     (op_valid),
    .op_ready     (op_ready),
    .slot_valid_q (slot_valid_q),
    .slot_ahead_q (slot_ahead_q),
    .ram_ce       (ram_ce),
    .ram_we       (ram_we),
    .rd_valid     (rd_valid)
);

`endif

// Saturation and clear of one event counter, against the count one cycle
// earlier. It is also the property set of the counter proof.
module nh_rg_cnt_sva (
    input wire        clk,
    input wire        rst_n,
    input wire        clear,
    input wire        count_en,
    input wire [31:0] count
);

  localparam [31:0] COUNT_MAX = 32'hFFFF_FFFF;

  reg seen_q;
  reg clear_q;
  reg count_en_q;
  reg [31:0] count_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_q <= 1'b0;
      clear_q <= 1'b0;
      count_en_q <= 1'b0;
      count_q <= 32'd0;
    end else begin
      seen_q <= 1'b1;
      clear_q <= clear;
      count_en_q <= count_en;
      count_q <= count;
    end
  end

  count_from_zero :
  assert property (@(posedge clk) disable iff (!rst_n) seen_q || (count == 32'd0));

  count_steps_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      !seen_q || clear_q || (count == count_q + {31'd0, count_en_q && (count_q != COUNT_MAX)}));

  // the event of the clearing write is counted after the clear
  count_cleared :
  assert property (@(posedge clk) disable iff (!rst_n)
      !seen_q || !clear_q || (count == {31'd0, count_en_q}));

endmodule

bind nh_rg_cnt nh_rg_cnt_sva u_cnt_sva (
    .clk     (clk),
    .rst_n   (rst_n),
    .clear   (clear),
    .count_en(count_en),
    .count   (count)
);
