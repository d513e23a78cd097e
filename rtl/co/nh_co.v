// Correlator and aligner.
// Every valid word is correlated against the open burst's delimiter at all 144
// end lanes, and the word's window control travels down the same pipeline, so
// the burst state is updated in word order at the last stage. Once locked, each
// following word is shifted against the previous one so that payload bit 0
// lands on lane 0, and exactly the granted number of words is passed to ingest.
module nh_co #(
    parameter ZMAX = 64
) (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         in_valid_s1,
    input  wire [575:0] in_llr_s1,
    input  wire         gs_co_valid,
    input  wire         gs_co_open,
    input  wire         gs_co_search,
    input  wire [  6:0] gs_co_tag,
    input  wire [ 63:0] gs_co_delim,
    input  wire [  6:0] gs_co_delim_len,
    input  wire [  6:0] gs_co_max_err,
    input  wire [ 15:0] gs_co_words,
    input  wire [120:0] gs_co_ctx,
    input  wire [127:0] gs_tag_aborted,
    output reg          co_gs_evt_valid,
    output reg  [  1:0] co_gs_evt_kind,
    output reg  [  6:0] co_gs_evt_tag,
    output reg          co_ig_valid,
    output reg  [575:0] co_ig_llr,
    output reg  [  6:0] co_ig_tag,
    output reg          co_ig_first,
    output reg          co_ig_last,
    output reg  [120:0] co_ig_ctx
);

  `include "nh_defs.vh"

  localparam DELIM_W = 64;
  localparam HIST_W = DELIM_W - 1;
  localparam WINDOW_W = HIST_W + LANES;
  localparam GROUP_LANES = 16;
  localparam GROUPS = LANES / GROUP_LANES;
  localparam FIRST_W = 4;
  localparam ALIGN_W = 8;

  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_SEARCH = 2'd1;
  localparam [1:0] ST_PAYLOAD = 2'd2;

  genvar i;

  // word register, meets gs_co_*
  reg [WORD_W-1:0] co_llr_s2;

  always @(posedge clk) begin
    if (in_valid_s1) co_llr_s2 <= in_llr_s1;
  end

  wire [HIST_W-1:0] tail_s2;

  for (i = 0; i < HIST_W; i = i + 1) begin : g_tail
    assign tail_s2[i] = co_llr_s2[(LANES-HIST_W+i)*LLR_W+LLR_W-1];
  end

  // sign history of the previous valid word
  reg [HIST_W-1:0] co_hist_q;
  reg [HIST_W-1:0] co_hist_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) co_hist_q <= {HIST_W{1'b0}};
    else if (gs_co_valid) co_hist_q <= tail_s2;
  end

  always @(posedge clk) co_hist_s3 <= co_hist_q;

  // Delimiter pattern aligned to the window end. The first delimiter bit
  // sits at bit 64 - L, and the mask keeps only the L compared bits.
  wire [PRF_LEN_W-2:0] pad_s2 = gs_co_delim_len[PRF_LEN_W-1] ? {(PRF_LEN_W - 1) {1'b0}} :
      {(PRF_LEN_W - 1) {1'b0}} - gs_co_delim_len[PRF_LEN_W-2:0];
  reg [DELIM_W-1:0] co_pattern_q;
  reg [DELIM_W-1:0] co_mask_q;
  reg [PRF_LEN_W-1:0] co_max_err_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      co_pattern_q <= {DELIM_W{1'b0}};
      co_mask_q <= {DELIM_W{1'b0}};
      co_max_err_q <= {PRF_LEN_W{1'b0}};
    end else if (gs_co_valid && gs_co_open) begin
      co_pattern_q <= gs_co_delim << pad_s2;
      co_mask_q <= {DELIM_W{1'b1}} << pad_s2;
      co_max_err_q <= gs_co_max_err;
    end
  end

  // data and window control down the correlator pipeline
  reg [WORD_W-1:0] co_llr_s3;
  reg [WORD_W-1:0] co_llr_s4;
  reg [WORD_W-1:0] co_llr_s5;
  reg [WORD_W-1:0] co_llr_s6;
  reg [3:0] co_valid_p;
  reg [3:0] co_open_p;
  reg [3:0] co_search_p;
  reg [TAG_W-1:0] co_tag_p[0:3];
  reg [WNUM_W-1:0] co_words_p[0:3];
  reg [CTX_W-1:0] co_ctx_p[0:3];
  integer p;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      co_valid_p  <= 4'd0;
      co_open_p   <= 4'd0;
      co_search_p <= 4'd0;
    end else begin
      co_valid_p  <= {co_valid_p[2:0], gs_co_valid};
      co_open_p   <= {co_open_p[2:0], gs_co_valid && gs_co_open};
      co_search_p <= {co_search_p[2:0], gs_co_valid && (gs_co_search || gs_co_open)};
    end
  end

  always @(posedge clk) begin
    co_llr_s3 <= co_llr_s2;
    co_llr_s4 <= co_llr_s3;
    co_llr_s5 <= co_llr_s4;
    co_llr_s6 <= co_llr_s5;
    co_tag_p[0] <= gs_co_tag;
    co_words_p[0] <= gs_co_words;
    co_ctx_p[0] <= gs_co_ctx;
    for (p = 1; p < 4; p = p + 1) begin
      co_tag_p[p]   <= co_tag_p[p-1];
      co_words_p[p] <= co_words_p[p-1];
      co_ctx_p[p]   <= co_ctx_p[p-1];
    end
  end

  wire valid_s6 = co_valid_p[3];
  wire open_s6 = co_open_p[3];
  wire search_s6 = co_search_p[3];
  wire [TAG_W-1:0] tag_s6 = co_tag_p[3];
  wire [WNUM_W-1:0] words_s6 = co_words_p[3];
  wire [CTX_W-1:0] ctx_s6 = co_ctx_p[3];

  // correlators
  wire [LANES-1:0] sign_s3;
  wire [WINDOW_W-1:0] window_s3;
  wire [GROUPS-1:0] group_hit_s6;
  wire [GROUPS*FIRST_W-1:0] group_first_s6;

  for (i = 0; i < LANES; i = i + 1) begin : g_sign_s3
    assign sign_s3[i] = co_llr_s3[i*LLR_W+LLR_W-1];
  end

  assign window_s3 = {sign_s3, co_hist_s3};

  nh_co_corr #(
      .ZMAX(ZMAX)
  ) u_corr (
      .clk           (clk),
      .window_s3     (window_s3),
      .pattern_s3    (co_pattern_q),
      .mask_s3       (co_mask_q),
      .max_err_s3    (co_max_err_q),
      .group_hit_s6  (group_hit_s6),
      .group_first_s6(group_first_s6)
  );

  // earliest end lane
  reg found_s6;
  reg [LANE_W-1:0] lane_s6;
  integer g;

  always @(*) begin
    found_s6 = 1'b0;
    lane_s6  = {LANE_W{1'b0}};
    for (g = GROUPS - 1; g >= 0; g = g - 1) begin
      if (group_hit_s6[g]) begin
        found_s6 = 1'b1;
        lane_s6[LANE_W-1:FIRST_W] = g[LANE_W-FIRST_W-1:0];
        lane_s6[FIRST_W-1:0] = group_first_s6[g*FIRST_W+:FIRST_W];
      end
    end
  end

  // burst state
  reg [1:0] co_state_q;
  reg [TAG_W-1:0] co_tag_q;
  reg [WNUM_W-1:0] co_left_q;
  reg co_first_q;
  reg [ALIGN_W-1:0] co_shift_q;
  reg [CTX_W-1:0] co_ctx_q;
  reg [WORD_W-1:0] co_prev_q;

  // A burst that the sequencer has aborted is dropped at once, without an
  // event, because it must not be aborted twice.
  wire aborted_s6 = gs_tag_aborted[co_tag_q];
  wire [1:0] state_s6 = aborted_s6 ? ST_IDLE : co_state_q;

  reg [1:0] state_next;
  reg [TAG_W-1:0] tag_next;
  reg [WNUM_W-1:0] left_next;
  reg first_next;
  reg [ALIGN_W-1:0] shift_next;
  reg ctx_load;
  reg evt_valid_next;
  reg [1:0] evt_kind_next;
  reg send_next;
  reg last_next;

  always @(*) begin
    state_next = state_s6;
    tag_next = co_tag_q;
    left_next = co_left_q;
    first_next = co_first_q;
    shift_next = co_shift_q;
    ctx_load = 1'b0;
    evt_valid_next = 1'b0;
    evt_kind_next = CO_EVT_MISS;
    send_next = 1'b0;
    last_next = 1'b0;

    if (valid_s6) begin
      // next window, aborts the current burst when it is still active
      if (open_s6) begin
        evt_valid_next = (state_s6 != ST_IDLE);
        evt_kind_next = (state_s6 == ST_PAYLOAD) ? CO_EVT_COLLISION : CO_EVT_MISS;
        state_next = ST_SEARCH;
        tag_next = tag_s6;
        left_next = words_s6;
        ctx_load = 1'b1;
      end else if (state_s6 == ST_SEARCH && !search_s6) begin
        evt_valid_next = 1'b1;
        evt_kind_next = CO_EVT_MISS;
        state_next = ST_IDLE;
      end

      // lock
      if ((open_s6 || state_s6 == ST_SEARCH) && search_s6 && found_s6) begin
        state_next = (left_next == {WNUM_W{1'b0}}) ? ST_IDLE : ST_PAYLOAD;
        first_next = 1'b1;
        shift_next = lane_s6 + 1'b1;
      end

      // payload word
      if (!open_s6 && state_s6 == ST_PAYLOAD) begin
        send_next  = 1'b1;
        last_next  = (co_left_q == {{(WNUM_W - 1) {1'b0}}, 1'b1});
        left_next  = co_left_q - 1'b1;
        first_next = 1'b0;
        if (last_next) state_next = ST_IDLE;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      co_state_q <= ST_IDLE;
      co_tag_q   <= {TAG_W{1'b0}};
      co_left_q  <= {WNUM_W{1'b0}};
      co_first_q <= 1'b0;
      co_shift_q <= {ALIGN_W{1'b0}};
    end else begin
      co_state_q <= state_next;
      co_tag_q   <= tag_next;
      co_left_q  <= left_next;
      co_first_q <= first_next;
      co_shift_q <= shift_next;
    end
  end

  always @(posedge clk) begin
    if (ctx_load) co_ctx_q <= ctx_s6;
    if (valid_s6) co_prev_q <= co_llr_s6;
  end

  // Aligner. Payload word j is lanes shift .. shift+143 of the pair formed by
  // the previous valid word and this one, and shift runs from 1 to 144.
  wire [2*WORD_W-1:0] pair_s6 = {co_llr_s6, co_prev_q};
  wire [  WORD_W-1:0] aligned_s6 = pair_s6[co_shift_q*LLR_W+:WORD_W];

  // outputs
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      co_gs_evt_valid <= 1'b0;
      co_gs_evt_kind <= CO_EVT_MISS;
      co_gs_evt_tag <= {TAG_W{1'b0}};
      co_ig_valid <= 1'b0;
      co_ig_tag <= {TAG_W{1'b0}};
      co_ig_first <= 1'b0;
      co_ig_last <= 1'b0;
    end else begin
      co_gs_evt_valid <= evt_valid_next;
      co_gs_evt_kind <= evt_kind_next;
      co_gs_evt_tag <= co_tag_q;
      co_ig_valid <= send_next;
      co_ig_tag <= co_tag_q;
      co_ig_first <= send_next && co_first_q;
      co_ig_last <= last_next;
    end
  end

  always @(posedge clk) begin
    co_ig_llr <= aligned_s6;
    co_ig_ctx <= co_ctx_q;
  end

endmodule
