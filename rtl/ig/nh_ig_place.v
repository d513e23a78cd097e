// One run source of the ingest write path. A run of lanes is rotated into a
// window of four 64-position tiles that starts at the tile of its first
// position, and tile 0 is merged with the slot's open tile. Every tile the
// run completes leaves in the next stage with its write enable, and an
// incomplete last tile goes back to the open tile register instead.
module nh_ig_place #(
    parameter ZMAX = 64
) (
    clk,
    rst_n,
    ig_run_valid,
    ig_run_fresh,
    ig_run_slot,
    ig_run_tag,
    ig_run_len,
    ig_run_lane,
    ig_run_pos,
    ig_run_ends,
    ig_run_cw_done,
    ig_run_llr,
    gs_tag_aborted,
    ig_open_valid,
    ig_open_slot,
    ig_open_merge,
    ig_open_first,
    ig_open_hit,
    ig_open_rdata,
    ig_open_keep,
    ig_open_tile,
    ig_open_wdata,
    ig_tile_valid,
    ig_tile_slot,
    ig_tile_first,
    ig_tile_mask,
    ig_tile_done,
    ig_tile_data
);

  `include "nh_defs.vh"

  localparam POS_LOG = ZLOG_MAX + 2;
  localparam POS_W = POS_LOG + IWORD_W;
  localparam TILE_LOG = 6;
  localparam TILE_POS = 64;
  localparam TILE_W = TILE_POS * LLR_W;
  localparam GROUP_W = POS_W - TILE_LOG;
  localparam WINDOW_TILES = 4;
  localparam WINDOW_LOG = 8;
  localparam WINDOW = 256;
  localparam LOW_LOG = 4;
  localparam HIGH_LOG = WINDOW_LOG - LOW_LOG;
  localparam MID = LANES + (1 << LOW_LOG) - 1;

  input wire clk;
  input wire rst_n;
  input wire ig_run_valid;
  input wire ig_run_fresh;
  input wire [ISLOT_W-1:0] ig_run_slot;
  input wire [TAG_W-1:0] ig_run_tag;
  input wire [LANE_W-1:0] ig_run_len;
  input wire [LANE_W-1:0] ig_run_lane;
  input wire [POS_W-1:0] ig_run_pos;
  input wire ig_run_ends;
  input wire ig_run_cw_done;
  input wire [WORD_W-1:0] ig_run_llr;
  input wire [BT_DEPTH-1:0] gs_tag_aborted;
  output wire ig_open_valid;
  output wire [ISLOT_W-1:0] ig_open_slot;
  output wire ig_open_merge;
  output wire [GROUP_W-1:0] ig_open_first;
  input wire ig_open_hit;
  input wire [TILE_W-1:0] ig_open_rdata;
  output wire ig_open_keep;
  output wire [GROUP_W-1:0] ig_open_tile;
  output wire [TILE_W-1:0] ig_open_wdata;
  output reg ig_tile_valid;
  output reg [ISLOT_W-1:0] ig_tile_slot;
  output reg [GROUP_W-1:0] ig_tile_first;
  output reg [WINDOW_TILES-1:0] ig_tile_mask;
  output reg ig_tile_done;
  output reg [WINDOW_TILES*TILE_W-1:0] ig_tile_data;

  integer i;
  genvar k;

  // lane mask
  wire [LANE_W:0] lane_end = {1'b0, ig_run_lane} + {1'b0, ig_run_len};
  reg [WORD_W-1:0] run_lanes;

  always @* begin
    for (i = 0; i < LANES; i = i + 1) begin
      if (i >= ig_run_lane && i < lane_end) run_lanes[i*LLR_W+:LLR_W] = ig_run_llr[i*LLR_W+:LLR_W];
      else run_lanes[i*LLR_W+:LLR_W] = {LLR_W{1'b0}};
    end
  end

  // Lane i lands on window offset (i + q mod 64 - l) mod 256. The run ends at
  // offset q mod 64 + len, at most 207, so it never wraps onto itself.
  wire [WINDOW_LOG-1:0] tile_offset = {{(WINDOW_LOG - TILE_LOG) {1'b0}}, ig_run_pos[TILE_LOG-1:0]};
  wire [WINDOW_LOG-1:0] shift = tile_offset - ig_run_lane;
  wire [WINDOW_LOG-1:0] window_end = tile_offset + ig_run_len;
  wire tile_filled = window_end[TILE_LOG-1:0] == {TILE_LOG{1'b0}};
  wire [1:0] last_tile = window_end[WINDOW_LOG-1:TILE_LOG] - {1'b0, tile_filled};

  // low shift stages
  wire [MID*LLR_W-1:0] low_stage[0:LOW_LOG];

  assign low_stage[0] = {{((MID - LANES) * LLR_W) {1'b0}}, run_lanes};

  generate
    for (k = 0; k < LOW_LOG; k = k + 1) begin : g_low
      assign low_stage[k+1] = shift[k] ?
          {low_stage[k][(MID-(1<<k))*LLR_W-1:0], {((1 << k) * LLR_W) {1'b0}}} : low_stage[k];
    end
  endgenerate

  // s3 to s4
  reg ig_valid_s4;
  reg ig_fresh_s4;
  reg [ISLOT_W-1:0] ig_slot_s4;
  reg [TAG_W-1:0] ig_tag_s4;
  reg [GROUP_W-1:0] ig_first_s4;
  reg [1:0] ig_last_s4;
  reg ig_complete_s4;
  reg ig_cw_done_s4;
  reg [HIGH_LOG-1:0] ig_high_s4;
  reg [MID*LLR_W-1:0] ig_low_s4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) ig_valid_s4 <= 1'b0;
    else ig_valid_s4 <= ig_run_valid && !gs_tag_aborted[ig_run_tag];
  end

  always @(posedge clk) begin
    if (ig_run_valid) begin
      ig_fresh_s4 <= ig_run_fresh;
      ig_slot_s4 <= ig_run_slot;
      ig_tag_s4 <= ig_run_tag;
      ig_first_s4 <= ig_run_pos[POS_W-1:TILE_LOG];
      ig_last_s4 <= last_tile;
      ig_complete_s4 <= tile_filled || ig_run_ends;
      ig_cw_done_s4 <= ig_run_cw_done;
      ig_high_s4 <= shift[WINDOW_LOG-1:LOW_LOG];
      ig_low_s4 <= low_stage[LOW_LOG];
    end
  end

  // high rotate stages
  wire [WINDOW*LLR_W-1:0] high_stage[0:HIGH_LOG];

  assign high_stage[0] = {{((WINDOW - MID) * LLR_W) {1'b0}}, ig_low_s4};

  generate
    for (k = 0; k < HIGH_LOG; k = k + 1) begin : g_high
      localparam STEP = (1 << (LOW_LOG + k)) * LLR_W;
      assign high_stage[k+1] = ig_high_s4[k] ?
          {high_stage[k][WINDOW*LLR_W-STEP-1:0], high_stage[k][WINDOW*LLR_W-1:WINDOW*LLR_W-STEP]} :
          high_stage[k];
    end
  endgenerate

  // merge with the open tile
  wire merge = ig_valid_s4 && !ig_fresh_s4 && ig_open_hit;
  wire [WINDOW*LLR_W-1:0] window = high_stage[HIGH_LOG] |
      {{((WINDOW - TILE_POS) * LLR_W) {1'b0}}, merge ? ig_open_rdata : {TILE_W{1'b0}}};

  // every tile before the last, and the last when it is complete
  wire [WINDOW_TILES-1:0] through_last = 4'b1111 >> (2'd3 - ig_last_s4);
  wire [WINDOW_TILES-1:0] mask = ig_complete_s4 ? through_last : through_last >> 1;

  assign ig_open_valid = ig_valid_s4;
  assign ig_open_slot = ig_slot_s4;
  assign ig_open_merge = merge;
  assign ig_open_first = ig_first_s4;
  assign ig_open_keep = !ig_complete_s4;
  assign ig_open_tile = ig_first_s4 + {{(GROUP_W - 2) {1'b0}}, ig_last_s4};
  assign ig_open_wdata = window[ig_last_s4*TILE_W+:TILE_W];

  // s4 to s5
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) ig_tile_valid <= 1'b0;
    else ig_tile_valid <= ig_valid_s4 && !gs_tag_aborted[ig_tag_s4];
  end

  always @(posedge clk) begin
    if (ig_valid_s4) begin
      ig_tile_slot  <= ig_slot_s4;
      ig_tile_first <= ig_first_s4;
      ig_tile_mask  <= mask;
      ig_tile_done  <= ig_cw_done_s4;
      ig_tile_data  <= window;
    end
  end

endmodule
