// Reset synchronizer: asserts asynchronously, releases two clock edges after rst_n rises
module nh_rst_sync (
    input  wire clk,
    input  wire rst_n,
    output wire rst_n_sync
);

  reg [1:0] sync_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) sync_q <= 2'b00;
    else sync_q <= {sync_q[0], 1'b1};
  end

  assign rst_n_sync = sync_q[1];

endmodule
