// Lowest set bit of a vector, as a balanced tree
module nh_ro_ffs #(
    parameter WIDTH   = 48,
    parameter INDEX_W = 6
) (
    input  wire [  WIDTH-1:0] bits,
    output wire               found,
    output wire [INDEX_W-1:0] index
);

  localparam LEVELS = (WIDTH > 1) ? $clog2(WIDTH) : 1;
  localparam SPAN = 1 << LEVELS;

  // heap-ordered nodes, leaves from SPAN on
  wire [2*SPAN-1:1] node_found  /* verilator split_var */;
  wire [INDEX_W-1:0] node_index[1:2*SPAN-1];

  genvar n;
  genvar m;
  generate
    for (n = SPAN; n < 2 * SPAN; n = n + 1) begin : g_leaf
      if (n - SPAN < WIDTH) begin : g_used
        assign node_found[n] = bits[n-SPAN];
      end else begin : g_pad
        assign node_found[n] = 1'b0;
      end
      for (m = 0; m < INDEX_W; m = m + 1) begin : g_bit
        assign node_index[n][m] = (((n - SPAN) >> m) % 2) == 1;
      end
    end

    for (n = 1; n < SPAN; n = n + 1) begin : g_node
      assign node_found[n] = node_found[2*n] || node_found[2*n+1];
      assign node_index[n] = node_found[2*n] ? node_index[2*n] : node_index[2*n+1];
    end
  endgenerate

  assign found = node_found[1];
  assign index = node_index[1];

endmodule
