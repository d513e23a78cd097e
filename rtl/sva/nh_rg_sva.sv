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

  // Checks wait for the unit's first reset, because until then its flops hold
  // random start-up values. The flag is set at a clock edge inside the reset,
  // because the prove flow of the pdr engine turned an asynchronous set of it
  // into a latch and left every property vacuous.
  reg armed_q = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) armed_q <= 1'b1;
  end

  wire on = rst_n && armed_q;

  localparam PRF_W = 116;
  localparam PRF_REG_COMMIT = 3'd5;

  default clocking cb @(posedge clk);
  endclocking

  // The simulator does not abort an attempt when the reset arrives between its
  // two sampling edges, so properties whose consequent a reset can break
  // accept the reset there too.
  default disable iff (!on);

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

// Checker of the per-ONU counters. A model written from the register map keeps
// every counter, taking a clear before the events of its own cycle, and each
// read must return the model as it stood when the read was accepted.
module nh_rg_onu_sva #(
    parameter ONU_W = 8,
    parameter CNT_W = 32
) (
    input wire        clk,
    input wire        rst_n,
    input wire        rec_valid,
    input wire [ 7:0] rec_onu,
    input wire        rec_failed,
    input wire [15:0] rec_corr_bits,
    input wire        miss_valid,
    input wire [ 7:0] miss_onu,
    input wire        op_valid,
    input wire        op_clear,
    input wire [ 7:0] op_onu,
    input wire [ 1:0] op_field,
    input wire        rd_valid,
    input wire [31:0] rd_data
);

  // armed by the first reset
  reg armed_q = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) armed_q <= 1'b1;
  end

  wire on = rst_n && armed_q;

  localparam ONU_N = 1 << ONU_W;
  localparam [CNT_W-1:0] CNT_MAX = {CNT_W{1'b1}};
  localparam READ_DELAY = 4;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!on);

  function automatic [CNT_W-1:0] saturate(input [CNT_W-1:0] value, input [15:0] amount);
    reg [CNT_W+16:0] sum;
    begin
      sum = {17'd0, value} + {{(CNT_W + 1) {1'b0}}, amount};
      saturate = (sum > {17'd0, CNT_MAX}) ? CNT_MAX : sum[CNT_W-1:0];
    end
  endfunction

  function automatic [31:0] widen(input [CNT_W-1:0] value);
    begin
      widen = 32'd0;
      widen[CNT_W-1:0] = value;
    end
  endfunction

  // model, one entry per field and ONU
  reg [CNT_W-1:0] model_q[0:3*ONU_N-1];

  wire rec_counts = rec_valid && (rec_failed || (rec_corr_bits != 16'd0));
  wire [ONU_W+1:0] rec_index = {rec_failed ? 2'd1 : 2'd0, rec_onu[ONU_W-1:0]};
  wire [15:0] rec_amount = rec_failed ? 16'd1 : rec_corr_bits;
  wire [ONU_W+1:0] miss_index = {2'd2, miss_onu[ONU_W-1:0]};
  wire [ONU_W+1:0] op_index = {op_field, op_onu[ONU_W-1:0]};
  wire op_wipe = op_valid && op_clear;

  wire [CNT_W-1:0] rec_before = (op_wipe && (op_index == rec_index)) ? {CNT_W{1'b0}} : model_q[rec_index];
  wire [CNT_W-1:0] miss_before = (op_wipe && (op_index == miss_index)) ? {CNT_W{1'b0}} : model_q[miss_index];

  integer i;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < 3 * ONU_N; i = i + 1) model_q[i] <= {CNT_W{1'b0}};
    end else begin
      if (op_wipe) model_q[op_index] <= {CNT_W{1'b0}};
      if (rec_counts) model_q[rec_index] <= saturate(rec_before, rec_amount);
      if (miss_valid) model_q[miss_index] <= saturate(miss_before, 16'd1);
    end
  end

  // expected read data, in step with the read pipeline
  reg [CNT_W-1:0] expected_q[0:READ_DELAY-1];
  reg [READ_DELAY-1:0] reading_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reading_q <= {READ_DELAY{1'b0}};
    end else begin
      reading_q <= {reading_q[READ_DELAY-2:0], op_valid && !op_clear};
    end
  end

  always @(posedge clk) begin
    expected_q[0] <= model_q[op_index];
    for (i = 1; i < READ_DELAY; i = i + 1) expected_q[i] <= expected_q[i-1];
  end

  // every event applied exactly once, no clear lost
  exactly_once :
  assert property (rd_valid |-> rd_data == widen(expected_q[READ_DELAY-1]));

  read_answered :
  assert property (rd_valid == reading_q[READ_DELAY-1]);

  unmapped_field_unused :
  assert property (op_valid |-> op_field != 2'd3);

endmodule

// Checker of one counter engine
module nh_rg_field_sva #(
    parameter ONU_W = 8
) (
    input wire             clk,
    input wire             rst_n,
    input wire             event_valid,
    input wire [ONU_W-1:0] event_onu,
    input wire             valid_s2,
    input wire [ONU_W-1:0] onu_s2
);

  // armed by the first reset
  reg armed_q = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) armed_q <= 1'b1;
  end

  wire on = rst_n && armed_q;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!on);

  // every event is written two cycles later, and every write had its event
  no_update_lost :
  assert property (event_valid |-> ##2 valid_s2 && (onu_s2 == $past(event_onu, 2)));

  no_update_added :
  assert property (valid_s2 |-> $past(event_valid, 2));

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

bind nh_rg_onu nh_rg_onu_sva #(
    .ONU_W(ONU_W),
    .CNT_W(CNT_W)
) u_onu_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .rec_valid    (rec_valid),
    .rec_onu      (rec_onu),
    .rec_failed   (rec_failed),
    .rec_corr_bits(rec_corr_bits),
    .miss_valid   (miss_valid),
    .miss_onu     (miss_onu),
    .op_valid     (op_valid),
    .op_clear     (op_clear),
    .op_onu       (op_onu),
    .op_field     (op_field),
    .rd_valid     (rd_valid),
    .rd_data      (rd_data)
);

bind nh_rg_field nh_rg_field_sva #(
    .ONU_W(ONU_W)
) u_field_sva (
    .clk        (clk),
    .rst_n      (rst_n),
    .event_valid(event_valid),
    .event_onu  (event_onu),
    .valid_s2   (valid_s2),
    .onu_s2     (onu_s2)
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

  // armed by the first reset
  reg armed_q = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) armed_q <= 1'b1;
  end

  wire on = rst_n && armed_q;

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
  assert property (@(posedge clk) disable iff (!on) seen_q || (count == 32'd0));

  count_steps_once :
  assert property (@(posedge clk) disable iff (!on)
      !seen_q || clear_q || (count == count_q + {31'd0, count_en_q && (count_q != COUNT_MAX)}));

  // the event of the clearing write is counted after the clear
  count_cleared :
  assert property (@(posedge clk) disable iff (!on)
      !seen_q || !clear_q || (count == {31'd0, count_en_q}));

endmodule

bind nh_rg_cnt nh_rg_cnt_sva u_cnt_sva (
    .clk     (clk),
    .rst_n   (rst_n),
    .clear   (clear),
    .count_en(count_en),
    .count   (count)
);
