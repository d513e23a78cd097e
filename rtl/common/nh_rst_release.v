// Reset release register: asserts with rst_n, releases one edge after rst_n_sync
module nh_rst_release (
    input  wire clk,
    input  wire rst_n,
    input  wire rst_n_sync,
    output wire rst_n_release
);

  reg release_q;

  // rst_n clears the register at once, and the synchronized reset releases it
  // as ordinary data, so the release is a timed path. Removal of rst_n at this
  // flop is harmless, because the synchronizer still holds its input low then.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) release_q <= 1'b0;
    else release_q <= rst_n_sync;
  end

  assign rst_n_release = release_q;

endmodule
