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
    ig_gs_overflow_valid,
    ig_gs_overflow_tag,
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
  input wire ig_gs_overflow_valid;
  input wire [TAG_W-1:0] ig_gs_overflow_tag;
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
      .ig_gs_overflow_valid(ig_gs_overflow_valid),
      .ig_gs_overflow_tag  (ig_gs_overflow_tag),
      .gs_abort_valid      (gs_abort_valid),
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

  // reorder releases only a burst of the table, after its last record
  always @* begin
    if (ro_gs_release_valid) assume (u_gs.table_alloc[ro_gs_release_tag]);
  end

  // reachable cases, so that the assumptions above leave room for traffic
  always @(posedge clk) begin
    if (rst_n) begin
      cover (u_gs.commit_valid);
      cover (gs_abort_valid);
      cover (gs_ct_release_valid);
    end
  end

endmodule
