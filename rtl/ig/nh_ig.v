// Ingest. The cut splits the aligned payload into codewords and hands them in
// turn to four assembly engines, which write whole RAM words into the
// codeword's slot memory. Complete slots are offered to the scheduler in
// allocation order, and the decoder loads admitted slots through the fill
// path that restores punctured and shortened positions.
module nh_ig #(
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
    ig_gs_overflow_valid,
    ig_gs_overflow_tag,
    ig_sc_head_valid,
    ig_sc_head_slot,
    ig_sc_head_cwd,
    sc_ig_admit,
    ig_sc_level,
    dc_ig_rd_valid,
    dc_ig_rd_slot,
    dc_ig_rd_word,
    ig_dc_rd_valid,
    ig_dc_rd_data,
    dc_ig_release_valid,
    dc_ig_release_slot,
    ig_slot_busy,
    ig_slot_tags
);

  `include "nh_defs.vh"

  localparam ENGINES = 4;
  localparam STATE_W = 2;
  localparam POS_W = ZLOG_MAX + 2 + IWORD_W;

  input wire clk;
  input wire rst_n;
  input wire co_ig_valid;
  input wire [WORD_W-1:0] co_ig_llr;
  input wire [TAG_W-1:0] co_ig_tag;
  input wire co_ig_first;
  input wire co_ig_last;
  input wire [CTX_W-1:0] co_ig_ctx;
  input wire [BT_DEPTH-1:0] gs_tag_aborted;
  output wire ig_gs_overflow_valid;
  output wire [TAG_W-1:0] ig_gs_overflow_tag;
  output wire ig_sc_head_valid;
  output wire [ISLOT_W-1:0] ig_sc_head_slot;
  output wire [CWD_W-1:0] ig_sc_head_cwd;
  input wire sc_ig_admit;
  output wire [LEVEL_W-1:0] ig_sc_level;
  input wire dc_ig_rd_valid;
  input wire [ISLOT_W-1:0] dc_ig_rd_slot;
  input wire [IWORD_W-1:0] dc_ig_rd_word;
  output wire ig_dc_rd_valid;
  output wire [ING_RAM_W-1:0] ig_dc_rd_data;
  input wire dc_ig_release_valid;
  input wire [ISLOT_W-1:0] dc_ig_release_slot;
  output wire [ING_SLOTS-1:0] ig_slot_busy;
  output wire [ING_SLOTS*TAG_W-1:0] ig_slot_tags;

  // cut
  wire [ING_SLOTS-1:0] ig_slot_free;
  wire [1:0] ig_alloc_valid;
  wire [ISLOT_W-1:0] ig_alloc_slot0;
  wire [ISLOT_W-1:0] ig_alloc_slot1;
  wire [CWD_W-1:0] ig_alloc_cwd0;
  wire [CWD_W-1:0] ig_alloc_cwd1;
  wire [ENGINES-1:0] ig_cmd_valid;
  wire [ENGINES-1:0] ig_cmd_fresh;
  wire [ENGINES*ISLOT_W-1:0] ig_cmd_slot;
  wire [ENGINES*TAG_W-1:0] ig_cmd_tag;
  wire [ENGINES*LANE_W-1:0] ig_cmd_info_len;
  wire [ENGINES*LANE_W-1:0] ig_cmd_info_lane;
  wire [ENGINES*POS_W-1:0] ig_cmd_info_pos;
  wire [ENGINES*LANE_W-1:0] ig_cmd_par_len;
  wire [ENGINES*LANE_W-1:0] ig_cmd_par_lane;
  wire [ENGINES*POS_W-1:0] ig_cmd_par_pos;
  wire [ENGINES-1:0] ig_cmd_info_done;
  wire [ENGINES-1:0] ig_cmd_gap_shared;
  wire [ENGINES-1:0] ig_cmd_cw_done;
  wire [WORD_W-1:0] ig_cmd_llr;
  wire cut_overflow_valid;
  wire [TAG_W-1:0] cut_overflow_tag;

  nh_ig_cut #(
      .ZMAX(ZMAX)
  ) u_cut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .co_ig_valid         (co_ig_valid),
      .co_ig_llr           (co_ig_llr),
      .co_ig_tag           (co_ig_tag),
      .co_ig_first         (co_ig_first),
      .co_ig_last          (co_ig_last),
      .co_ig_ctx           (co_ig_ctx),
      .gs_tag_aborted      (gs_tag_aborted),
      .ig_slot_free        (ig_slot_free),
      .ig_alloc_valid      (ig_alloc_valid),
      .ig_alloc_slot0      (ig_alloc_slot0),
      .ig_alloc_slot1      (ig_alloc_slot1),
      .ig_alloc_cwd0       (ig_alloc_cwd0),
      .ig_alloc_cwd1       (ig_alloc_cwd1),
      .ig_gs_overflow_valid(cut_overflow_valid),
      .ig_gs_overflow_tag  (cut_overflow_tag),
      .ig_cmd_valid        (ig_cmd_valid),
      .ig_cmd_fresh        (ig_cmd_fresh),
      .ig_cmd_slot         (ig_cmd_slot),
      .ig_cmd_tag          (ig_cmd_tag),
      .ig_cmd_info_len     (ig_cmd_info_len),
      .ig_cmd_info_lane    (ig_cmd_info_lane),
      .ig_cmd_info_pos     (ig_cmd_info_pos),
      .ig_cmd_par_len      (ig_cmd_par_len),
      .ig_cmd_par_lane     (ig_cmd_par_lane),
      .ig_cmd_par_pos      (ig_cmd_par_pos),
      .ig_cmd_info_done    (ig_cmd_info_done),
      .ig_cmd_gap_shared   (ig_cmd_gap_shared),
      .ig_cmd_cw_done      (ig_cmd_cw_done),
      .ig_cmd_llr          (ig_cmd_llr)
  );

  // assembly engines
  wire [ENGINES-1:0] ig_wr_valid;
  wire [ENGINES*ISLOT_W-1:0] ig_wr_slot;
  wire [ENGINES*IWORD_W-1:0] ig_wr_addr;
  wire [ENGINES*ING_RAM_W-1:0] ig_wr_data;
  wire [ENGINES-1:0] ig_wr_last;
  wire [ENGINES-1:0] ig_wq_overrun;
  wire [ENGINES-1:0] ig_ovr_valid;
  wire [ENGINES*TAG_W-1:0] ig_ovr_tag;
  wire [ENGINES-1:0] ig_ovr_ack;

  genvar e;
  generate
    for (e = 0; e < ENGINES; e = e + 1) begin : g_asm
      nh_ig_asm #(
          .ZMAX(ZMAX)
      ) u_asm (
          .clk              (clk),
          .rst_n            (rst_n),
          .ig_cmd_valid     (ig_cmd_valid[e]),
          .ig_cmd_fresh     (ig_cmd_fresh[e]),
          .ig_cmd_slot      (ig_cmd_slot[e*ISLOT_W+:ISLOT_W]),
          .ig_cmd_tag       (ig_cmd_tag[e*TAG_W+:TAG_W]),
          .ig_cmd_info_len  (ig_cmd_info_len[e*LANE_W+:LANE_W]),
          .ig_cmd_info_lane (ig_cmd_info_lane[e*LANE_W+:LANE_W]),
          .ig_cmd_info_pos  (ig_cmd_info_pos[e*POS_W+:POS_W]),
          .ig_cmd_par_len   (ig_cmd_par_len[e*LANE_W+:LANE_W]),
          .ig_cmd_par_lane  (ig_cmd_par_lane[e*LANE_W+:LANE_W]),
          .ig_cmd_par_pos   (ig_cmd_par_pos[e*POS_W+:POS_W]),
          .ig_cmd_info_done (ig_cmd_info_done[e]),
          .ig_cmd_gap_shared(ig_cmd_gap_shared[e]),
          .ig_cmd_cw_done   (ig_cmd_cw_done[e]),
          .ig_cmd_llr       (ig_cmd_llr),
          .gs_tag_aborted   (gs_tag_aborted),
          .ig_wr_valid      (ig_wr_valid[e]),
          .ig_wr_slot       (ig_wr_slot[e*ISLOT_W+:ISLOT_W]),
          .ig_wr_addr       (ig_wr_addr[e*IWORD_W+:IWORD_W]),
          .ig_wr_data       (ig_wr_data[e*ING_RAM_W+:ING_RAM_W]),
          .ig_wr_last       (ig_wr_last[e]),
          .ig_wq_overrun    (ig_wq_overrun[e]),
          .ig_ovr_valid     (ig_ovr_valid[e]),
          .ig_ovr_tag       (ig_ovr_tag[e*TAG_W+:TAG_W]),
          .ig_ovr_ack       (ig_ovr_ack[e])
      );
    end
  endgenerate

  // Overflows of the cut go out at once, because a line of one-word bursts
  // can raise one every cycle. Engine reports wait for a quiet cycle and are
  // taken lowest engine first.
  reg [ENGINES-1:0] ovr_ack;
  reg [TAG_W-1:0] ovr_tag;
  integer n;

  always @* begin
    ovr_ack = {ENGINES{1'b0}};
    ovr_tag = cut_overflow_tag;
    for (n = ENGINES - 1; n >= 0; n = n - 1) begin
      if (ig_ovr_valid[n]) begin
        ovr_ack = {ENGINES{1'b0}};
        ovr_ack[n] = !cut_overflow_valid;
        if (!cut_overflow_valid) ovr_tag = ig_ovr_tag[n*TAG_W+:TAG_W];
      end
    end
  end

  assign ig_ovr_ack = ovr_ack;
  assign ig_gs_overflow_valid = cut_overflow_valid || |ig_ovr_valid;
  assign ig_gs_overflow_tag = ovr_tag;

  // slot states
  wire [ING_SLOTS*STATE_W-1:0] ig_slot_state;
  wire [ING_SLOTS*CWD_W-1:0] ig_slot_cwd;
  wire [ENGINES-1:0] ig_done_valid = ig_wr_valid & ig_wr_last;

  nh_ig_slots #(
      .ZMAX(ZMAX)
  ) u_slots (
      .clk                (clk),
      .rst_n              (rst_n),
      .ig_alloc_valid     (ig_alloc_valid),
      .ig_alloc_slot0     (ig_alloc_slot0),
      .ig_alloc_slot1     (ig_alloc_slot1),
      .ig_alloc_cwd0      (ig_alloc_cwd0),
      .ig_alloc_cwd1      (ig_alloc_cwd1),
      .ig_done_valid      (ig_done_valid),
      .ig_done_slot       (ig_wr_slot),
      .gs_tag_aborted     (gs_tag_aborted),
      .sc_ig_admit        (sc_ig_admit),
      .dc_ig_release_valid(dc_ig_release_valid),
      .dc_ig_release_slot (dc_ig_release_slot),
      .ig_slot_free       (ig_slot_free),
      .ig_slot_state      (ig_slot_state),
      .ig_slot_cwd        (ig_slot_cwd),
      .ig_sc_head_valid   (ig_sc_head_valid),
      .ig_sc_head_slot    (ig_sc_head_slot),
      .ig_sc_head_cwd     (ig_sc_head_cwd),
      .ig_sc_level        (ig_sc_level),
      .ig_slot_busy       (ig_slot_busy),
      .ig_slot_tags       (ig_slot_tags)
  );

  // slot memories
  wire [ING_SLOTS-1:0] ram_ce;
  wire [ING_SLOTS-1:0] ram_we;
  wire [ING_SLOTS*IWORD_W-1:0] ram_addr;
  wire [ING_SLOTS*ING_RAM_W-1:0] ram_wdata;
  wire [ING_SLOTS*ING_RAM_W-1:0] ram_rdata;

  // A filling slot belongs to one engine and the decoder reads only admitted
  // slots, so at most one request selects a slot memory and an AND-OR select
  // is enough.
  genvar s;
  generate
    for (s = 0; s < ING_SLOTS; s = s + 1) begin : g_slot
      localparam [ISLOT_W-1:0] SLOT = s;
      reg write;
      reg [IWORD_W-1:0] write_addr;
      reg [ING_RAM_W-1:0] write_data;
      reg hit;
      integer m;

      always @* begin
        write = 1'b0;
        write_addr = {IWORD_W{1'b0}};
        write_data = {ING_RAM_W{1'b0}};
        for (m = 0; m < ENGINES; m = m + 1) begin
          hit = ig_wr_valid[m] && ig_wr_slot[m*ISLOT_W+:ISLOT_W] == SLOT;
          write = write || hit;
          write_addr = write_addr | ({IWORD_W{hit}} & ig_wr_addr[m*IWORD_W+:IWORD_W]);
          write_data = write_data | ({ING_RAM_W{hit}} & ig_wr_data[m*ING_RAM_W+:ING_RAM_W]);
        end
      end

      wire read = dc_ig_rd_valid && dc_ig_rd_slot == SLOT;

      assign ram_ce[s] = write || read;
      assign ram_we[s] = write;
      assign ram_addr[s*IWORD_W+:IWORD_W] = write ? write_addr : dc_ig_rd_word;
      assign ram_wdata[s*ING_RAM_W+:ING_RAM_W] = write_data;

      nh_ram_sp #(
          .DEPTH(ING_DEPTH),
          .WIDTH(ING_RAM_W)
      ) u_ram (
          .clk  (clk),
          .ce   (ram_ce[s]),
          .we   (ram_we[s]),
          .addr (ram_addr[s*IWORD_W+:IWORD_W]),
          .wdata(ram_wdata[s*ING_RAM_W+:ING_RAM_W]),
          .rdata(ram_rdata[s*ING_RAM_W+:ING_RAM_W])
      );
    end
  endgenerate

  // load path
  nh_ig_rd #(
      .ZMAX(ZMAX)
  ) u_rd (
      .clk           (clk),
      .rst_n         (rst_n),
      .dc_ig_rd_valid(dc_ig_rd_valid),
      .dc_ig_rd_slot (dc_ig_rd_slot),
      .dc_ig_rd_word (dc_ig_rd_word),
      .ig_slot_cwd   (ig_slot_cwd),
      .ig_ram_rdata  (ram_rdata),
      .ig_dc_rd_valid(ig_dc_rd_valid),
      .ig_dc_rd_data (ig_dc_rd_data)
  );

endmodule
