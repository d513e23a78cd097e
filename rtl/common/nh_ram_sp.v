// Single-port RAM wrapper: arrays over 4,096 bits map to fakeram macros, smaller ones to flops
module nh_ram_sp #(
    parameter DEPTH = 16,
    parameter WIDTH = 64,
    parameter AW = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  wire             clk,
    input  wire             ce,
    input  wire             we,
    input  wire [   AW-1:0] addr,
    input  wire [WIDTH-1:0] wdata,
    output wire [WIDTH-1:0] rdata
);

  localparam MACRO_W = 256;
  localparam TILES = (WIDTH + MACRO_W - 1) / MACRO_W;
  localparam PAD_W = TILES * MACRO_W;

  generate
    if (DEPTH * WIDTH <= 4096) begin : g_flops
      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [WIDTH-1:0] rdata_q;

      always @(posedge clk) begin
        if (ce && we) mem[addr] <= wdata;
        if (ce && !we) rdata_q <= mem[addr];
      end

      assign rdata = rdata_q;
    end else begin : g_macro
      wire [PAD_W-1:0] wdata_pad = {{(PAD_W - WIDTH) {1'b0}}, wdata};
      wire [PAD_W-1:0] rdata_pad;
      genvar t;

      for (t = 0; t < TILES; t = t + 1) begin : g_tile
        if (DEPTH <= 64) begin : g_64
          fakeram7_64x256 u_ram (
              .clk    (clk),
              .ce_in  (ce),
              .we_in  (we),
              .addr_in({{(6 - AW) {1'b0}}, addr}),
              .wd_in  (wdata_pad[t*MACRO_W+:MACRO_W]),
              .rd_out (rdata_pad[t*MACRO_W+:MACRO_W])
          );
        end else if (DEPTH <= 256) begin : g_256
          fakeram7_256x256 u_ram (
              .clk    (clk),
              .ce_in  (ce),
              .we_in  (we),
              .addr_in({{(8 - AW) {1'b0}}, addr}),
              .wd_in  (wdata_pad[t*MACRO_W+:MACRO_W]),
              .rd_out (rdata_pad[t*MACRO_W+:MACRO_W])
          );
        end else begin : g_unsupported
          nh_ram_depth_unsupported u_ram ();
        end
      end

      assign rdata = rdata_pad[WIDTH-1:0];
    end
  endgenerate

endmodule
