// Niihau-FEC upstream burst receiver.
// Soft bits pass through the correlator and aligner into ingest, which cuts
// them into codewords for the four-slot layered decoder. The grant sequencer
// steers the line side from the burst table, the scheduler hands codewords to
// the decoder and reorder delivers them in order per burst on the output.
module nh_top #(
    parameter ZMAX = 64
) (
    input  wire         clk,
    input  wire         rst_n,
    // soft bits
    input  wire         soft_valid,
    input  wire         soft_frame_start,
    input  wire [575:0] soft_llr,
    // grants
    input  wire         grant_tvalid,
    output wire         grant_tready,
    input  wire [ 63:0] grant_tdata,
    // APB4
    input  wire         psel,
    input  wire         penable,
    input  wire         pwrite,
    input  wire [ 15:0] paddr,
    input  wire [ 31:0] pwdata,
    input  wire [  3:0] pstrb,
    input  wire [  2:0] pprot,
    output wire [ 31:0] prdata,
    output wire         pready,
    output wire         pslverr,
    // decoded output
    output wire         out_tvalid,
    input  wire         out_tready,
    output wire [127:0] out_tdata,
    output wire [ 15:0] out_tkeep,
    output wire         out_tlast,
    output wire         out_tuser,
    output wire         irq
);

  `include "nh_defs.vh"

  // Every write writes the whole register and protection is not checked, so
  // pstrb and pprot are left unused.
  wire apb_unused = ^{pstrb, pprot};

  // reset
  // The synchronizer drives only the release registers, one per unit and one
  // for the flops here, so its path ends inside nh_top and is timed with it.
  // Each unit's layout run times the path from its own register against the
  // unit's rst_n port budget.
  wire rst_n_sync;
  wire rst_n_gs;
  wire rst_n_co;
  wire rst_n_ig;
  wire rst_n_dc;
  wire rst_n_ct;
  wire rst_n_sc;
  wire rst_n_ro;
  wire rst_n_rg;
  wire rst_n_top;

  nh_rst_sync u_rst_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_n_sync(rst_n_sync)
  );

  nh_rst_release u_rst_release_gs (
      .clk          (clk),
      .rst_n        (rst_n),
      .rst_n_sync   (rst_n_sync),
      .rst_n_release(rst_n_gs)
  );

  nh_rst_release u_rst_release_co (
      .clk          (clk),
      .rst_n        (rst_n),
      .rst_n_sync   (rst_n_sync),
      .rst_n_release(rst_n_co)
  );

  nh_rst_release u_rst_release_ig (
      .clk          (clk),
      .rst_n        (rst_n),
      .rst_n_sync   (rst_n_sync),
      .rst_n_release(rst_n_ig)
  );

  nh_rst_release u_rst_release_dc (
      .clk          (clk),
      .rst_n        (rst_n),
      .rst_n_sync   (rst_n_sync),
      .rst_n_release(rst_n_dc)
  );

  nh_rst_release u_rst_release_ct (
      .clk          (clk),
      .rst_n        (rst_n),
      .rst_n_sync   (rst_n_sync),
      .rst_n_release(rst_n_ct)
  );

  nh_rst_release u_rst_release_sc (
      .clk          (clk),
      .rst_n        (rst_n),
      .rst_n_sync   (rst_n_sync),
      .rst_n_release(rst_n_sc)
  );

  nh_rst_release u_rst_release_ro (
      .clk          (clk),
      .rst_n        (rst_n),
      .rst_n_sync   (rst_n_sync),
      .rst_n_release(rst_n_ro)
  );

  nh_rst_release u_rst_release_rg (
      .clk          (clk),
      .rst_n        (rst_n),
      .rst_n_sync   (rst_n_sync),
      .rst_n_release(rst_n_rg)
  );

  nh_rst_release u_rst_release_top (
      .clk          (clk),
      .rst_n        (rst_n),
      .rst_n_sync   (rst_n_sync),
      .rst_n_release(rst_n_top)
  );

  // soft input register
  reg in_valid_s1;
  reg in_frame_start_s1;
  reg [WORD_W-1:0] in_llr_s1;

  always @(posedge clk or negedge rst_n_top) begin
    if (!rst_n_top) begin
      in_valid_s1 <= 1'b0;
      in_frame_start_s1 <= 1'b0;
    end else begin
      in_valid_s1 <= soft_valid;
      in_frame_start_s1 <= soft_valid && soft_frame_start;
    end
  end

  always @(posedge clk) begin
    if (soft_valid) in_llr_s1 <= soft_llr;
  end

  // registers to units
  wire [FRAME_W-1:0] rg_frame_next;
  wire rg_frame_load;
  wire [PROF_N*PRF_W-1:0] rg_prof_active;
  wire [ITER_W-1:0] rg_sc_floor;
  wire [ITER_W-1:0] rg_sc_cap;
  wire [11:0] rg_sc_pool_credit;
  wire [15:0] rg_sc_pool_max;
  wire [LEVEL_W-1:0] rg_sc_soft_mark;
  wire [LEVEL_W-1:0] rg_sc_high_mark;
  wire [ITER_W-1:0] rg_sc_quantum;
  wire rg_ct_req;
  wire rg_ct_write;
  wire [CT_AW-1:0] rg_ct_addr;
  wire [APB_DW-1:0] rg_ct_wdata;

  // grant sequencer outputs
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
  wire gs_ct_acquire_valid;
  wire [CSLOT_W-1:0] gs_ct_acquire_slot;
  wire gs_ct_release_valid;
  wire [CSLOT_W-1:0] gs_ct_release_slot;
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

  // correlator and aligner outputs
  wire co_gs_evt_valid;
  wire [1:0] co_gs_evt_kind;
  wire [TAG_W-1:0] co_gs_evt_tag;
  wire co_ig_valid;
  wire [WORD_W-1:0] co_ig_llr;
  wire [TAG_W-1:0] co_ig_tag;
  wire co_ig_first;
  wire co_ig_last;
  wire [CTX_W-1:0] co_ig_ctx;

  // ingest outputs
  wire ig_gs_overflow_valid;
  wire [TAG_W-1:0] ig_gs_overflow_tag;
  wire ig_sc_head_valid;
  wire [ISLOT_W-1:0] ig_sc_head_slot;
  wire [CWD_W-1:0] ig_sc_head_cwd;
  wire [LEVEL_W-1:0] ig_sc_level;
  wire ig_dc_rd_valid;
  wire [ING_RAM_W-1:0] ig_dc_rd_data;
  wire [ING_SLOTS-1:0] ig_slot_busy;
  wire [ING_SLOTS*TAG_W-1:0] ig_slot_tags;

  // scheduler outputs
  wire sc_ig_admit;
  wire sc_dc_load_valid;
  wire [DSLOT_W-1:0] sc_dc_load_dslot;
  wire [ISLOT_W-1:0] sc_dc_load_islot;
  wire [CWD_W-1:0] sc_dc_load_cwd;
  wire [DESC_W-1:0] sc_dc_load_desc;
  wire sc_dc_dec_valid;
  wire [DSLOT_W-1:0] sc_dc_dec_dslot;
  wire sc_dc_dec_stop;
  wire sc_dc_dec_last;
  wire sc_ro_alloc_valid;
  wire [CWD_W-1:0] sc_ro_alloc_cwd;
  wire [CWPAGE_W:0] sc_ro_alloc_pages;
  wire [15:0] sc_rg_pool_level;

  // decoder outputs
  wire [DEC_SLOTS-1:0] dc_sc_slot_free;
  wire dc_sc_bnd_valid;
  wire [DSLOT_W-1:0] dc_sc_bnd_dslot;
  wire [ITER_W-1:0] dc_sc_bnd_iters;
  wire dc_sc_bnd_clean;
  wire dc_ig_rd_valid;
  wire [ISLOT_W-1:0] dc_ig_rd_slot;
  wire [IWORD_W-1:0] dc_ig_rd_word;
  wire dc_ig_release_valid;
  wire [ISLOT_W-1:0] dc_ig_release_slot;
  wire dc_ct_rd_valid;
  wire [CSLOT_W-1:0] dc_ct_rd_slot;
  wire [ROW_W-1:0] dc_ct_rd_row;
  wire dc_ro_wr_valid;
  wire [DESC_W-1:0] dc_ro_wr_desc;
  wire [CWPAGE_W-1:0] dc_ro_wr_page;
  wire [PAGE_BITS-1:0] dc_ro_wr_data;
  wire dc_ro_done_valid;
  wire [DESC_W-1:0] dc_ro_done_desc;
  wire [ITER_W-1:0] dc_ro_done_iters;
  wire dc_ro_done_failed;
  wire dc_ro_done_aborted;
  wire [CW_W-1:0] dc_ro_done_corr_bits;

  // code table outputs
  wire [CSLOT_N-1:0] ct_slot_valid;
  wire [CSLOT_N*CW_W-1:0] ct_slot_n;
  wire [CSLOT_N*CW_W-1:0] ct_slot_k;
  wire [CSLOT_N*ZLOG_W-1:0] ct_slot_zlog;
  wire [CSLOT_N*ROW_W-1:0] ct_slot_mb;
  wire [CSLOT_N*NB_W-1:0] ct_slot_nb;
  wire [NB_MAX-1:0] ct_dc_row_en;
  wire [NB_MAX*SHIFT_W-1:0] ct_dc_row_shift;
  wire ct_rg_ack;
  wire [APB_DW-1:0] ct_rg_rdata;
  wire ct_rg_err;
  wire ct_rg_refused;

  // reorder outputs
  wire ro_sc_desc_avail;
  wire [DESC_W-1:0] ro_sc_next_desc;
  wire [PCNT_W-1:0] ro_sc_pages_free;
  wire [TAG_W-1:0] ro_gs_rd_tag;
  wire ro_gs_release_valid;
  wire [TAG_W-1:0] ro_gs_release_tag;
  wire ro_rg_rec_valid;
  wire [OUT_W-1:0] ro_rg_rec;

  nh_gs #(
      .ZMAX(ZMAX)
  ) u_gs (
      .clk                 (clk),
      .rst_n               (rst_n_gs),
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

  nh_co #(
      .ZMAX(ZMAX)
  ) u_co (
      .clk            (clk),
      .rst_n          (rst_n_co),
      .in_valid_s1    (in_valid_s1),
      .in_llr_s1      (in_llr_s1),
      .gs_co_valid    (gs_co_valid),
      .gs_co_open     (gs_co_open),
      .gs_co_search   (gs_co_search),
      .gs_co_tag      (gs_co_tag),
      .gs_co_delim    (gs_co_delim),
      .gs_co_delim_len(gs_co_delim_len),
      .gs_co_max_err  (gs_co_max_err),
      .gs_co_words    (gs_co_words),
      .gs_co_ctx      (gs_co_ctx),
      .gs_tag_aborted (gs_tag_aborted),
      .co_gs_evt_valid(co_gs_evt_valid),
      .co_gs_evt_kind (co_gs_evt_kind),
      .co_gs_evt_tag  (co_gs_evt_tag),
      .co_ig_valid    (co_ig_valid),
      .co_ig_llr      (co_ig_llr),
      .co_ig_tag      (co_ig_tag),
      .co_ig_first    (co_ig_first),
      .co_ig_last     (co_ig_last),
      .co_ig_ctx      (co_ig_ctx)
  );

  nh_ig #(
      .ZMAX(ZMAX)
  ) u_ig (
      .clk                 (clk),
      .rst_n               (rst_n_ig),
      .co_ig_valid         (co_ig_valid),
      .co_ig_llr           (co_ig_llr),
      .co_ig_tag           (co_ig_tag),
      .co_ig_first         (co_ig_first),
      .co_ig_last          (co_ig_last),
      .co_ig_ctx           (co_ig_ctx),
      .gs_tag_aborted      (gs_tag_aborted),
      .ig_gs_overflow_valid(ig_gs_overflow_valid),
      .ig_gs_overflow_tag  (ig_gs_overflow_tag),
      .ig_sc_head_valid    (ig_sc_head_valid),
      .ig_sc_head_slot     (ig_sc_head_slot),
      .ig_sc_head_cwd      (ig_sc_head_cwd),
      .sc_ig_admit         (sc_ig_admit),
      .ig_sc_level         (ig_sc_level),
      .dc_ig_rd_valid      (dc_ig_rd_valid),
      .dc_ig_rd_slot       (dc_ig_rd_slot),
      .dc_ig_rd_word       (dc_ig_rd_word),
      .ig_dc_rd_valid      (ig_dc_rd_valid),
      .ig_dc_rd_data       (ig_dc_rd_data),
      .dc_ig_release_valid (dc_ig_release_valid),
      .dc_ig_release_slot  (dc_ig_release_slot),
      .ig_slot_busy        (ig_slot_busy),
      .ig_slot_tags        (ig_slot_tags)
  );

  nh_sc #(
      .ZMAX(ZMAX)
  ) u_sc (
      .clk                (clk),
      .rst_n              (rst_n_sc),
      .ig_sc_head_valid   (ig_sc_head_valid),
      .ig_sc_head_slot    (ig_sc_head_slot),
      .ig_sc_head_cwd     (ig_sc_head_cwd),
      .ig_sc_level        (ig_sc_level),
      .sc_ig_admit        (sc_ig_admit),
      .gs_tag_aborted     (gs_tag_aborted),
      .dc_sc_slot_free    (dc_sc_slot_free),
      .sc_dc_load_valid   (sc_dc_load_valid),
      .sc_dc_load_dslot   (sc_dc_load_dslot),
      .sc_dc_load_islot   (sc_dc_load_islot),
      .sc_dc_load_cwd     (sc_dc_load_cwd),
      .sc_dc_load_desc    (sc_dc_load_desc),
      .dc_ig_release_valid(dc_ig_release_valid),
      .dc_ig_release_slot (dc_ig_release_slot),
      .dc_sc_bnd_valid    (dc_sc_bnd_valid),
      .dc_sc_bnd_dslot    (dc_sc_bnd_dslot),
      .dc_sc_bnd_iters    (dc_sc_bnd_iters),
      .dc_sc_bnd_clean    (dc_sc_bnd_clean),
      .sc_dc_dec_valid    (sc_dc_dec_valid),
      .sc_dc_dec_dslot    (sc_dc_dec_dslot),
      .sc_dc_dec_stop     (sc_dc_dec_stop),
      .sc_dc_dec_last     (sc_dc_dec_last),
      .ro_sc_desc_avail   (ro_sc_desc_avail),
      .ro_sc_next_desc    (ro_sc_next_desc),
      .ro_sc_pages_free   (ro_sc_pages_free),
      .sc_ro_alloc_valid  (sc_ro_alloc_valid),
      .sc_ro_alloc_cwd    (sc_ro_alloc_cwd),
      .sc_ro_alloc_pages  (sc_ro_alloc_pages),
      .rg_sc_floor        (rg_sc_floor),
      .rg_sc_cap          (rg_sc_cap),
      .rg_sc_pool_credit  (rg_sc_pool_credit),
      .rg_sc_pool_max     (rg_sc_pool_max),
      .rg_sc_soft_mark    (rg_sc_soft_mark),
      .rg_sc_high_mark    (rg_sc_high_mark),
      .rg_sc_quantum      (rg_sc_quantum),
      .sc_rg_pool_level   (sc_rg_pool_level)
  );

  nh_dc #(
      .ZMAX(ZMAX)
  ) u_dc (
      .clk                 (clk),
      .rst_n               (rst_n_dc),
      .sc_dc_load_valid    (sc_dc_load_valid),
      .sc_dc_load_dslot    (sc_dc_load_dslot),
      .sc_dc_load_islot    (sc_dc_load_islot),
      .sc_dc_load_cwd      (sc_dc_load_cwd),
      .sc_dc_load_desc     (sc_dc_load_desc),
      .dc_sc_slot_free     (dc_sc_slot_free),
      .dc_sc_bnd_valid     (dc_sc_bnd_valid),
      .dc_sc_bnd_dslot     (dc_sc_bnd_dslot),
      .dc_sc_bnd_iters     (dc_sc_bnd_iters),
      .dc_sc_bnd_clean     (dc_sc_bnd_clean),
      .sc_dc_dec_valid     (sc_dc_dec_valid),
      .sc_dc_dec_dslot     (sc_dc_dec_dslot),
      .sc_dc_dec_stop      (sc_dc_dec_stop),
      .sc_dc_dec_last      (sc_dc_dec_last),
      .gs_tag_aborted      (gs_tag_aborted),
      .dc_ig_rd_valid      (dc_ig_rd_valid),
      .dc_ig_rd_slot       (dc_ig_rd_slot),
      .dc_ig_rd_word       (dc_ig_rd_word),
      .ig_dc_rd_valid      (ig_dc_rd_valid),
      .ig_dc_rd_data       (ig_dc_rd_data),
      .dc_ig_release_valid (dc_ig_release_valid),
      .dc_ig_release_slot  (dc_ig_release_slot),
      .ct_slot_zlog        (ct_slot_zlog),
      .ct_slot_mb          (ct_slot_mb),
      .ct_slot_nb          (ct_slot_nb),
      .dc_ct_rd_valid      (dc_ct_rd_valid),
      .dc_ct_rd_slot       (dc_ct_rd_slot),
      .dc_ct_rd_row        (dc_ct_rd_row),
      .ct_dc_row_en        (ct_dc_row_en),
      .ct_dc_row_shift     (ct_dc_row_shift),
      .dc_ro_wr_valid      (dc_ro_wr_valid),
      .dc_ro_wr_desc       (dc_ro_wr_desc),
      .dc_ro_wr_page       (dc_ro_wr_page),
      .dc_ro_wr_data       (dc_ro_wr_data),
      .dc_ro_done_valid    (dc_ro_done_valid),
      .dc_ro_done_desc     (dc_ro_done_desc),
      .dc_ro_done_iters    (dc_ro_done_iters),
      .dc_ro_done_failed   (dc_ro_done_failed),
      .dc_ro_done_aborted  (dc_ro_done_aborted),
      .dc_ro_done_corr_bits(dc_ro_done_corr_bits)
  );

  nh_ct #(
      .ZMAX(ZMAX)
  ) u_ct (
      .clk                (clk),
      .rst_n              (rst_n_ct),
      .rg_ct_req          (rg_ct_req),
      .rg_ct_write        (rg_ct_write),
      .rg_ct_addr         (rg_ct_addr),
      .rg_ct_wdata        (rg_ct_wdata),
      .ct_rg_ack          (ct_rg_ack),
      .ct_rg_rdata        (ct_rg_rdata),
      .ct_rg_err          (ct_rg_err),
      .ct_rg_refused      (ct_rg_refused),
      .gs_ct_acquire_valid(gs_ct_acquire_valid),
      .gs_ct_acquire_slot (gs_ct_acquire_slot),
      .gs_ct_release_valid(gs_ct_release_valid),
      .gs_ct_release_slot (gs_ct_release_slot),
      .ct_slot_valid      (ct_slot_valid),
      .ct_slot_n          (ct_slot_n),
      .ct_slot_k          (ct_slot_k),
      .ct_slot_zlog       (ct_slot_zlog),
      .ct_slot_mb         (ct_slot_mb),
      .ct_slot_nb         (ct_slot_nb),
      .dc_ct_rd_valid     (dc_ct_rd_valid),
      .dc_ct_rd_slot      (dc_ct_rd_slot),
      .dc_ct_rd_row       (dc_ct_rd_row),
      .ct_dc_row_en       (ct_dc_row_en),
      .ct_dc_row_shift    (ct_dc_row_shift)
  );

  nh_ro #(
      .ZMAX(ZMAX)
  ) u_ro (
      .clk                 (clk),
      .rst_n               (rst_n_ro),
      .sc_ro_alloc_valid   (sc_ro_alloc_valid),
      .sc_ro_alloc_cwd     (sc_ro_alloc_cwd),
      .sc_ro_alloc_pages   (sc_ro_alloc_pages),
      .ro_sc_desc_avail    (ro_sc_desc_avail),
      .ro_sc_next_desc     (ro_sc_next_desc),
      .ro_sc_pages_free    (ro_sc_pages_free),
      .dc_ro_wr_valid      (dc_ro_wr_valid),
      .dc_ro_wr_desc       (dc_ro_wr_desc),
      .dc_ro_wr_page       (dc_ro_wr_page),
      .dc_ro_wr_data       (dc_ro_wr_data),
      .dc_ro_done_valid    (dc_ro_done_valid),
      .dc_ro_done_desc     (dc_ro_done_desc),
      .dc_ro_done_iters    (dc_ro_done_iters),
      .dc_ro_done_failed   (dc_ro_done_failed),
      .dc_ro_done_aborted  (dc_ro_done_aborted),
      .dc_ro_done_corr_bits(dc_ro_done_corr_bits),
      .gs_abort_valid      (gs_abort_valid),
      .gs_abort_tag        (gs_abort_tag),
      .gs_tag_aborted      (gs_tag_aborted),
      .ig_slot_busy        (ig_slot_busy),
      .ig_slot_tags        (ig_slot_tags),
      .ro_gs_rd_tag        (ro_gs_rd_tag),
      .gs_ro_rd_onu        (gs_ro_rd_onu),
      .gs_ro_rd_burst      (gs_ro_rd_burst),
      .gs_ro_rd_count      (gs_ro_rd_count),
      .gs_ro_rd_cause      (gs_ro_rd_cause),
      .gs_ro_rd_cslot      (gs_ro_rd_cslot),
      .ro_gs_release_valid (ro_gs_release_valid),
      .ro_gs_release_tag   (ro_gs_release_tag),
      .out_tvalid          (out_tvalid),
      .out_tready          (out_tready),
      .out_tdata           (out_tdata),
      .out_tkeep           (out_tkeep),
      .out_tlast           (out_tlast),
      .out_tuser           (out_tuser),
      .ro_rg_rec_valid     (ro_rg_rec_valid),
      .ro_rg_rec           (ro_rg_rec)
  );

  nh_rg #(
      .ZMAX(ZMAX)
  ) u_rg (
      .clk              (clk),
      .rst_n            (rst_n_rg),
      .psel             (psel),
      .penable          (penable),
      .pwrite           (pwrite),
      .paddr            (paddr),
      .pwdata           (pwdata),
      .prdata           (prdata),
      .pready           (pready),
      .pslverr          (pslverr),
      .irq              (irq),
      .rg_frame_next    (rg_frame_next),
      .rg_frame_load    (rg_frame_load),
      .rg_prof_active   (rg_prof_active),
      .rg_sc_floor      (rg_sc_floor),
      .rg_sc_cap        (rg_sc_cap),
      .rg_sc_pool_credit(rg_sc_pool_credit),
      .rg_sc_pool_max   (rg_sc_pool_max),
      .rg_sc_soft_mark  (rg_sc_soft_mark),
      .rg_sc_high_mark  (rg_sc_high_mark),
      .rg_sc_quantum    (rg_sc_quantum),
      .sc_rg_pool_level (sc_rg_pool_level),
      .rg_ct_req        (rg_ct_req),
      .rg_ct_write      (rg_ct_write),
      .rg_ct_addr       (rg_ct_addr),
      .rg_ct_wdata      (rg_ct_wdata),
      .ct_rg_ack        (ct_rg_ack),
      .ct_rg_rdata      (ct_rg_rdata),
      .ct_rg_err        (ct_rg_err),
      .ct_rg_refused    (ct_rg_refused),
      .gs_rg_reject     (gs_rg_reject),
      .gs_rg_synced     (gs_rg_synced),
      .gs_rg_load_armed (gs_rg_load_armed),
      .gs_rg_frame      (gs_rg_frame),
      .gs_rg_word       (gs_rg_word),
      .gs_rg_entries    (gs_rg_entries),
      .ig_sc_level      (ig_sc_level),
      .gs_abort_valid   (gs_rg_abort_valid),
      .gs_abort_cause   (gs_abort_cause),
      .gs_abort_onu     (gs_abort_onu),
      .ro_rg_rec_valid  (ro_rg_rec_valid),
      .ro_rg_rec        (ro_rg_rec)
  );

endmodule
