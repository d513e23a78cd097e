// Load path to the decoder. The slot memory answers one cycle after the
// request, and the second cycle replaces punctured positions by 0 and
// shortened ones by the largest LLR.
module nh_ig_rd #(
    parameter ZMAX = 64
) (
    clk,
    rst_n,
    dc_ig_rd_valid,
    dc_ig_rd_slot,
    dc_ig_rd_word,
    ig_slot_cwd,
    ig_ram_rdata,
    ig_dc_rd_valid,
    ig_dc_rd_data
);

  `include "nh_defs.vh"

  localparam POS_LOG = ZLOG_MAX + 2;
  localparam [LLR_W-1:0] LLR_SURE = LLR_MAX;
  localparam [CW_W-1:0] WORD_POS = ING_POS[CW_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire dc_ig_rd_valid;
  input wire [ISLOT_W-1:0] dc_ig_rd_slot;
  input wire [IWORD_W-1:0] dc_ig_rd_word;
  input wire [ING_SLOTS*CWD_W-1:0] ig_slot_cwd;
  input wire [ING_SLOTS*ING_RAM_W-1:0] ig_ram_rdata;
  output reg ig_dc_rd_valid;
  output reg [ING_RAM_W-1:0] ig_dc_rd_data;

  integer i;

  // offset of a codeword position within the word being read, clamped to the word
  function [POS_LOG:0] clamp;
    input [CW_W-1:0] pos;
    input [CW_W-1:0] base;
    reg [CW_W-1:0] diff;
    begin
      diff = pos - base;
      if (pos <= base) clamp = {(POS_LOG + 1) {1'b0}};
      else if (diff >= WORD_POS) clamp = WORD_POS[POS_LOG:0];
      else clamp = diff[POS_LOG:0];
    end
  endfunction

  wire [CW_W-1:0] cwd_p = ig_slot_cwd[dc_ig_rd_slot*CWD_W+CWD_P_LSB+:CW_W];
  wire [CW_W-1:0] cwd_s = ig_slot_cwd[dc_ig_rd_slot*CWD_W+CWD_S_LSB+:CW_W];
  wire [CW_W-1:0] cwd_k = ig_slot_cwd[dc_ig_rd_slot*CWD_W+CWD_K_LSB+:CW_W];
  wire [CW_W-1:0] word_base = {{(CW_W - IWORD_W - POS_LOG) {1'b0}}, dc_ig_rd_word, {POS_LOG{1'b0}}};

  reg ig_valid_s1;
  reg [ISLOT_W-1:0] ig_slot_s1;
  reg [POS_LOG:0] ig_punct_end_s1;
  reg [POS_LOG:0] ig_short_start_s1;
  reg [POS_LOG:0] ig_short_end_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ig_valid_s1 <= 1'b0;
      ig_dc_rd_valid <= 1'b0;
    end else begin
      ig_valid_s1 <= dc_ig_rd_valid;
      ig_dc_rd_valid <= ig_valid_s1;
    end
  end

  always @(posedge clk) begin
    if (dc_ig_rd_valid) begin
      ig_slot_s1 <= dc_ig_rd_slot;
      ig_punct_end_s1 <= clamp(cwd_p, word_base);
      ig_short_start_s1 <= clamp(cwd_k - cwd_s, word_base);
      ig_short_end_s1 <= clamp(cwd_k, word_base);
    end
  end

  // fill punctured and shortened positions
  wire [ING_RAM_W-1:0] ram_word = ig_ram_rdata[ig_slot_s1*ING_RAM_W+:ING_RAM_W];
  reg  [ING_RAM_W-1:0] fill_word;

  always @* begin
    for (i = 0; i < ING_POS; i = i + 1) begin
      if (i < ig_punct_end_s1) fill_word[i*LLR_W+:LLR_W] = {LLR_W{1'b0}};
      else if (i >= ig_short_start_s1 && i < ig_short_end_s1) fill_word[i*LLR_W+:LLR_W] = LLR_SURE;
      else fill_word[i*LLR_W+:LLR_W] = ram_word[i*LLR_W+:LLR_W];
    end
  end

  always @(posedge clk) begin
    if (ig_valid_s1) ig_dc_rd_data <= fill_word;
  end

endmodule
