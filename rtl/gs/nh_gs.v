// Grant sequencer. Grants are checked and committed to the burst table, whose
// entry index is the burst tag, and queued in time order. The head of the queue
// opens the correlator's search window on its start word, or is aborted as late
// when that word has passed. Aborts from every unit are counted and broadcast
// one per cycle.
module nh_gs #(
    parameter ZMAX = 64
) (
    clk,
    rst_n,
    grant_tvalid,
    grant_tready,
    grant_tdata,
    in_valid_s1,
    in_frame_start_s1,
    rg_frame_next,
    rg_frame_load,
    rg_prof_active,
    ct_slot_valid,
    ct_slot_n,
    ct_slot_k,
    gs_ct_acquire_valid,
    gs_ct_acquire_slot,
    gs_ct_release_valid,
    gs_ct_release_slot,
    gs_co_valid,
    gs_co_open,
    gs_co_search,
    gs_co_tag,
    gs_co_delim,
    gs_co_delim_len,
    gs_co_max_err,
    gs_co_words,
    gs_co_ctx,
    co_gs_evt_valid,
    co_gs_evt_kind,
    co_gs_evt_tag,
    co_ig_valid,
    co_ig_last,
    co_ig_tag,
    ig_gs_overflow_valid,
    ig_gs_overflow_tag,
    gs_abort_valid,
    gs_rg_abort_valid,
    gs_abort_tag,
    gs_abort_cause,
    gs_abort_onu,
    gs_tag_aborted,
    ro_gs_rd_tag,
    gs_ro_rd_onu,
    gs_ro_rd_burst,
    gs_ro_rd_count,
    gs_ro_rd_cause,
    gs_ro_rd_cslot,
    ro_gs_release_valid,
    ro_gs_release_tag,
    gs_rg_reject,
    gs_rg_synced,
    gs_rg_load_armed,
    gs_rg_frame,
    gs_rg_word,
    gs_rg_entries
);

  `include "nh_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire grant_tvalid;
  output wire grant_tready;
  input wire [GNT_W-1:0] grant_tdata;
  input wire in_valid_s1;
  input wire in_frame_start_s1;
  input wire [FRAME_W-1:0] rg_frame_next;
  input wire rg_frame_load;
  input wire [PROF_N*PRF_W-1:0] rg_prof_active;
  input wire [CSLOT_N-1:0] ct_slot_valid;
  input wire [CSLOT_N*CW_W-1:0] ct_slot_n;
  input wire [CSLOT_N*CW_W-1:0] ct_slot_k;
  output wire gs_ct_acquire_valid;
  output wire [CSLOT_W-1:0] gs_ct_acquire_slot;
  output wire gs_ct_release_valid;
  output wire [CSLOT_W-1:0] gs_ct_release_slot;
  output wire gs_co_valid;
  output wire gs_co_open;
  output wire gs_co_search;
  output wire [TAG_W-1:0] gs_co_tag;
  output wire [63:0] gs_co_delim;
  output wire [PRF_LEN_W-1:0] gs_co_delim_len;
  output wire [PRF_LEN_W-1:0] gs_co_max_err;
  output wire [WNUM_W-1:0] gs_co_words;
  output wire [CTX_W-1:0] gs_co_ctx;
  input wire co_gs_evt_valid;
  input wire [1:0] co_gs_evt_kind;
  input wire [TAG_W-1:0] co_gs_evt_tag;
  input wire co_ig_valid;
  input wire co_ig_last;
  input wire [TAG_W-1:0] co_ig_tag;
  input wire ig_gs_overflow_valid;
  input wire [TAG_W-1:0] ig_gs_overflow_tag;
  output wire gs_abort_valid;
  output wire gs_rg_abort_valid;
  output wire [TAG_W-1:0] gs_abort_tag;
  output wire [CAUSE_W-1:0] gs_abort_cause;
  output wire [ONU_W-1:0] gs_abort_onu;
  output wire [BT_DEPTH-1:0] gs_tag_aborted;
  input wire [TAG_W-1:0] ro_gs_rd_tag;
  output wire [ONU_W-1:0] gs_ro_rd_onu;
  output wire [BURST_W-1:0] gs_ro_rd_burst;
  output wire [IDX_W-1:0] gs_ro_rd_count;
  output wire [CAUSE_W-1:0] gs_ro_rd_cause;
  output wire [CSLOT_W-1:0] gs_ro_rd_cslot;
  input wire ro_gs_release_valid;
  input wire [TAG_W-1:0] ro_gs_release_tag;
  output wire gs_rg_reject;
  output wire gs_rg_synced;
  output wire gs_rg_load_armed;
  output wire [FRAME_W-1:0] gs_rg_frame;
  output wire [WNUM_W-1:0] gs_rg_word;
  output wire [BTCNT_W-1:0] gs_rg_entries;

  // line counters
  wire [FRAME_W-1:0] line_frame_now;
  wire [WNUM_W-1:0] line_word_now;
  wire [FRAME_W-1:0] line_frame_q;
  wire [WNUM_W-1:0] line_word_q;
  wire line_synced_q;
  wire line_armed_q;

  nh_gs_line #(
      .ZMAX(ZMAX)
  ) u_line (
      .clk              (clk),
      .rst_n            (rst_n),
      .in_valid_s1      (in_valid_s1),
      .in_frame_start_s1(in_frame_start_s1),
      .rg_frame_next    (rg_frame_next),
      .rg_frame_load    (rg_frame_load),
      .line_frame_now   (line_frame_now),
      .line_word_now    (line_word_now),
      .line_frame_q     (line_frame_q),
      .line_word_q      (line_word_q),
      .line_synced_q    (line_synced_q),
      .line_armed_q     (line_armed_q)
  );

  assign gs_rg_synced = line_synced_q;
  assign gs_rg_load_armed = line_armed_q;
  assign gs_rg_frame = line_frame_q;
  assign gs_rg_word = line_word_q;

  // acceptance
  wire table_full;
  wire fetch_valid;
  wire [TAG_W-1:0] fetch_tag;
  wire table_free_valid;
  wire queue_waiting;
  wire accept_giveback_valid;
  wire [CSLOT_W-1:0] accept_giveback_slot;
  wire commit_valid;
  wire [FRAME_W-1:0] commit_frame;
  wire [WNUM_W-1:0] commit_start;
  wire [WNUM_W-1:0] commit_words;
  wire [ONU_W-1:0] commit_onu;
  wire [BURST_W-1:0] commit_burst;
  wire [IDX_W-1:0] commit_count;
  wire [CSLOT_W-1:0] commit_cslot;
  wire [63:0] commit_delim;
  wire [PRF_LEN_W-1:0] commit_delim_len;
  wire [PRF_LEN_W-1:0] commit_max_err;
  wire [PRF_WIN_W-1:0] commit_window;
  wire [CW_W-1:0] commit_n;
  wire [CW_W-1:0] commit_k;
  wire [PRF_CUT_W-1:0] commit_punct;
  wire [PRF_CUT_W-1:0] commit_short;
  wire [CW_W-1:0] commit_short_last;

  nh_gs_accept #(
      .ZMAX(ZMAX)
  ) u_accept (
      .clk                  (clk),
      .rst_n                (rst_n),
      .grant_tvalid         (grant_tvalid),
      .grant_tready         (grant_tready),
      .grant_tdata          (grant_tdata),
      .rg_prof_active       (rg_prof_active),
      .ct_slot_valid        (ct_slot_valid),
      .ct_slot_n            (ct_slot_n),
      .ct_slot_k            (ct_slot_k),
      .line_synced          (line_synced_q),
      .line_frame           (line_frame_q),
      .table_full           (table_full),
      .table_free_valid     (table_free_valid),
      .queue_waiting        (queue_waiting),
      .commit_hold          (fetch_valid),
      .gs_ct_acquire_valid  (gs_ct_acquire_valid),
      .gs_ct_acquire_slot   (gs_ct_acquire_slot),
      .accept_reject        (gs_rg_reject),
      .accept_giveback_valid(accept_giveback_valid),
      .accept_giveback_slot (accept_giveback_slot),
      .commit_valid         (commit_valid),
      .commit_frame         (commit_frame),
      .commit_start         (commit_start),
      .commit_words         (commit_words),
      .commit_onu           (commit_onu),
      .commit_burst         (commit_burst),
      .commit_count         (commit_count),
      .commit_cslot         (commit_cslot),
      .commit_delim         (commit_delim),
      .commit_delim_len     (commit_delim_len),
      .commit_max_err       (commit_max_err),
      .commit_window        (commit_window),
      .commit_n             (commit_n),
      .commit_k             (commit_k),
      .commit_punct         (commit_punct),
      .commit_short         (commit_short),
      .commit_short_last    (commit_short_last)
  );

  // burst table
  wire [BT_DEPTH-1:0] table_alloc;
  wire [BT_DEPTH-1:0] table_records;
  wire [BT_DEPTH-1:0] table_freed;
  wire [BT_DEPTH-1:0] abort_hold;
  wire late_valid;
  wire [TAG_W-1:0] table_free_tag;
  wire [TAG_W-1:0] head_tag;
  wire [WNUM_W-1:0] head_words;
  wire [ONU_W-1:0] head_onu;
  wire [BURST_W-1:0] head_burst;
  wire [IDX_W-1:0] head_count;
  wire [CSLOT_W-1:0] head_cslot;
  wire [63:0] head_delim;
  wire [PRF_LEN_W-1:0] head_delim_len;
  wire [PRF_LEN_W-1:0] head_max_err;
  wire [PRF_WIN_W-1:0] head_window;
  wire [CW_W-1:0] head_n;
  wire [CW_W-1:0] head_k;
  wire [PRF_CUT_W-1:0] head_punct;
  wire [PRF_CUT_W-1:0] head_short;
  wire [CW_W-1:0] head_short_last;
  wire [TAG_W-1:0] abort_pick_tag;
  wire [ONU_W-1:0] abort_onu;

  nh_gs_table #(
      .ZMAX(ZMAX)
  ) u_table (
      .clk                  (clk),
      .rst_n                (rst_n),
      .commit_valid         (commit_valid),
      .commit_tag           (table_free_tag),
      .commit_words         (commit_words),
      .commit_onu           (commit_onu),
      .commit_burst         (commit_burst),
      .commit_count         (commit_count),
      .commit_cslot         (commit_cslot),
      .commit_delim         (commit_delim),
      .commit_delim_len     (commit_delim_len),
      .commit_max_err       (commit_max_err),
      .commit_window        (commit_window),
      .commit_n             (commit_n),
      .commit_k             (commit_k),
      .commit_punct         (commit_punct),
      .commit_short         (commit_short),
      .commit_short_last    (commit_short_last),
      .late_valid           (late_valid),
      .late_tag             (head_tag),
      .co_gs_evt_valid      (co_gs_evt_valid),
      .co_gs_evt_tag        (co_gs_evt_tag),
      .co_ig_valid          (co_ig_valid),
      .co_ig_last           (co_ig_last),
      .co_ig_tag            (co_ig_tag),
      .gs_tag_aborted       (gs_tag_aborted),
      .abort_hold           (abort_hold),
      .table_alloc          (table_alloc),
      .table_records        (table_records),
      .table_freed          (table_freed),
      .table_full           (table_full),
      .table_entries        (gs_rg_entries),
      .table_free_valid     (table_free_valid),
      .table_free_tag       (table_free_tag),
      .fetch_valid          (fetch_valid),
      .fetch_tag            (fetch_tag),
      .head_words           (head_words),
      .head_onu             (head_onu),
      .head_burst           (head_burst),
      .head_count           (head_count),
      .head_cslot           (head_cslot),
      .head_delim           (head_delim),
      .head_delim_len       (head_delim_len),
      .head_max_err         (head_max_err),
      .head_window          (head_window),
      .head_n               (head_n),
      .head_k               (head_k),
      .head_punct           (head_punct),
      .head_short           (head_short),
      .head_short_last      (head_short_last),
      .abort_tag            (abort_pick_tag),
      .abort_onu            (abort_onu),
      .ro_gs_rd_tag         (ro_gs_rd_tag),
      .gs_ro_rd_onu         (gs_ro_rd_onu),
      .gs_ro_rd_burst       (gs_ro_rd_burst),
      .gs_ro_rd_count       (gs_ro_rd_count),
      .gs_ro_rd_cslot       (gs_ro_rd_cslot),
      .ro_gs_release_valid  (ro_gs_release_valid),
      .ro_gs_release_tag    (ro_gs_release_tag),
      .accept_giveback_valid(accept_giveback_valid),
      .accept_giveback_slot (accept_giveback_slot),
      .gs_ct_release_valid  (gs_ct_release_valid),
      .gs_ct_release_slot   (gs_ct_release_slot)
  );

  // queue head and window
  nh_gs_head #(
      .ZMAX(ZMAX)
  ) u_head (
      .clk            (clk),
      .rst_n          (rst_n),
      .in_valid_s1    (in_valid_s1),
      .line_frame_now (line_frame_now),
      .line_word_now  (line_word_now),
      .line_frame_q   (line_frame_q),
      .line_word_q    (line_word_q),
      .commit_valid   (commit_valid),
      .commit_tag     (table_free_tag),
      .commit_frame   (commit_frame),
      .commit_start   (commit_start),
      .queue_waiting  (queue_waiting),
      .fetch_valid    (fetch_valid),
      .fetch_tag      (fetch_tag),
      .head_tag       (head_tag),
      .late_valid     (late_valid),
      .head_words     (head_words),
      .head_onu       (head_onu),
      .head_burst     (head_burst),
      .head_count     (head_count),
      .head_cslot     (head_cslot),
      .head_delim     (head_delim),
      .head_delim_len (head_delim_len),
      .head_max_err   (head_max_err),
      .head_window    (head_window),
      .head_n         (head_n),
      .head_k         (head_k),
      .head_punct     (head_punct),
      .head_short     (head_short),
      .head_short_last(head_short_last),
      .gs_co_valid    (gs_co_valid),
      .gs_co_open     (gs_co_open),
      .gs_co_search   (gs_co_search),
      .gs_co_tag      (gs_co_tag),
      .gs_co_delim    (gs_co_delim),
      .gs_co_delim_len(gs_co_delim_len),
      .gs_co_max_err  (gs_co_max_err),
      .gs_co_words    (gs_co_words),
      .gs_co_ctx      (gs_co_ctx)
  );

  // aborts
  nh_gs_abort #(
      .ZMAX(ZMAX)
  ) u_abort (
      .clk                 (clk),
      .rst_n               (rst_n),
      .co_gs_evt_valid     (co_gs_evt_valid),
      .co_gs_evt_kind      (co_gs_evt_kind),
      .co_gs_evt_tag       (co_gs_evt_tag),
      .ig_gs_overflow_valid(ig_gs_overflow_valid),
      .ig_gs_overflow_tag  (ig_gs_overflow_tag),
      .late_valid          (late_valid),
      .late_tag            (head_tag),
      .table_alloc         (table_alloc),
      .table_records       (table_records),
      .table_freed         (table_freed),
      .abort_hold          (abort_hold),
      .ro_gs_release_valid (ro_gs_release_valid),
      .ro_gs_release_tag   (ro_gs_release_tag),
      .abort_pick_tag      (abort_pick_tag),
      .abort_onu           (abort_onu),
      .gs_abort_valid      (gs_abort_valid),
      .gs_rg_abort_valid   (gs_rg_abort_valid),
      .gs_abort_tag        (gs_abort_tag),
      .gs_abort_cause      (gs_abort_cause),
      .gs_abort_onu        (gs_abort_onu),
      .gs_tag_aborted      (gs_tag_aborted),
      .ro_gs_rd_tag        (ro_gs_rd_tag),
      .gs_ro_rd_cause      (gs_ro_rd_cause)
  );

endmodule
