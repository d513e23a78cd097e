// Counter proof: nh_rg_cnt with its bound checker, inputs free
module nh_rg_cnt_fv (
    input wire clk,
    input wire rst_n,
    input wire clear,
    input wire count_en
);

  wire [31:0] count;

  nh_rg_cnt u_cnt (
      .clk     (clk),
      .rst_n   (rst_n),
      .clear   (clear),
      .count_en(count_en),
      .count   (count)
  );

  // reset in the first cycle only
  reg started_q = 1'b0;

  always @(posedge clk) started_q <= 1'b1;

  always @* begin
    if (!started_q)
      assume (!rst_n);
      else assume (rst_n);
  end

endmodule
