// Ingest. The cut splits the aligned payload into codewords, and four run
// sources place each word's information runs at once and its parity runs one
// cycle later, writing whole 64-position tiles into the slot memories.
// Complete slots are offered to the scheduler in allocation order, and the
// decoder loads admitted slots through the fill path that restores punctured
// and shortened positions.
module nh_ig #(
    parameter ZMAX = 64
) (
    clk,
    rst_n,
    co_ig_valid,
    co_ig_llr,
    co_ig_tag,
    co_ig_first,
    co_ig_last,
    co_ig_ctx,
    gs_tag_aborted,
    ig_gs_overflow_valid,
    ig_gs_overflow_tag,
    ig_sc_head_valid,
    ig_sc_head_slot,
    ig_sc_head_cwd,
    sc_ig_admit,
    ig_sc_level,
    dc_ig_rd_valid,
    dc_ig_rd_slot,
    dc_ig_rd_word,
    ig_dc_rd_valid,
    ig_dc_rd_data,
    dc_ig_release_valid,
    dc_ig_release_slot,
    ig_slot_busy,
    ig_slot_tags
);

  `include "nh_defs.vh"

  localparam SEGMENTS = 2;
  localparam SOURCES = 4;
  localparam STATE_W = 2;
  localparam POS_LOG = ZLOG_MAX + 2;
  localparam POS_W = POS_LOG + IWORD_W;
  localparam TILE_W = 64 * LLR_W;
  localparam GROUP_W = POS_W - 6;
  localparam COLUMNS = ING_POS / 64;
  localparam WINDOW_TILES = 4;

  // Sources 0 and 2 take the information runs of segments 0 and 1, sources
  // 1 and 3 their parity runs.
  localparam P0 = 1;
  localparam P1 = 3;

  input wire clk;
  input wire rst_n;
  input wire co_ig_valid;
  input wire [WORD_W-1:0] co_ig_llr;
  input wire [TAG_W-1:0] co_ig_tag;
  input wire co_ig_first;
  input wire co_ig_last;
  input wire [CTX_W-1:0] co_ig_ctx;
  input wire [BT_DEPTH-1:0] gs_tag_aborted;
  output wire ig_gs_overflow_valid;
  output wire [TAG_W-1:0] ig_gs_overflow_tag;
  output wire ig_sc_head_valid;
  output wire [ISLOT_W-1:0] ig_sc_head_slot;
  output wire [CWD_W-1:0] ig_sc_head_cwd;
  input wire sc_ig_admit;
  output wire [LEVEL_W-1:0] ig_sc_level;
  input wire dc_ig_rd_valid;
  input wire [ISLOT_W-1:0] dc_ig_rd_slot;
  input wire [IWORD_W-1:0] dc_ig_rd_word;
  output wire ig_dc_rd_valid;
  output wire [ING_RAM_W-1:0] ig_dc_rd_data;
  input wire dc_ig_release_valid;
  input wire [ISLOT_W-1:0] dc_ig_release_slot;
  output wire [ING_SLOTS-1:0] ig_slot_busy;
  output wire [ING_SLOTS*TAG_W-1:0] ig_slot_tags;

  // cut
  wire [ING_SLOTS-1:0] ig_slot_free;
  wire [1:0] ig_alloc_valid;
  wire [ISLOT_W-1:0] ig_alloc_slot0;
  wire [ISLOT_W-1:0] ig_alloc_slot1;
  wire [CWD_W-1:0] ig_alloc_cwd0;
  wire [CWD_W-1:0] ig_alloc_cwd1;
  wire [SEGMENTS-1:0] ig_cmd_valid;
  wire [SEGMENTS-1:0] ig_cmd_fresh;
  wire [SEGMENTS*ISLOT_W-1:0] ig_cmd_slot;
  wire [TAG_W-1:0] ig_cmd_tag;
  wire [SEGMENTS*LANE_W-1:0] ig_cmd_info_len;
  wire [SEGMENTS*LANE_W-1:0] ig_cmd_info_lane;
  wire [SEGMENTS*POS_W-1:0] ig_cmd_info_pos;
  wire [SEGMENTS*LANE_W-1:0] ig_cmd_par_len;
  wire [SEGMENTS*LANE_W-1:0] ig_cmd_par_lane;
  wire [SEGMENTS*POS_W-1:0] ig_cmd_par_pos;
  wire [SEGMENTS-1:0] ig_cmd_info_done;
  wire [SEGMENTS-1:0] ig_cmd_gap_shared;
  wire [SEGMENTS-1:0] ig_cmd_cw_done;
  wire [WORD_W-1:0] ig_cmd_llr;

  nh_ig_cut #(
      .ZMAX(ZMAX)
  ) u_cut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .co_ig_valid         (co_ig_valid),
      .co_ig_llr           (co_ig_llr),
      .co_ig_tag           (co_ig_tag),
      .co_ig_first         (co_ig_first),
      .co_ig_last          (co_ig_last),
      .co_ig_ctx           (co_ig_ctx),
      .gs_tag_aborted      (gs_tag_aborted),
      .ig_slot_free        (ig_slot_free),
      .ig_alloc_valid      (ig_alloc_valid),
      .ig_alloc_slot0      (ig_alloc_slot0),
      .ig_alloc_slot1      (ig_alloc_slot1),
      .ig_alloc_cwd0       (ig_alloc_cwd0),
      .ig_alloc_cwd1       (ig_alloc_cwd1),
      .ig_gs_overflow_valid(ig_gs_overflow_valid),
      .ig_gs_overflow_tag  (ig_gs_overflow_tag),
      .ig_cmd_valid        (ig_cmd_valid),
      .ig_cmd_fresh        (ig_cmd_fresh),
      .ig_cmd_slot         (ig_cmd_slot),
      .ig_cmd_tag          (ig_cmd_tag),
      .ig_cmd_info_len     (ig_cmd_info_len),
      .ig_cmd_info_lane    (ig_cmd_info_lane),
      .ig_cmd_info_pos     (ig_cmd_info_pos),
      .ig_cmd_par_len      (ig_cmd_par_len),
      .ig_cmd_par_lane     (ig_cmd_par_lane),
      .ig_cmd_par_pos      (ig_cmd_par_pos),
      .ig_cmd_info_done    (ig_cmd_info_done),
      .ig_cmd_gap_shared   (ig_cmd_gap_shared),
      .ig_cmd_cw_done      (ig_cmd_cw_done),
      .ig_cmd_llr          (ig_cmd_llr)
  );

  // Runs of length 0 are no runs. They select no slot and leave the open tile
  // alone, because the other source of the same codeword may hold it.
  wire [SEGMENTS-1:0] info_run;
  wire [SEGMENTS-1:0] par_run;
  wire [SEGMENTS-1:0] par_fresh;
  wire [SEGMENTS-1:0] info_ends;

  genvar g;
  generate
    for (g = 0; g < SEGMENTS; g = g + 1) begin : g_segment
      wire info_empty = ig_cmd_info_len[g*LANE_W+:LANE_W] == {LANE_W{1'b0}};
      wire par_empty = ig_cmd_par_len[g*LANE_W+:LANE_W] == {LANE_W{1'b0}};

      assign info_run[g]  = ig_cmd_valid[g] && !info_empty;
      assign par_run[g]   = ig_cmd_valid[g] && !par_empty;
      assign par_fresh[g] = ig_cmd_fresh[g] && info_empty;
      assign info_ends[g] = ig_cmd_info_done[g] && !ig_cmd_gap_shared[g];
    end
  endgenerate

  // Parity runs wait one word, so that the sources of a cycle are the
  // information runs of one word and the parity runs of the word before.
  reg [SEGMENTS-1:0] ig_par_valid_q;
  reg [SEGMENTS-1:0] ig_par_fresh_q;
  reg [SEGMENTS*ISLOT_W-1:0] ig_par_slot_q;
  reg [TAG_W-1:0] ig_par_tag_q;
  reg [SEGMENTS*LANE_W-1:0] ig_par_len_q;
  reg [SEGMENTS*LANE_W-1:0] ig_par_lane_q;
  reg [SEGMENTS*POS_W-1:0] ig_par_pos_q;
  reg [SEGMENTS-1:0] ig_par_cw_done_q;
  reg [WORD_W-1:0] ig_par_llr_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) ig_par_valid_q <= {SEGMENTS{1'b0}};
    else ig_par_valid_q <= par_run & {SEGMENTS{!gs_tag_aborted[ig_cmd_tag]}};
  end

  always @(posedge clk) begin
    if (|par_run) begin
      ig_par_fresh_q <= par_fresh;
      ig_par_slot_q <= ig_cmd_slot;
      ig_par_tag_q <= ig_cmd_tag;
      ig_par_len_q <= ig_cmd_par_len;
      ig_par_lane_q <= ig_cmd_par_lane;
      ig_par_pos_q <= ig_cmd_par_pos;
      ig_par_cw_done_q <= ig_cmd_cw_done;
      ig_par_llr_q <= ig_cmd_llr;
    end
  end

  // run sources
  wire [SOURCES-1:0] run_valid;
  wire [SOURCES-1:0] run_fresh;
  wire [SOURCES*ISLOT_W-1:0] run_slot;
  wire [SOURCES*TAG_W-1:0] run_tag;
  wire [SOURCES*LANE_W-1:0] run_len;
  wire [SOURCES*LANE_W-1:0] run_lane;
  wire [SOURCES*POS_W-1:0] run_pos;
  wire [SOURCES-1:0] run_ends;
  wire [SOURCES-1:0] run_cw_done;
  wire [SOURCES*WORD_W-1:0] run_llr;

  generate
    for (g = 0; g < SEGMENTS; g = g + 1) begin : g_runs
      localparam INFO = 2 * g;
      localparam PAR = 2 * g + 1;

      assign run_valid[INFO] = info_run[g];
      assign run_fresh[INFO] = ig_cmd_fresh[g];
      assign run_slot[INFO*ISLOT_W+:ISLOT_W] = ig_cmd_slot[g*ISLOT_W+:ISLOT_W];
      assign run_tag[INFO*TAG_W+:TAG_W] = ig_cmd_tag;
      assign run_len[INFO*LANE_W+:LANE_W] = ig_cmd_info_len[g*LANE_W+:LANE_W];
      assign run_lane[INFO*LANE_W+:LANE_W] = ig_cmd_info_lane[g*LANE_W+:LANE_W];
      assign run_pos[INFO*POS_W+:POS_W] = ig_cmd_info_pos[g*POS_W+:POS_W];
      assign run_ends[INFO] = info_ends[g];
      assign run_cw_done[INFO] = 1'b0;
      assign run_llr[INFO*WORD_W+:WORD_W] = ig_cmd_llr;

      assign run_valid[PAR] = ig_par_valid_q[g];
      assign run_fresh[PAR] = ig_par_fresh_q[g];
      assign run_slot[PAR*ISLOT_W+:ISLOT_W] = ig_par_slot_q[g*ISLOT_W+:ISLOT_W];
      assign run_tag[PAR*TAG_W+:TAG_W] = ig_par_tag_q;
      assign run_len[PAR*LANE_W+:LANE_W] = ig_par_len_q[g*LANE_W+:LANE_W];
      assign run_lane[PAR*LANE_W+:LANE_W] = ig_par_lane_q[g*LANE_W+:LANE_W];
      assign run_pos[PAR*POS_W+:POS_W] = ig_par_pos_q[g*POS_W+:POS_W];
      assign run_ends[PAR] = ig_par_cw_done_q[g];
      assign run_cw_done[PAR] = ig_par_cw_done_q[g];
      assign run_llr[PAR*WORD_W+:WORD_W] = ig_par_llr_q;
    end
  endgenerate

  wire [SOURCES-1:0] ig_open_valid;
  wire [SOURCES*ISLOT_W-1:0] ig_open_slot;
  wire [SOURCES-1:0] ig_open_merge;
  wire [SOURCES*GROUP_W-1:0] ig_open_first;
  wire [SOURCES-1:0] ig_open_hit;
  wire [SOURCES*GROUP_W-1:0] ig_open_rtile;
  wire [SOURCES*TILE_W-1:0] ig_open_rdata;
  wire [SOURCES-1:0] ig_open_keep;
  wire [SOURCES*GROUP_W-1:0] ig_open_tile;
  wire [SOURCES*TILE_W-1:0] ig_open_wdata;
  wire [SOURCES-1:0] ig_tile_valid;
  wire [SOURCES*ISLOT_W-1:0] ig_tile_slot;
  wire [SOURCES*GROUP_W-1:0] ig_tile_first;
  wire [SOURCES*WINDOW_TILES-1:0] ig_tile_mask;
  wire [SOURCES-1:0] ig_tile_done;
  wire [SOURCES*WINDOW_TILES*TILE_W-1:0] ig_tile_data;

  generate
    for (g = 0; g < SOURCES; g = g + 1) begin : g_source
      nh_ig_place #(
          .ZMAX(ZMAX)
      ) u_place (
          .clk           (clk),
          .rst_n         (rst_n),
          .ig_run_valid  (run_valid[g]),
          .ig_run_fresh  (run_fresh[g]),
          .ig_run_slot   (run_slot[g*ISLOT_W+:ISLOT_W]),
          .ig_run_tag    (run_tag[g*TAG_W+:TAG_W]),
          .ig_run_len    (run_len[g*LANE_W+:LANE_W]),
          .ig_run_lane   (run_lane[g*LANE_W+:LANE_W]),
          .ig_run_pos    (run_pos[g*POS_W+:POS_W]),
          .ig_run_ends   (run_ends[g]),
          .ig_run_cw_done(run_cw_done[g]),
          .ig_run_llr    (run_llr[g*WORD_W+:WORD_W]),
          .gs_tag_aborted(gs_tag_aborted),
          .ig_open_valid (ig_open_valid[g]),
          .ig_open_slot  (ig_open_slot[g*ISLOT_W+:ISLOT_W]),
          .ig_open_merge (ig_open_merge[g]),
          .ig_open_first (ig_open_first[g*GROUP_W+:GROUP_W]),
          .ig_open_hit   (ig_open_hit[g]),
          .ig_open_rdata (ig_open_rdata[g*TILE_W+:TILE_W]),
          .ig_open_keep  (ig_open_keep[g]),
          .ig_open_tile  (ig_open_tile[g*GROUP_W+:GROUP_W]),
          .ig_open_wdata (ig_open_wdata[g*TILE_W+:TILE_W]),
          .ig_tile_valid (ig_tile_valid[g]),
          .ig_tile_slot  (ig_tile_slot[g*ISLOT_W+:ISLOT_W]),
          .ig_tile_first (ig_tile_first[g*GROUP_W+:GROUP_W]),
          .ig_tile_mask  (ig_tile_mask[g*WINDOW_TILES+:WINDOW_TILES]),
          .ig_tile_done  (ig_tile_done[g]),
          .ig_tile_data  (ig_tile_data[g*WINDOW_TILES*TILE_W+:WINDOW_TILES*TILE_W])
      );
    end
  endgenerate

  // open tiles
  nh_ig_open #(
      .ZMAX   (ZMAX),
      .SOURCES(SOURCES)
  ) u_open (
      .clk          (clk),
      .rst_n        (rst_n),
      .ig_open_valid(ig_open_valid),
      .ig_open_slot (ig_open_slot),
      .ig_open_keep (ig_open_keep),
      .ig_open_tile (ig_open_tile),
      .ig_open_wdata(ig_open_wdata),
      .ig_open_hit  (ig_open_hit),
      .ig_open_rtile(ig_open_rtile),
      .ig_open_rdata(ig_open_rdata)
  );

  // slot states
  wire [ING_SLOTS*STATE_W-1:0] ig_slot_state;
  wire [ING_SLOTS*CWD_W-1:0] ig_slot_cwd;
  wire [SEGMENTS-1:0] ig_done_valid = {ig_tile_valid[P1] && ig_tile_done[P1],
      ig_tile_valid[P0] && ig_tile_done[P0]};
  wire [SEGMENTS*ISLOT_W-1:0] ig_done_slot = {ig_tile_slot[P1*ISLOT_W+:ISLOT_W],
      ig_tile_slot[P0*ISLOT_W+:ISLOT_W]};

  nh_ig_slots #(
      .ZMAX(ZMAX)
  ) u_slots (
      .clk                (clk),
      .rst_n              (rst_n),
      .ig_alloc_valid     (ig_alloc_valid),
      .ig_alloc_slot0     (ig_alloc_slot0),
      .ig_alloc_slot1     (ig_alloc_slot1),
      .ig_alloc_cwd0      (ig_alloc_cwd0),
      .ig_alloc_cwd1      (ig_alloc_cwd1),
      .ig_done_valid      (ig_done_valid),
      .ig_done_slot       (ig_done_slot),
      .gs_tag_aborted     (gs_tag_aborted),
      .sc_ig_admit        (sc_ig_admit),
      .dc_ig_release_valid(dc_ig_release_valid),
      .dc_ig_release_slot (dc_ig_release_slot),
      .ig_slot_free       (ig_slot_free),
      .ig_slot_state      (ig_slot_state),
      .ig_slot_cwd        (ig_slot_cwd),
      .ig_sc_head_valid   (ig_sc_head_valid),
      .ig_sc_head_slot    (ig_sc_head_slot),
      .ig_sc_head_cwd     (ig_sc_head_cwd),
      .ig_sc_level        (ig_sc_level),
      .ig_slot_busy       (ig_slot_busy),
      .ig_slot_tags       (ig_slot_tags)
  );

  // slot memories
  wire [ING_SLOTS*COLUMNS-1:0] ram_ce;
  wire [ING_SLOTS*COLUMNS-1:0] ram_we;
  wire [ING_SLOTS*COLUMNS*IWORD_W-1:0] ram_addr;
  wire [ING_SLOTS*ING_RAM_W-1:0] ram_wdata;
  wire [ING_SLOTS*ING_RAM_W-1:0] ram_rdata;

  nh_ig_write #(
      .ZMAX   (ZMAX),
      .SOURCES(SOURCES)
  ) u_write (
      .ig_tile_valid (ig_tile_valid),
      .ig_tile_slot  (ig_tile_slot),
      .ig_tile_first (ig_tile_first),
      .ig_tile_mask  (ig_tile_mask),
      .ig_tile_data  (ig_tile_data),
      .dc_ig_rd_valid(dc_ig_rd_valid),
      .dc_ig_rd_slot (dc_ig_rd_slot),
      .dc_ig_rd_word (dc_ig_rd_word),
      .ig_ram_ce     (ram_ce),
      .ig_ram_we     (ram_we),
      .ig_ram_addr   (ram_addr),
      .ig_ram_wdata  (ram_wdata)
  );

  genvar s;
  generate
    for (s = 0; s < ING_SLOTS; s = s + 1) begin : g_slot
      nh_ram_sp_tiled #(
          .DEPTH  (ING_DEPTH),
          .COLUMNS(COLUMNS)
      ) u_ram (
          .clk  (clk),
          .ce   (ram_ce[s*COLUMNS+:COLUMNS]),
          .we   (ram_we[s*COLUMNS+:COLUMNS]),
          .addr (ram_addr[s*COLUMNS*IWORD_W+:COLUMNS*IWORD_W]),
          .wdata(ram_wdata[s*ING_RAM_W+:ING_RAM_W]),
          .rdata(ram_rdata[s*ING_RAM_W+:ING_RAM_W])
      );
    end
  endgenerate

  // load path
  nh_ig_rd #(
      .ZMAX(ZMAX)
  ) u_rd (
      .clk           (clk),
      .rst_n         (rst_n),
      .dc_ig_rd_valid(dc_ig_rd_valid),
      .dc_ig_rd_slot (dc_ig_rd_slot),
      .dc_ig_rd_word (dc_ig_rd_word),
      .ig_slot_cwd   (ig_slot_cwd),
      .ig_ram_rdata  (ram_rdata),
      .ig_dc_rd_valid(ig_dc_rd_valid),
      .ig_dc_rd_data (ig_dc_rd_data)
  );

endmodule
