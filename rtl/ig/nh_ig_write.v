// Slot memory ports of ingest. Each source's window of four tiles moves onto
// the columns it covers, tile k to column (g0 + k) mod TPW at RAM word
// (g0 + k) div TPW, and every slot column takes the tile of the one source
// that names its slot. Reads of the load path use the same ports, and they
// never meet a write because only admitted slots are read.
module nh_ig_write #(
    parameter ZMAX = 64,
    parameter SOURCES = 4
) (
    ig_tile_valid,
    ig_tile_slot,
    ig_tile_first,
    ig_tile_mask,
    ig_tile_data,
    dc_ig_rd_valid,
    dc_ig_rd_slot,
    dc_ig_rd_word,
    ig_ram_ce,
    ig_ram_we,
    ig_ram_addr,
    ig_ram_wdata
);

  `include "nh_defs.vh"

  localparam POS_LOG = ZLOG_MAX + 2;
  localparam POS_W = POS_LOG + IWORD_W;
  localparam TILE_LOG = 6;
  localparam TILE_W = 64 * LLR_W;
  localparam GROUP_W = POS_W - TILE_LOG;
  localparam COLUMN_LOG = POS_LOG - TILE_LOG;
  localparam COLUMNS = 1 << COLUMN_LOG;
  localparam WINDOW_TILES = 4;
  localparam PORTS = ING_SLOTS * COLUMNS;

  input wire [SOURCES-1:0] ig_tile_valid;
  input wire [SOURCES*ISLOT_W-1:0] ig_tile_slot;
  input wire [SOURCES*GROUP_W-1:0] ig_tile_first;
  input wire [SOURCES*WINDOW_TILES-1:0] ig_tile_mask;
  input wire [SOURCES*WINDOW_TILES*TILE_W-1:0] ig_tile_data;
  input wire dc_ig_rd_valid;
  input wire [ISLOT_W-1:0] dc_ig_rd_slot;
  input wire [IWORD_W-1:0] dc_ig_rd_word;
  output wire [PORTS-1:0] ig_ram_ce;
  output wire [PORTS-1:0] ig_ram_we;
  output wire [PORTS*IWORD_W-1:0] ig_ram_addr;
  output wire [PORTS*TILE_W-1:0] ig_ram_wdata;

  genvar j;
  genvar c;
  genvar s;

  // window tiles onto columns, per source
  wire [SOURCES*COLUMNS-1:0] col_hit;
  wire [SOURCES*COLUMNS*IWORD_W-1:0] col_word;
  wire [SOURCES*COLUMNS*TILE_W-1:0] col_data;

  generate
    for (j = 0; j < SOURCES; j = j + 1) begin : g_source
      wire [GROUP_W-1:0] first = ig_tile_first[j*GROUP_W+:GROUP_W];
      wire [COLUMN_LOG-1:0] first_column = first[COLUMN_LOG-1:0];
      wire [IWORD_W-1:0] first_word = first[GROUP_W-1:COLUMN_LOG];

      for (c = 0; c < COLUMNS; c = c + 1) begin : g_column
        localparam [COLUMN_LOG-1:0] COLUMN = c;
        wire [COLUMN_LOG-1:0] index = COLUMN - first_column;
        wire [COLUMN_LOG:0] reach = {1'b0, first_column} + {1'b0, index};
        wire [31:0] tile = {{(32 - COLUMN_LOG) {1'b0}}, index};
        wire in_window = tile < WINDOW_TILES;
        wire [31:0] pick = {30'd0, index[1:0]};

        // The window wraps into the next RAM word past the last column.
        assign col_hit[j*COLUMNS+c] = ig_tile_valid[j] && in_window &&
            ig_tile_mask[j*WINDOW_TILES+pick];
        assign col_word[(j*COLUMNS+c)*IWORD_W+:IWORD_W] = first_word +
            {{(IWORD_W - 1) {1'b0}}, reach[COLUMN_LOG]};
        assign col_data[(j*COLUMNS+c)*TILE_W+:TILE_W] =
            ig_tile_data[(j*WINDOW_TILES+pick)*TILE_W+:TILE_W];
      end
    end
  endgenerate

  // slot columns
  generate
    for (s = 0; s < ING_SLOTS; s = s + 1) begin : g_slot
      localparam [ISLOT_W-1:0] SLOT = s;
      wire read = dc_ig_rd_valid && dc_ig_rd_slot == SLOT;

      for (c = 0; c < COLUMNS; c = c + 1) begin : g_column
        localparam PORT = s * COLUMNS + c;
        reg write;
        reg [IWORD_W-1:0] write_word;
        reg [TILE_W-1:0] write_data;
        reg hit;
        integer m;

        always @* begin
          write = 1'b0;
          write_word = {IWORD_W{1'b0}};
          write_data = {TILE_W{1'b0}};
          for (m = 0; m < SOURCES; m = m + 1) begin
            hit = col_hit[m*COLUMNS+c] && ig_tile_slot[m*ISLOT_W+:ISLOT_W] == SLOT;
            write = write || hit;
            write_word = write_word | ({IWORD_W{hit}} & col_word[(m*COLUMNS+c)*IWORD_W+:IWORD_W]);
            write_data = write_data | ({TILE_W{hit}} & col_data[(m*COLUMNS+c)*TILE_W+:TILE_W]);
          end
        end

        assign ig_ram_ce[PORT] = write || read;
        assign ig_ram_we[PORT] = write;
        assign ig_ram_addr[PORT*IWORD_W+:IWORD_W] = write ? write_word : dc_ig_rd_word;
        assign ig_ram_wdata[PORT*TILE_W+:TILE_W] = write_data;
      end
    end
  endgenerate

endmodule
