// Synchronous FIFO in flops with first-word fall-through
module nh_fifo #(
    parameter WIDTH = 8,
    parameter DEPTH = 4,
    parameter AW = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             push,
    input  wire [WIDTH-1:0] push_data,
    output wire             full,
    input  wire             pop,
    output wire [WIDTH-1:0] pop_data,
    output wire             empty,
    output wire [     AW:0] level
);

  reg [WIDTH-1:0] mem[0:DEPTH-1];
  reg [AW-1:0] wr_ptr_q;
  reg [AW-1:0] rd_ptr_q;
  reg [AW:0] level_q;

  localparam integer LAST_INT = DEPTH - 1;
  localparam [AW-1:0] LAST = LAST_INT[AW-1:0];
  localparam [AW:0] FULL_LEVEL = DEPTH[AW:0];

  wire do_push = push && !full;
  wire do_pop = pop && !empty;

  always @(posedge clk) begin
    if (do_push) mem[wr_ptr_q] <= push_data;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= {AW{1'b0}};
      rd_ptr_q <= {AW{1'b0}};
      level_q  <= {(AW + 1) {1'b0}};
    end else begin
      if (do_push) wr_ptr_q <= (wr_ptr_q == LAST) ? {AW{1'b0}} : wr_ptr_q + 1'b1;
      if (do_pop) rd_ptr_q <= (rd_ptr_q == LAST) ? {AW{1'b0}} : rd_ptr_q + 1'b1;
      level_q <= level_q + {{AW{1'b0}}, do_push} - {{AW{1'b0}}, do_pop};
    end
  end

  assign full = (level_q == FULL_LEVEL);
  assign empty = (level_q == 0);
  assign pop_data = mem[rd_ptr_q];
  assign level = level_q;

endmodule
