// Upstream frame and word counters of the grant sequencer
module nh_gs_line #(
    parameter ZMAX = 64
) (
    clk,
    rst_n,
    in_valid_s1,
    in_frame_start_s1,
    rg_frame_next,
    rg_frame_load,
    line_frame_now,
    line_word_now,
    line_frame_q,
    line_word_q,
    line_synced_q,
    line_armed_q
);

  `include "nh_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire in_valid_s1;
  input wire in_frame_start_s1;
  input wire [FRAME_W-1:0] rg_frame_next;
  input wire rg_frame_load;
  output wire [FRAME_W-1:0] line_frame_now;
  output wire [WNUM_W-1:0] line_word_now;
  output reg [FRAME_W-1:0] line_frame_q;
  output reg [WNUM_W-1:0] line_word_q;
  output reg line_synced_q;
  output reg line_armed_q;

  reg [FRAME_W-1:0] next_frame_q;

  wire frame_start = in_valid_s1 && in_frame_start_s1;

  // position of the word in this cycle
  assign line_frame_now = !frame_start ? line_frame_q :
                          line_armed_q ? next_frame_q : line_frame_q + 1'b1;
  assign line_word_now = frame_start ? {WNUM_W{1'b0}} : line_word_q + 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_frame_q <= {FRAME_W{1'b0}};
      line_word_q  <= {WNUM_W{1'b0}};
    end else if (in_valid_s1) begin
      line_frame_q <= line_frame_now;
      line_word_q  <= line_word_now;
    end
  end

  // frame load, armed by a FRAME_NEXT write
  // A write in the same cycle as a frame start arms the following frame start,
  // so the start in this cycle still sees the old armed state.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_armed_q  <= 1'b0;
      next_frame_q  <= {FRAME_W{1'b0}};
      line_synced_q <= 1'b0;
    end else begin
      if (rg_frame_load) begin
        line_armed_q <= 1'b1;
        next_frame_q <= rg_frame_next;
      end else if (frame_start) begin
        line_armed_q <= 1'b0;
      end
      if (frame_start && line_armed_q) line_synced_q <= 1'b1;
    end
  end

endmodule
