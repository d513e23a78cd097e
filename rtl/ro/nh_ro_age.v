// Age matrix over the descriptor pool: grants the oldest requesting entry
module nh_ro_age #(
    parameter ENTRIES = 48,
    parameter INDEX_W = 6
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               alloc_valid,
    input  wire [INDEX_W-1:0] alloc_index,
    input  wire [ENTRIES-1:0] request,
    output wire [ENTRIES-1:0] grant
);

  // older[i*ENTRIES+j] is set when entry i was allocated before entry j.
  // Only the upper triangle is stored, the lower one is its complement.
  wire [ENTRIES*ENTRIES-1:0] older;
  wire [ENTRIES-1:0] alloc_hot = alloc_valid ? ({{(ENTRIES - 1) {1'b0}}, 1'b1} << alloc_index) :
                                               {ENTRIES{1'b0}};

  genvar i;
  genvar j;
  generate
    for (i = 0; i < ENTRIES; i = i + 1) begin : g_row
      assign older[i*ENTRIES+i] = 1'b0;

      for (j = i + 1; j < ENTRIES; j = j + 1) begin : g_col
        reg older_q;

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            older_q <= 1'b0;
          end else if (alloc_hot[j]) begin
            older_q <= 1'b1;
          end else if (alloc_hot[i]) begin
            older_q <= 1'b0;
          end
        end

        assign older[i*ENTRIES+j] = older_q;
        assign older[j*ENTRIES+i] = !older_q;
      end
    end

    // an entry wins when no older entry requests
    for (j = 0; j < ENTRIES; j = j + 1) begin : g_grant
      wire [ENTRIES-1:0] older_than_j;

      for (i = 0; i < ENTRIES; i = i + 1) begin : g_bit
        assign older_than_j[i] = older[i*ENTRIES+j];
      end

      assign grant[j] = request[j] && !(|(request & older_than_j));
    end
  endgenerate

endmodule
