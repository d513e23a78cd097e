// Checker of reorder and delivery, bound into nh_ro
module nh_ro_sva (
    input wire         clk,
    input wire         rst_n,
    input wire         sc_ro_alloc_valid,
    input wire [  4:0] sc_ro_alloc_pages,
    input wire         ro_sc_desc_avail,
    input wire [  5:0] ro_sc_next_desc,
    input wire [  7:0] ro_sc_pages_free,
    input wire         dc_ro_wr_valid,
    input wire [  5:0] dc_ro_wr_desc,
    input wire [  3:0] dc_ro_wr_page,
    input wire         dc_ro_done_valid,
    input wire [  5:0] dc_ro_done_desc,
    input wire         out_tvalid,
    input wire         out_tready,
    input wire [127:0] out_tdata,
    input wire [ 15:0] out_tkeep,
    input wire         out_tlast,
    input wire         out_tuser,
    input wire         ro_gs_release_valid,
    input wire [  6:0] ro_gs_release_tag,
    input wire [ 47:0] desc_live_q,
    input wire [ 47:0] desc_done_q,
    input wire [ 47:0] desc_doomed_q,
    input wire [ 47:0] desc_blocked_q,
    input wire [ 47:0] desc_taken_q,
    input wire         sel_take,
    input wire [  5:0] sel_desc_q,
    input wire         discard_take,
    input wire [  5:0] discard_desc_q,
    input wire         fin_valid_s1,
    input wire [  5:0] fin_desc_s1,
    input wire         commit_valid,
    input wire [  6:0] commit_tag,
    input wire [ 15:0] commit_next,
    input wire         commit_last,
    input wire         arec_take,
    input wire [  6:0] arec_tag,
    input wire [ 15:0] arec_index,
    input wire         arec_last,
    input wire         page_rd_valid,
    input wire [  7:0] page_rd_phys,
    input wire [  7:0] page_wr_phys,
    input wire [143:0] page_free,
    input wire         queue_push,
    input wire         queue_full,
    input wire [  1:0] buf_count
);

  // Checks wait for the unit's first reset, because until then its flops hold
  // random start-up values. The flag is set at a clock edge inside the reset,
  // because the prove flow of the pdr engine turned an asynchronous set of it
  // into a latch and left every property vacuous.
  reg armed_q = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) armed_q <= 1'b1;
  end

  wire on = rst_n && armed_q;

  localparam DESCS = 48;
  localparam TAGS = 128;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!on);

  // admission only against the advertised resources
  alloc_within_resources :
  assert property (sc_ro_alloc_valid |-> ro_sc_desc_avail && (ro_sc_pages_free >= {3'd0, sc_ro_alloc_pages}));

  // page count of every descriptor, as reserved
  reg [4:0] pages_of[0:DESCS-1];

  always @(posedge clk) begin
    if (sc_ro_alloc_valid) pages_of[ro_sc_next_desc] <= sc_ro_alloc_pages;
  end

  // decoder writes and completions
  write_to_open_descriptor :
  assert property (dc_ro_wr_valid |->
                   desc_live_q[dc_ro_wr_desc] && !desc_done_q[dc_ro_wr_desc] &&
                   ({1'b0, dc_ro_wr_page} < pages_of[dc_ro_wr_desc]));

  one_completion_per_descriptor :
  assert property (dc_ro_done_valid |-> desc_live_q[dc_ro_done_desc] && !desc_done_q[dc_ro_done_desc]);

  freed_after_completion :
  assert property (fin_valid_s1 |-> desc_live_q[fin_desc_s1] && desc_done_q[fin_desc_s1]);

  // every page in use is covered by a reservation, so a page is never taken twice
  reservation_covers_pages :
  assert property ($countones(~page_free) + ro_sc_pages_free <= 144);

  // the two ports never meet on one page
  page_read_of_written_page :
  assert property (page_rd_valid |->
                   (page_rd_phys < 8'd144) && !page_free[page_rd_phys] &&
                   !(dc_ro_wr_valid && (page_wr_phys == page_rd_phys)));

  // delivery takes only complete, unblocked descriptors that are not discarded
  take_is_deliverable :
  assert property (sel_take |->
                   desc_live_q[sel_desc_q] && desc_done_q[sel_desc_q] && !desc_doomed_q[sel_desc_q] &&
                   !desc_blocked_q[sel_desc_q] && !desc_taken_q[sel_desc_q]);

  discard_is_doomed :
  assert property (discard_take |->
                   desc_live_q[discard_desc_q] && desc_done_q[discard_desc_q] &&
                   desc_doomed_q[discard_desc_q] && !desc_taken_q[discard_desc_q]);

  queue_never_overflows :
  assert property (queue_push |-> !queue_full);

  buffers_bounded :
  assert property (buf_count <= 2'd2);

  // AXI4-Stream master rules
  out_hold_while_stalled :
  assert property (out_tvalid && !out_tready |=> out_tvalid && $stable(
      out_tdata
  ) && $stable(
      out_tkeep
  ) && $stable(
      out_tlast
  ) && $stable(
      out_tuser
  ) || !rst_n);

  // packets: a record beat, its payload beats, tlast on the final one
  reg in_packet_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_packet_q <= 1'b0;
    end else if (out_tvalid && out_tready) begin
      in_packet_q <= !out_tlast;
    end
  end

  packet_starts_with_record :
  assert property (out_tvalid && !in_packet_q |-> out_tuser);

  record_only_at_packet_start :
  assert property (out_tvalid && in_packet_q |-> !out_tuser);

  // records of a tag in index order, and one release after its last record
  reg [15:0] next_index_q[0:TAGS-1];
  reg [TAGS-1:0] last_seen_q;
  integer t;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_seen_q <= {TAGS{1'b0}};
      for (t = 0; t < TAGS; t = t + 1) next_index_q[t] <= 16'd0;
    end else begin
      if (ro_gs_release_valid) begin
        next_index_q[ro_gs_release_tag] <= 16'd0;
        last_seen_q[ro_gs_release_tag]  <= 1'b0;
      end
      if (commit_valid) begin
        next_index_q[commit_tag] <= commit_next;
        if (commit_last) last_seen_q[commit_tag] <= 1'b1;
      end
      if (arec_take) begin
        next_index_q[arec_tag] <= arec_index + 16'd1;
        if (arec_last) last_seen_q[arec_tag] <= 1'b1;
      end
    end
  end

  normal_record_in_order :
  assert property (commit_valid |-> commit_next == next_index_q[commit_tag] + 16'd1);

  aborted_record_in_order :
  assert property (arec_take |-> arec_index == next_index_q[arec_tag]);

  no_record_after_last :
  assert property (commit_valid |-> !last_seen_q[commit_tag]);

  no_aborted_record_after_last :
  assert property (arec_take |-> !last_seen_q[arec_tag]);

  release_after_last_record :
  assert property (ro_gs_release_valid |-> last_seen_q[ro_gs_release_tag]);

endmodule

// The proofs read this file at their own sizes and cannot take these properties.
`ifndef FORMAL

bind nh_ro nh_ro_sva u_ro_sva (
    .clk                (clk),
    .rst_n              (rst_n),
    .sc_ro_alloc_valid  (sc_ro_alloc_valid),
    .sc_ro_alloc_pages  (sc_ro_alloc_pages),
    .ro_sc_desc_avail   (ro_sc_desc_avail),
    .ro_sc_next_desc    (ro_sc_next_desc),
    .ro_sc_pages_free   (ro_sc_pages_free),
    .dc_ro_wr_valid     (dc_ro_wr_valid),
    .dc_ro_wr_desc      (dc_ro_wr_desc),
    .dc_ro_wr_page      (dc_ro_wr_page),
    .dc_ro_done_valid   (dc_ro_done_valid),
    .dc_ro_done_desc    (dc_ro_done_desc),
    .out_tvalid         (out_tvalid),
    .out_tready         (out_tready),
    .out_tdata          (out_tdata),
    .out_tkeep          (out_tkeep),
    .out_tlast          (out_tlast),
    .out_tuser          (out_tuser),
    .ro_gs_release_valid(ro_gs_release_valid),
    .ro_gs_release_tag  (ro_gs_release_tag),
    .desc_live_q        (desc_live_q),
    .desc_done_q        (desc_done_q),
    .desc_doomed_q      (desc_doomed_q),
    .desc_blocked_q     (desc_blocked_q),
    .desc_taken_q       (desc_taken_q),
    .sel_take           (sel_take),
    .sel_desc_q         (sel_desc_q),
    .discard_take       (discard_take),
    .discard_desc_q     (discard_desc_q),
    .fin_valid_s1       (fin_valid_s1),
    .fin_desc_s1        (fin_desc_s1),
    .commit_valid       (commit_valid),
    .commit_tag         (commit_tag),
    .commit_next        (commit_next),
    .commit_last        (rec_rd_last),
    .arec_take          (arec_take),
    .arec_tag           (arec_tag),
    .arec_index         (arec_index),
    .arec_last          (arec_last),
    .page_rd_valid      (page_rd_valid),
    .page_rd_phys       (page_rd_phys),
    .page_wr_phys       (u_pages.next_page_q),
    .page_free          (u_pages.page_free_q),
    .queue_push         (u_feed.f1_valid_q),
    .queue_full         (u_feed.queue_full),
    .buf_count          (u_out.buf_count_q)
);

// Checker of the reorder page memory, bound into nh_ro_pages
module nh_ro_pages_sva (
    input wire         clk,
    input wire         rst_n,
    input wire         dc_ro_wr_valid,
    input wire         next_found_q,
    input wire [  7:0] next_page_q,
    input wire [143:0] page_free_q,
    input wire [143:0] page_returned,
    input wire         map_rd_valid,
    input wire [143:0] page_match,
    input wire         match_found
);

  // armed by the first reset
  reg armed_q = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) armed_q <= 1'b1;
  end

  wire on = rst_n && armed_q;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!on);

  write_takes_free_page :
  assert property (dc_ro_wr_valid |-> next_found_q && page_free_q[next_page_q]);

  // a delivered page was written exactly once
  lookup_finds_one_page :
  assert property (map_rd_valid |-> match_found && $onehot(page_match));

  returned_pages_were_taken :
  assert property ((page_returned & page_free_q) == 144'd0);

endmodule

bind nh_ro_pages nh_ro_pages_sva u_pages_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .dc_ro_wr_valid(dc_ro_wr_valid),
    .next_found_q  (next_found_q),
    .next_page_q   (next_page_q),
    .page_free_q   (page_free_q),
    .page_returned (page_returned),
    .map_rd_valid  (map_rd_valid),
    .page_match    (page_match),
    .match_found   (match_found)
);

`endif

// Delivery order, one record per codeword and single owners of descriptors
// and pages, against shadows that follow the unit's ports. It is also the
// property set of the reorder proof.
module nh_ro_flow_sva #(
    parameter ZMAX = 64
) (
    clk,
    rst_n,
    sc_ro_alloc_valid,
    sc_ro_alloc_pages,
    ro_sc_next_desc,
    ro_sc_pages_free,
    dc_ro_wr_valid,
    dc_ro_wr_desc,
    dc_ro_wr_page,
    out_tvalid,
    out_tready,
    out_tdata,
    out_tlast,
    out_tuser,
    out_tag,
    ro_gs_release_valid,
    ro_gs_release_tag,
    fin_valid,
    fin_desc,
    page_wr_phys,
    map_rd_valid,
    map_rd_desc,
    map_rd_page,
    map_rd_phys,
    desc_live,
    desc_done,
    desc_doomed,
    desc_blocked,
    desc_taken,
    arec_valid,
    discard_valid
);

  `include "nh_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire sc_ro_alloc_valid;
  input wire [CWPAGE_W:0] sc_ro_alloc_pages;
  input wire [DESC_W-1:0] ro_sc_next_desc;
  input wire [PCNT_W-1:0] ro_sc_pages_free;
  input wire dc_ro_wr_valid;
  input wire [DESC_W-1:0] dc_ro_wr_desc;
  input wire [CWPAGE_W-1:0] dc_ro_wr_page;
  input wire out_tvalid;
  input wire out_tready;
  input wire [OUT_W-1:0] out_tdata;
  input wire out_tlast;
  input wire out_tuser;
  input wire [TAG_W-1:0] out_tag;
  input wire ro_gs_release_valid;
  input wire [TAG_W-1:0] ro_gs_release_tag;
  input wire fin_valid;
  input wire [DESC_W-1:0] fin_desc;
  input wire [PAGE_W-1:0] page_wr_phys;
  input wire map_rd_valid;
  input wire [DESC_W-1:0] map_rd_desc;
  input wire [CWPAGE_W-1:0] map_rd_page;
  input wire [PAGE_W-1:0] map_rd_phys;
  input wire [RO_DESC-1:0] desc_live;
  input wire [RO_DESC-1:0] desc_done;
  input wire [RO_DESC-1:0] desc_doomed;
  input wire [RO_DESC-1:0] desc_blocked;
  input wire [RO_DESC-1:0] desc_taken;
  input wire arec_valid;
  input wire discard_valid;

  // armed by the first reset
  reg armed_q = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) armed_q <= 1'b1;
  end

  wire on = rst_n && armed_q;

  // Every older complete descriptor can go first, with a record and at most
  // 1 << CWPAGE_W pages of beats each. Selection and the take add two cycles.
  localparam BEATS = PAGE_BITS / OUT_W;
  localparam PROGRESS_CYCLES = (RO_DESC - 1) * (1 + (1 << CWPAGE_W) * BEATS) + 2;
  localparam WAIT_W = $clog2(PROGRESS_CYCLES) + 1;

  integer i;

  // records per tag
  // Every record that leaves carries the next index of its burst, and the
  // burst is released only after the record flagged last.
  reg [BT_DEPTH*IDX_W-1:0] next_q;
  reg [BT_DEPTH-1:0] last_q;
  reg in_packet_q;

  wire fire = out_tvalid && out_tready;
  wire record_fire = fire && out_tuser;
  wire [IDX_W-1:0] record_index = out_tdata[REC_IDX_LSB+:IDX_W];
  wire [IDX_W-1:0] expected_index = next_q[out_tag*IDX_W+:IDX_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_q <= {(BT_DEPTH * IDX_W) {1'b0}};
      last_q <= {BT_DEPTH{1'b0}};
      in_packet_q <= 1'b0;
    end else begin
      if (ro_gs_release_valid) begin
        next_q[ro_gs_release_tag*IDX_W+:IDX_W] <= {IDX_W{1'b0}};
        last_q[ro_gs_release_tag] <= 1'b0;
      end
      if (record_fire) begin
        next_q[out_tag*IDX_W+:IDX_W] <= record_index + 1'b1;
        if (out_tdata[REC_LAST_BIT]) last_q[out_tag] <= 1'b1;
      end
      if (fire) in_packet_q <= !out_tlast;
    end
  end

  record_in_index_order :
  assert property (@(posedge clk) disable iff (!on)
      !record_fire || (record_index == expected_index));

  record_before_last :
  assert property (@(posedge clk) disable iff (!on) !record_fire || !last_q[out_tag]);

  release_after_last :
  assert property (@(posedge clk) disable iff (!on)
      !ro_gs_release_valid || last_q[ro_gs_release_tag]);

  record_opens_packet :
  assert property (@(posedge clk) disable iff (!on) !out_tvalid || (out_tuser == !in_packet_q));

  aborted_record_alone :
  assert property (@(posedge clk) disable iff (!on)
      !(out_tvalid && out_tuser && out_tdata[REC_ABORTED_BIT]) || out_tlast);

  // descriptors
  // A descriptor is busy from admission until it is freed, and its page
  // count is reserved for that time.
  reg [RO_DESC-1:0] desc_busy_q;
  reg [RO_DESC*(CWPAGE_W+1)-1:0] desc_pages_q;
  reg [PCNT_W-1:0] reserved;

  always @* begin
    reserved = {PCNT_W{1'b0}};
    for (i = 0; i < RO_DESC; i = i + 1) begin
      if (desc_busy_q[i]) begin
        reserved = reserved + PCNT_W'(desc_pages_q[i*(CWPAGE_W+1)+:CWPAGE_W+1]);
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_busy_q <= {RO_DESC{1'b0}};
    end else begin
      if (fin_valid) desc_busy_q[fin_desc] <= 1'b0;
      if (sc_ro_alloc_valid) desc_busy_q[ro_sc_next_desc] <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (sc_ro_alloc_valid)
      desc_pages_q[ro_sc_next_desc*(CWPAGE_W+1)+:CWPAGE_W+1] <= sc_ro_alloc_pages;
  end

  descriptor_single_owner :
  assert property (@(posedge clk) disable iff (!on)
      !sc_ro_alloc_valid || !desc_busy_q[ro_sc_next_desc]);

  descriptor_freed_once :
  assert property (@(posedge clk) disable iff (!on) !fin_valid || desc_busy_q[fin_desc]);

  pages_accounted :
  assert property (@(posedge clk) disable iff (!on) ro_sc_pages_free + reserved == RO_PAGES);

  // pages
  // Every page in use belongs to one page of one descriptor, and delivery
  // finds exactly that page.
  reg [RO_PAGES-1:0] page_busy_q;
  reg [RO_PAGES*DESC_W-1:0] page_desc_q;
  reg [RO_PAGES*CWPAGE_W-1:0] page_index_q;
  reg [RO_PAGES-1:0] page_freed;
  reg map_valid_q;
  reg [DESC_W-1:0] map_desc_q;
  reg [CWPAGE_W-1:0] map_page_q;

  always @* begin
    for (i = 0; i < RO_PAGES; i = i + 1) begin
      page_freed[i] = fin_valid && page_busy_q[i] && (page_desc_q[i*DESC_W+:DESC_W] == fin_desc);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      page_busy_q <= {RO_PAGES{1'b0}};
      map_valid_q <= 1'b0;
    end else begin
      page_busy_q <= page_busy_q & ~page_freed;
      if (dc_ro_wr_valid) page_busy_q[page_wr_phys] <= 1'b1;
      map_valid_q <= map_rd_valid;
    end
  end

  always @(posedge clk) begin
    if (dc_ro_wr_valid) begin
      page_desc_q[page_wr_phys*DESC_W+:DESC_W] <= dc_ro_wr_desc;
      page_index_q[page_wr_phys*CWPAGE_W+:CWPAGE_W] <= dc_ro_wr_page;
    end
    map_desc_q <= map_rd_desc;
    map_page_q <= map_rd_page;
  end

  page_single_owner :
  assert property (@(posedge clk) disable iff (!on)
      !dc_ro_wr_valid || ((page_wr_phys < RO_PAGES) && !page_busy_q[page_wr_phys]));

  page_lookup :
  assert property (@(posedge clk) disable iff (!on)
      !map_valid_q || (page_busy_q[map_rd_phys] &&
                       (page_desc_q[map_rd_phys*DESC_W+:DESC_W] == map_desc_q) &&
                       (page_index_q[map_rd_phys*CWPAGE_W+:CWPAGE_W] == map_page_q)));

  // progress
  // A complete descriptor whose predecessor has left is taken for delivery
  // within PROGRESS_CYCLES cycles in which the sink is ready. Cycles spent on
  // aborted records and discards are not counted, because aborts have no
  // bound in number.
  wire [RO_DESC-1:0] deliverable = desc_live & desc_done & ~desc_doomed & ~desc_blocked & ~desc_taken;
  wire counted = out_tready && !arec_valid && !discard_valid;
  reg [RO_DESC*WAIT_W-1:0] wait_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_q <= {(RO_DESC * WAIT_W) {1'b0}};
    end else begin
      for (i = 0; i < RO_DESC; i = i + 1) begin
        if (!deliverable[i]) wait_q[i*WAIT_W+:WAIT_W] <= {WAIT_W{1'b0}};
        else if (counted) wait_q[i*WAIT_W+:WAIT_W] <= wait_q[i*WAIT_W+:WAIT_W] + 1'b1;
      end
    end
  end

  genvar d;

  generate
    for (d = 0; d < RO_DESC; d = d + 1) begin : g_desc
      delivery_progress :
      assert property (@(posedge clk) disable iff (!on)
          wait_q[d*WAIT_W+:WAIT_W] < WAIT_W'(PROGRESS_CYCLES));
    end
  endgenerate

endmodule

bind nh_ro nh_ro_flow_sva #(
    .ZMAX(ZMAX)
) u_nh_ro_flow_sva (
    .clk                (clk),
    .rst_n              (rst_n),
    .sc_ro_alloc_valid  (sc_ro_alloc_valid),
    .sc_ro_alloc_pages  (sc_ro_alloc_pages),
    .ro_sc_next_desc    (ro_sc_next_desc),
    .ro_sc_pages_free   (ro_sc_pages_free),
    .dc_ro_wr_valid     (dc_ro_wr_valid),
    .dc_ro_wr_desc      (dc_ro_wr_desc),
    .dc_ro_wr_page      (dc_ro_wr_page),
    .out_tvalid         (out_tvalid),
    .out_tready         (out_tready),
    .out_tdata          (out_tdata),
    .out_tlast          (out_tlast),
    .out_tuser          (out_tuser),
    .out_tag            (u_out.out_tag_q),
    .ro_gs_release_valid(ro_gs_release_valid),
    .ro_gs_release_tag  (ro_gs_release_tag),
    .fin_valid          (fin_valid_s1),
    .fin_desc           (fin_desc_s1),
    .page_wr_phys       (u_pages.next_page_q),
    .map_rd_valid       (map_rd_valid),
    .map_rd_desc        (map_rd_desc),
    .map_rd_page        (map_rd_page),
    .map_rd_phys        (map_rd_phys),
    .desc_live          (desc_live_q),
    .desc_done          (desc_done_q),
    .desc_doomed        (desc_doomed_q),
    .desc_blocked       (desc_blocked_q),
    .desc_taken         (desc_taken_q),
    .arec_valid         (arec_valid),
    .discard_valid      (discard_valid_q)
);
