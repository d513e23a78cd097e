// Reorder and delivery. Every admitted codeword holds a descriptor and a page
// count from admission until its packet has left. Delivery takes the oldest
// complete descriptor that is not blocked behind an earlier codeword of its
// burst, from an age matrix, and aborted bursts are discarded and replaced by
// aborted records.
module nh_ro #(
    parameter ZMAX = 64
) (
    clk,
    rst_n,
    sc_ro_alloc_valid,
    sc_ro_alloc_cwd,
    sc_ro_alloc_pages,
    ro_sc_desc_avail,
    ro_sc_next_desc,
    ro_sc_pages_free,
    dc_ro_wr_valid,
    dc_ro_wr_desc,
    dc_ro_wr_page,
    dc_ro_wr_data,
    dc_ro_done_valid,
    dc_ro_done_desc,
    dc_ro_done_iters,
    dc_ro_done_failed,
    dc_ro_done_aborted,
    dc_ro_done_corr_bits,
    gs_abort_valid,
    gs_abort_tag,
    gs_tag_aborted,
    ig_slot_busy,
    ig_slot_tags,
    ro_gs_rd_tag,
    gs_ro_rd_onu,
    gs_ro_rd_burst,
    gs_ro_rd_count,
    gs_ro_rd_cause,
    gs_ro_rd_cslot,
    ro_gs_release_valid,
    ro_gs_release_tag,
    out_tvalid,
    out_tready,
    out_tdata,
    out_tkeep,
    out_tlast,
    out_tuser,
    ro_rg_rec_valid,
    ro_rg_rec
);

  `include "nh_defs.vh"

  localparam BEATS = PAGE_BITS / OUT_W;
  localparam BEAT_W = $clog2(BEATS) + 1;
  localparam TAIL_W = $clog2(OUT_W);
  localparam REC_RAM_W = TAG_W + IDX_W + ONU_W + BURST_W + CSLOT_W + 1 + CW_W;
  localparam DONE_RAM_W = ITER_W + 1 + CW_W;

  input wire clk;
  input wire rst_n;
  input wire sc_ro_alloc_valid;
  input wire [CWD_W-1:0] sc_ro_alloc_cwd;
  input wire [CWPAGE_W:0] sc_ro_alloc_pages;
  output wire ro_sc_desc_avail;
  output wire [DESC_W-1:0] ro_sc_next_desc;
  output wire [PCNT_W-1:0] ro_sc_pages_free;
  input wire dc_ro_wr_valid;
  input wire [DESC_W-1:0] dc_ro_wr_desc;
  input wire [CWPAGE_W-1:0] dc_ro_wr_page;
  input wire [PAGE_BITS-1:0] dc_ro_wr_data;
  input wire dc_ro_done_valid;
  input wire [DESC_W-1:0] dc_ro_done_desc;
  input wire [ITER_W-1:0] dc_ro_done_iters;
  input wire dc_ro_done_failed;
  input wire dc_ro_done_aborted;
  input wire [CW_W-1:0] dc_ro_done_corr_bits;
  input wire gs_abort_valid;
  input wire [TAG_W-1:0] gs_abort_tag;
  input wire [BT_DEPTH-1:0] gs_tag_aborted;
  input wire [ING_SLOTS-1:0] ig_slot_busy;
  input wire [ING_SLOTS*TAG_W-1:0] ig_slot_tags;
  output wire [TAG_W-1:0] ro_gs_rd_tag;
  input wire [ONU_W-1:0] gs_ro_rd_onu;
  input wire [BURST_W-1:0] gs_ro_rd_burst;
  input wire [IDX_W-1:0] gs_ro_rd_count;
  input wire [CAUSE_W-1:0] gs_ro_rd_cause;
  input wire [CSLOT_W-1:0] gs_ro_rd_cslot;
  output wire ro_gs_release_valid;
  output wire [TAG_W-1:0] ro_gs_release_tag;
  output wire out_tvalid;
  input wire out_tready;
  output wire [OUT_W-1:0] out_tdata;
  output wire [KEEP_W-1:0] out_tkeep;
  output wire out_tlast;
  output wire out_tuser;
  output wire ro_rg_rec_valid;
  output wire [OUT_W-1:0] ro_rg_rec;

  // descriptor state
  reg [RO_DESC-1:0] desc_live_q;
  reg [RO_DESC-1:0] desc_done_q;
  reg [RO_DESC-1:0] desc_doomed_q;
  reg [RO_DESC-1:0] desc_blocked_q;
  reg [RO_DESC-1:0] desc_taken_q;
  reg [RO_DESC-1:0] desc_succ_valid_q;
  reg [DESC_W-1:0] desc_succ_q[0:RO_DESC-1];
  reg [TAG_W-1:0] desc_tag_q[0:RO_DESC-1];
  reg [CWPAGE_W:0] desc_pages_q[0:RO_DESC-1];

  // descriptor and page reservation
  reg [RO_DESC-1:0] desc_free_q;
  reg desc_avail_q;
  reg [DESC_W-1:0] next_desc_q;
  reg [PCNT_W-1:0] pages_free_q;
  reg fin_valid_s1;
  reg [DESC_W-1:0] fin_desc_s1;

  wire desc_found;
  wire [DESC_W-1:0] desc_first;
  wire [RO_DESC-1:0] desc_alloc_hot = sc_ro_alloc_valid ?
      ({{(RO_DESC - 1) {1'b0}}, 1'b1} << next_desc_q) : {RO_DESC{1'b0}};
  wire [RO_DESC-1:0] desc_fin_hot = fin_valid_s1 ?
      ({{(RO_DESC - 1) {1'b0}}, 1'b1} << fin_desc_s1) : {RO_DESC{1'b0}};
  wire [RO_DESC-1:0] desc_free_next = (desc_free_q & ~desc_alloc_hot) | desc_fin_hot;
  wire [CWPAGE_W:0] fin_pages = fin_valid_s1 ? desc_pages_q[fin_desc_s1] : {(CWPAGE_W + 1) {1'b0}};
  wire [CWPAGE_W:0] alloc_pages = sc_ro_alloc_valid ? sc_ro_alloc_pages : {(CWPAGE_W + 1) {1'b0}};

  nh_ro_ffs #(
      .WIDTH  (RO_DESC),
      .INDEX_W(DESC_W)
  ) u_next_desc (
      .bits (desc_free_next),
      .found(desc_found),
      .index(desc_first)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_free_q  <= {RO_DESC{1'b1}};
      desc_avail_q <= 1'b0;
      next_desc_q  <= {DESC_W{1'b0}};
      pages_free_q <= RO_PAGES[PCNT_W-1:0];
    end else begin
      desc_free_q <= desc_free_next;
      desc_avail_q <= desc_found;
      next_desc_q <= desc_first;
      pages_free_q <= pages_free_q - {{(PCNT_W - CWPAGE_W - 1) {1'b0}}, alloc_pages} +
                      {{(PCNT_W - CWPAGE_W - 1) {1'b0}}, fin_pages};
    end
  end

  assign ro_sc_desc_avail = desc_avail_q;
  assign ro_sc_next_desc  = next_desc_q;
  assign ro_sc_pages_free = pages_free_q;

  // admission stage
  reg alloc_valid_s1;
  reg [DESC_W-1:0] alloc_desc_s1;
  reg [TAG_W-1:0] alloc_tag_s1;
  reg [CWPAGE_W:0] alloc_pages_s1;
  reg [REC_RAM_W-1:0] alloc_rec_s1;

  wire [TAG_W-1:0] alloc_tag = sc_ro_alloc_cwd[CWD_TAG_LSB+:TAG_W];
  wire [CW_W-1:0] alloc_info = sc_ro_alloc_cwd[CWD_K_LSB+:CW_W] - sc_ro_alloc_cwd[CWD_S_LSB+:CW_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_valid_s1 <= 1'b0;
      alloc_desc_s1  <= {DESC_W{1'b0}};
      alloc_tag_s1   <= {TAG_W{1'b0}};
      alloc_pages_s1 <= {(CWPAGE_W + 1) {1'b0}};
    end else begin
      alloc_valid_s1 <= sc_ro_alloc_valid;
      if (sc_ro_alloc_valid) begin
        alloc_desc_s1  <= next_desc_q;
        alloc_tag_s1   <= alloc_tag;
        alloc_pages_s1 <= sc_ro_alloc_pages;
      end
    end
  end

  always @(posedge clk) begin
    if (sc_ro_alloc_valid) begin
      alloc_rec_s1 <= {
        alloc_tag,
        sc_ro_alloc_cwd[CWD_IDX_LSB+:IDX_W],
        sc_ro_alloc_cwd[CWD_ONU_LSB+:ONU_W],
        sc_ro_alloc_cwd[CWD_BURST_LSB+:BURST_W],
        sc_ro_alloc_cwd[CWD_CSLOT_LSB+:CSLOT_W],
        sc_ro_alloc_cwd[CWD_LAST_LSB],
        alloc_info
      };
    end
  end

  // An abort in the cycle of the admission stage, or one that came earlier,
  // marks the new descriptor for discard.
  wire alloc_doom = gs_tag_aborted[alloc_tag_s1] ||
                    (gs_abort_valid && (gs_abort_tag == alloc_tag_s1));

  // front end and selection signals
  wire sel_take;
  wire discard_take;
  reg sel_valid_q;
  reg [DESC_W-1:0] sel_desc_q;
  reg [CWPAGE_W:0] sel_pages_q;
  reg discard_valid_q;
  reg [DESC_W-1:0] discard_desc_q;

  wire [RO_DESC-1:0] take_hot = sel_take ?
      ({{(RO_DESC - 1) {1'b0}}, 1'b1} << sel_desc_q) : {RO_DESC{1'b0}};
  wire [RO_DESC-1:0] discard_hot = discard_take ?
      ({{(RO_DESC - 1) {1'b0}}, 1'b1} << discard_desc_q) : {RO_DESC{1'b0}};

  // per-descriptor matches
  wire [RO_DESC-1:0] abort_hit;
  wire [RO_DESC-1:0] pred_hit;
  wire [RO_DESC-1:0] desc_wait = desc_live_q & ~desc_done_q;
  wire [RO_DESC*TAG_W-1:0] desc_tags;

  genvar d;
  generate
    for (d = 0; d < RO_DESC; d = d + 1) begin : g_desc
      assign desc_tags[d*TAG_W+:TAG_W] = desc_tag_q[d];

      // a descriptor already taken for delivery is past the abort
      assign abort_hit[d] = gs_abort_valid && desc_live_q[d] && !desc_taken_q[d] && !take_hot[d] &&
                            (desc_tag_q[d] == gs_abort_tag);

      // The newest open descriptor of the same burst is the predecessor. A
      // discarded one can still be live when its tag is given to a new burst.
      assign pred_hit[d] = alloc_valid_s1 && desc_live_q[d] && !desc_taken_q[d] && !take_hot[d] &&
                           !desc_doomed_q[d] && !desc_succ_valid_q[d] &&
                           (desc_tag_q[d] == alloc_tag_s1);
    end
  endgenerate

  wire pred_found;
  wire [DESC_W-1:0] pred_desc;

  nh_ro_ffs #(
      .WIDTH  (RO_DESC),
      .INDEX_W(DESC_W)
  ) u_pred (
      .bits (pred_hit),
      .found(pred_found),
      .index(pred_desc)
  );

  wire [DESC_W-1:0] taken_succ = desc_succ_q[sel_desc_q];
  wire unblock = sel_take && desc_succ_valid_q[sel_desc_q];

  integer k;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_live_q <= {RO_DESC{1'b0}};
      desc_done_q <= {RO_DESC{1'b0}};
      desc_doomed_q <= {RO_DESC{1'b0}};
      desc_blocked_q <= {RO_DESC{1'b0}};
      desc_taken_q <= {RO_DESC{1'b0}};
      desc_succ_valid_q <= {RO_DESC{1'b0}};
      for (k = 0; k < RO_DESC; k = k + 1) begin
        desc_succ_q[k]  <= {DESC_W{1'b0}};
        desc_tag_q[k]   <= {TAG_W{1'b0}};
        desc_pages_q[k] <= {(CWPAGE_W + 1) {1'b0}};
      end
    end else begin
      desc_doomed_q <= desc_doomed_q | abort_hit;
      desc_taken_q  <= desc_taken_q | take_hot | discard_hot;
      if (unblock) desc_blocked_q[taken_succ] <= 1'b0;

      if (dc_ro_done_valid) begin
        desc_done_q[dc_ro_done_desc] <= 1'b1;
        if (dc_ro_done_aborted) desc_doomed_q[dc_ro_done_desc] <= 1'b1;
      end

      if (pred_found) begin
        desc_succ_valid_q[pred_desc] <= 1'b1;
        desc_succ_q[pred_desc] <= alloc_desc_s1;
      end

      if (alloc_valid_s1) begin
        desc_live_q[alloc_desc_s1] <= 1'b1;
        desc_done_q[alloc_desc_s1] <= 1'b0;
        desc_doomed_q[alloc_desc_s1] <= alloc_doom;
        desc_blocked_q[alloc_desc_s1] <= pred_found;
        desc_taken_q[alloc_desc_s1] <= 1'b0;
        desc_succ_valid_q[alloc_desc_s1] <= 1'b0;
        desc_tag_q[alloc_desc_s1] <= alloc_tag_s1;
        desc_pages_q[alloc_desc_s1] <= alloc_pages_s1;
      end

      if (fin_valid_s1) desc_live_q[fin_desc_s1] <= 1'b0;
    end
  end

  // delivery selection, oldest first
  wire [RO_DESC-1:0] deliver_ready = desc_live_q & desc_done_q & ~desc_doomed_q & ~desc_blocked_q &
                                     ~desc_taken_q & ~take_hot & ~abort_hit;
  wire [RO_DESC-1:0] deliver_grant;
  wire deliver_found;
  wire [DESC_W-1:0] deliver_desc;

  nh_ro_age #(
      .ENTRIES(RO_DESC),
      .INDEX_W(DESC_W)
  ) u_age (
      .clk        (clk),
      .rst_n      (rst_n),
      .alloc_valid(alloc_valid_s1),
      .alloc_index(alloc_desc_s1),
      .request    (deliver_ready),
      .grant      (deliver_grant)
  );

  nh_ro_ffs #(
      .WIDTH  (RO_DESC),
      .INDEX_W(DESC_W)
  ) u_deliver (
      .bits (deliver_grant),
      .found(deliver_found),
      .index(deliver_desc)
  );

  // discard selection, any order
  wire [RO_DESC-1:0] discard_ready = desc_live_q & desc_done_q & desc_doomed_q & ~desc_taken_q &
                                     ~discard_hot;
  wire discard_found;
  wire [DESC_W-1:0] discard_desc;

  nh_ro_ffs #(
      .WIDTH  (RO_DESC),
      .INDEX_W(DESC_W)
  ) u_discard (
      .bits (discard_ready),
      .found(discard_found),
      .index(discard_desc)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sel_valid_q <= 1'b0;
      sel_desc_q <= {DESC_W{1'b0}};
      sel_pages_q <= {(CWPAGE_W + 1) {1'b0}};
      discard_valid_q <= 1'b0;
      discard_desc_q <= {DESC_W{1'b0}};
    end else begin
      sel_valid_q <= deliver_found;
      sel_desc_q <= deliver_desc;
      sel_pages_q <= desc_pages_q[deliver_desc];
      discard_valid_q <= discard_found;
      discard_desc_q <= discard_desc;
    end
  end

  // record fields, written at admission and at completion
  wire rec_rd_valid;
  wire [DESC_W-1:0] rec_rd_desc;
  wire [REC_RAM_W-1:0] rec_rd_data;
  wire [DONE_RAM_W-1:0] done_rd_data;

  nh_ram_1r1w #(
      .DEPTH(RO_DESC),
      .WIDTH(REC_RAM_W),
      .AW   (DESC_W)
  ) u_rec_ram (
      .clk  (clk),
      .re   (rec_rd_valid),
      .raddr(rec_rd_desc),
      .rdata(rec_rd_data),
      .we   (alloc_valid_s1),
      .waddr(alloc_desc_s1),
      .wdata(alloc_rec_s1)
  );

  nh_ram_1r1w #(
      .DEPTH(RO_DESC),
      .WIDTH(DONE_RAM_W),
      .AW   (DESC_W)
  ) u_done_ram (
      .clk  (clk),
      .re   (rec_rd_valid),
      .raddr(rec_rd_desc),
      .rdata(done_rd_data),
      .we   (dc_ro_done_valid),
      .waddr(dc_ro_done_desc),
      .wdata({dc_ro_done_iters, dc_ro_done_failed, dc_ro_done_corr_bits})
  );

  wire [TAG_W-1:0] rec_rd_tag;
  wire [IDX_W-1:0] rec_rd_index;
  wire [ONU_W-1:0] rec_rd_onu;
  wire [BURST_W-1:0] rec_rd_burst;
  wire [CSLOT_W-1:0] rec_rd_cslot;
  wire rec_rd_last;
  wire [CW_W-1:0] rec_rd_info;
  wire [ITER_W-1:0] rec_rd_iters;
  wire rec_rd_failed;
  wire [CW_W-1:0] rec_rd_corr;

  assign {rec_rd_tag, rec_rd_index, rec_rd_onu, rec_rd_burst, rec_rd_cslot, rec_rd_last,
          rec_rd_info} = rec_rd_data;
  assign {rec_rd_iters, rec_rd_failed, rec_rd_corr} = done_rd_data;

  // aborted records
  wire arec_valid;
  wire arec_take;
  wire [ONU_W-1:0] arec_onu;
  wire [BURST_W-1:0] arec_burst;
  wire [IDX_W-1:0] arec_index;
  wire [CAUSE_W-1:0] arec_cause;
  wire [CSLOT_W-1:0] arec_cslot;
  wire arec_last;
  wire [TAG_W-1:0] arec_tag;
  wire commit_valid;
  wire [TAG_W-1:0] commit_tag;
  wire [IDX_W-1:0] commit_next;

  nh_ro_abort #(
      .ZMAX(ZMAX)
  ) u_abort (
      .clk           (clk),
      .rst_n         (rst_n),
      .gs_abort_valid(gs_abort_valid),
      .gs_abort_tag  (gs_abort_tag),
      .gs_tag_aborted(gs_tag_aborted),
      .ig_slot_busy  (ig_slot_busy),
      .ig_slot_tags  (ig_slot_tags),
      .desc_wait     (desc_wait),
      .desc_tags     (desc_tags),
      .alloc_valid   (sc_ro_alloc_valid),
      .alloc_tag     (alloc_tag),
      .alloc_valid_s1(alloc_valid_s1),
      .alloc_tag_s1  (alloc_tag_s1),
      .commit_valid  (commit_valid),
      .commit_tag    (commit_tag),
      .commit_next   (commit_next),
      .release_valid (ro_gs_release_valid),
      .release_tag   (ro_gs_release_tag),
      .ro_gs_rd_tag  (ro_gs_rd_tag),
      .gs_ro_rd_onu  (gs_ro_rd_onu),
      .gs_ro_rd_burst(gs_ro_rd_burst),
      .gs_ro_rd_count(gs_ro_rd_count),
      .gs_ro_rd_cause(gs_ro_rd_cause),
      .gs_ro_rd_cslot(gs_ro_rd_cslot),
      .arec_valid    (arec_valid),
      .arec_take     (arec_take),
      .arec_onu      (arec_onu),
      .arec_burst    (arec_burst),
      .arec_index    (arec_index),
      .arec_cause    (arec_cause),
      .arec_cslot    (arec_cslot),
      .arec_last     (arec_last),
      .arec_tag      (arec_tag)
  );

  // front end
  wire map_rd_valid;
  wire [DESC_W-1:0] map_rd_desc;
  wire [CWPAGE_W-1:0] map_rd_page;
  wire [PAGE_W-1:0] map_rd_phys;
  wire item_valid;
  wire item_pop;
  wire item_read;
  wire item_emit;
  wire item_finish;
  wire [DESC_W-1:0] item_desc;
  wire [PAGE_W-1:0] item_phys;
  wire [BEAT_W-1:0] item_beats;
  wire [TAIL_W-1:0] item_tail;
  wire item_last;
  wire item_release;
  wire [TAG_W-1:0] item_tag;
  wire [OUT_W-1:0] item_record;

  nh_ro_feed #(
      .ZMAX(ZMAX)
  ) u_feed (
      .clk          (clk),
      .rst_n        (rst_n),
      .sel_valid    (sel_valid_q),
      .sel_desc     (sel_desc_q),
      .sel_pages    (sel_pages_q),
      .take_valid   (sel_take),
      .discard_valid(discard_valid_q),
      .discard_desc (discard_desc_q),
      .discard_take (discard_take),
      .arec_valid   (arec_valid),
      .arec_take    (arec_take),
      .arec_onu     (arec_onu),
      .arec_burst   (arec_burst),
      .arec_index   (arec_index),
      .arec_cause   (arec_cause),
      .arec_cslot   (arec_cslot),
      .arec_last    (arec_last),
      .arec_tag     (arec_tag),
      .rec_rd_valid (rec_rd_valid),
      .rec_rd_desc  (rec_rd_desc),
      .rec_rd_tag   (rec_rd_tag),
      .rec_rd_index (rec_rd_index),
      .rec_rd_onu   (rec_rd_onu),
      .rec_rd_burst (rec_rd_burst),
      .rec_rd_cslot (rec_rd_cslot),
      .rec_rd_last  (rec_rd_last),
      .rec_rd_info  (rec_rd_info),
      .rec_rd_iters (rec_rd_iters),
      .rec_rd_failed(rec_rd_failed),
      .rec_rd_corr  (rec_rd_corr),
      .map_rd_valid (map_rd_valid),
      .map_rd_desc  (map_rd_desc),
      .map_rd_page  (map_rd_page),
      .map_rd_phys  (map_rd_phys),
      .commit_valid (commit_valid),
      .commit_tag   (commit_tag),
      .commit_next  (commit_next),
      .item_valid   (item_valid),
      .item_pop     (item_pop),
      .item_read    (item_read),
      .item_emit    (item_emit),
      .item_finish  (item_finish),
      .item_desc    (item_desc),
      .item_phys    (item_phys),
      .item_beats   (item_beats),
      .item_tail    (item_tail),
      .item_last    (item_last),
      .item_release (item_release),
      .item_tag     (item_tag),
      .item_record  (item_record)
  );

  // page memory
  wire page_rd_valid;
  wire [PAGE_W-1:0] page_rd_phys;
  wire [PAGE_BITS-1:0] page_rd_data;

  nh_ro_pages #(
      .ZMAX(ZMAX)
  ) u_pages (
      .clk           (clk),
      .rst_n         (rst_n),
      .dc_ro_wr_valid(dc_ro_wr_valid),
      .dc_ro_wr_desc (dc_ro_wr_desc),
      .dc_ro_wr_page (dc_ro_wr_page),
      .dc_ro_wr_data (dc_ro_wr_data),
      .map_rd_valid  (map_rd_valid),
      .map_rd_desc   (map_rd_desc),
      .map_rd_page   (map_rd_page),
      .map_rd_phys   (map_rd_phys),
      .page_rd_valid (page_rd_valid),
      .page_rd_phys  (page_rd_phys),
      .page_rd_data  (page_rd_data),
      .free_valid    (fin_valid_s1),
      .free_desc     (fin_desc_s1)
  );

  // output side
  wire finish_valid;
  wire [DESC_W-1:0] finish_desc;

  nh_ro_out #(
      .ZMAX(ZMAX)
  ) u_out (
      .clk                (clk),
      .rst_n              (rst_n),
      .item_valid         (item_valid),
      .item_pop           (item_pop),
      .item_read          (item_read),
      .item_emit          (item_emit),
      .item_finish        (item_finish),
      .item_desc          (item_desc),
      .item_phys          (item_phys),
      .item_beats         (item_beats),
      .item_tail          (item_tail),
      .item_last          (item_last),
      .item_release       (item_release),
      .item_tag           (item_tag),
      .item_record        (item_record),
      .page_rd_valid      (page_rd_valid),
      .page_rd_phys       (page_rd_phys),
      .page_rd_data       (page_rd_data),
      .finish_valid       (finish_valid),
      .finish_desc        (finish_desc),
      .out_tvalid         (out_tvalid),
      .out_tready         (out_tready),
      .out_tdata          (out_tdata),
      .out_tkeep          (out_tkeep),
      .out_tlast          (out_tlast),
      .out_tuser          (out_tuser),
      .ro_gs_release_valid(ro_gs_release_valid),
      .ro_gs_release_tag  (ro_gs_release_tag),
      .ro_rg_rec_valid    (ro_rg_rec_valid),
      .ro_rg_rec          (ro_rg_rec)
  );

  // a finished descriptor returns its pages and itself one cycle later
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fin_valid_s1 <= 1'b0;
      fin_desc_s1  <= {DESC_W{1'b0}};
    end else begin
      fin_valid_s1 <= finish_valid;
      if (finish_valid) fin_desc_s1 <= finish_desc;
    end
  end

endmodule
