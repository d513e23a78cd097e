// Burst table proof: nh_gs, its bound checkers and the promises of its neighbours
module nh_gs_fv #(
    parameter ZMAX = 64
) (
    clk,
    rst_n,
    grant_tvalid,
    grant_tdata,
    in_valid_s1,
    in_frame_start_s1,
    rg_frame_next,
    rg_frame_load,
    rg_prof_active,
    ct_slot_valid,
    ct_slot_n,
    ct_slot_k,
    co_gs_evt_valid,
    co_gs_evt_kind,
    co_gs_evt_tag,
    co_ig_valid,
    co_ig_last,
    co_ig_tag,
    ig_gs_overflow_valid,
    ig_gs_overflow_tag,
    ig_sc_head_valid,
    ig_sc_head_tag,
    sc_dc_load_valid,
    sc_dc_load_tag,
    sc_ro_alloc_valid,
    sc_ro_alloc_tag,
    ro_gs_rd_tag,
    ro_gs_release_valid,
    ro_gs_release_tag
);

  `include "nh_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire grant_tvalid;
  input wire [GNT_W-1:0] grant_tdata;
  input wire in_valid_s1;
  input wire in_frame_start_s1;
  input wire [FRAME_W-1:0] rg_frame_next;
  input wire rg_frame_load;
  input wire [PROF_N*PRF_W-1:0] rg_prof_active;
  input wire [CSLOT_N-1:0] ct_slot_valid;
  input wire [CSLOT_N*CW_W-1:0] ct_slot_n;
  input wire [CSLOT_N*CW_W-1:0] ct_slot_k;
  input wire co_gs_evt_valid;
  input wire [1:0] co_gs_evt_kind;
  input wire [TAG_W-1:0] co_gs_evt_tag;
  input wire co_ig_valid;
  input wire co_ig_last;
  input wire [TAG_W-1:0] co_ig_tag;
  input wire ig_gs_overflow_valid;
  input wire [TAG_W-1:0] ig_gs_overflow_tag;
  input wire ig_sc_head_valid;
  input wire [TAG_W-1:0] ig_sc_head_tag;
  input wire sc_dc_load_valid;
  input wire [TAG_W-1:0] sc_dc_load_tag;
  input wire sc_ro_alloc_valid;
  input wire [TAG_W-1:0] sc_ro_alloc_tag;
  input wire [TAG_W-1:0] ro_gs_rd_tag;
  input wire ro_gs_release_valid;
  input wire [TAG_W-1:0] ro_gs_release_tag;

  wire grant_tready;
  wire gs_ct_acquire_valid;
  wire [CSLOT_W-1:0] gs_ct_acquire_slot;
  wire gs_ct_release_valid;
  wire [CSLOT_W-1:0] gs_ct_release_slot;
  wire gs_co_valid;
  wire gs_co_open;
  wire gs_co_search;
  wire [TAG_W-1:0] gs_co_tag;
  wire [63:0] gs_co_delim;
  wire [PRF_LEN_W-1:0] gs_co_delim_len;
  wire [PRF_LEN_W-1:0] gs_co_max_err;
  wire [WNUM_W-1:0] gs_co_words;
  wire [CTX_W-1:0] gs_co_ctx;
  wire gs_abort_valid;
  wire gs_rg_abort_valid;
  wire [TAG_W-1:0] gs_abort_tag;
  wire [CAUSE_W-1:0] gs_abort_cause;
  wire [ONU_W-1:0] gs_abort_onu;
  wire [BT_DEPTH-1:0] gs_tag_aborted;
  wire [ONU_W-1:0] gs_ro_rd_onu;
  wire [BURST_W-1:0] gs_ro_rd_burst;
  wire [IDX_W-1:0] gs_ro_rd_count;
  wire [CAUSE_W-1:0] gs_ro_rd_cause;
  wire [CSLOT_W-1:0] gs_ro_rd_cslot;
  wire gs_rg_reject;
  wire gs_rg_synced;
  wire gs_rg_load_armed;
  wire [FRAME_W-1:0] gs_rg_frame;
  wire [WNUM_W-1:0] gs_rg_word;
  wire [BTCNT_W-1:0] gs_rg_entries;

  nh_gs #(
      .ZMAX(ZMAX)
  ) u_gs (
      .clk                 (clk),
      .rst_n               (rst_n),
      .grant_tvalid        (grant_tvalid),
      .grant_tready        (grant_tready),
      .grant_tdata         (grant_tdata),
      .in_valid_s1         (in_valid_s1),
      .in_frame_start_s1   (in_frame_start_s1),
      .rg_frame_next       (rg_frame_next),
      .rg_frame_load       (rg_frame_load),
      .rg_prof_active      (rg_prof_active),
      .ct_slot_valid       (ct_slot_valid),
      .ct_slot_n           (ct_slot_n),
      .ct_slot_k           (ct_slot_k),
      .gs_ct_acquire_valid (gs_ct_acquire_valid),
      .gs_ct_acquire_slot  (gs_ct_acquire_slot),
      .gs_ct_release_valid (gs_ct_release_valid),
      .gs_ct_release_slot  (gs_ct_release_slot),
      .gs_co_valid         (gs_co_valid),
      .gs_co_open          (gs_co_open),
      .gs_co_search        (gs_co_search),
      .gs_co_tag           (gs_co_tag),
      .gs_co_delim         (gs_co_delim),
      .gs_co_delim_len     (gs_co_delim_len),
      .gs_co_max_err       (gs_co_max_err),
      .gs_co_words         (gs_co_words),
      .gs_co_ctx           (gs_co_ctx),
      .co_gs_evt_valid     (co_gs_evt_valid),
      .co_gs_evt_kind      (co_gs_evt_kind),
      .co_gs_evt_tag       (co_gs_evt_tag),
      .co_ig_valid         (co_ig_valid),
      .co_ig_last          (co_ig_last),
      .co_ig_tag           (co_ig_tag),
      .ig_gs_overflow_valid(ig_gs_overflow_valid),
      .ig_gs_overflow_tag  (ig_gs_overflow_tag),
      .gs_abort_valid      (gs_abort_valid),
      .gs_rg_abort_valid   (gs_rg_abort_valid),
      .gs_abort_tag        (gs_abort_tag),
      .gs_abort_cause      (gs_abort_cause),
      .gs_abort_onu        (gs_abort_onu),
      .gs_tag_aborted      (gs_tag_aborted),
      .ro_gs_rd_tag        (ro_gs_rd_tag),
      .gs_ro_rd_onu        (gs_ro_rd_onu),
      .gs_ro_rd_burst      (gs_ro_rd_burst),
      .gs_ro_rd_count      (gs_ro_rd_count),
      .gs_ro_rd_cause      (gs_ro_rd_cause),
      .gs_ro_rd_cslot      (gs_ro_rd_cslot),
      .ro_gs_release_valid (ro_gs_release_valid),
      .ro_gs_release_tag   (ro_gs_release_tag),
      .gs_rg_reject        (gs_rg_reject),
      .gs_rg_synced        (gs_rg_synced),
      .gs_rg_load_armed    (gs_rg_load_armed),
      .gs_rg_frame         (gs_rg_frame),
      .gs_rg_word          (gs_rg_word),
      .gs_rg_entries       (gs_rg_entries)
  );

  // reset in the first cycle only
  reg started_q = 1'b0;

  always @(posedge clk) started_q <= 1'b1;

  always @* begin
    if (!started_q)
      assume (!rst_n);
      else assume (rst_n);
  end

  // neighbours' view of the bursts
  // The neighbours know a burst only from what the sequencer shows them. A
  // burst is queued from its commit until the head opens it or finds it late.
  // The correlator holds it from the open until it sends the last payload word,
  // reports a miss or collision for it, or sees it aborted. Reorder holds it
  // from the commit until it releases it, and ingest and the scheduler name it
  // only in between and after the open.
  reg [BT_DEPTH-1:0] env_queued_q;
  reg [BT_DEPTH-1:0] env_line_q;
  reg [BT_DEPTH-1:0] env_records_q;
  reg [BT_DEPTH-1:0] env_opened_q;

  wire [BT_DEPTH-1:0] one = {{(BT_DEPTH - 1) {1'b0}}, 1'b1};
  wire [BT_DEPTH-1:0] commit_hot = u_gs.commit_valid ? (one << u_gs.table_free_tag) : {BT_DEPTH{1'b0}};
  wire [BT_DEPTH-1:0] open_hot = (gs_co_valid && gs_co_open) ? (one << gs_co_tag) : {BT_DEPTH{1'b0}};
  wire [BT_DEPTH-1:0] late_hot = u_gs.late_valid ? (one << u_gs.head_tag) : {BT_DEPTH{1'b0}};
  wire [BT_DEPTH-1:0] event_hot = co_gs_evt_valid ? (one << co_gs_evt_tag) : {BT_DEPTH{1'b0}};
  wire [BT_DEPTH-1:0] last_hot = (co_ig_valid && co_ig_last) ? (one << co_ig_tag) : {BT_DEPTH{1'b0}};
  wire [BT_DEPTH-1:0] release_hot = ro_gs_release_valid ? (one << ro_gs_release_tag) : {BT_DEPTH{1'b0}};
  wire [BT_DEPTH-1:0] env_decoding = env_records_q & env_opened_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      env_queued_q  <= {BT_DEPTH{1'b0}};
      env_line_q    <= {BT_DEPTH{1'b0}};
      env_records_q <= {BT_DEPTH{1'b0}};
      env_opened_q  <= {BT_DEPTH{1'b0}};
    end else begin
      env_queued_q  <= (env_queued_q & ~open_hot & ~late_hot) | commit_hot;
      env_line_q    <= (env_line_q & ~event_hot & ~last_hot & ~gs_tag_aborted) | open_hot;
      env_records_q <= (env_records_q & ~release_hot) | commit_hot;
      env_opened_q  <= (env_opened_q & ~commit_hot) | open_hot;
    end
  end

  // The head and its queue are cut, so their promises are stated here: each
  // committed burst leaves the queue once, opened or late.
  always @* begin
    if (rst_n) begin
      if (gs_co_valid && gs_co_open) assume (env_queued_q[gs_co_tag]);
      if (u_gs.late_valid) assume (env_queued_q[u_gs.head_tag]);
      if (gs_co_valid && gs_co_open && u_gs.late_valid) assume (gs_co_tag != u_gs.head_tag);
    end
  end

  // the neighbours name only the bursts they hold
  always @* begin
    if (rst_n) begin
      if (co_gs_evt_valid) assume (env_line_q[co_gs_evt_tag]);
      if (co_ig_valid) assume (env_line_q[co_ig_tag]);
      if (ig_gs_overflow_valid) assume (env_decoding[ig_gs_overflow_tag]);
      if (ig_sc_head_valid) assume (env_decoding[ig_sc_head_tag]);
      if (sc_dc_load_valid) assume (env_decoding[sc_dc_load_tag]);
      if (sc_ro_alloc_valid) assume (env_decoding[sc_ro_alloc_tag]);
      if (ro_gs_release_valid) assume (env_records_q[ro_gs_release_tag]);
    end
  end

  // no neighbour event names a free entry
  nh_gs_name_sva #(
      .ZMAX(ZMAX)
  ) u_name_sva (
      .clk                 (clk),
      .rst_n               (rst_n),
      .table_alloc         (u_gs.table_alloc),
      .table_held          (u_gs.table_records | u_gs.u_table.line_q),
      .co_gs_evt_valid     (co_gs_evt_valid),
      .co_gs_evt_tag       (co_gs_evt_tag),
      .co_ig_valid         (co_ig_valid),
      .co_ig_tag           (co_ig_tag),
      .ig_gs_overflow_valid(ig_gs_overflow_valid),
      .ig_gs_overflow_tag  (ig_gs_overflow_tag),
      .ig_sc_head_valid    (ig_sc_head_valid),
      .ig_sc_head_tag      (ig_sc_head_tag),
      .sc_dc_load_valid    (sc_dc_load_valid),
      .sc_dc_load_tag      (sc_dc_load_tag),
      .sc_ro_alloc_valid   (sc_ro_alloc_valid),
      .sc_ro_alloc_tag     (sc_ro_alloc_tag),
      .ro_gs_release_valid (ro_gs_release_valid),
      .ro_gs_release_tag   (ro_gs_release_tag)
  );

  // the table against the neighbours' view, which also closes the induction
  always @(posedge clk) begin
    if (rst_n) begin
      records_match_reorder : assert (u_gs.table_records == env_records_q);
      line_covers_queue : assert ((env_queued_q & ~u_gs.u_table.line_q) == 0);
      line_covers_correlator : assert ((env_line_q & ~u_gs.u_table.line_q) == 0);
      queued_not_opened : assert ((env_queued_q & (env_line_q | env_opened_q)) == 0);
      correlator_opened : assert ((env_line_q & ~env_opened_q) == 0);
      queued_not_aborted : assert ((env_queued_q & u_gs.u_abort.taken_q) == 0);
    end
  end

  // Induction starts from any state, so it is told that both checkers stay
  // armed after the reset of the first cycle. Their properties would
  // otherwise constrain nothing in the earlier steps.
  always @(posedge clk) begin
    if (rst_n) begin
      checkers_armed : assert (u_gs.u_nh_gs_table_sva.armed_q && u_name_sva.armed_q);
    end
  end

  // reachable cases, so that the assumptions above leave room for traffic
  always @(posedge clk) begin
    if (rst_n) begin
      cover (u_gs.commit_valid);
      cover (gs_abort_valid);
      cover (gs_ct_release_valid);
      cover (gs_rg_abort_valid && !gs_abort_valid);
    end
  end

endmodule
