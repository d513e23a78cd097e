// Single-port RAM in 256-bit columns, each with its own enable, write enable and address
module nh_ram_sp_tiled #(
    parameter DEPTH = 16,
    parameter COLUMNS = 4,
    parameter AW = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  wire                   clk,
    input  wire [    COLUMNS-1:0] ce,
    input  wire [    COLUMNS-1:0] we,
    input  wire [ COLUMNS*AW-1:0] addr,
    input  wire [COLUMNS*256-1:0] wdata,
    output wire [COLUMNS*256-1:0] rdata
);

  localparam COLUMN_W = 256;

  genvar c;

  // The flop limit of nh_ram_sp applies to the whole array here. One column of
  // 16 words is exactly 4,096 bits and must still go to a macro.
  generate
    for (c = 0; c < COLUMNS; c = c + 1) begin : g_column
      if (DEPTH * COLUMNS * COLUMN_W <= 4096) begin : g_flops
        reg [COLUMN_W-1:0] mem[0:DEPTH-1];
        reg [COLUMN_W-1:0] rdata_q;

        always @(posedge clk) begin
          if (ce[c] && we[c]) mem[addr[c*AW+:AW]] <= wdata[c*COLUMN_W+:COLUMN_W];
          if (ce[c] && !we[c]) rdata_q <= mem[addr[c*AW+:AW]];
        end

        assign rdata[c*COLUMN_W+:COLUMN_W] = rdata_q;
      end else if (DEPTH <= 64) begin : g_64
        fakeram7_64x256 u_ram (
            .clk    (clk),
            .ce_in  (ce[c]),
            .we_in  (we[c]),
            .addr_in({{(6 - AW) {1'b0}}, addr[c*AW+:AW]}),
            .wd_in  (wdata[c*COLUMN_W+:COLUMN_W]),
            .rd_out (rdata[c*COLUMN_W+:COLUMN_W])
        );
      end else if (DEPTH <= 256) begin : g_256
        fakeram7_256x256 u_ram (
            .clk    (clk),
            .ce_in  (ce[c]),
            .we_in  (we[c]),
            .addr_in({{(8 - AW) {1'b0}}, addr[c*AW+:AW]}),
            .wd_in  (wdata[c*COLUMN_W+:COLUMN_W]),
            .rd_out (rdata[c*COLUMN_W+:COLUMN_W])
        );
      end else begin : g_unsupported
        nh_ram_depth_unsupported u_ram ();
      end
    end
  endgenerate

endmodule
