// Ingest slot proof: nh_ig_slots, its bound checker and the promises of its neighbours
module nh_ig_slots_fv #(
    parameter ZMAX = 64
) (
    input wire clk,
    input wire rst_n,
    input wire [1:0] ig_alloc_valid,
    input wire [2:0] ig_alloc_slot0,
    input wire [2:0] ig_alloc_slot1,
    input wire [112:0] ig_alloc_cwd0,
    input wire [112:0] ig_alloc_cwd1,
    input wire [1:0] ig_done_valid,
    input wire [5:0] ig_done_slot,
    input wire [127:0] gs_tag_aborted,
    input wire sc_ig_admit,
    input wire dc_ig_release_valid,
    input wire [2:0] dc_ig_release_slot
);

  `include "nh_defs.vh"

  localparam [1:0] SLOT_ADMIT = 2'd3;

  wire [ING_SLOTS-1:0] ig_slot_free;
  wire [ING_SLOTS*2-1:0] ig_slot_state;
  wire [ING_SLOTS*CWD_W-1:0] ig_slot_cwd;
  wire ig_sc_head_valid;
  wire [ISLOT_W-1:0] ig_sc_head_slot;
  wire [CWD_W-1:0] ig_sc_head_cwd;
  wire [LEVEL_W-1:0] ig_sc_level;
  wire [ING_SLOTS-1:0] ig_slot_busy;
  wire [ING_SLOTS*TAG_W-1:0] ig_slot_tags;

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
      .ig_done_slot       (ig_done_slot),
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

  // reset in the first cycle only
  reg started_q = 1'b0;

  always @(posedge clk) started_q <= 1'b1;

  always @* begin
    if (!started_q)
      assume (!rst_n);
      else assume (rst_n);
  end

  // the cut takes free slots only, two different ones in one cycle
  always @* begin
    if (ig_alloc_valid[0]) assume (ig_slot_free[ig_alloc_slot0]);
    if (ig_alloc_valid[1]) assume (ig_slot_free[ig_alloc_slot1]);
    if (ig_alloc_valid == 2'b11) assume (ig_alloc_slot0 != ig_alloc_slot1);
  end

  // the scheduler admits only the offered head
  always @* begin
    if (sc_ig_admit) assume (ig_sc_head_valid);
  end

  // the decoder releases only a slot that it was given
  always @* begin
    if (dc_ig_release_valid) assume (ig_slot_state[dc_ig_release_slot*2+:2] == SLOT_ADMIT);
  end

  // reachable cases, so that the assumptions above leave room for traffic
  always @(posedge clk) begin
    if (rst_n) begin
      cover (ig_alloc_valid == 2'b11);
      cover (sc_ig_admit && (ig_sc_level > 1));
      cover (|u_slots.u_nh_ig_slots_sva.drop);
      cover (dc_ig_release_valid);
    end
  end

endmodule
