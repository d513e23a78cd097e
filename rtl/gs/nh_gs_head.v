// Grant queue head and search window. Committed grants wait in a FIFO of tag
// and start position. The head register is refilled from the FIFO in the cycle
// it opens or goes late, and the burst table reads the new head's snapshot in
// that cycle, so the next grant can open on the very next word. On open the
// snapshot goes to the correlator controls and the window counter starts.
module nh_gs_head #(
    parameter ZMAX = 64
) (
    clk,
    rst_n,
    in_valid_s1,
    line_frame_now,
    line_word_now,
    line_frame_q,
    line_word_q,
    commit_valid,
    commit_tag,
    commit_frame,
    commit_start,
    queue_waiting,
    fetch_valid,
    fetch_tag,
    head_tag,
    late_valid,
    head_words,
    head_onu,
    head_burst,
    head_count,
    head_cslot,
    head_delim,
    head_delim_len,
    head_max_err,
    head_window,
    head_n,
    head_k,
    head_punct,
    head_short,
    head_short_last,
    gs_co_valid,
    gs_co_open,
    gs_co_search,
    gs_co_tag,
    gs_co_delim,
    gs_co_delim_len,
    gs_co_max_err,
    gs_co_words,
    gs_co_ctx
);

  `include "nh_defs.vh"

  localparam QUEUE_W = TAG_W + FRAME_W + WNUM_W;
  localparam [FRAME_W-1:0] FRAMES_AHEAD = 4'd7;

  input wire clk;
  input wire rst_n;
  input wire in_valid_s1;
  input wire [FRAME_W-1:0] line_frame_now;
  input wire [WNUM_W-1:0] line_word_now;
  input wire [FRAME_W-1:0] line_frame_q;
  input wire [WNUM_W-1:0] line_word_q;
  input wire commit_valid;
  input wire [TAG_W-1:0] commit_tag;
  input wire [FRAME_W-1:0] commit_frame;
  input wire [WNUM_W-1:0] commit_start;
  output wire queue_waiting;
  output wire fetch_valid;
  output wire [TAG_W-1:0] fetch_tag;
  output reg [TAG_W-1:0] head_tag;
  output wire late_valid;
  input wire [WNUM_W-1:0] head_words;
  input wire [ONU_W-1:0] head_onu;
  input wire [BURST_W-1:0] head_burst;
  input wire [IDX_W-1:0] head_count;
  input wire [CSLOT_W-1:0] head_cslot;
  input wire [63:0] head_delim;
  input wire [PRF_LEN_W-1:0] head_delim_len;
  input wire [PRF_LEN_W-1:0] head_max_err;
  input wire [PRF_WIN_W-1:0] head_window;
  input wire [CW_W-1:0] head_n;
  input wire [CW_W-1:0] head_k;
  input wire [PRF_CUT_W-1:0] head_punct;
  input wire [PRF_CUT_W-1:0] head_short;
  input wire [CW_W-1:0] head_short_last;
  output reg gs_co_valid;
  output reg gs_co_open;
  output reg gs_co_search;
  output reg [TAG_W-1:0] gs_co_tag;
  output reg [63:0] gs_co_delim;
  output reg [PRF_LEN_W-1:0] gs_co_delim_len;
  output reg [PRF_LEN_W-1:0] gs_co_max_err;
  output reg [WNUM_W-1:0] gs_co_words;
  output reg [CTX_W-1:0] gs_co_ctx;

  // queue
  wire queue_full;
  wire queue_empty;
  wire [QUEUE_W-1:0] queue_data;
  wire [BTCNT_W-1:0] unused_level;
  wire head_pop;
  wire head_open;
  reg head_valid;
  wire head_load = !queue_empty && (!head_valid || head_pop);

  nh_fifo #(
      .WIDTH(QUEUE_W),
      .DEPTH(BT_DEPTH)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (commit_valid),
      .push_data({commit_tag, commit_frame, commit_start}),
      .full     (queue_full),
      .pop      (head_load),
      .pop_data (queue_data),
      .empty    (queue_empty),
      .level    (unused_level)
  );

  wire unused_full = queue_full;

  assign queue_waiting = head_valid || !queue_empty;

  // snapshot read of the grant that becomes the head
  assign fetch_valid = head_load;
  assign fetch_tag = queue_data[QUEUE_W-1-:TAG_W];

  // head
  reg [FRAME_W-1:0] head_frame;
  reg [ WNUM_W-1:0] head_start;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid <= 1'b0;
      head_tag   <= {TAG_W{1'b0}};
      head_frame <= {FRAME_W{1'b0}};
      head_start <= {WNUM_W{1'b0}};
    end else if (head_load) begin
      head_valid <= 1'b1;
      {head_tag, head_frame, head_start} <= queue_data;
    end else if (head_pop) begin
      head_valid <= 1'b0;
    end
  end

  // The head is still ahead when it lies one to seven frames ahead of the last
  // valid word, or later in the same frame. Anything else has passed.
  wire [FRAME_W-1:0] head_distance = head_frame - line_frame_q;
  wire head_ahead = ((head_distance != {FRAME_W{1'b0}}) && (head_distance <= FRAMES_AHEAD))
                 || ((head_distance == {FRAME_W{1'b0}}) && (head_start > line_word_q));

  assign head_open = in_valid_s1 && head_valid
                  && (head_frame == line_frame_now) && (head_start == line_word_now);
  assign late_valid = head_valid && !head_ahead && !head_open;
  assign head_pop = head_open || late_valid;

  // window
  reg [PRF_WIN_W-1:0] window_left_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_left_q <= {PRF_WIN_W{1'b0}};
    end else if (head_open) begin
      window_left_q <= head_window - 1'b1;
    end else if (in_valid_s1 && (window_left_q != {PRF_WIN_W{1'b0}})) begin
      window_left_q <= window_left_q - 1'b1;
    end
  end

  // correlator controls, one cycle after the word
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gs_co_valid  <= 1'b0;
      gs_co_open   <= 1'b0;
      gs_co_search <= 1'b0;
    end else begin
      gs_co_valid  <= in_valid_s1;
      gs_co_open   <= head_open;
      gs_co_search <= head_open || (in_valid_s1 && (window_left_q != {PRF_WIN_W{1'b0}}));
    end
  end

  always @(posedge clk) begin
    if (head_open) begin
      gs_co_tag <= head_tag;
      gs_co_delim <= head_delim;
      gs_co_delim_len <= head_delim_len;
      gs_co_max_err <= head_max_err;
      gs_co_words <= head_words;
      gs_co_ctx[CTX_N_LSB+:CW_W] <= head_n;
      gs_co_ctx[CTX_K_LSB+:CW_W] <= head_k;
      gs_co_ctx[CTX_P_LSB+:CW_W] <= {{(CW_W - PRF_CUT_W) {1'b0}}, head_punct};
      gs_co_ctx[CTX_S_LSB+:CW_W] <= {{(CW_W - PRF_CUT_W) {1'b0}}, head_short};
      gs_co_ctx[CTX_SLAST_LSB+:CW_W] <= head_short_last;
      gs_co_ctx[CTX_COUNT_LSB+:IDX_W] <= head_count;
      gs_co_ctx[CTX_ONU_LSB+:ONU_W] <= head_onu;
      gs_co_ctx[CTX_BURST_LSB+:BURST_W] <= head_burst;
      gs_co_ctx[CTX_CSLOT_LSB+:CSLOT_W] <= head_cslot;
    end
  end

endmodule
