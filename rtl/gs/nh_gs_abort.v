// Abort collection and broadcast. Misses and collisions from the correlator,
// overflows from ingest and late grants from the head mark their tag pending,
// and only the first abort of a tag counts. One pending tag per cycle is picked,
// its ONU is looked up, and the abort is counted a cycle later. It is also
// broadcast unless reorder has released the burst, whose records have then all
// left.
module nh_gs_abort #(
    parameter ZMAX = 64
) (
    clk,
    rst_n,
    co_gs_evt_valid,
    co_gs_evt_kind,
    co_gs_evt_tag,
    ig_gs_overflow_valid,
    ig_gs_overflow_tag,
    late_valid,
    late_tag,
    table_alloc,
    table_records,
    table_freed,
    abort_hold,
    ro_gs_release_valid,
    ro_gs_release_tag,
    abort_pick_tag,
    abort_onu,
    gs_abort_valid,
    gs_rg_abort_valid,
    gs_abort_tag,
    gs_abort_cause,
    gs_abort_onu,
    gs_tag_aborted,
    ro_gs_rd_tag,
    gs_ro_rd_cause
);

  `include "nh_defs.vh"

  localparam GROUP_W = 3;
  localparam GROUP_SIZE = 1 << GROUP_W;
  localparam GROUPS = BT_DEPTH >> GROUP_W;
  localparam GROUP_SEL_W = TAG_W - GROUP_W;

  input wire clk;
  input wire rst_n;
  input wire co_gs_evt_valid;
  input wire [1:0] co_gs_evt_kind;
  input wire [TAG_W-1:0] co_gs_evt_tag;
  input wire ig_gs_overflow_valid;
  input wire [TAG_W-1:0] ig_gs_overflow_tag;
  input wire late_valid;
  input wire [TAG_W-1:0] late_tag;
  input wire [BT_DEPTH-1:0] table_alloc;
  input wire [BT_DEPTH-1:0] table_records;
  input wire [BT_DEPTH-1:0] table_freed;
  output wire [BT_DEPTH-1:0] abort_hold;
  input wire ro_gs_release_valid;
  input wire [TAG_W-1:0] ro_gs_release_tag;
  output reg [TAG_W-1:0] abort_pick_tag;
  input wire [ONU_W-1:0] abort_onu;
  output reg gs_abort_valid;
  output reg gs_rg_abort_valid;
  output reg [TAG_W-1:0] gs_abort_tag;
  output reg [CAUSE_W-1:0] gs_abort_cause;
  output reg [ONU_W-1:0] gs_abort_onu;
  output reg [BT_DEPTH-1:0] gs_tag_aborted;
  input wire [TAG_W-1:0] ro_gs_rd_tag;
  output reg [CAUSE_W-1:0] gs_ro_rd_cause;

  genvar i;
  integer g;
  integer b;

  wire co_miss = co_gs_evt_valid && (co_gs_evt_kind == CO_EVT_MISS);
  wire co_collision = co_gs_evt_valid && (co_gs_evt_kind == CO_EVT_COLLISION);
  wire [CAUSE_W-1:0] co_cause = co_miss ? CAUSE_MISS : CAUSE_COLLISION;

  // per tag state
  wire [BT_DEPTH-1:0] release_hot = {{(BT_DEPTH - 1) {1'b0}}, ro_gs_release_valid} << ro_gs_release_tag;

  reg [BT_DEPTH-1:0] taken_q;
  reg [BT_DEPTH-1:0] pending_q;
  reg [BT_DEPTH-1:0] pending_next;
  reg [BT_DEPTH*CAUSE_W-1:0] cause_q;
  reg [BT_DEPTH-1:0] hit;
  reg [BT_DEPTH*CAUSE_W-1:0] hit_cause;

  // When two sources name one tag in the same cycle, the correlator's cause is
  // kept, then overflow, then late.
  always @* begin
    for (b = 0; b < BT_DEPTH; b = b + 1) begin
      hit[b] = 1'b0;
      hit_cause[b*CAUSE_W+:CAUSE_W] = CAUSE_LATE;
      if ((co_miss || co_collision) && (co_gs_evt_tag == b[TAG_W-1:0])) begin
        hit[b] = 1'b1;
        hit_cause[b*CAUSE_W+:CAUSE_W] = co_cause;
      end else if (ig_gs_overflow_valid && (ig_gs_overflow_tag == b[TAG_W-1:0])) begin
        hit[b] = 1'b1;
        hit_cause[b*CAUSE_W+:CAUSE_W] = CAUSE_OVERFLOW;
      end else if (late_valid && (late_tag == b[TAG_W-1:0])) begin
        hit[b] = 1'b1;
      end
      hit[b] = hit[b] && table_alloc[b] && !taken_q[b];
    end
  end

  // pick, first pending tag of the first group with one
  reg [GROUPS-1:0] group_pending_q;
  reg pick;
  reg [TAG_W-1:0] pick_tag;
  reg [GROUP_SEL_W-1:0] pick_group;
  reg [GROUP_SIZE-1:0] group_bits;

  always @* begin
    pick_group = {GROUP_SEL_W{1'b0}};
    for (g = GROUPS - 1; g >= 0; g = g - 1) begin
      if (group_pending_q[g]) pick_group = g[GROUP_SEL_W-1:0];
    end
    group_bits = pending_q[pick_group*GROUP_SIZE+:GROUP_SIZE];
    pick = 1'b0;
    pick_tag = {TAG_W{1'b0}};
    for (b = GROUP_SIZE - 1; b >= 0; b = b - 1) begin
      if (group_bits[b]) begin
        pick = 1'b1;
        pick_tag = {pick_group, b[GROUP_W-1:0]};
      end
    end
  end

  always @* begin
    for (b = 0; b < BT_DEPTH; b = b + 1) begin
      pending_next[b] = (pending_q[b] || hit[b]) && !(pick && (pick_tag == b[TAG_W-1:0]));
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_q   <= {BT_DEPTH{1'b0}};
      pending_q <= {BT_DEPTH{1'b0}};
    end else begin
      taken_q   <= (taken_q | hit) & ~table_freed;
      pending_q <= pending_next;
    end
  end

  for (i = 0; i < GROUPS; i = i + 1) begin : g_group
    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) group_pending_q[i] <= 1'b0;
      else group_pending_q[i] <= |pending_next[i*GROUP_SIZE+:GROUP_SIZE];
    end
  end

  for (i = 0; i < BT_DEPTH; i = i + 1) begin : g_cause
    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) cause_q[i*CAUSE_W+:CAUSE_W] <= CAUSE_NONE;
      else if (table_freed[i]) cause_q[i*CAUSE_W+:CAUSE_W] <= CAUSE_NONE;
      else if (hit[i]) cause_q[i*CAUSE_W+:CAUSE_W] <= hit_cause[i*CAUSE_W+:CAUSE_W];
    end
  end

  // lookup of the picked tag
  reg abort_pick_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) abort_pick_valid <= 1'b0;
    else abort_pick_valid <= pick;
  end

  always @(posedge clk) begin
    abort_pick_tag <= pick_tag;
  end

  wire [CAUSE_W-1:0] pick_cause;

  nh_gs_mux #(
      .WIDTH(CAUSE_W),
      .SEL_W(TAG_W)
  ) u_pick_cause_mux (
      .data(cause_q),
      .sel (abort_pick_tag),
      .out (pick_cause)
  );

  // The table keeps a pending or picked tag allocated, so its ONU and cause
  // are still those of the burst that the event named.
  wire [BT_DEPTH-1:0] picked_hot = abort_pick_valid ? ({{(BT_DEPTH - 1) {1'b0}}, 1'b1} << abort_pick_tag) :
                                                      {BT_DEPTH{1'b0}};

  assign abort_hold = pending_q | picked_hot;

  // A collision can land in the padding of a burst whose records have all
  // left. It is counted, and is not broadcast, because nothing of the burst is
  // left to discard and reorder would otherwise emit its records again.
  wire pick_records;

  nh_gs_mux #(
      .WIDTH(1),
      .SEL_W(TAG_W)
  ) u_pick_records_mux (
      .data(table_records),
      .sel (abort_pick_tag),
      .out (pick_records)
  );

  wire pick_released = ro_gs_release_valid && (ro_gs_release_tag == abort_pick_tag);
  wire pick_live = abort_pick_valid && pick_records && !pick_released;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gs_abort_valid <= 1'b0;
      gs_rg_abort_valid <= 1'b0;
      gs_abort_tag <= {TAG_W{1'b0}};
      gs_abort_cause <= CAUSE_NONE;
      gs_abort_onu <= {ONU_W{1'b0}};
    end else begin
      gs_abort_valid <= pick_live;
      gs_rg_abort_valid <= abort_pick_valid;
      if (abort_pick_valid) begin
        gs_abort_tag   <= abort_pick_tag;
        gs_abort_cause <= pick_cause;
        gs_abort_onu   <= abort_onu;
      end
    end
  end

  // aborted vector, set the cycle after the broadcast
  wire [BT_DEPTH-1:0] abort_hot = {{(BT_DEPTH - 1) {1'b0}}, gs_abort_valid} << gs_abort_tag;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) gs_tag_aborted <= {BT_DEPTH{1'b0}};
    else gs_tag_aborted <= (gs_tag_aborted | abort_hot) & ~release_hot;
  end

  // reorder read of the cause
  wire [CAUSE_W-1:0] rd_cause;

  nh_gs_mux #(
      .WIDTH(CAUSE_W),
      .SEL_W(TAG_W)
  ) u_rd_cause_mux (
      .data(cause_q),
      .sel (ro_gs_rd_tag),
      .out (rd_cause)
  );

  always @(posedge clk) begin
    gs_ro_rd_cause <= rd_cause;
  end

endmodule
