// Balanced adder tree over COUNT unsigned values, COUNT a power of two
module nh_dc_sum #(
    parameter COUNT = 64,
    parameter IN_W  = 1,
    parameter OUT_W = 7
) (
    input  wire [COUNT*IN_W-1:0] values,
    output wire [     OUT_W-1:0] sum
);

  localparam NODES = 2 * COUNT - 1;

  // node COUNT + n adds nodes 2n and 2n + 1
  wire [OUT_W-1:0] node[0:NODES-1];

  genvar n;

  for (n = 0; n < COUNT; n = n + 1) begin : g_leaf
    assign node[n] = {{(OUT_W - IN_W) {1'b0}}, values[n*IN_W+:IN_W]};
  end

  for (n = 0; n < COUNT - 1; n = n + 1) begin : g_add
    assign node[COUNT+n] = node[2*n] + node[2*n+1];
  end

  assign sum = node[NODES-1];

endmodule
