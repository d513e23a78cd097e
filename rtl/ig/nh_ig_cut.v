// Codeword cut of the aligned payload. We count transmitted bits per codeword
// from the burst context and split every word into at most two segments, the
// codeword that continues from lane 0 and the one that starts after it. Each
// segment takes a slot when it starts and leaves as a command with an
// information run and a parity run, segment 0 on command 0 and segment 1 on
// command 1.
module nh_ig_cut #(
    parameter ZMAX = 64
) (
    clk,
    rst_n,
    co_ig_valid,
    co_ig_llr,
    co_ig_tag,
    co_ig_first,
    co_ig_last,
    co_ig_ctx,
    gs_tag_aborted,
    ig_slot_free,
    ig_alloc_valid,
    ig_alloc_slot0,
    ig_alloc_slot1,
    ig_alloc_cwd0,
    ig_alloc_cwd1,
    ig_gs_overflow_valid,
    ig_gs_overflow_tag,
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
    ig_cmd_llr
);

  `include "nh_defs.vh"

  localparam POS_LOG = ZLOG_MAX + 2;
  localparam TILE_LOG = 6;
  localparam SEGMENTS = 2;
  localparam POS_W = POS_LOG + IWORD_W;
  localparam [CW_W-1:0] WORD_LANES = LANES;

  input wire clk;
  input wire rst_n;
  input wire co_ig_valid;
  input wire [WORD_W-1:0] co_ig_llr;
  input wire [TAG_W-1:0] co_ig_tag;
  input wire co_ig_first;
  input wire co_ig_last;
  input wire [CTX_W-1:0] co_ig_ctx;
  input wire [BT_DEPTH-1:0] gs_tag_aborted;
  input wire [ING_SLOTS-1:0] ig_slot_free;
  output wire [1:0] ig_alloc_valid;
  output wire [ISLOT_W-1:0] ig_alloc_slot0;
  output wire [ISLOT_W-1:0] ig_alloc_slot1;
  output wire [CWD_W-1:0] ig_alloc_cwd0;
  output wire [CWD_W-1:0] ig_alloc_cwd1;
  output reg ig_gs_overflow_valid;
  output reg [TAG_W-1:0] ig_gs_overflow_tag;
  output reg [SEGMENTS-1:0] ig_cmd_valid;
  output reg [SEGMENTS-1:0] ig_cmd_fresh;
  output reg [SEGMENTS*ISLOT_W-1:0] ig_cmd_slot;
  output reg [TAG_W-1:0] ig_cmd_tag;
  output reg [SEGMENTS*LANE_W-1:0] ig_cmd_info_len;
  output reg [SEGMENTS*LANE_W-1:0] ig_cmd_info_lane;
  output reg [SEGMENTS*POS_W-1:0] ig_cmd_info_pos;
  output reg [SEGMENTS*LANE_W-1:0] ig_cmd_par_len;
  output reg [SEGMENTS*LANE_W-1:0] ig_cmd_par_lane;
  output reg [SEGMENTS*POS_W-1:0] ig_cmd_par_pos;
  output reg [SEGMENTS-1:0] ig_cmd_info_done;
  output reg [SEGMENTS-1:0] ig_cmd_gap_shared;
  output reg [SEGMENTS-1:0] ig_cmd_cw_done;
  output reg [WORD_W-1:0] ig_cmd_llr;

  integer i;

  // input register
  reg ig_valid_s1;
  reg ig_first_s1;
  reg ig_last_s1;
  reg [TAG_W-1:0] ig_tag_s1;
  reg [WORD_W-1:0] ig_llr_s1;
  reg [CTX_W-1:0] ig_ctx_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ig_valid_s1 <= 1'b0;
      ig_first_s1 <= 1'b0;
      ig_last_s1  <= 1'b0;
    end else begin
      ig_valid_s1 <= co_ig_valid;
      ig_first_s1 <= co_ig_valid && co_ig_first;
      ig_last_s1  <= co_ig_valid && co_ig_last;
    end
  end

  always @(posedge clk) begin
    if (co_ig_valid) begin
      ig_tag_s1 <= co_ig_tag;
      ig_llr_s1 <= co_ig_llr;
    end
    if (co_ig_valid && co_ig_first) ig_ctx_s1 <= co_ig_ctx;
  end

  // burst constants
  wire [CW_W-1:0] ctx_n = ig_ctx_s1[CTX_N_LSB+:CW_W];
  wire [CW_W-1:0] ctx_k = ig_ctx_s1[CTX_K_LSB+:CW_W];
  wire [CW_W-1:0] ctx_p = ig_ctx_s1[CTX_P_LSB+:CW_W];
  wire [CW_W-1:0] ctx_s = ig_ctx_s1[CTX_S_LSB+:CW_W];
  wire [CW_W-1:0] ctx_s_last = ig_ctx_s1[CTX_SLAST_LSB+:CW_W];
  wire [CW_W-1:0] k_less_s = ctx_k - ctx_s;
  wire [CW_W-1:0] k_less_s_last = ctx_k - ctx_s_last;

  reg ig_valid_s2;
  reg ig_first_s2;
  reg ig_last_s2;
  reg [TAG_W-1:0] ig_tag_s2;
  reg [WORD_W-1:0] ig_llr_s2;
  reg [CW_W-1:0] ig_n_s2;
  reg [CW_W-1:0] ig_k_s2;
  reg [CW_W-1:0] ig_p_s2;
  reg [CW_W-1:0] ig_s_s2;
  reg [CW_W-1:0] ig_s_last_s2;
  reg [IDX_W-1:0] ig_count_s2;
  reg [ONU_W-1:0] ig_onu_s2;
  reg [BURST_W-1:0] ig_burst_s2;
  reg [CSLOT_W-1:0] ig_cslot_s2;
  reg [CW_W-1:0] ig_ntx_full_s2;
  reg [CW_W-1:0] ig_ntx_last_s2;
  reg [CW_W-1:0] ig_kinf_full_s2;
  reg [CW_W-1:0] ig_kinf_last_s2;
  reg ig_gap_full_s2;
  reg ig_gap_last_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ig_valid_s2 <= 1'b0;
      ig_first_s2 <= 1'b0;
      ig_last_s2  <= 1'b0;
    end else begin
      ig_valid_s2 <= ig_valid_s1;
      ig_first_s2 <= ig_first_s1;
      ig_last_s2  <= ig_last_s1;
    end
  end

  // The constants change only when a first word enters this stage, after
  // every word of the previous burst has left it.
  always @(posedge clk) begin
    if (ig_valid_s1) begin
      ig_tag_s2 <= ig_tag_s1;
      ig_llr_s2 <= ig_llr_s1;
    end
    if (ig_first_s1) begin
      ig_n_s2 <= ctx_n;
      ig_k_s2 <= ctx_k;
      ig_p_s2 <= ctx_p;
      ig_s_s2 <= ctx_s;
      ig_s_last_s2 <= ctx_s_last;
      ig_count_s2 <= ig_ctx_s1[CTX_COUNT_LSB+:IDX_W];
      ig_onu_s2 <= ig_ctx_s1[CTX_ONU_LSB+:ONU_W];
      ig_burst_s2 <= ig_ctx_s1[CTX_BURST_LSB+:BURST_W];
      ig_cslot_s2 <= ig_ctx_s1[CTX_CSLOT_LSB+:CSLOT_W];
      ig_ntx_full_s2 <= ctx_n - ctx_p - ctx_s;
      ig_ntx_last_s2 <= ctx_n - ctx_p - ctx_s_last;
      ig_kinf_full_s2 <= k_less_s - ctx_p;
      ig_kinf_last_s2 <= k_less_s_last - ctx_p;
      ig_gap_full_s2 <= ((k_less_s - 1'b1) >> TILE_LOG) == (ctx_k >> TILE_LOG);
      ig_gap_last_s2 <= ((k_less_s_last - 1'b1) >> TILE_LOG) == (ctx_k >> TILE_LOG);
    end
  end

  // codeword state
  reg burst_active_q;
  reg [TAG_W-1:0] burst_tag_q;
  reg cw_open_q;
  reg [IDX_W-1:0] cw_idx_q;
  reg [ISLOT_W-1:0] cw_slot_q;
  reg cw_gap_q;
  reg [CW_W-1:0] cw_rem_q;
  reg [CW_W-1:0] cw_info_rem_q;
  reg [CW_W-1:0] cw_info_pos_q;
  reg [CW_W-1:0] cw_par_pos_q;

  wire word_go = ig_valid_s2 && !gs_tag_aborted[ig_tag_s2] && (ig_first_s2 || burst_active_q);
  wire [IDX_W-1:0] count_less_one = ig_count_s2 - 1'b1;

  // segment 0 continues the open codeword or starts one on lane 0
  wire seg0_open = !ig_first_s2 && cw_open_q;
  wire [IDX_W-1:0] seg0_idx = ig_first_s2 ? {IDX_W{1'b0}} : cw_idx_q;
  wire seg0_last = seg0_idx == count_less_one;
  wire [CW_W-1:0] seg0_rem = seg0_open ? cw_rem_q : (seg0_last ? ig_ntx_last_s2 : ig_ntx_full_s2);
  wire [CW_W-1:0] seg0_info_rem = seg0_open ? cw_info_rem_q :
      (seg0_last ? ig_kinf_last_s2 : ig_kinf_full_s2);
  wire [CW_W-1:0] seg0_info_pos = seg0_open ? cw_info_pos_q : ig_p_s2;
  wire [CW_W-1:0] seg0_par_pos = seg0_open ? cw_par_pos_q : ig_k_s2;
  wire seg0_gap = seg0_open ? cw_gap_q : (seg0_last ? ig_gap_last_s2 : ig_gap_full_s2);
  wire seg0_ends = seg0_rem <= WORD_LANES;
  wire [CW_W-1:0] seg0_len = seg0_ends ? seg0_rem : WORD_LANES;
  wire [CW_W-1:0] seg0_info_len = (seg0_info_rem < seg0_len) ? seg0_info_rem : seg0_len;
  wire [CW_W-1:0] seg0_par_len = seg0_len - seg0_info_len;

  // segment 1 starts on the lane after segment 0 ends
  wire seg1_here = seg0_ends && !seg0_last && (seg0_rem < WORD_LANES);
  wire [IDX_W-1:0] seg1_idx = seg0_idx + 1'b1;
  wire seg1_last = seg1_idx == count_less_one;
  wire [LANE_W-1:0] seg1_lane = seg0_len[LANE_W-1:0];
  wire [CW_W-1:0] seg1_avail = WORD_LANES - seg0_len;
  wire [CW_W-1:0] seg1_rem = seg1_last ? ig_ntx_last_s2 : ig_ntx_full_s2;
  wire [CW_W-1:0] seg1_info_rem = seg1_last ? ig_kinf_last_s2 : ig_kinf_full_s2;
  wire seg1_gap = seg1_last ? ig_gap_last_s2 : ig_gap_full_s2;
  wire seg1_ends = seg1_rem <= seg1_avail;
  wire [CW_W-1:0] seg1_len = seg1_ends ? seg1_rem : seg1_avail;
  wire [CW_W-1:0] seg1_info_len = (seg1_info_rem < seg1_len) ? seg1_info_rem : seg1_len;
  wire [CW_W-1:0] seg1_par_len = seg1_len - seg1_info_len;
  wire [LANE_W-1:0] seg1_par_lane = seg1_lane + seg1_info_len[LANE_W-1:0];

  // The cut takes at most two codewords from one word, so a third drops the
  // burst as an overflow. Acceptance keeps every full codeword at 144 bits or
  // more, so only a burst outside that check gets here.
  wire seg1_third = seg1_ends && !seg1_last && (seg1_rem < seg1_avail);

  // slot choice, lowest free slots first
  reg [ISLOT_W-1:0] free_first;
  reg [ISLOT_W-1:0] free_second;
  reg free_one;
  reg free_two;

  always @* begin
    free_first = {ISLOT_W{1'b0}};
    free_second = {ISLOT_W{1'b0}};
    free_one = 1'b0;
    free_two = 1'b0;
    for (i = ING_SLOTS - 1; i >= 0; i = i - 1) begin
      if (ig_slot_free[i]) begin
        free_second = free_first;
        free_two = free_one;
        free_first = i[ISLOT_W-1:0];
        free_one = 1'b1;
      end
    end
  end

  wire seg0_need = word_go && !seg0_open;
  wire seg1_need = word_go && seg1_here;
  wire seg0_overflow = seg0_need && !free_one;
  wire seg1_overflow = seg1_need && !seg0_overflow &&
      (seg1_third || (seg0_need ? !free_two : !free_one));
  wire seg0_take = seg0_need && !seg0_overflow;
  wire seg1_take = seg1_need && !seg0_overflow && !seg1_overflow;
  wire [ISLOT_W-1:0] seg0_slot = seg0_open ? cw_slot_q : free_first;
  wire [ISLOT_W-1:0] seg1_slot = seg0_need ? free_second : free_first;
  wire seg0_go = word_go && !seg0_overflow;

  // descriptors of new codewords
  function [CWD_W-1:0] descriptor;
    input [TAG_W-1:0] tag;
    input [IDX_W-1:0] idx;
    input last;
    begin
      descriptor = {CWD_W{1'b0}};
      descriptor[CWD_TAG_LSB+:TAG_W] = tag;
      descriptor[CWD_IDX_LSB+:IDX_W] = idx;
      descriptor[CWD_ONU_LSB+:ONU_W] = ig_onu_s2;
      descriptor[CWD_BURST_LSB+:BURST_W] = ig_burst_s2;
      descriptor[CWD_CSLOT_LSB+:CSLOT_W] = ig_cslot_s2;
      descriptor[CWD_LAST_LSB] = last;
      descriptor[CWD_P_LSB+:CW_W] = ig_p_s2;
      descriptor[CWD_S_LSB+:CW_W] = last ? ig_s_last_s2 : ig_s_s2;
      descriptor[CWD_K_LSB+:CW_W] = ig_k_s2;
      descriptor[CWD_N_LSB+:CW_W] = ig_n_s2;
    end
  endfunction

  assign ig_alloc_valid = {seg1_take, seg0_take};
  assign ig_alloc_slot0 = free_first;
  assign ig_alloc_slot1 = seg1_slot;
  assign ig_alloc_cwd0  = descriptor(ig_tag_s2, seg0_idx, seg0_last);
  assign ig_alloc_cwd1  = descriptor(ig_tag_s2, seg1_idx, seg1_last);

  // state update
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      burst_active_q <= 1'b0;
      burst_tag_q <= {TAG_W{1'b0}};
      cw_open_q <= 1'b0;
      cw_idx_q <= {IDX_W{1'b0}};
      cw_slot_q <= {ISLOT_W{1'b0}};
      cw_gap_q <= 1'b0;
      cw_rem_q <= {CW_W{1'b0}};
      cw_info_rem_q <= {CW_W{1'b0}};
      cw_info_pos_q <= {CW_W{1'b0}};
      cw_par_pos_q <= {CW_W{1'b0}};
      ig_gs_overflow_valid <= 1'b0;
      ig_gs_overflow_tag <= {TAG_W{1'b0}};
    end else begin
      ig_gs_overflow_valid <= seg0_overflow || seg1_overflow;
      if (seg0_overflow || seg1_overflow) ig_gs_overflow_tag <= ig_tag_s2;

      if (burst_active_q && gs_tag_aborted[burst_tag_q]) begin
        burst_active_q <= 1'b0;
        cw_open_q <= 1'b0;
      end

      if (word_go) begin
        burst_tag_q <= ig_tag_s2;
        burst_active_q <= 1'b1;
        if (seg0_overflow) begin
          burst_active_q <= 1'b0;
          cw_open_q <= 1'b0;
        end else if (!seg0_ends) begin
          cw_open_q <= 1'b1;
          cw_idx_q <= seg0_idx;
          cw_slot_q <= seg0_slot;
          cw_gap_q <= seg0_gap;
          cw_rem_q <= seg0_rem - WORD_LANES;
          cw_info_rem_q <= seg0_info_rem - seg0_info_len;
          cw_info_pos_q <= seg0_info_pos + seg0_info_len;
          cw_par_pos_q <= seg0_par_pos + seg0_par_len;
        end else if (seg0_last) begin
          burst_active_q <= 1'b0;
          cw_open_q <= 1'b0;
        end else if (!seg1_here) begin
          cw_open_q <= 1'b0;
          cw_idx_q  <= seg1_idx;
        end else if (seg1_overflow) begin
          burst_active_q <= 1'b0;
          cw_open_q <= 1'b0;
        end else if (!seg1_ends) begin
          cw_open_q <= 1'b1;
          cw_idx_q <= seg1_idx;
          cw_slot_q <= seg1_slot;
          cw_gap_q <= seg1_gap;
          cw_rem_q <= seg1_rem - seg1_len;
          cw_info_rem_q <= seg1_info_rem - seg1_info_len;
          cw_info_pos_q <= ig_p_s2 + seg1_info_len;
          cw_par_pos_q <= ig_k_s2 + seg1_par_len;
        end else if (seg1_last) begin
          burst_active_q <= 1'b0;
          cw_open_q <= 1'b0;
        end else begin
          cw_open_q <= 1'b0;
          cw_idx_q  <= seg1_idx + 1'b1;
        end

        if (ig_last_s2) begin
          burst_active_q <= 1'b0;
          cw_open_q <= 1'b0;
        end
      end
    end
  end

  // segment commands
  reg [SEGMENTS-1:0] cmd_valid;
  reg [SEGMENTS-1:0] cmd_fresh;
  reg [SEGMENTS*ISLOT_W-1:0] cmd_slot;
  reg [SEGMENTS*LANE_W-1:0] cmd_info_len;
  reg [SEGMENTS*LANE_W-1:0] cmd_info_lane;
  reg [SEGMENTS*POS_W-1:0] cmd_info_pos;
  reg [SEGMENTS*LANE_W-1:0] cmd_par_len;
  reg [SEGMENTS*LANE_W-1:0] cmd_par_lane;
  reg [SEGMENTS*POS_W-1:0] cmd_par_pos;
  reg [SEGMENTS-1:0] cmd_info_done;
  reg [SEGMENTS-1:0] cmd_gap;
  reg [SEGMENTS-1:0] cmd_cw_done;

  always @* begin
    cmd_valid = {seg1_take, seg0_go};
    cmd_fresh = {1'b1, !seg0_open};
    cmd_slot = {seg1_slot, seg0_slot};
    cmd_info_len = {seg1_info_len[LANE_W-1:0], seg0_info_len[LANE_W-1:0]};
    cmd_info_lane = {seg1_lane, {LANE_W{1'b0}}};
    cmd_info_pos = {ig_p_s2[POS_W-1:0], seg0_info_pos[POS_W-1:0]};
    cmd_par_len = {seg1_par_len[LANE_W-1:0], seg0_par_len[LANE_W-1:0]};
    cmd_par_lane = {seg1_par_lane, seg0_info_len[LANE_W-1:0]};
    cmd_par_pos = {ig_k_s2[POS_W-1:0], seg0_par_pos[POS_W-1:0]};
    cmd_info_done[0] = (seg0_info_len != {CW_W{1'b0}}) && (seg0_info_len == seg0_info_rem);
    cmd_info_done[1] = (seg1_info_len != {CW_W{1'b0}}) && (seg1_info_len == seg1_info_rem);
    cmd_gap = {seg1_gap, seg0_gap};
    cmd_cw_done = {seg1_ends, seg0_ends};
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) ig_cmd_valid <= {SEGMENTS{1'b0}};
    else ig_cmd_valid <= cmd_valid;
  end

  always @(posedge clk) begin
    ig_cmd_fresh <= cmd_fresh;
    ig_cmd_slot <= cmd_slot;
    ig_cmd_tag <= ig_tag_s2;
    ig_cmd_info_len <= cmd_info_len;
    ig_cmd_info_lane <= cmd_info_lane;
    ig_cmd_info_pos <= cmd_info_pos;
    ig_cmd_par_len <= cmd_par_len;
    ig_cmd_par_lane <= cmd_par_lane;
    ig_cmd_par_pos <= cmd_par_pos;
    ig_cmd_info_done <= cmd_info_done;
    ig_cmd_gap_shared <= cmd_gap;
    ig_cmd_cw_done <= cmd_cw_done;
    ig_cmd_llr <= ig_llr_s2;
  end

endmodule
