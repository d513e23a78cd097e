// Simulation model of the fakeregfile_128x64 macro: one read and one write port, registered read
module fakeregfile_128x64 (
    input  wire        rclk,
    input  wire        ren_in,
    input  wire [ 6:0] raddr_in,
    output reg  [63:0] rdata_out,
    input  wire        wclk,
    input  wire        wen_in,
    input  wire [ 6:0] waddr_in,
    input  wire [63:0] wdata_in,
    input  wire [63:0] wmask_in
);

  reg [63:0] mem[0:127];
  integer b;

  always @(posedge wclk) begin
    if (wen_in) begin
      for (b = 0; b < 64; b = b + 1) begin
        if (wmask_in[b]) mem[waddr_in][b] <= wdata_in[b];
      end
    end
  end

  always @(posedge rclk) begin
    if (ren_in) rdata_out <= mem[raddr_in];
  end

endmodule
