// Saturating event counter with a clear that ranks before a same-cycle event
module nh_rg_cnt (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        clear,
    input  wire        count_en,
    output wire [31:0] count
);

  reg [31:0] count_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= 32'd0;
    end else if (clear) begin
      count_q <= {31'd0, count_en};
    end else if (count_en && (count_q != 32'hFFFF_FFFF)) begin
      count_q <= count_q + 32'd1;
    end
  end

  assign count = count_q;

endmodule
