// Decoder load: copies a codeword from its ingest slot into the posterior
// storage of a decoder slot, one ingest RAM word per cycle. Loads are served in
// the order they were admitted and follow the unload of the slot's previous
// codeword column by column. A RAM word holds 4 * ZMAX positions, so it covers
// four block columns at Z = ZMAX and more at smaller Z.
module nh_dc_load #(
    parameter ZMAX = 64
) (
    clk,
    rst_n,
    sc_dc_load_valid,
    sc_dc_load_dslot,
    sc_dc_load_islot,
    sc_dc_load_tag,
    sc_dc_load_cslot,
    sc_dc_load_n,
    ct_slot_zlog,
    gs_tag_aborted,
    ul_due,
    ul_queued,
    ul_reading,
    ul_slot,
    ul_word,
    ul_zlog,
    dc_ig_rd_valid,
    dc_ig_rd_slot,
    dc_ig_rd_word,
    ig_dc_rd_data,
    dc_ig_release_valid,
    dc_ig_release_slot,
    ld_done_valid,
    ld_done_slot,
    ld_done_aborted,
    ld_we,
    ld_slot,
    ld_llr
);

  `include "nh_defs.vh"

  localparam ZSIZES = ZLOG_MAX - ZLOG_MIN + 1;
  localparam WORD_LOG = ZLOG_MAX + 2;
  localparam REQ_W = DSLOT_W + ISLOT_W + TAG_W + ZLOG_W + IWORD_W;
  localparam LLRS_W = NB_MAX * ZMAX * LLR_W;

  input wire clk;
  input wire rst_n;

  input wire sc_dc_load_valid;
  input wire [DSLOT_W-1:0] sc_dc_load_dslot;
  input wire [ISLOT_W-1:0] sc_dc_load_islot;
  input wire [TAG_W-1:0] sc_dc_load_tag;
  input wire [CSLOT_W-1:0] sc_dc_load_cslot;
  input wire [CW_W-1:0] sc_dc_load_n;
  input wire [CSLOT_N*ZLOG_W-1:0] ct_slot_zlog;
  input wire [BT_DEPTH-1:0] gs_tag_aborted;

  // unload of a slot's previous codeword, which its load must not overtake
  input wire [DEC_SLOTS-1:0] ul_due;
  input wire [DEC_SLOTS-1:0] ul_queued;
  input wire ul_reading;
  input wire [DSLOT_W-1:0] ul_slot;
  input wire [IWORD_W:0] ul_word;
  input wire [ZLOG_W-1:0] ul_zlog;

  output reg dc_ig_rd_valid;
  output reg [ISLOT_W-1:0] dc_ig_rd_slot;
  output reg [IWORD_W-1:0] dc_ig_rd_word;
  input wire [ING_RAM_W-1:0] ig_dc_rd_data;
  output reg dc_ig_release_valid;
  output reg [ISLOT_W-1:0] dc_ig_release_slot;

  output reg ld_done_valid;
  output reg [DSLOT_W-1:0] ld_done_slot;
  output reg ld_done_aborted;
  output wire [NB_MAX-1:0] ld_we;
  output wire [DSLOT_W-1:0] ld_slot;
  output wire [LLRS_W-1:0] ld_llr;

  genvar c;
  genvar s;

  // request queue, one entry per decoder slot at most
  // last RAM word, ceil(N / (4 * ZMAX)) - 1
  localparam [CW_W:0] WORD_ROUND = ING_POS[CW_W:0] - 1'b1;

  wire [CW_W:0] req_end = {1'b0, sc_dc_load_n} + WORD_ROUND;
  wire [IWORD_W:0] req_words = req_end[WORD_LOG+:IWORD_W+1];
  wire [IWORD_W:0] req_last = req_words - 1'b1;

  wire [REQ_W-1:0] req_push = {
    sc_dc_load_dslot,
    sc_dc_load_islot,
    sc_dc_load_tag,
    ct_slot_zlog[sc_dc_load_cslot*ZLOG_W+:ZLOG_W],
    req_last[IWORD_W-1:0]
  };

  wire [REQ_W-1:0] req_head;
  wire req_empty;
  wire req_full;
  wire [2:0] req_level;
  reg busy_q;

  // an idle load takes the command directly
  wire req_bypass = !busy_q && req_empty && sc_dc_load_valid;
  wire req_pop = !busy_q && !req_empty;
  wire req_start = req_bypass || req_pop;
  wire [REQ_W-1:0] req_next = req_empty ? req_push : req_head;

  // one load per decoder slot at most, so the queue never fills
  wire unused_req = req_full || (|req_level) || req_last[IWORD_W] || (|req_end[WORD_LOG-1:0]) ||
      (|req_end[CW_W:WORD_LOG+IWORD_W+1]);

  nh_fifo #(
      .WIDTH(REQ_W),
      .DEPTH(DEC_SLOTS)
  ) u_req (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (sc_dc_load_valid && !req_bypass),
      .push_data(req_push),
      .full     (req_full),
      .pop      (req_pop),
      .pop_data (req_head),
      .empty    (req_empty),
      .level    (req_level)
  );

  // load in progress, done once the last write has landed
  reg reading_q;
  reg done_q;
  reg abort_q;
  reg [DSLOT_W-1:0] dslot_q;
  reg [ISLOT_W-1:0] islot_q;
  reg [TAG_W-1:0] tag_q;
  reg [ZLOG_W-1:0] zlog_q;
  reg [IWORD_W-1:0] last_q;
  reg [IWORD_W-1:0] word_q;

  // read data returns IG_RD_LAT cycles after the read, then one register
  reg [IG_RD_LAT-1:0] rd_pipe_q;
  reg [IWORD_W-1:0] rd_word_q[0:IG_RD_LAT-1];
  reg wr_valid_q;
  reg [IWORD_W-1:0] wr_word_q;
  reg [ING_RAM_W-1:0] wr_data_q;

  wire in_flight = dc_ig_rd_valid || (|rd_pipe_q) || wr_valid_q;
  wire abort_now = abort_q || gs_tag_aborted[tag_q];

  // Wait while the unload of the slot's previous codeword is due or queued, or
  // has not read every column of the word by the cycle its write lands. The
  // write lands IG_RD_LAT + 2 cycles after the read decision, and unload reads
  // one word per cycle from its current word on, a negative one while it waits
  // for the rotate-back row. A same-cycle read and write is safe because unload
  // registers what it reads. A word of a smaller Z spans more columns, so a
  // load can catch up with an unload.
  localparam COLS_W = IWORD_W + 2 + WORD_LOG - ZLOG_MIN;
  localparam [ZLOG_W-1:0] WORD_ZLOG = WORD_LOG[ZLOG_W-1:0];
  localparam signed [IWORD_W+1:0] RD_AHEAD = IG_RD_LAT + 3;

  wire signed [IWORD_W+1:0] read_words = $signed({ul_word[IWORD_W], ul_word}) + RD_AHEAD;
  wire [IWORD_W:0] read_end = read_words[IWORD_W+1] ? {(IWORD_W + 1) {1'b0}} : read_words[IWORD_W:0];
  wire [IWORD_W:0] load_end = {1'b0, word_q} + 1'b1;
  wire [COLS_W-1:0] load_base = {{(COLS_W - IWORD_W - 1) {1'b0}}, load_end};
  wire [COLS_W-1:0] read_base = {{(COLS_W - IWORD_W - 1) {1'b0}}, read_end};
  wire [COLS_W-1:0] load_cols = load_base << (WORD_ZLOG - zlog_q);
  wire [COLS_W-1:0] read_cols = read_base << (WORD_ZLOG - ul_zlog);
  wire behind_unload = ul_queued[dslot_q] || ul_due[dslot_q] ||
                       (ul_reading && (ul_slot == dslot_q) && (load_cols > read_cols));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
      reading_q <= 1'b0;
      done_q <= 1'b0;
      abort_q <= 1'b0;
      dslot_q <= {DSLOT_W{1'b0}};
      islot_q <= {ISLOT_W{1'b0}};
      tag_q <= {TAG_W{1'b0}};
      zlog_q <= {ZLOG_W{1'b0}};
      last_q <= {IWORD_W{1'b0}};
      word_q <= {IWORD_W{1'b0}};
      dc_ig_rd_valid <= 1'b0;
      dc_ig_rd_slot <= {ISLOT_W{1'b0}};
      dc_ig_rd_word <= {IWORD_W{1'b0}};
      dc_ig_release_valid <= 1'b0;
      dc_ig_release_slot <= {ISLOT_W{1'b0}};
      ld_done_valid <= 1'b0;
      ld_done_slot <= {DSLOT_W{1'b0}};
      ld_done_aborted <= 1'b0;
    end else begin
      dc_ig_rd_valid <= 1'b0;
      dc_ig_release_valid <= 1'b0;
      ld_done_valid <= 1'b0;

      if (req_start) begin
        busy_q <= 1'b1;
        reading_q <= 1'b1;
        done_q <= 1'b0;
        abort_q <= 1'b0;
        {dslot_q, islot_q, tag_q, zlog_q, last_q} <= req_next;
        word_q <= {IWORD_W{1'b0}};
      end else if (busy_q) begin
        abort_q <= abort_now;

        // one RAM word per cycle until the last or an abort
        if (reading_q) begin
          if (abort_now) begin
            reading_q <= 1'b0;
          end else if (!behind_unload) begin
            dc_ig_rd_valid <= 1'b1;
            dc_ig_rd_slot <= islot_q;
            dc_ig_rd_word <= word_q;
            word_q <= word_q + 1'b1;
            if (word_q == last_q) begin
              reading_q <= 1'b0;
              done_q <= 1'b1;
            end
          end
        end else if (!in_flight) begin
          // release the ingest slot once its last word is in
          busy_q <= 1'b0;
          dc_ig_release_valid <= 1'b1;
          dc_ig_release_slot <= islot_q;
          ld_done_valid <= 1'b1;
          ld_done_slot <= dslot_q;
          ld_done_aborted <= !done_q;
        end
      end
    end
  end

  integer k;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_pipe_q  <= {IG_RD_LAT{1'b0}};
      wr_valid_q <= 1'b0;
    end else begin
      rd_pipe_q  <= {rd_pipe_q[IG_RD_LAT-2:0], dc_ig_rd_valid};
      wr_valid_q <= rd_pipe_q[IG_RD_LAT-1];
    end
  end

  always @(posedge clk) begin
    rd_word_q[0] <= dc_ig_rd_word;
    for (k = 1; k < IG_RD_LAT; k = k + 1) rd_word_q[k] <= rd_word_q[k-1];
    wr_word_q <= rd_word_q[IG_RD_LAT-1];
    if (rd_pipe_q[IG_RD_LAT-1]) wr_data_q <= ig_dc_rd_data;
  end

  // word to column map
  // Position c * Z + z sits in RAM word (c * Z) / (4 * ZMAX), so each column
  // takes a fixed slice of its word for every lifting size.
  wire [ZSIZES-1:0] zsel;

  for (s = 0; s < ZSIZES; s = s + 1) begin : g_zsel
    assign zsel[s] = (zlog_q == ZLOG_MIN + s);
  end

  for (c = 0; c < NB_MAX; c = c + 1) begin : g_col
    wire [IWORD_W-1:0] word_opt[0:ZSIZES];
    wire [ZMAX*LLR_W-1:0] llr_opt[0:ZSIZES];

    assign word_opt[0] = {IWORD_W{1'b0}};
    assign llr_opt[0]  = {(ZMAX * LLR_W) {1'b0}};

    for (s = 0; s < ZSIZES; s = s + 1) begin : g_size
      localparam BLOCK = 1 << (ZLOG_MIN + s);
      localparam LANE = c % (ING_POS / BLOCK);
      localparam [31:0] WORD = c / (ING_POS / BLOCK);

      wire [ZMAX*LLR_W-1:0] slice;

      // replicas of a smaller Z, see the column slice
      assign slice = {(ZMAX / BLOCK) {wr_data_q[LANE*BLOCK*LLR_W+:BLOCK*LLR_W]}};

      assign word_opt[s+1] = word_opt[s] | (zsel[s] ? WORD[IWORD_W-1:0] : {IWORD_W{1'b0}});
      assign llr_opt[s+1] = llr_opt[s] | (zsel[s] ? slice : {(ZMAX * LLR_W) {1'b0}});
    end

    assign ld_we[c] = wr_valid_q && (word_opt[ZSIZES] == wr_word_q);
    assign ld_llr[c*ZMAX*LLR_W+:ZMAX*LLR_W] = llr_opt[ZSIZES];
  end

  assign ld_slot = dslot_q;

endmodule
