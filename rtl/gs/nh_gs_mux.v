// Balanced mux tree over 2^SEL_W inputs packed in one vector, input 0 at the LSBs
module nh_gs_mux #(
    parameter WIDTH = 8,
    parameter SEL_W = 3
) (
    input  wire [(WIDTH << SEL_W)-1:0] data,
    input  wire [           SEL_W-1:0] sel,
    output wire [           WIDTH-1:0] out
);

  genvar level, i;

  for (level = 0; level <= SEL_W; level = level + 1) begin : g_level
    wire [(WIDTH << (SEL_W - level))-1:0] node;

    if (level == 0) begin : g_leaf
      assign node = data;
    end else begin : g_pick
      for (i = 0; i < (1 << (SEL_W - level)); i = i + 1) begin : g_node
        assign node[i*WIDTH+:WIDTH] = sel[level-1] ?
            g_level[level-1].node[(2*i+1)*WIDTH+:WIDTH] : g_level[level-1].node[2*i*WIDTH+:WIDTH];
      end
    end
  end

  assign out = g_level[SEL_W].node;

endmodule
