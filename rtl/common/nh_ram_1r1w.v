// One-read, one-write RAM wrapper: arrays over 4,096 bits map to fakeregfile macros
module nh_ram_1r1w #(
    parameter DEPTH = 16,
    parameter WIDTH = 64,
    parameter AW = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  wire             clk,
    input  wire             re,
    input  wire [   AW-1:0] raddr,
    output wire [WIDTH-1:0] rdata,
    input  wire             we,
    input  wire [   AW-1:0] waddr,
    input  wire [WIDTH-1:0] wdata
);

  generate
    if (DEPTH * WIDTH <= 4096) begin : g_flops
      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [WIDTH-1:0] rdata_q;

      always @(posedge clk) begin
        if (we) mem[waddr] <= wdata;
        if (re) rdata_q <= mem[raddr];
      end

      assign rdata = rdata_q;
    end else if (DEPTH <= 32) begin : g_macro
      localparam MACRO_W = 46;
      localparam TILES = (WIDTH + MACRO_W - 1) / MACRO_W;
      localparam PAD_W = TILES * MACRO_W;

      wire [PAD_W-1:0] wdata_pad = {{(PAD_W - WIDTH) {1'b0}}, wdata};
      wire [PAD_W-1:0] rdata_pad;
      genvar t;

      for (t = 0; t < TILES; t = t + 1) begin : g_tile
        fakeregfile_32x46 u_ram (
            .rclk     (clk),
            .ren_in   (re),
            .raddr_in ({{(5 - AW) {1'b0}}, raddr}),
            .rdata_out(rdata_pad[t*MACRO_W+:MACRO_W]),
            .wclk     (clk),
            .wen_in   (we),
            .waddr_in ({{(5 - AW) {1'b0}}, waddr}),
            .wdata_in (wdata_pad[t*MACRO_W+:MACRO_W]),
            .wmask_in ({MACRO_W{1'b1}})
        );
      end

      assign rdata = rdata_pad[WIDTH-1:0];
    end else begin : g_rows
      // deeper arrays stack rows of 128-word macros, and the row of the
      // last read picks the output
      localparam MACRO_W = 64;
      localparam TILES = (WIDTH + MACRO_W - 1) / MACRO_W;
      localparam PAD_W = TILES * MACRO_W;
      localparam ROWS = (DEPTH + 127) / 128;
      localparam ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
      localparam FULL_AW = 7 + ROW_W;

      wire [FULL_AW-1:0] raddr_full = {{(FULL_AW - AW) {1'b0}}, raddr};
      wire [FULL_AW-1:0] waddr_full = {{(FULL_AW - AW) {1'b0}}, waddr};
      wire [ROW_W-1:0] rrow = raddr_full[FULL_AW-1:7];
      wire [ROW_W-1:0] wrow = waddr_full[FULL_AW-1:7];
      wire [PAD_W-1:0] wdata_pad = {{(PAD_W - WIDTH) {1'b0}}, wdata};
      wire [PAD_W-1:0] rdata_row[0:ROWS-1];
      reg [ROW_W-1:0] rrow_q;
      genvar r, t;

      always @(posedge clk) begin
        if (re) rrow_q <= rrow;
      end

      for (r = 0; r < ROWS; r = r + 1) begin : g_row
        for (t = 0; t < TILES; t = t + 1) begin : g_tile
          fakeregfile_128x64 u_ram (
              .rclk     (clk),
              .ren_in   (re && (rrow == r)),
              .raddr_in (raddr_full[6:0]),
              .rdata_out(rdata_row[r][t*MACRO_W+:MACRO_W]),
              .wclk     (clk),
              .wen_in   (we && (wrow == r)),
              .waddr_in (waddr_full[6:0]),
              .wdata_in (wdata_pad[t*MACRO_W+:MACRO_W]),
              .wmask_in ({MACRO_W{1'b1}})
          );
        end
      end

      assign rdata = rdata_row[rrow_q][WIDTH-1:0];
    end
  endgenerate

endmodule
