// Saturation, clear and reset of one statistics counter, seen at its ports
module nh_rg_cnt_check (
    input wire clk
);

  localparam CNT_W = 32;
  localparam [CNT_W-1:0] CNT_MAX = {CNT_W{1'b1}};

  (* anyseq *) wire rst_n;
  (* anyseq *) wire clear;
  (* anyseq *) wire count_en;
  wire [CNT_W-1:0] count;

  nh_rg_cnt u_cnt (
      .clk     (clk),
      .rst_n   (rst_n),
      .clear   (clear),
      .count_en(count_en),
      .count   (count)
  );

  // previous cycle
  reg             past_valid = 1'b0;
  reg             past_rst_n;
  reg             past_clear;
  reg             past_count_en;
  reg [CNT_W-1:0] past_count;

  always @(posedge clk) begin
    past_valid <= 1'b1;
    past_rst_n <= rst_n;
    past_clear <= clear;
    past_count_en <= count_en;
    past_count <= count;
  end

  wire steady = past_valid && past_rst_n && rst_n;
  wire [CNT_W-1:0] counted = (past_count == CNT_MAX) ? CNT_MAX : past_count + 1'b1;

  // the run starts in reset
  always @(*) if (!past_valid) assume (!rst_n);

`ifdef CONTROL
  // must fail, so that a proof cannot pass on assumptions that leave the counter still
  always @(posedge clk) assert (count != 5);
`else
  always @(posedge clk) begin
    assert (rst_n || count == 0);
    assert (!steady || !past_clear || count == {{(CNT_W - 1) {1'b0}}, past_count_en});
    assert (!steady || past_clear || past_count_en || count == past_count);
    assert (!steady || past_clear || !past_count_en || count == counted);
  end
`endif

endmodule
