// Open tile registers, one per slot. Each holds the last tile of the slot's
// codeword while that tile is still incomplete. Every source reads its slot's
// register and writes it back in the same cycle, and no two sources name one
// slot in a cycle, so the reads need no bypass and the writes no priority.
module nh_ig_open #(
    parameter ZMAX = 64,
    parameter SOURCES = 4
) (
    clk,
    rst_n,
    ig_open_valid,
    ig_open_slot,
    ig_open_keep,
    ig_open_tile,
    ig_open_wdata,
    ig_open_hit,
    ig_open_rtile,
    ig_open_rdata
);

  `include "nh_defs.vh"

  localparam POS_W = ZLOG_MAX + 2 + IWORD_W;
  localparam TILE_LOG = 6;
  localparam TILE_W = 64 * LLR_W;
  localparam GROUP_W = POS_W - TILE_LOG;

  input wire clk;
  input wire rst_n;
  input wire [SOURCES-1:0] ig_open_valid;
  input wire [SOURCES*ISLOT_W-1:0] ig_open_slot;
  input wire [SOURCES-1:0] ig_open_keep;
  input wire [SOURCES*GROUP_W-1:0] ig_open_tile;
  input wire [SOURCES*TILE_W-1:0] ig_open_wdata;
  output reg [SOURCES-1:0] ig_open_hit;
  output reg [SOURCES*GROUP_W-1:0] ig_open_rtile;
  output reg [SOURCES*TILE_W-1:0] ig_open_rdata;

  integer j;
  genvar s;

  reg [ING_SLOTS-1:0] open_valid_q;
  // Flat vectors keep the registers in flops. As arrays they would be
  // inferred as a memory with eight write ports.
  reg [ING_SLOTS*GROUP_W-1:0] open_tile_q;
  reg [ING_SLOTS*TILE_W-1:0] open_data_q;

  // reads
  always @* begin
    for (j = 0; j < SOURCES; j = j + 1) begin
      ig_open_hit[j] = open_valid_q[ig_open_slot[j*ISLOT_W+:ISLOT_W]];
      ig_open_rtile[j*GROUP_W+:GROUP_W] = open_tile_q[ig_open_slot[j*ISLOT_W+:ISLOT_W]*GROUP_W+:GROUP_W];
      ig_open_rdata[j*TILE_W+:TILE_W] = open_data_q[ig_open_slot[j*ISLOT_W+:ISLOT_W]*TILE_W+:TILE_W];
    end
  end

  // writes
  generate
    for (s = 0; s < ING_SLOTS; s = s + 1) begin : g_slot
      localparam [ISLOT_W-1:0] SLOT = s;
      reg write;
      reg keep;
      reg [GROUP_W-1:0] tile;
      reg [TILE_W-1:0] data;
      reg hit;
      integer m;

      always @* begin
        write = 1'b0;
        keep = 1'b0;
        tile = {GROUP_W{1'b0}};
        data = {TILE_W{1'b0}};
        for (m = 0; m < SOURCES; m = m + 1) begin
          hit = ig_open_valid[m] && ig_open_slot[m*ISLOT_W+:ISLOT_W] == SLOT;
          write = write || hit;
          keep = keep || (hit && ig_open_keep[m]);
          tile = tile | ({GROUP_W{hit}} & ig_open_tile[m*GROUP_W+:GROUP_W]);
          data = data | ({TILE_W{hit}} & ig_open_wdata[m*TILE_W+:TILE_W]);
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) open_valid_q[s] <= 1'b0;
        else if (write) open_valid_q[s] <= keep;
      end

      always @(posedge clk) begin
        if (write && keep) begin
          open_tile_q[s*GROUP_W+:GROUP_W] <= tile;
          open_data_q[s*TILE_W+:TILE_W] <= data;
        end
      end
    end
  endgenerate

endmodule
