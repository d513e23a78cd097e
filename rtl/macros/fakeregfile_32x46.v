// Simulation model of the fakeregfile_32x46 macro: one read and one write port, registered read
module fakeregfile_32x46 (
    input  wire        rclk,
    input  wire        ren_in,
    input  wire [ 4:0] raddr_in,
    output reg  [45:0] rdata_out,
    input  wire        wclk,
    input  wire        wen_in,
    input  wire [ 4:0] waddr_in,
    input  wire [45:0] wdata_in,
    input  wire [45:0] wmask_in
);

  reg [45:0] mem[0:31];
  integer b;

  always @(posedge wclk) begin
    if (wen_in) begin
      for (b = 0; b < 46; b = b + 1) begin
        if (wmask_in[b]) mem[waddr_in][b] <= wdata_in[b];
      end
    end
  end

  always @(posedge rclk) begin
    if (ren_in) rdata_out <= mem[raddr_in];
  end

endmodule
