// Reorder proof: nh_ro, its bound checker and a model of the promises of the
// scheduler, decoder, sequencer and sink
module nh_ro_fv #(
    parameter ZMAX = 64
) (
    clk,
    rst_n,
    sc_ro_alloc_valid,
    sc_ro_alloc_cwd,
    sc_ro_alloc_pages,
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
    ig_slot_busy,
    ig_slot_tags,
    gs_ro_rd_onu,
    gs_ro_rd_cause,
    gs_ro_rd_cslot,
    count_init,
    out_tready
);

  `include "nh_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire sc_ro_alloc_valid;
  input wire [CWD_W-1:0] sc_ro_alloc_cwd;
  input wire [CWPAGE_W:0] sc_ro_alloc_pages;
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
  input wire [ING_SLOTS-1:0] ig_slot_busy;
  input wire [ING_SLOTS*TAG_W-1:0] ig_slot_tags;
  input wire [ONU_W-1:0] gs_ro_rd_onu;
  input wire [CAUSE_W-1:0] gs_ro_rd_cause;
  input wire [CSLOT_W-1:0] gs_ro_rd_cslot;
  input wire [BT_DEPTH*IDX_W-1:0] count_init;
  input wire out_tready;

  wire ro_sc_desc_avail;
  wire [DESC_W-1:0] ro_sc_next_desc;
  wire [PCNT_W-1:0] ro_sc_pages_free;
  wire [TAG_W-1:0] ro_gs_rd_tag;
  wire ro_gs_release_valid;
  wire [TAG_W-1:0] ro_gs_release_tag;
  wire out_tvalid;
  wire [OUT_W-1:0] out_tdata;
  wire [KEEP_W-1:0] out_tkeep;
  wire out_tlast;
  wire out_tuser;
  wire ro_rg_rec_valid;
  wire [OUT_W-1:0] ro_rg_rec;

  // sequencer model
  // Each tag has a codeword count of at least one, taken in the reset cycle
  // and kept for the whole proof. The aborted map follows the broadcast one
  // cycle later and clears with the release, as in the sequencer, and the
  // table read has one cycle of latency.
  reg started_q = 1'b0;
  reg [BT_DEPTH*IDX_W-1:0] count_c;
  reg [BT_DEPTH-1:0] count_zero;
  integer t;

  always @(posedge clk) begin
    started_q <= 1'b1;
    if (!started_q) count_c <= count_init;
  end

  always @* begin
    for (t = 0; t < BT_DEPTH; t = t + 1) count_zero[t] = (count_c[t*IDX_W+:IDX_W] == 0);
  end

  always @* begin
    if (started_q) assume (count_zero == 0);
  end

  reg [BT_DEPTH-1:0] gs_tag_aborted;
  reg [BT_DEPTH-1:0] aborted_before_q;
  reg [IDX_W-1:0] gs_ro_rd_count;
  reg [BURST_W-1:0] gs_ro_rd_burst;

  wire [BT_DEPTH-1:0] one = {{(BT_DEPTH - 1) {1'b0}}, 1'b1};
  wire [BT_DEPTH-1:0] abort_hot = gs_abort_valid ? (one << gs_abort_tag) : {BT_DEPTH{1'b0}};
  wire [BT_DEPTH-1:0] release_hot = ro_gs_release_valid ? (one << ro_gs_release_tag) :
                                                          {BT_DEPTH{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gs_tag_aborted   <= {BT_DEPTH{1'b0}};
      aborted_before_q <= {BT_DEPTH{1'b0}};
    end else begin
      gs_tag_aborted   <= (gs_tag_aborted | abort_hot) & ~release_hot;
      aborted_before_q <= gs_tag_aborted;
    end
  end

  always @(posedge clk) begin
    gs_ro_rd_count <= count_c[ro_gs_rd_tag*IDX_W+:IDX_W];
    gs_ro_rd_burst <= ro_gs_rd_tag;
  end

  nh_ro #(
      .ZMAX(ZMAX)
  ) u_ro (
      .clk                 (clk),
      .rst_n               (rst_n),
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

  // reset in the first cycle only
  always @* begin
    if (!started_q)
      assume (!rst_n);
      else assume (rst_n);
  end

  // bursts
  // Codewords of a burst reach reorder in index order, from 0 up to its
  // count, and a burst is aborted at most once before its release.
  reg [BT_DEPTH*IDX_W-1:0] admitted_q;
  reg [BT_DEPTH-1:0] abort_seen_q;

  wire [TAG_W-1:0] alloc_tag = sc_ro_alloc_cwd[CWD_TAG_LSB+:TAG_W];
  wire [IDX_W-1:0] alloc_index = sc_ro_alloc_cwd[CWD_IDX_LSB+:IDX_W];
  wire [IDX_W-1:0] alloc_count = count_c[alloc_tag*IDX_W+:IDX_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      admitted_q   <= {(BT_DEPTH * IDX_W) {1'b0}};
      abort_seen_q <= {BT_DEPTH{1'b0}};
    end else begin
      abort_seen_q <= (abort_seen_q | abort_hot) & ~release_hot;
      if (ro_gs_release_valid) admitted_q[ro_gs_release_tag*IDX_W+:IDX_W] <= {IDX_W{1'b0}};
      if (sc_ro_alloc_valid) admitted_q[alloc_tag*IDX_W+:IDX_W] <= alloc_index + 1'b1;
    end
  end

  always @* begin
    if (sc_ro_alloc_valid) begin
      assume (alloc_index == admitted_q[alloc_tag*IDX_W+:IDX_W]);
      assume (alloc_index < alloc_count);
      assume (sc_ro_alloc_cwd[CWD_LAST_LSB] == (alloc_index == alloc_count - 1'b1));
    end
    if (gs_abort_valid) assume (!abort_seen_q[gs_abort_tag]);
  end

  // scheduler
  // Admission needs a descriptor, the page count and a tag that was not
  // aborted in the decision cycle, and comes at most every second cycle.
  reg alloc_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) alloc_q <= 1'b0;
    else alloc_q <= sc_ro_alloc_valid;
  end

  always @* begin
    if (sc_ro_alloc_valid) begin
      assume (ro_sc_desc_avail);
      assume (!alloc_q);
      assume (sc_ro_alloc_pages != 0);
      assume ({{(PCNT_W - CWPAGE_W - 1) {1'b0}}, sc_ro_alloc_pages} <= ro_sc_pages_free);
      assume (!aborted_before_q[alloc_tag]);
    end
  end

  // decoder
  // A descriptor is loaded at least two cycles after admission, writes each
  // of its reserved pages once, all of them unless it is aborted, and
  // completes once. It completes as aborted only when its burst is aborted.
  reg [RO_DESC-1:0] loading_q;
  reg [RO_DESC-1:0] loaded_q;
  reg [RO_DESC*(CWPAGE_W+1)-1:0] pages_q;
  reg [RO_DESC*(1<<CWPAGE_W)-1:0] written_q;
  reg [RO_DESC*TAG_W-1:0] desc_tag_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loading_q <= {RO_DESC{1'b0}};
      loaded_q  <= {RO_DESC{1'b0}};
      written_q <= {(RO_DESC * (1 << CWPAGE_W)) {1'b0}};
    end else begin
      loading_q <= {RO_DESC{sc_ro_alloc_valid}} & ({{(RO_DESC - 1) {1'b0}}, 1'b1} << ro_sc_next_desc);
      loaded_q <= loaded_q | loading_q;
      if (sc_ro_alloc_valid) begin
        written_q[ro_sc_next_desc*(1<<CWPAGE_W)+:(1<<CWPAGE_W)] <= {(1 << CWPAGE_W) {1'b0}};
      end
      if (dc_ro_wr_valid) written_q[dc_ro_wr_desc*(1<<CWPAGE_W)+dc_ro_wr_page] <= 1'b1;
      if (dc_ro_done_valid) loaded_q[dc_ro_done_desc] <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (sc_ro_alloc_valid) begin
      pages_q[ro_sc_next_desc*(CWPAGE_W+1)+:CWPAGE_W+1] <= sc_ro_alloc_pages;
      desc_tag_q[ro_sc_next_desc*TAG_W+:TAG_W] <= alloc_tag;
    end
  end

  always @* begin
    if (dc_ro_wr_valid) begin
      assume (loaded_q[dc_ro_wr_desc]);
      assume ({1'b0, dc_ro_wr_page} < pages_q[dc_ro_wr_desc*(CWPAGE_W+1)+:CWPAGE_W+1]);
      assume (!written_q[dc_ro_wr_desc*(1<<CWPAGE_W)+dc_ro_wr_page]);
    end
    if (dc_ro_done_valid) begin
      assume (loaded_q[dc_ro_done_desc]);
      assume (!dc_ro_done_aborted || gs_tag_aborted[desc_tag_q[dc_ro_done_desc*TAG_W+:TAG_W]]);
      assume (dc_ro_done_aborted || (written_q[dc_ro_done_desc*(1<<CWPAGE_W)+:(1<<CWPAGE_W)] ==
              ~({(1 << CWPAGE_W) {1'b1}} << pages_q[dc_ro_done_desc*(CWPAGE_W+1)+:CWPAGE_W+1])));
      assume (!(dc_ro_wr_valid && (dc_ro_wr_desc == dc_ro_done_desc)));
    end
  end

  // reachable cases, so that the assumptions above leave room for traffic
  reg  admitted_any_q;
  wire record_fire = out_tvalid && out_tready && out_tuser;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) admitted_any_q <= 1'b0;
    else if (sc_ro_alloc_valid) admitted_any_q <= 1'b1;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      cover (admitted_any_q && sc_ro_alloc_valid && (alloc_index == 1));
      cover (record_fire && (out_tdata[REC_IDX_LSB+:IDX_W] == 1) && !out_tdata[REC_ABORTED_BIT]);
      cover (record_fire && out_tdata[REC_ABORTED_BIT]);
      cover (out_tvalid && out_tready && !out_tuser && out_tlast);
      cover (ro_gs_release_valid);
    end
  end

endmodule
