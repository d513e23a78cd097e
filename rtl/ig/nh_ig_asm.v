// Assembly engine for the codewords that the cut hands to it. Each word
// segment arrives as an information run and a parity run, which are rotated
// onto RAM word offsets and merged into a short queue of RAM words. The
// newest entry is the partial word being filled, the older ones are complete
// and are written to the slot memory from the head, one per cycle.
//
// Five entries are enough because four engines take codewords in turn and
// every full codeword carries at least 144 bits. An overrun still drops the
// burst as an overflow rather than write a broken word.
module nh_ig_asm #(
    parameter ZMAX = 64
) (
    clk,
    rst_n,
    ig_cmd_valid,
    ig_cmd_fresh,
    ig_cmd_slot,
    ig_cmd_tag,
    ig_cmd_info_len,
    ig_cmd_info_lane,
    ig_cmd_info_pos,
    ig_cmd_par_len,
    ig_cmd_par_lane,
    ig_cmd_par_pos,
    ig_cmd_info_done,
    ig_cmd_gap_shared,
    ig_cmd_cw_done,
    ig_cmd_llr,
    gs_tag_aborted,
    ig_wr_valid,
    ig_wr_slot,
    ig_wr_addr,
    ig_wr_data,
    ig_wr_last,
    ig_wq_overrun,
    ig_ovr_valid,
    ig_ovr_tag,
    ig_ovr_ack
);

  `include "nh_defs.vh"

  localparam POS_LOG = ZLOG_MAX + 2;
  localparam LANE_BITS = LLR_W + 1;
  localparam WQ_DEPTH = 5;
  localparam WQ_PTR_W = 3;
  localparam WQ_COUNT_W = WQ_PTR_W + 1;
  localparam [WQ_COUNT_W-1:0] WQ_FULL = WQ_DEPTH;
  localparam [WQ_COUNT_W-1:0] WQ_TWICE = 2 * WQ_DEPTH;
  localparam ITEMS = 4;
  localparam POS_W = POS_LOG + IWORD_W;
  localparam [POS_LOG:0] WORD_REACH = ING_POS[POS_LOG:0];

  // item roles: low and spill word of the information run, then of the parity run
  localparam ITEM_INFO_LO = 0;
  localparam ITEM_INFO_HI = 1;
  localparam ITEM_PAR_LO = 2;
  localparam ITEM_PAR_HI = 3;

  input wire clk;
  input wire rst_n;
  input wire ig_cmd_valid;
  input wire ig_cmd_fresh;
  input wire [ISLOT_W-1:0] ig_cmd_slot;
  input wire [TAG_W-1:0] ig_cmd_tag;
  input wire [LANE_W-1:0] ig_cmd_info_len;
  input wire [LANE_W-1:0] ig_cmd_info_lane;
  input wire [POS_W-1:0] ig_cmd_info_pos;
  input wire [LANE_W-1:0] ig_cmd_par_len;
  input wire [LANE_W-1:0] ig_cmd_par_lane;
  input wire [POS_W-1:0] ig_cmd_par_pos;
  input wire ig_cmd_info_done;
  input wire ig_cmd_gap_shared;
  input wire ig_cmd_cw_done;
  input wire [WORD_W-1:0] ig_cmd_llr;
  input wire [BT_DEPTH-1:0] gs_tag_aborted;
  output wire ig_wr_valid;
  output wire [ISLOT_W-1:0] ig_wr_slot;
  output wire [IWORD_W-1:0] ig_wr_addr;
  output wire [ING_RAM_W-1:0] ig_wr_data;
  output wire ig_wr_last;
  output wire ig_wq_overrun;
  output reg ig_ovr_valid;
  output reg [TAG_W-1:0] ig_ovr_tag;
  input wire ig_ovr_ack;

  integer i;
  integer n;
  integer r;

  // lane masks and rotate amounts
  reg [LANES-1:0] info_mask;
  reg [LANES-1:0] par_mask;
  reg [LANES*LANE_BITS-1:0] info_lanes;
  reg [LANES*LANE_BITS-1:0] par_lanes;
  wire [LANE_W-1:0] info_lane_end = ig_cmd_info_lane + ig_cmd_info_len;
  wire [LANE_W-1:0] par_lane_end = ig_cmd_par_lane + ig_cmd_par_len;
  wire [POS_LOG-1:0] info_lane_pos;
  wire [POS_LOG-1:0] par_lane_pos;

  generate
    if (POS_LOG > LANE_W) begin : g_lane_wide
      assign info_lane_pos = {{(POS_LOG - LANE_W) {1'b0}}, ig_cmd_info_lane};
      assign par_lane_pos  = {{(POS_LOG - LANE_W) {1'b0}}, ig_cmd_par_lane};
    end else begin : g_lane_fit
      assign info_lane_pos = ig_cmd_info_lane[POS_LOG-1:0];
      assign par_lane_pos  = ig_cmd_par_lane[POS_LOG-1:0];
    end
  endgenerate

  wire [POS_LOG-1:0] info_shift = ig_cmd_info_pos[POS_LOG-1:0] - info_lane_pos;
  wire [POS_LOG-1:0] par_shift = ig_cmd_par_pos[POS_LOG-1:0] - par_lane_pos;

  always @* begin
    for (i = 0; i < LANES; i = i + 1) begin
      info_mask[i] = (i >= ig_cmd_info_lane) && (i < info_lane_end);
      par_mask[i] = (i >= ig_cmd_par_lane) && (i < par_lane_end);
      info_lanes[i*LANE_BITS+:LANE_BITS] = {info_mask[i], ig_cmd_llr[i*LLR_W+:LLR_W]};
      par_lanes[i*LANE_BITS+:LANE_BITS] = {par_mask[i], ig_cmd_llr[i*LLR_W+:LLR_W]};
    end
  end

  // words touched by the two runs
  wire [POS_LOG-1:0] info_off = ig_cmd_info_pos[POS_LOG-1:0];
  wire [POS_LOG-1:0] par_off = ig_cmd_par_pos[POS_LOG-1:0];
  wire [IWORD_W-1:0] info_word = ig_cmd_info_pos[POS_LOG+:IWORD_W];
  wire [IWORD_W-1:0] par_word = ig_cmd_par_pos[POS_LOG+:IWORD_W];
  wire [POS_LOG:0] info_len_pos = {{(POS_LOG + 1 - LANE_W) {1'b0}}, ig_cmd_info_len};
  wire [POS_LOG:0] par_len_pos = {{(POS_LOG + 1 - LANE_W) {1'b0}}, ig_cmd_par_len};
  wire [POS_LOG:0] info_reach = {1'b0, info_off} + info_len_pos;
  wire [POS_LOG:0] par_reach = {1'b0, par_off} + par_len_pos;
  wire info_run = ig_cmd_info_len != {LANE_W{1'b0}};
  wire par_run = ig_cmd_par_len != {LANE_W{1'b0}};
  wire info_spill = info_reach > WORD_REACH;
  wire par_spill = par_reach > WORD_REACH;
  wire info_full = info_reach == WORD_REACH;
  wire par_full = par_reach == WORD_REACH;
  wire merge_info_lo = info_run && par_run && !info_spill && (info_word == par_word);
  wire merge_info_hi = info_run && par_run && info_spill && (info_word + 1'b1 == par_word);

  wire [ITEMS-1:0] item_present;
  assign item_present[ITEM_INFO_LO] = info_run && !merge_info_lo;
  assign item_present[ITEM_INFO_HI] = info_run && info_spill && !merge_info_hi;
  assign item_present[ITEM_PAR_LO]  = par_run;
  assign item_present[ITEM_PAR_HI]  = par_run && par_spill;

  // The newest word is complete when the run ends on the word boundary, at
  // the end of the codeword, or at the end of the information bits when the
  // rest of that word is shortened.
  wire final_complete = par_run ? (par_full || ig_cmd_cw_done) :
      (info_full || (ig_cmd_info_done && !ig_cmd_gap_shared));

  // prep register
  reg ig_valid_s4;
  reg ig_fresh_s4;
  reg [ISLOT_W-1:0] ig_slot_s4;
  reg [TAG_W-1:0] ig_tag_s4;
  reg [ITEMS-1:0] ig_present_s4;
  reg ig_merge_lo_s4;
  reg ig_merge_hi_s4;
  reg ig_final_s4;
  reg ig_cw_done_s4;
  reg [POS_LOG-1:0] ig_info_off_s4;
  reg [POS_LOG-1:0] ig_par_off_s4;
  reg [IWORD_W-1:0] ig_info_word_s4;
  reg [IWORD_W-1:0] ig_par_word_s4;
  reg [LANES*LANE_BITS-1:0] ig_info_lanes_s4;
  reg [LANES*LANE_BITS-1:0] ig_par_lanes_s4;
  reg [POS_LOG-1:0] ig_info_shift_s4;
  reg [POS_LOG-1:0] ig_par_shift_s4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) ig_valid_s4 <= 1'b0;
    else ig_valid_s4 <= ig_cmd_valid && !gs_tag_aborted[ig_cmd_tag];
  end

  always @(posedge clk) begin
    ig_fresh_s4 <= ig_cmd_fresh;
    ig_slot_s4 <= ig_cmd_slot;
    ig_tag_s4 <= ig_cmd_tag;
    ig_present_s4 <= item_present;
    ig_merge_lo_s4 <= merge_info_lo;
    ig_merge_hi_s4 <= merge_info_hi;
    ig_final_s4 <= final_complete;
    ig_cw_done_s4 <= ig_cmd_cw_done;
    ig_info_off_s4 <= info_off;
    ig_par_off_s4 <= par_off;
    ig_info_word_s4 <= info_word;
    ig_par_word_s4 <= par_word;
    ig_info_lanes_s4 <= info_lanes;
    ig_par_lanes_s4 <= par_lanes;
    ig_info_shift_s4 <= info_shift;
    ig_par_shift_s4 <= par_shift;
  end

  // rotators
  wire [ING_POS*LANE_BITS-1:0] info_rot;
  wire [ING_POS*LANE_BITS-1:0] par_rot;

  nh_ig_rot #(
      .ZMAX(ZMAX)
  ) u_rot_info (
      .clk      (clk),
      .rot_lanes(ig_info_lanes_s4),
      .rot_shift(ig_info_shift_s4),
      .rot_out  (info_rot)
  );

  nh_ig_rot #(
      .ZMAX(ZMAX)
  ) u_rot_par (
      .clk      (clk),
      .rot_lanes(ig_par_lanes_s4),
      .rot_shift(ig_par_shift_s4),
      .rot_out  (par_rot)
  );

  // control alongside the rotators
  reg ig_valid_s5;
  reg ig_fresh_s5;
  reg [ISLOT_W-1:0] ig_slot_s5;
  reg [TAG_W-1:0] ig_tag_s5;
  reg [ITEMS-1:0] ig_present_s5;
  reg ig_merge_lo_s5;
  reg ig_merge_hi_s5;
  reg ig_final_s5;
  reg ig_cw_done_s5;
  reg [POS_LOG-1:0] ig_info_off_s5;
  reg [POS_LOG-1:0] ig_par_off_s5;
  reg [IWORD_W-1:0] ig_info_word_s5;
  reg [IWORD_W-1:0] ig_par_word_s5;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) ig_valid_s5 <= 1'b0;
    else ig_valid_s5 <= ig_valid_s4 && !gs_tag_aborted[ig_tag_s4];
  end

  always @(posedge clk) begin
    ig_fresh_s5 <= ig_fresh_s4;
    ig_slot_s5 <= ig_slot_s4;
    ig_tag_s5 <= ig_tag_s4;
    ig_present_s5 <= ig_present_s4;
    ig_merge_lo_s5 <= ig_merge_lo_s4;
    ig_merge_hi_s5 <= ig_merge_hi_s4;
    ig_final_s5 <= ig_final_s4;
    ig_cw_done_s5 <= ig_cw_done_s4;
    ig_info_off_s5 <= ig_info_off_s4;
    ig_par_off_s5 <= ig_par_off_s4;
    ig_info_word_s5 <= ig_info_word_s4;
    ig_par_word_s5 <= ig_par_word_s4;
  end

  // split each run at its word boundary
  reg [ING_RAM_W-1:0] item_data[0:ITEMS-1];
  reg [IWORD_W-1:0] item_word[0:ITEMS-1];
  reg info_low_lane;
  reg par_low_lane;
  reg [LLR_W-1:0] info_lo;
  reg [LLR_W-1:0] info_hi;
  reg [LLR_W-1:0] par_lo;
  reg [LLR_W-1:0] par_hi;

  always @* begin
    for (i = 0; i < ING_POS; i = i + 1) begin
      info_low_lane = i >= ig_info_off_s5;
      par_low_lane = i >= ig_par_off_s5;
      info_lo = {LLR_W{info_rot[i*LANE_BITS+LLR_W] && info_low_lane}};
      info_hi = {LLR_W{info_rot[i*LANE_BITS+LLR_W] && !info_low_lane}};
      par_lo = {LLR_W{par_rot[i*LANE_BITS+LLR_W] && par_low_lane}};
      par_hi = {LLR_W{par_rot[i*LANE_BITS+LLR_W] && !par_low_lane}};
      item_data[ITEM_INFO_LO][i*LLR_W+:LLR_W] = info_lo & info_rot[i*LANE_BITS+:LLR_W];
      item_data[ITEM_INFO_HI][i*LLR_W+:LLR_W] = info_hi & info_rot[i*LANE_BITS+:LLR_W];
      item_data[ITEM_PAR_LO][i*LLR_W+:LLR_W] = par_lo & par_rot[i*LANE_BITS+:LLR_W];
      item_data[ITEM_PAR_HI][i*LLR_W+:LLR_W] = par_hi & par_rot[i*LANE_BITS+:LLR_W];
    end
    if (ig_merge_lo_s5) item_data[ITEM_PAR_LO] = item_data[ITEM_PAR_LO] | item_data[ITEM_INFO_LO];
    if (ig_merge_hi_s5) item_data[ITEM_PAR_LO] = item_data[ITEM_PAR_LO] | item_data[ITEM_INFO_HI];
    item_word[ITEM_INFO_LO] = ig_info_word_s5;
    item_word[ITEM_INFO_HI] = ig_info_word_s5 + 1'b1;
    item_word[ITEM_PAR_LO]  = ig_par_word_s5;
    item_word[ITEM_PAR_HI]  = ig_par_word_s5 + 1'b1;
  end

  // write queue
  reg [WQ_DEPTH-1:0] wq_valid_q;
  reg [WQ_DEPTH-1:0] wq_complete_q;
  reg [WQ_DEPTH-1:0] wq_last_q;
  reg [ISLOT_W-1:0] wq_slot_q[0:WQ_DEPTH-1];
  reg [TAG_W-1:0] wq_tag_q[0:WQ_DEPTH-1];
  reg [IWORD_W-1:0] wq_addr_q[0:WQ_DEPTH-1];
  // The words are one flat vector so that synthesis keeps them in flops. As an
  // array of five words it would be inferred as a memory over the flow's limit.
  reg [WQ_DEPTH*ING_RAM_W-1:0] wq_data_q;
  reg [WQ_PTR_W-1:0] wq_head_q;
  reg [WQ_PTR_W-1:0] wq_tail_q;
  reg [WQ_COUNT_W-1:0] wq_count_q;
  reg wq_part_q;
  reg [IWORD_W-1:0] wq_part_word_q;

  // entry index modulo WQ_DEPTH of a sum below three times the depth
  function [WQ_PTR_W-1:0] wq_index;
    input [WQ_COUNT_W-1:0] sum;
    begin
      if (sum >= WQ_TWICE) wq_index = sum[WQ_PTR_W-1:0] - WQ_TWICE[WQ_PTR_W-1:0];
      else if (sum >= WQ_FULL) wq_index = sum[WQ_PTR_W-1:0] - WQ_FULL[WQ_PTR_W-1:0];
      else wq_index = sum[WQ_PTR_W-1:0];
    end
  endfunction

  wire [WQ_COUNT_W-1:0] tail_ext = {1'b0, wq_tail_q};
  wire [WQ_COUNT_W-1:0] head_ext = {1'b0, wq_head_q};
  wire [WQ_PTR_W-1:0] tail_last = wq_index(tail_ext + WQ_FULL - 1'b1);

  // A complete head word is written even in the cycle its burst is aborted.
  // The slot is freed in that cycle and the word is never read, and the abort
  // vector stays off the enables of the slot memories.
  wire [TAG_W-1:0] head_tag = wq_tag_q[wq_head_q];
  wire head_dead = gs_tag_aborted[head_tag];
  wire head_busy = wq_count_q != {WQ_COUNT_W{1'b0}};
  wire head_write = head_busy && wq_valid_q[wq_head_q] && wq_complete_q[wq_head_q];
  wire head_pop = head_busy && (!wq_valid_q[wq_head_q] || wq_complete_q[wq_head_q] || head_dead);

  // A codeword whose words do not fit is dropped with its burst, which is
  // reported as an overflow. Its tag stays poisoned until the abort arrives.
  reg poison_q;
  reg [TAG_W-1:0] poison_tag_q;

  wire merge_ok = ig_valid_s5 && !gs_tag_aborted[ig_tag_s5] &&
      !(poison_q && ig_tag_s5 == poison_tag_q);
  wire merge_part_ok = merge_ok && wq_part_q && !ig_fresh_s5;
  wire overrun;
  wire merge_go = merge_ok && !overrun;
  wire merge_part = merge_part_ok && !overrun;

  // rank of each item among those present
  reg [2:0] item_rank[0:ITEMS-1];
  reg [2:0] item_count;
  reg [ITEMS-1:0] item_newest;
  reg [WQ_PTR_W-1:0] item_target[0:ITEMS-1];
  reg [2:0] push_count;

  always @* begin
    item_count = 3'd0;
    for (r = 0; r < ITEMS; r = r + 1) begin
      item_rank[r] = item_count;
      if (ig_present_s5[r]) item_count = item_count + 3'd1;
    end
    for (r = 0; r < ITEMS; r = r + 1) begin
      item_newest[r] = ig_present_s5[r] && (item_rank[r] == item_count - 3'd1);
    end
  end

  // queue entry of each item, the first one going into the partial word
  always @* begin
    for (r = 0; r < ITEMS; r = r + 1) begin
      item_target[r] = wq_index(tail_ext + {1'b0, item_rank[r]} + WQ_FULL - merge_part);
    end
    push_count = merge_go ? item_count - {2'd0, merge_part} : 3'd0;
  end

  wire [WQ_PTR_W-1:0] head_next = wq_index(head_ext + {{(WQ_COUNT_W - 1) {1'b0}}, head_pop});
  wire [WQ_PTR_W-1:0] tail_next = wq_index(tail_ext + {1'b0, push_count});
  wire [WQ_COUNT_W-1:0] wq_room = WQ_FULL - wq_count_q + {{(WQ_COUNT_W - 1) {1'b0}}, head_pop};
  wire [2:0] push_need = item_count - {2'd0, merge_part_ok};

  assign overrun = merge_ok && ({1'b0, push_need} > wq_room);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      poison_q <= 1'b0;
      poison_tag_q <= {TAG_W{1'b0}};
      ig_ovr_valid <= 1'b0;
      ig_ovr_tag <= {TAG_W{1'b0}};
    end else begin
      if (poison_q && gs_tag_aborted[poison_tag_q]) poison_q <= 1'b0;
      if (ig_ovr_ack) ig_ovr_valid <= 1'b0;
      if (overrun) begin
        poison_q <= 1'b1;
        poison_tag_q <= ig_tag_s5;
        ig_ovr_valid <= 1'b1;
        ig_ovr_tag <= ig_tag_s5;
      end
    end
  end

  // entry flags after kills, pop and pushes
  reg [WQ_DEPTH-1:0] valid_next;
  reg [WQ_DEPTH-1:0] complete_next;
  reg [WQ_DEPTH-1:0] last_next;
  reg [ IWORD_W-1:0] part_word_next;

  always @* begin
    valid_next = wq_valid_q;
    complete_next = wq_complete_q;
    last_next = wq_last_q;
    part_word_next = wq_part_word_q;
    for (n = 0; n < WQ_DEPTH; n = n + 1) begin
      if (gs_tag_aborted[wq_tag_q[n]]) valid_next[n] = 1'b0;
    end
    if (head_pop) valid_next[wq_head_q] = 1'b0;
    for (r = 0; r < ITEMS; r = r + 1) begin
      if (merge_go && ig_present_s5[r]) begin
        valid_next[item_target[r]] = 1'b1;
        complete_next[item_target[r]] = item_newest[r] ? ig_final_s5 : 1'b1;
        last_next[item_target[r]] = item_newest[r] && ig_cw_done_s5;
      end
      if (merge_go && item_newest[r]) part_word_next = item_word[r];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wq_valid_q <= {WQ_DEPTH{1'b0}};
      wq_complete_q <= {WQ_DEPTH{1'b0}};
      wq_last_q <= {WQ_DEPTH{1'b0}};
      wq_head_q <= {WQ_PTR_W{1'b0}};
      wq_tail_q <= {WQ_PTR_W{1'b0}};
      wq_count_q <= {WQ_COUNT_W{1'b0}};
      wq_part_q <= 1'b0;
      wq_part_word_q <= {IWORD_W{1'b0}};
    end else begin
      wq_valid_q <= valid_next;
      wq_complete_q <= complete_next;
      wq_last_q <= last_next;
      wq_part_word_q <= part_word_next;
      wq_head_q <= head_next;
      wq_tail_q <= tail_next;
      wq_count_q <= wq_count_q - {{(WQ_COUNT_W - 1) {1'b0}}, head_pop} + {1'b0, push_count};
      if (merge_go) wq_part_q <= !ig_final_s5;
      else if (wq_part_q && gs_tag_aborted[wq_tag_q[tail_last]]) begin
        wq_part_q <= 1'b0;
      end
    end
  end

  // The partial word is merged by OR, so every lane not yet received stays zero.
  always @(posedge clk) begin
    for (r = 0; r < ITEMS; r = r + 1) begin
      if (merge_go && ig_present_s5[r]) begin
        wq_slot_q[item_target[r]] <= ig_slot_s5;
        wq_tag_q[item_target[r]]  <= ig_tag_s5;
        wq_addr_q[item_target[r]] <= item_word[r];
      end
    end
    for (n = 0; n < WQ_DEPTH; n = n + 1) begin
      for (r = 0; r < ITEMS; r = r + 1) begin
        if (merge_go && ig_present_s5[r] && item_target[r] == n[WQ_PTR_W-1:0]) begin
          if (merge_part && item_rank[r] == 3'd0)
            wq_data_q[n*ING_RAM_W+:ING_RAM_W] <= wq_data_q[n*ING_RAM_W+:ING_RAM_W] | item_data[r];
          else wq_data_q[n*ING_RAM_W+:ING_RAM_W] <= item_data[r];
        end
      end
    end
  end

  // head word
  reg [ING_RAM_W-1:0] head_data;

  always @* begin
    head_data = {ING_RAM_W{1'b0}};
    for (n = 0; n < WQ_DEPTH; n = n + 1) begin
      if (wq_head_q == n[WQ_PTR_W-1:0]) head_data = wq_data_q[n*ING_RAM_W+:ING_RAM_W];
    end
  end

  assign ig_wr_valid = head_write;
  assign ig_wr_slot = wq_slot_q[wq_head_q];
  assign ig_wr_addr = wq_addr_q[wq_head_q];
  assign ig_wr_data = head_data;
  assign ig_wr_last = wq_last_q[wq_head_q];
  assign ig_wq_overrun = overrun;

endmodule
