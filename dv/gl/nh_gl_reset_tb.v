// Reset from X of the gate-level top, for Icarus
`timescale 1ns / 1ps

module nh_gl_reset_tb;

  parameter ZMAX = 64;
  localparam RESET_CYCLES = 16;
  localparam CHECK_CYCLES = 32;
  localparam CONTROLS = 7;

  reg clk = 1'b0;
  reg rst_n = 1'b0;

  // The senders' valids and selects are low, and every data input is left at X
  reg soft_valid = 1'b0;
  reg soft_frame_start = 1'b0;
  reg [575:0] soft_llr;
  reg grant_tvalid = 1'b0;
  reg [63:0] grant_tdata;
  reg psel = 1'b0;
  reg penable = 1'b0;
  reg pwrite;
  reg [15:0] paddr;
  reg [31:0] pwdata;
  reg [3:0] pstrb;
  reg [2:0] pprot;
  reg out_tready = 1'b1;

  wire grant_tready;
  wire [31:0] prdata;
  wire pready;
  wire pslverr;
  wire out_tvalid;
  wire [127:0] out_tdata;
  wire [15:0] out_tkeep;
  wire out_tlast;
  wire out_tuser;
  wire irq;

  nh_top #(
      .ZMAX(ZMAX)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .soft_valid      (soft_valid),
      .soft_frame_start(soft_frame_start),
      .soft_llr        (soft_llr),
      .grant_tvalid    (grant_tvalid),
      .grant_tready    (grant_tready),
      .grant_tdata     (grant_tdata),
      .psel            (psel),
      .penable         (penable),
      .pwrite          (pwrite),
      .paddr           (paddr),
      .pwdata          (pwdata),
      .pstrb           (pstrb),
      .pprot           (pprot),
      .prdata          (prdata),
      .pready          (pready),
      .pslverr         (pslverr),
      .out_tvalid      (out_tvalid),
      .out_tready      (out_tready),
      .out_tdata       (out_tdata),
      .out_tkeep       (out_tkeep),
      .out_tlast       (out_tlast),
      .out_tuser       (out_tuser),
      .irq             (irq)
  );

  always #1.389 clk = ~clk;

  wire [CONTROLS-1:0] controls = {grant_tready, pready, pslverr, out_tvalid, out_tlast, out_tuser, irq};
  reg [8*12*CONTROLS-1:0] names = {
    "grant_tready", "pready      ", "pslverr     ", "out_tvalid  ", "out_tlast   ", "out_tuser   ",
    "irq         "
  };

  // Every control output is checked at the last edge of reset and at each
  // edge after it
  integer cycle;
  integer n;
  integer unknown = 0;

  initial begin
    repeat (RESET_CYCLES) @(posedge clk);
    rst_n <= 1'b1;
    for (cycle = 0; cycle < CHECK_CYCLES; cycle = cycle + 1) begin
      #0.5;
      for (n = 0; n < CONTROLS; n = n + 1) begin
        if (controls[n] !== 1'b0 && controls[n] !== 1'b1) begin
          $display("reset check: %0s is %b in cycle %0d after reset", names[8*12*n+:8*12], controls[n],
                   cycle);
          unknown = unknown + 1;
        end
      end
      @(posedge clk);
    end
    $display("reset check: %0d unknown control outputs in %0d cycles from the last cycle of reset, %0s",
             unknown, CHECK_CYCLES, unknown == 0 ? "pass" : "fail");
    $finish;
  end

endmodule
