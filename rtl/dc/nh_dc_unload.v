// Decoder unload: takes finished slots in order, writes their information bits
// to reorder as pages and counts the transmitted positions whose decision
// differs from the channel. The posteriors are in natural order once the
// slot's rotate-back row has written back, so a page is a fixed slice of the
// block columns for each lifting size. One ingest RAM word of positions is
// read per cycle, up to N, and never stalls, so the next load of the slot can
// follow it.
module nh_dc_unload #(
    parameter ZMAX = 64
) (
    clk,
    rst_n,
    ul_push_valid,
    ul_push_slot,
    ul_push_desc,
    ul_push_tag,
    ul_push_p,
    ul_push_s,
    ul_push_k,
    ul_push_n,
    ul_push_zlog,
    ul_push_iters,
    ul_push_failed,
    ul_push_aborted,
    ul_push_settle,
    gs_tag_aborted,
    ul_queued,
    ul_crowded,
    ul_slot,
    ul_reading,
    ul_word,
    ul_zlog,
    ul_hard,
    ul_chan,
    dc_ro_wr_valid,
    dc_ro_wr_desc,
    dc_ro_wr_page,
    dc_ro_wr_data,
    dc_ro_done_valid,
    dc_ro_done_desc,
    dc_ro_done_iters,
    dc_ro_done_failed,
    dc_ro_done_aborted,
    dc_ro_done_corr_bits
);

  `include "nh_defs.vh"

  localparam ZSIZES = ZLOG_MAX - ZLOG_MIN + 1;
  localparam WORD_LOG = ZLOG_MAX + 2;
  localparam CHUNK = 64;
  localparam CHUNKS = ING_POS / CHUNK;
  localparam CHUNK_W = 7;
  localparam WSUM_W = WORD_LOG + 1;
  localparam OFF_W = CW_W + 2;
  localparam POS_W = WORD_LOG + 1;
  localparam SETTLE_W = 3;
  localparam REQ_W = DSLOT_W + DESC_W + TAG_W + 4 * CW_W + ZLOG_W + ITER_W + 2;
  localparam HEAD_W = DSLOT_W + DESC_W + TAG_W + 4 * CW_W;
  localparam [CW_W:0] WORD_ROUND = ING_POS[CW_W:0] - 1'b1;
  localparam signed [OFF_W-1:0] WORD_STEP = ING_POS[OFF_W-1:0];
  localparam [POS_W-1:0] POS_END = ING_POS[POS_W-1:0];
  localparam HARD_W = NB_MAX * ZMAX;

  input wire clk;
  input wire rst_n;

  input wire ul_push_valid;
  input wire [DSLOT_W-1:0] ul_push_slot;
  input wire [DESC_W-1:0] ul_push_desc;
  input wire [TAG_W-1:0] ul_push_tag;
  input wire [CW_W-1:0] ul_push_p;
  input wire [CW_W-1:0] ul_push_s;
  input wire [CW_W-1:0] ul_push_k;
  input wire [CW_W-1:0] ul_push_n;
  input wire [ZLOG_W-1:0] ul_push_zlog;
  input wire [ITER_W-1:0] ul_push_iters;
  input wire ul_push_failed;
  input wire ul_push_aborted;
  input wire [SETTLE_W-1:0] ul_push_settle;
  input wire [BT_DEPTH-1:0] gs_tag_aborted;

  output wire [DEC_SLOTS-1:0] ul_queued;
  output wire ul_crowded;
  output wire [DSLOT_W-1:0] ul_slot;
  output wire ul_reading;
  output wire [IWORD_W:0] ul_word;
  output wire [ZLOG_W-1:0] ul_zlog;
  input wire [HARD_W-1:0] ul_hard;
  input wire [HARD_W-1:0] ul_chan;

  output reg dc_ro_wr_valid;
  output reg [DESC_W-1:0] dc_ro_wr_desc;
  output reg [CWPAGE_W-1:0] dc_ro_wr_page;
  output reg [PAGE_BITS-1:0] dc_ro_wr_data;
  output reg dc_ro_done_valid;
  output reg [DESC_W-1:0] dc_ro_done_desc;
  output reg [ITER_W-1:0] dc_ro_done_iters;
  output reg dc_ro_done_failed;
  output reg dc_ro_done_aborted;
  output reg [CW_W-1:0] dc_ro_done_corr_bits;

  genvar c;
  genvar s;
  genvar j;

  // finished codewords in order
  // An aborted codeword frees its slot at once, so a slot can queue several
  // entries behind a long unload. Control offers no slot while DEC_SLOTS
  // entries wait, and at most one push per slot can follow, plus one for a
  // slot loaded before its announced last iteration was pushed.
  localparam REQ_DEPTH = 2 * DEC_SLOTS + 1;
  localparam REQ_LEVEL_W = $clog2(REQ_DEPTH) + 1;
  localparam [REQ_LEVEL_W-1:0] CROWDED = DEC_SLOTS;

  wire [REQ_W-1:0] req_head;
  wire req_empty;
  wire req_full;
  wire [REQ_LEVEL_W-1:0] req_level;
  reg busy_q;

  // An idle unload takes a push into an empty queue at once, so that the next
  // load of the slot can follow it from the next cycle.
  wire req_pop = !busy_q && !req_empty;
  wire req_bypass = !busy_q && req_empty && ul_push_valid;
  wire req_take = req_pop || req_bypass;
  wire [REQ_W-1:0] push_entry = {
    ul_push_slot,
    ul_push_desc,
    ul_push_tag,
    ul_push_p,
    ul_push_s,
    ul_push_k,
    ul_push_n,
    ul_push_zlog,
    ul_push_iters,
    ul_push_failed,
    ul_push_aborted
  };
  wire [REQ_W-1:0] req_next = req_empty ? push_entry : req_head;

  nh_fifo #(
      .WIDTH(REQ_W),
      .DEPTH(REQ_DEPTH)
  ) u_req (
      .clk(clk),
      .rst_n(rst_n),
      .push(ul_push_valid && !req_bypass),
      .push_data(push_entry),
      .full(req_full),
      .pop(req_pop),
      .pop_data(req_head),
      .empty(req_empty),
      .level(req_level)
  );

  wire [DSLOT_W-1:0] head_slot;
  wire [DESC_W-1:0] head_desc;
  wire [TAG_W-1:0] head_tag;
  wire [CW_W-1:0] head_p;
  wire [CW_W-1:0] head_s;
  wire [CW_W-1:0] head_k;
  wire [CW_W-1:0] head_n;
  wire [ZLOG_W-1:0] head_zlog;
  wire [ITER_W-1:0] head_iters;
  wire head_failed;
  wire head_aborted;

  wire [HEAD_W-1:0] head_upper = req_next[REQ_W-1:REQ_W-HEAD_W];

  assign {head_slot, head_desc, head_tag, head_p, head_s, head_k, head_n} = head_upper;
  assign {head_zlog, head_iters, head_failed, head_aborted} = req_next[REQ_W-HEAD_W-1:0];

  // Each slot counts down until its posteriors can be read, from the settle
  // time given with the push. A queued slot holds off its next load.
  reg [SETTLE_W-1:0] settle_q[0:DEC_SLOTS-1];
  reg [DEC_SLOTS-1:0] queued_q;
  integer k;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (k = 0; k < DEC_SLOTS; k = k + 1) settle_q[k] <= {SETTLE_W{1'b0}};
      queued_q <= {DEC_SLOTS{1'b0}};
    end else begin
      for (k = 0; k < DEC_SLOTS; k = k + 1) begin
        if (ul_push_valid && (ul_push_slot == k[DSLOT_W-1:0])) begin
          settle_q[k] <= ul_push_settle;
        end else if (settle_q[k] != {SETTLE_W{1'b0}}) begin
          settle_q[k] <= settle_q[k] - 1'b1;
        end
      end
      if (req_pop && !head_aborted) queued_q[head_slot] <= 1'b0;
      if (ul_push_valid && !ul_push_aborted && !req_bypass) queued_q[ul_push_slot] <= 1'b1;
    end
  end

  assign ul_queued  = queued_q;
  assign ul_crowded = req_level >= CROWDED;

  // first word read after the wait, negative while the slot settles; a
  // bypassed push has not counted its first cycle yet
  wire [SETTLE_W-1:0] head_settle = req_bypass ? ul_push_settle + 1'b1 : settle_q[head_slot];
  wire [IWORD_W:0] head_wait = {{(IWORD_W + 1 - SETTLE_W) {1'b0}}, head_settle - 1'b1};
  wire [IWORD_W:0] head_start = (head_settle == {SETTLE_W{1'b0}}) ? {(IWORD_W + 1) {1'b0}} : -head_wait;

  // unload in progress
  reg reading_q;
  reg abort_q;
  reg [DSLOT_W-1:0] slot_q;
  reg [DESC_W-1:0] desc_q;
  reg [TAG_W-1:0] tag_q;
  reg [ZLOG_W-1:0] zlog_q;
  reg [ITER_W-1:0] iters_q;
  reg failed_q;
  reg [IWORD_W-1:0] last_q;
  reg [IWORD_W:0] word_q;

  // bounds relative to the current word: information bits [p, K - s), parity
  // bits [K, N)
  reg signed [OFF_W-1:0] info_lo_q;
  reg signed [OFF_W-1:0] info_hi_q;
  reg signed [OFF_W-1:0] par_lo_q;
  reg signed [OFF_W-1:0] par_hi_q;

  // last RAM word, ceil(N / (4 * ZMAX)) - 1
  wire [CW_W:0] head_end = {1'b0, head_n} + WORD_ROUND;
  wire [IWORD_W:0] head_words = head_end[WORD_LOG+:IWORD_W+1];
  wire [IWORD_W:0] head_last = head_words - 1'b1;

  wire unused_req = req_full || head_last[IWORD_W] || (|head_end[WORD_LOG-1:0]) ||
      (|head_end[CW_W:WORD_LOG+IWORD_W+1]);

  wire abort_now = abort_q || gs_tag_aborted[tag_q];
  wire live = reading_q && !word_q[IWORD_W];

  reg u1_valid_q;
  reg u2_valid_q;
  reg u3_valid_q;
  reg [CW_W-1:0] corr_q;

  wire draining = u1_valid_q || u2_valid_q || u3_valid_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
      reading_q <= 1'b0;
      abort_q <= 1'b0;
      slot_q <= {DSLOT_W{1'b0}};
      desc_q <= {DESC_W{1'b0}};
      tag_q <= {TAG_W{1'b0}};
      zlog_q <= {ZLOG_W{1'b0}};
      iters_q <= {ITER_W{1'b0}};
      failed_q <= 1'b0;
      last_q <= {IWORD_W{1'b0}};
      word_q <= {(IWORD_W + 1) {1'b0}};
      info_lo_q <= {OFF_W{1'b0}};
      info_hi_q <= {OFF_W{1'b0}};
      par_lo_q <= {OFF_W{1'b0}};
      par_hi_q <= {OFF_W{1'b0}};
      dc_ro_done_valid <= 1'b0;
      dc_ro_done_desc <= {DESC_W{1'b0}};
      dc_ro_done_iters <= {ITER_W{1'b0}};
      dc_ro_done_failed <= 1'b0;
      dc_ro_done_aborted <= 1'b0;
      dc_ro_done_corr_bits <= {CW_W{1'b0}};
    end else begin
      dc_ro_done_valid <= 1'b0;

      if (req_take) begin
        busy_q <= 1'b1;
        reading_q <= !head_aborted;
        abort_q <= head_aborted;
        slot_q <= head_slot;
        desc_q <= head_desc;
        tag_q <= head_tag;
        zlog_q <= head_zlog;
        iters_q <= head_iters;
        failed_q <= head_failed;
        last_q <= head_last[IWORD_W-1:0];
        word_q <= head_start;
        info_lo_q <= {2'b00, head_p};
        info_hi_q <= {2'b00, head_k} - {2'b00, head_s};
        par_lo_q <= {2'b00, head_k};
        par_hi_q <= {2'b00, head_n};
      end else if (busy_q) begin
        abort_q <= abort_now;

        if (reading_q) begin
          word_q <= word_q + 1'b1;
          if (live) begin
            info_lo_q <= info_lo_q - WORD_STEP;
            info_hi_q <= info_hi_q - WORD_STEP;
            par_lo_q  <= par_lo_q - WORD_STEP;
            par_hi_q  <= par_hi_q - WORD_STEP;
          end
          if (abort_now || (live && (word_q[IWORD_W-1:0] == last_q))) reading_q <= 1'b0;
        end else if (!draining) begin
          busy_q <= 1'b0;
          dc_ro_done_valid <= 1'b1;
          dc_ro_done_desc <= desc_q;
          dc_ro_done_iters <= abort_now ? {ITER_W{1'b0}} : iters_q;
          dc_ro_done_failed <= !abort_now && failed_q;
          dc_ro_done_aborted <= abort_now;
          dc_ro_done_corr_bits <= abort_now ? {CW_W{1'b0}} : corr_q;
        end
      end
    end
  end

  assign ul_slot = slot_q;
  assign ul_reading = reading_q;
  assign ul_word = word_q;
  assign ul_zlog = zlog_q;

  // word to page map
  wire [ZSIZES-1:0] zsel;
  wire [HARD_W-1:0] differ = ul_hard ^ ul_chan;
  wire [ING_POS-1:0] page_opt[0:ZSIZES];
  wire [ING_POS-1:0] diff_opt[0:ZSIZES];

  assign page_opt[0] = {ING_POS{1'b0}};
  assign diff_opt[0] = {ING_POS{1'b0}};

  for (s = 0; s < ZSIZES; s = s + 1) begin : g_size
    localparam BLOCK = 1 << (ZLOG_MIN + s);
    localparam FLAT_W = NB_MAX * BLOCK;
    localparam WORDS = FLAT_W / ING_POS;

    // the first Z decisions of every column, in codeword order
    wire [ FLAT_W-1:0] flat_hard;
    wire [ FLAT_W-1:0] flat_diff;
    wire [ING_POS-1:0] word_hard [0:WORDS-1];
    wire [ING_POS-1:0] word_diff [0:WORDS-1];
    wire [ING_POS-1:0] pick_hard;
    wire [ING_POS-1:0] pick_diff;

    assign zsel[s] = (zlog_q == ZLOG_MIN + s);

    for (c = 0; c < NB_MAX; c = c + 1) begin : g_col
      assign flat_hard[c*BLOCK+:BLOCK] = ul_hard[c*ZMAX+:BLOCK];
      assign flat_diff[c*BLOCK+:BLOCK] = differ[c*ZMAX+:BLOCK];
    end

    for (j = 0; j < WORDS; j = j + 1) begin : g_word
      assign word_hard[j] = flat_hard[j*ING_POS+:ING_POS];
      assign word_diff[j] = flat_diff[j*ING_POS+:ING_POS];
    end

    if (WORDS > 1) begin : g_pick
      assign pick_hard = word_hard[word_q[$clog2(WORDS)-1:0]];
      assign pick_diff = word_diff[word_q[$clog2(WORDS)-1:0]];
    end else begin : g_one
      assign pick_hard = word_hard[0];
      assign pick_diff = word_diff[0];
    end

    assign page_opt[s+1] = page_opt[s] | (zsel[s] ? pick_hard : {ING_POS{1'b0}});
    assign diff_opt[s+1] = diff_opt[s] | (zsel[s] ? pick_diff : {ING_POS{1'b0}});
  end

  // position masks of the word
  function [POS_W-1:0] clamp;
    input signed [OFF_W-1:0] bound;
    begin
      if (bound < 0) clamp = {POS_W{1'b0}};
      else if (bound > WORD_STEP) clamp = POS_END;
      else clamp = bound[POS_W-1:0];
    end
  endfunction

  wire [  POS_W-1:0] info_lo = clamp(info_lo_q);
  wire [  POS_W-1:0] info_hi = clamp(info_hi_q);
  wire [  POS_W-1:0] par_lo = clamp(par_lo_q);
  wire [  POS_W-1:0] par_hi = clamp(par_hi_q);
  wire [ING_POS-1:0] info_keep;
  wire [ING_POS-1:0] sent;

  for (j = 0; j < ING_POS; j = j + 1) begin : g_mask
    assign info_keep[j] = (j < info_hi);
    assign sent[j] = ((j >= info_lo) && (j < info_hi)) || ((j >= par_lo) && (j < par_hi));
  end

  // U1: page write, chunk counts
  reg [ING_POS-1:0] u1_diff_q;
  wire page_go = live && !abort_now && (info_hi_q > 0);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      u1_valid_q <= 1'b0;
      dc_ro_wr_valid <= 1'b0;
      dc_ro_wr_desc <= {DESC_W{1'b0}};
      dc_ro_wr_page <= {CWPAGE_W{1'b0}};
    end else begin
      u1_valid_q <= live;
      dc_ro_wr_valid <= page_go;
      dc_ro_wr_desc <= desc_q;
      dc_ro_wr_page <= word_q[CWPAGE_W-1:0];
    end
  end

  always @(posedge clk) begin
    dc_ro_wr_data <= page_opt[ZSIZES] & info_keep;
    u1_diff_q <= diff_opt[ZSIZES] & sent;
  end

  wire [CHUNKS*CHUNK_W-1:0] chunk_u1;

  for (j = 0; j < CHUNKS; j = j + 1) begin : g_chunk
    nh_dc_sum #(
        .COUNT(CHUNK),
        .IN_W (1),
        .OUT_W(CHUNK_W)
    ) u_count (
        .values(u1_diff_q[j*CHUNK+:CHUNK]),
        .sum   (chunk_u1[j*CHUNK_W+:CHUNK_W])
    );
  end

  // U2: word count
  reg [CHUNKS*CHUNK_W-1:0] chunk_u2_q;
  wire [WSUM_W-1:0] word_u2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      u2_valid_q <= 1'b0;
    end else begin
      u2_valid_q <= u1_valid_q;
    end
  end

  always @(posedge clk) begin
    chunk_u2_q <= chunk_u1;
  end

  nh_dc_sum #(
      .COUNT(CHUNKS),
      .IN_W (CHUNK_W),
      .OUT_W(WSUM_W)
  ) u_word_sum (
      .values(chunk_u2_q),
      .sum   (word_u2)
  );

  // U3: accumulate
  reg [WSUM_W-1:0] word_u3_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      u3_valid_q <= 1'b0;
      word_u3_q <= {WSUM_W{1'b0}};
      corr_q <= {CW_W{1'b0}};
    end else begin
      u3_valid_q <= u2_valid_q;
      word_u3_q  <= word_u2;
      if (req_take) corr_q <= {CW_W{1'b0}};
      else if (u3_valid_q) corr_q <= corr_q + {{(CW_W - WSUM_W) {1'b0}}, word_u3_q};
    end
  end

endmodule
