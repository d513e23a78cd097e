// Grant acceptance: checks a grant against its profile and code slot and
// finds its codeword count. The grant is taken with a snapshot of its profile
// and code slot, checked over two cycles and then divided by the transmitted
// codeword length, one quotient bit per cycle, with grant_tready low. A grant
// that passes is committed to the burst table and the queue in one cycle.
module nh_gs_accept #(
    parameter ZMAX = 64
) (
    clk,
    rst_n,
    grant_tvalid,
    grant_tready,
    grant_tdata,
    rg_prof_active,
    ct_slot_valid,
    ct_slot_n,
    ct_slot_k,
    line_synced,
    line_frame,
    table_full,
    table_free_valid,
    queue_waiting,
    commit_hold,
    gs_ct_acquire_valid,
    gs_ct_acquire_slot,
    accept_reject,
    accept_giveback_valid,
    accept_giveback_slot,
    commit_valid,
    commit_frame,
    commit_start,
    commit_words,
    commit_onu,
    commit_burst,
    commit_count,
    commit_cslot,
    commit_delim,
    commit_delim_len,
    commit_max_err,
    commit_window,
    commit_n,
    commit_k,
    commit_punct,
    commit_short,
    commit_short_last
);

  `include "nh_defs.vh"

  localparam TBITS_W = WNUM_W + LANE_W;
  localparam QUOT_W = TBITS_W;
  localparam STEP_W = 5;
  localparam [STEP_W-1:0] STEP_LAST = TBITS_W - 1;
  localparam SKIP = 6;
  localparam [STEP_W-1:0] STEP_SHORT = TBITS_W - SKIP - 1;
  localparam DELIM_MAX = 64;

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_CHECK = 3'd1;
  localparam [2:0] ST_DECIDE = 3'd2;
  localparam [2:0] ST_DIVIDE = 3'd3;
  localparam [2:0] ST_FINISH = 3'd4;
  localparam [2:0] ST_COMMIT = 3'd5;

  input wire clk;
  input wire rst_n;
  input wire grant_tvalid;
  output wire grant_tready;
  input wire [GNT_W-1:0] grant_tdata;
  input wire [PROF_N*PRF_W-1:0] rg_prof_active;
  input wire [CSLOT_N-1:0] ct_slot_valid;
  input wire [CSLOT_N*CW_W-1:0] ct_slot_n;
  input wire [CSLOT_N*CW_W-1:0] ct_slot_k;
  input wire line_synced;
  input wire [FRAME_W-1:0] line_frame;
  input wire table_full;
  input wire table_free_valid;
  input wire queue_waiting;
  input wire commit_hold;
  output wire gs_ct_acquire_valid;
  output wire [CSLOT_W-1:0] gs_ct_acquire_slot;
  output reg accept_reject;
  output wire accept_giveback_valid;
  output wire [CSLOT_W-1:0] accept_giveback_slot;
  output wire commit_valid;
  output wire [FRAME_W-1:0] commit_frame;
  output wire [WNUM_W-1:0] commit_start;
  output wire [WNUM_W-1:0] commit_words;
  output wire [ONU_W-1:0] commit_onu;
  output wire [BURST_W-1:0] commit_burst;
  output wire [IDX_W-1:0] commit_count;
  output wire [CSLOT_W-1:0] commit_cslot;
  output wire [63:0] commit_delim;
  output wire [PRF_LEN_W-1:0] commit_delim_len;
  output wire [PRF_LEN_W-1:0] commit_max_err;
  output wire [PRF_WIN_W-1:0] commit_window;
  output wire [CW_W-1:0] commit_n;
  output wire [CW_W-1:0] commit_k;
  output wire [PRF_CUT_W-1:0] commit_punct;
  output wire [PRF_CUT_W-1:0] commit_short;
  output wire [CW_W-1:0] commit_short_last;

  reg [2:0] state_q;

  // grant fields
  wire [FRAME_W-1:0] grant_frame = grant_tdata[GNT_FRAME_LSB+:FRAME_W];
  wire [WNUM_W-1:0] grant_start = grant_tdata[GNT_START_LSB+:WNUM_W];
  wire [WNUM_W-1:0] grant_words = grant_tdata[GNT_WORDS_LSB+:WNUM_W];
  wire [ONU_W-1:0] grant_onu = grant_tdata[GNT_ONU_LSB+:ONU_W];
  wire [PROFNUM_W-1:0] grant_prof = grant_tdata[GNT_PROF_LSB+:PROFNUM_W];
  wire unused_grant = |grant_tdata[GNT_W-1:GNT_PROF_LSB+PROFNUM_W];

  // profile and code slot seen in the acceptance cycle
  wire [PRF_W-1:0] prof_sel;

  nh_gs_mux #(
      .WIDTH(PRF_W),
      .SEL_W(PROFNUM_W)
  ) u_prof_mux (
      .data(rg_prof_active),
      .sel (grant_prof),
      .out (prof_sel)
  );

  wire [CSLOT_W-1:0] prof_cslot = prof_sel[PRF_CSLOT_LSB+:CSLOT_W];
  wire prof_enable = prof_sel[PRF_EN_LSB];
  wire slot_valid = ct_slot_valid[prof_cslot];

  wire handshake = grant_tvalid && grant_tready;

  assign grant_tready = line_synced && (state_q == ST_IDLE) && !table_full && table_free_valid;

  // The use of the code slot is taken in the acceptance cycle, so a code slot
  // open in the same cycle is refused. A grant rejected later gives it back.
  assign gs_ct_acquire_valid = handshake && prof_enable && slot_valid;
  assign gs_ct_acquire_slot = prof_cslot;

  // snapshot
  reg [FRAME_W-1:0] frame_q;
  reg [WNUM_W-1:0] start_q;
  reg [WNUM_W-1:0] words_q;
  reg [ONU_W-1:0] onu_q;
  reg [63:0] delim_q;
  reg [PRF_LEN_W-1:0] delim_len_q;
  reg [PRF_LEN_W-1:0] max_err_q;
  reg [PRF_WIN_W-1:0] window_q;
  reg [PRF_CUT_W-1:0] punct_q;
  reg [PRF_CUT_W-1:0] short_q;
  reg [CSLOT_W-1:0] cslot_q;
  reg [CW_W-1:0] n_q;
  reg [CW_W-1:0] k_q;
  reg enable_q;
  reg slot_valid_q;
  reg acquired_q;

  always @(posedge clk) begin
    if (handshake) begin
      frame_q <= grant_frame;
      start_q <= grant_start;
      words_q <= grant_words;
      onu_q <= grant_onu;
      delim_q <= prof_sel[PRF_DELIM_LSB+:64];
      delim_len_q <= prof_sel[PRF_LEN_LSB+:PRF_LEN_W];
      max_err_q <= prof_sel[PRF_MAXERR_LSB+:PRF_LEN_W];
      window_q <= prof_sel[PRF_WIN_LSB+:PRF_WIN_W];
      punct_q <= prof_sel[PRF_PUNC_LSB+:PRF_CUT_W];
      short_q <= prof_sel[PRF_SHORT_LSB+:PRF_CUT_W];
      cslot_q <= prof_cslot;
      n_q <= ct_slot_n[prof_cslot*CW_W+:CW_W];
      k_q <= ct_slot_k[prof_cslot*CW_W+:CW_W];
      enable_q <= prof_enable;
      slot_valid_q <= slot_valid;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) acquired_q <= 1'b0;
    else if (handshake) acquired_q <= gs_ct_acquire_valid;
  end

  // predecessor
  reg [BURST_W-1:0] burst_q;
  reg [FRAME_W-1:0] pred_frame_q;
  reg [WNUM_W-1:0] pred_start_q;

  // Both starts are ranked from eight frames back to seven frames ahead of the
  // current frame, which is the range in which a queued grant can lie.
  wire [FRAME_W-1:0] rank_new = frame_q - line_frame + 4'd8;
  wire [FRAME_W-1:0] rank_pred = pred_frame_q - line_frame + 4'd8;
  wire order_ok = !queue_waiting || ({rank_new, start_q} > {rank_pred, pred_start_q});

  // checks and cut arithmetic
  wire [PRF_CUT_W:0] cut_sum = {1'b0, punct_q} + {1'b0, short_q};
  wire [TBITS_W-1:0] total_bits = {words_q, 7'd0} + {{3{1'b0}}, words_q, 4'd0};
  wire delim_ok = (delim_len_q != {PRF_LEN_W{1'b0}}) && (delim_len_q <= DELIM_MAX);

  reg static_ok_q;
  reg cut_ok_q;
  reg order_ok_q;
  reg [TBITS_W-1:0] total_bits_q;
  reg [CW_W-1:0] parity_q;
  reg [CW_W-1:0] ntx_q;
  reg [CW_W-1:0] n_minus_p_q;

  always @(posedge clk) begin
    if (state_q == ST_CHECK) begin
      static_ok_q <= enable_q && slot_valid_q && delim_ok && (window_q != {PRF_WIN_W{1'b0}});
      cut_ok_q <= ({{(CW_W - PRF_CUT_W - 1) {1'b0}}, cut_sum} < k_q) &&
          (n_q - {{(CW_W - PRF_CUT_W - 1) {1'b0}}, cut_sum} >= LANES);
      order_ok_q <= order_ok;
      total_bits_q <= total_bits;
      parity_q <= n_q - k_q;
      ntx_q <= n_q - {{(CW_W - PRF_CUT_W - 1) {1'b0}}, cut_sum};
      n_minus_p_q <= n_q - {{(CW_W - PRF_CUT_W) {1'b0}}, punct_q};
    end
  end

  // A codeword fits exactly when the payload is longer than the parity part,
  // because a full codeword is always longer than that when p + s < K.
  wire count_ok = total_bits_q > {{(TBITS_W - CW_W) {1'b0}}, parity_q};
  wire pass = static_ok_q && cut_ok_q && order_ok_q && count_ok;

  // restoring division of the payload bits by N_tx
  reg [TBITS_W-1:0] dividend_q;
  reg [CW_W-1:0] remainder_q;
  reg [QUOT_W-1:0] quotient_q;
  reg [STEP_W-1:0] step_q;

  wire [CW_W:0] partial = {remainder_q, dividend_q[TBITS_W-1]};
  wire [CW_W+1:0] trial = {1'b0, partial} - {2'b00, ntx_q};
  wire fits = !trial[CW_W+1];

  // N_tx is above N - K, which is at least 64 for every valid code, so the
  // first six quotient bits are zero and are skipped.
  wire long_divisor = (ntx_q[CW_W-1:SKIP] != {(CW_W - SKIP) {1'b0}});

  always @(posedge clk) begin
    if ((state_q == ST_DECIDE) && long_divisor) begin
      dividend_q  <= {total_bits_q[TBITS_W-SKIP-1:0], {SKIP{1'b0}}};
      remainder_q <= {{(CW_W - SKIP) {1'b0}}, total_bits_q[TBITS_W-1-:SKIP]};
      quotient_q  <= {QUOT_W{1'b0}};
    end else if (state_q == ST_DECIDE) begin
      dividend_q  <= total_bits_q;
      remainder_q <= {CW_W{1'b0}};
      quotient_q  <= {QUOT_W{1'b0}};
    end else if (state_q == ST_DIVIDE) begin
      dividend_q  <= {dividend_q[TBITS_W-2:0], 1'b0};
      remainder_q <= fits ? trial[CW_W-1:0] : partial[CW_W-1:0];
      quotient_q  <= {quotient_q[QUOT_W-2:0], fits};
    end
  end

  // last codeword
  wire extra = remainder_q > parity_q;
  wire [QUOT_W:0] count_full = {1'b0, quotient_q} + {{QUOT_W{1'b0}}, extra};

  reg [IDX_W-1:0] count_q;
  reg [CW_W-1:0] short_last_q;
  reg count_fits_q;

  always @(posedge clk) begin
    if (state_q == ST_FINISH) begin
      count_q <= count_full[IDX_W-1:0];
      count_fits_q <= (count_full[QUOT_W:IDX_W] == {(QUOT_W - IDX_W + 1) {1'b0}});
      short_last_q <= extra ? n_minus_p_q - remainder_q : {{(CW_W - PRF_CUT_W) {1'b0}}, short_q};
    end
  end

  // sequence
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ST_IDLE;
      step_q  <= {STEP_W{1'b0}};
    end else begin
      case (state_q)
        ST_IDLE:   if (handshake) state_q <= ST_CHECK;
        ST_CHECK:  state_q <= ST_DECIDE;
        ST_DECIDE: begin
          state_q <= pass ? ST_DIVIDE : ST_IDLE;
          step_q  <= long_divisor ? STEP_SHORT : STEP_LAST;
        end
        ST_DIVIDE: begin
          if (step_q == {STEP_W{1'b0}}) state_q <= ST_FINISH;
          step_q <= step_q - 1'b1;
        end
        ST_FINISH: state_q <= ST_COMMIT;
        ST_COMMIT: if (!count_fits_q || !commit_hold) state_q <= ST_IDLE;
        default:   state_q <= ST_IDLE;
      endcase
    end
  end

  // A count past the record's index field cannot be delivered, so such a
  // grant is rejected like one that holds no codeword.
  wire reject_now = ((state_q == ST_DECIDE) && !pass) || ((state_q == ST_COMMIT) && !count_fits_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) accept_reject <= 1'b0;
    else accept_reject <= reject_now;
  end

  assign accept_giveback_valid = reject_now && acquired_q;
  assign accept_giveback_slot = cslot_q;

  // commit
  // The snapshot RAM has one port and the head read of a new head always wins,
  // because that grant may open on the next word. The commit then waits a cycle.
  assign commit_valid = (state_q == ST_COMMIT) && count_fits_q && !commit_hold;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      burst_q <= {BURST_W{1'b0}};
      pred_frame_q <= {FRAME_W{1'b0}};
      pred_start_q <= {WNUM_W{1'b0}};
    end else if (commit_valid) begin
      burst_q <= burst_q + 1'b1;
      pred_frame_q <= frame_q;
      pred_start_q <= start_q;
    end
  end

  assign commit_frame = frame_q;
  assign commit_start = start_q;
  assign commit_words = words_q;
  assign commit_onu = onu_q;
  assign commit_burst = burst_q;
  assign commit_count = count_q;
  assign commit_cslot = cslot_q;
  assign commit_delim = delim_q;
  assign commit_delim_len = delim_len_q;
  assign commit_max_err = max_err_q;
  assign commit_window = window_q;
  assign commit_n = n_q;
  assign commit_k = k_q;
  assign commit_punct = punct_q;
  assign commit_short = short_q;
  assign commit_short_last = short_last_q;

endmodule
