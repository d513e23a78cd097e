// Assertions of ingest, bound into every nh_ig and nh_ig_place
module nh_ig_sva #(
    parameter ZMAX = 64,
    parameter SOURCES = 4,
    parameter GROUP_W = 6
) (
    input wire clk,
    input wire rst_n,
    input wire [1:0] ig_alloc_valid,
    input wire [2:0] ig_alloc_slot0,
    input wire [2:0] ig_alloc_slot1,
    input wire [SOURCES-1:0] ig_open_valid,
    input wire [SOURCES*3-1:0] ig_open_slot,
    input wire [SOURCES-1:0] ig_open_merge,
    input wire [SOURCES*GROUP_W-1:0] ig_open_first,
    input wire [SOURCES*GROUP_W-1:0] ig_open_rtile,
    input wire [SOURCES-1:0] ig_tile_valid,
    input wire [SOURCES*3-1:0] ig_tile_slot,
    input wire [SOURCES*GROUP_W-1:0] ig_tile_first,
    input wire [SOURCES*4-1:0] ig_tile_mask,
    input wire dc_ig_rd_valid,
    input wire [2:0] dc_ig_rd_slot,
    input wire dc_ig_release_valid,
    input wire [2:0] dc_ig_release_slot,
    input wire sc_ig_admit,
    input wire ig_sc_head_valid,
    input wire [2:0] ig_sc_head_slot,
    input wire [3:0] ig_sc_level,
    input wire [7:0] ig_slot_busy,
    input wire [15:0] ig_slot_state,
    input wire [63:0] older
);

  `include "nh_defs.vh"

  // Checks wait for the unit's first reset, because until then its flops hold
  // random start-up values. The flag is set at a clock edge inside the reset,
  // because the prove flow of the pdr engine turned an asynchronous set of it
  // into a latch and left every property vacuous.
  reg armed_q = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) armed_q <= 1'b1;
  end

  wire on = rst_n && armed_q;

  localparam COLUMN_LOG = GROUP_W - IWORD_W;
  localparam COLUMNS = 1 << COLUMN_LOG;

  localparam [1:0] SLOT_FREE = 2'd0;
  localparam [1:0] SLOT_FILL = 2'd1;
  localparam [1:0] SLOT_WAIT = 2'd2;
  localparam [1:0] SLOT_ADMIT = 2'd3;

  function automatic [1:0] state_of(input [2:0] slot);
    state_of = ig_slot_state[slot*2+:2];
  endfunction

  // Column accesses, recomputed from each source's first tile and mask: window
  // tile k goes to column (first + k) mod COLUMNS.
  function automatic [3:0] accesses(input [2:0] slot, input int column);
    int index;
    accesses = 4'(dc_ig_rd_valid && dc_ig_rd_slot == slot);
    for (int j = 0; j < SOURCES; j++) begin
      index = (column - int'(ig_tile_first[j*GROUP_W+:GROUP_W])) & (COLUMNS - 1);
      if (ig_tile_valid[j] && ig_tile_slot[j*3+:3] == slot && index < 4 && ig_tile_mask[j*4+index])
        accesses = accesses + 4'd1;
    end
  endfunction

  function automatic [3:0] sources_at(input [2:0] slot, input [SOURCES-1:0] valid,
                                      input [SOURCES*3-1:0] slots);
    sources_at = 4'd0;
    for (int j = 0; j < SOURCES; j++) sources_at = sources_at + 4'(valid[j] && slots[j*3+:3] == slot);
  endfunction

  genvar k;
  genvar c;
  generate
    for (k = 0; k < ING_SLOTS; k = k + 1) begin : g_slot
      for (c = 0; c < COLUMNS; c = c + 1) begin : g_column
        one_access :
        assert property (@(posedge clk) disable iff (!on) accesses(3'(k), c) <= 4'd1);
      end

      // A slot has at most one source in the open tile stage and in the write stage.
      one_source_open :
      assert property (@(posedge clk) disable iff (!on)
          sources_at(3'(k), ig_open_valid, ig_open_slot) <= 4'd1);

      one_source_write :
      assert property (@(posedge clk) disable iff (!on)
          sources_at(3'(k), ig_tile_valid, ig_tile_slot) <= 4'd1);
    end
  endgenerate

  generate
    for (k = 0; k < SOURCES; k = k + 1) begin : g_source
      write_filling :
      assert property (@(posedge clk) disable iff (!on) ig_tile_valid[k] |-> state_of(
          ig_tile_slot[k*3+:3]
      ) == SLOT_FILL);

      merge_first :
      assert property (@(posedge clk) disable iff (!on)
          ig_open_merge[k] |-> ig_open_rtile[k*GROUP_W+:GROUP_W] == ig_open_first[k*GROUP_W+:GROUP_W]);
    end
  endgenerate

  read_admitted :
  assert property (@(posedge clk) disable iff (!on) dc_ig_rd_valid |-> state_of(
      dc_ig_rd_slot
  ) == SLOT_ADMIT);

  release_admitted :
  assert property (@(posedge clk) disable iff (!on) dc_ig_release_valid |-> state_of(
      dc_ig_release_slot
  ) == SLOT_ADMIT);

  // free list
  alloc_free0 :
  assert property (@(posedge clk) disable iff (!on) ig_alloc_valid[0] |-> state_of(
      ig_alloc_slot0
  ) == SLOT_FREE);

  alloc_free1 :
  assert property (@(posedge clk) disable iff (!on) ig_alloc_valid[1] |-> state_of(
      ig_alloc_slot1
  ) == SLOT_FREE);

  alloc_distinct :
  assert property (@(posedge clk) disable iff (!on)
      ig_alloc_valid == 2'b11 |-> ig_alloc_slot0 != ig_alloc_slot1);

  alloc_takes :
  assert property (@(posedge clk) disable iff (!on) ig_alloc_valid[0] |=> state_of(
      $past(ig_alloc_slot0)
  ) == SLOT_FILL);

  // level
  level_count :
  assert property (@(posedge clk) disable iff (!on) ig_sc_level == 4'($countones(ig_slot_busy)));

  level_step :
  assert property (@(posedge clk) disable iff (!on) ig_sc_level <= $past(
      ig_sc_level
  ) + 4'($countones(
      $past(ig_alloc_valid)
  )));

  // head order
  function automatic logic older_waiting(input [2:0] slot);
    older_waiting = 1'b0;
    for (int j = 0; j < ING_SLOTS; j++) begin
      if (state_of(3'(j)) == SLOT_WAIT && older[j*ING_SLOTS+int'(slot)]) older_waiting = 1'b1;
    end
  endfunction

  head_waits :
  assert property (@(posedge clk) disable iff (!on) ig_sc_head_valid |-> state_of(
      ig_sc_head_slot
  ) == SLOT_WAIT);

  head_oldest :
  assert property (@(posedge clk) disable iff (!on) ig_sc_head_valid |-> !older_waiting(
      ig_sc_head_slot
  ));

  admit_head :
  assert property (@(posedge clk) disable iff (!on) sc_ig_admit |-> ig_sc_head_valid);

  generate
    for (k = 0; k < ING_SLOTS * ING_SLOTS; k = k + 1) begin : g_age
      if (k / ING_SLOTS < k % ING_SLOTS) begin : g_pair
        age_order :
        assert property (@(posedge clk) disable iff (!on)
            ig_slot_busy[k/ING_SLOTS] && ig_slot_busy[k%ING_SLOTS] |->
            older[k] != older[(k%ING_SLOTS)*ING_SLOTS+k/ING_SLOTS]);
      end
    end
  endgenerate

endmodule

module nh_ig_place_sva (
    input wire clk,
    input wire rst_n,
    input wire ig_run_valid,
    input wire [7:0] ig_run_len,
    input wire [7:0] window_end
);

  // armed by the first reset
  reg armed_q = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) armed_q <= 1'b1;
  end

  wire on = rst_n && armed_q;

  // A run is never empty and always fits in the window of four tiles.
  run_length :
  assert property (@(posedge clk) disable iff (!on) ig_run_valid |-> ig_run_len != 8'd0);

  window_fits :
  assert property (@(posedge clk) disable iff (!on) ig_run_valid |-> window_end <= 8'd207);

endmodule

// The proofs read this file at their own sizes, where these checkers do not fit.
`ifndef FORMAL

bind nh_ig nh_ig_sva #(
    .ZMAX   (ZMAX),
    .SOURCES(SOURCES),
    .GROUP_W(GROUP_W)
) u_nh_ig_sva (
    .clk                (clk),
    .rst_n              (rst_n),
    .ig_alloc_valid     (ig_alloc_valid),
    .ig_alloc_slot0     (ig_alloc_slot0),
    .ig_alloc_slot1     (ig_alloc_slot1),
    .ig_open_valid      (ig_open_valid),
    .ig_open_slot       (ig_open_slot),
    .ig_open_merge      (ig_open_merge),
    .ig_open_first      (ig_open_first),
    .ig_open_rtile      (ig_open_rtile),
    .ig_tile_valid      (ig_tile_valid),
    .ig_tile_slot       (ig_tile_slot),
    .ig_tile_first      (ig_tile_first),
    .ig_tile_mask       (ig_tile_mask),
    .dc_ig_rd_valid     (dc_ig_rd_valid),
    .dc_ig_rd_slot      (dc_ig_rd_slot),
    .dc_ig_release_valid(dc_ig_release_valid),
    .dc_ig_release_slot (dc_ig_release_slot),
    .sc_ig_admit        (sc_ig_admit),
    .ig_sc_head_valid   (ig_sc_head_valid),
    .ig_sc_head_slot    (ig_sc_head_slot),
    .ig_sc_level        (ig_sc_level),
    .ig_slot_busy       (ig_slot_busy),
    .ig_slot_state      (ig_slot_state),
    .older              (u_slots.older_q)
);

bind nh_ig_place nh_ig_place_sva u_nh_ig_place_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .ig_run_valid(ig_run_valid),
    .ig_run_len  (ig_run_len),
    .window_end  (window_end)
);

`endif

// Slot ownership and arrival order, against a shadow of the slots that
// follows only the unit's inputs. It is also the property set of the ingest
// slot proof.
module nh_ig_slots_sva #(
    parameter ZMAX = 64
) (
    clk,
    rst_n,
    ig_alloc_valid,
    ig_alloc_slot0,
    ig_alloc_slot1,
    ig_alloc_tag0,
    ig_alloc_tag1,
    gs_tag_aborted,
    sc_ig_admit,
    dc_ig_release_valid,
    dc_ig_release_slot,
    ig_slot_free,
    ig_sc_head_valid,
    ig_sc_head_slot,
    ig_sc_head_tag,
    ig_slot_tags
);

  `include "nh_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire [1:0] ig_alloc_valid;
  input wire [ISLOT_W-1:0] ig_alloc_slot0;
  input wire [ISLOT_W-1:0] ig_alloc_slot1;
  input wire [TAG_W-1:0] ig_alloc_tag0;
  input wire [TAG_W-1:0] ig_alloc_tag1;
  input wire [BT_DEPTH-1:0] gs_tag_aborted;
  input wire sc_ig_admit;
  input wire dc_ig_release_valid;
  input wire [ISLOT_W-1:0] dc_ig_release_slot;
  input wire [ING_SLOTS-1:0] ig_slot_free;
  input wire ig_sc_head_valid;
  input wire [ISLOT_W-1:0] ig_sc_head_slot;
  input wire [TAG_W-1:0] ig_sc_head_tag;
  input wire [ING_SLOTS*TAG_W-1:0] ig_slot_tags;

  // armed by the first reset
  reg armed_q = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) armed_q <= 1'b1;
  end

  wire on = rst_n && armed_q;

  // shadow slots
  // A slot is pending from allocation until it is admitted or its burst is
  // aborted, and owned from admission until the decoder releases it.
  reg [ING_SLOTS-1:0] pend_q;
  reg [ING_SLOTS-1:0] own_q;
  reg [ING_SLOTS*TAG_W-1:0] tag_q;
  reg [ING_SLOTS*ING_SLOTS-1:0] before_q;

  wire [ING_SLOTS-1:0] one = {{(ING_SLOTS - 1) {1'b0}}, 1'b1};
  wire [ING_SLOTS-1:0] alloc0 = ig_alloc_valid[0] ? (one << ig_alloc_slot0) : {ING_SLOTS{1'b0}};
  wire [ING_SLOTS-1:0] alloc1 = ig_alloc_valid[1] ? (one << ig_alloc_slot1) : {ING_SLOTS{1'b0}};
  wire admit_valid = sc_ig_admit && ig_sc_head_valid;
  wire [ING_SLOTS-1:0] admit = admit_valid ? (one << ig_sc_head_slot) : {ING_SLOTS{1'b0}};
  wire [ING_SLOTS-1:0] freed = dc_ig_release_valid ? (one << dc_ig_release_slot) : {ING_SLOTS{1'b0}};
  reg [ING_SLOTS-1:0] drop;
  reg [ING_SLOTS-1:0] older_pending;
  reg [ING_SLOTS*ING_SLOTS-1:0] before_next;
  integer i;
  integer j;

  always @* begin
    for (i = 0; i < ING_SLOTS; i = i + 1) begin
      drop[i] = pend_q[i] && gs_tag_aborted[tag_q[i*TAG_W+:TAG_W]] && !admit[i];
      older_pending[i] = 1'b0;
      for (j = 0; j < ING_SLOTS; j = j + 1) begin
        if (pend_q[j] && before_q[j*ING_SLOTS+i]) older_pending[i] = 1'b1;
      end
    end
  end

  // A new codeword comes after every codeword still pending, and the second
  // of a cycle after the first.
  always @* begin
    before_next = before_q;
    for (i = 0; i < ING_SLOTS; i = i + 1) begin
      for (j = 0; j < ING_SLOTS; j = j + 1) begin
        if (alloc0[j] || alloc1[j]) before_next[i*ING_SLOTS+j] = pend_q[i] && !admit[i] && !drop[i];
        if (alloc0[i]) before_next[i*ING_SLOTS+j] = alloc1[j];
        if (alloc1[i]) before_next[i*ING_SLOTS+j] = 1'b0;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_q   <= {ING_SLOTS{1'b0}};
      own_q    <= {ING_SLOTS{1'b0}};
      before_q <= {(ING_SLOTS * ING_SLOTS) {1'b0}};
    end else begin
      pend_q   <= (pend_q & ~admit & ~drop) | alloc0 | alloc1;
      own_q    <= (own_q | admit) & ~freed;
      before_q <= before_next;
    end
  end

  always @(posedge clk) begin
    for (i = 0; i < ING_SLOTS; i = i + 1) begin
      if (alloc0[i]) tag_q[i*TAG_W+:TAG_W] <= ig_alloc_tag0;
      if (alloc1[i]) tag_q[i*TAG_W+:TAG_W] <= ig_alloc_tag1;
    end
  end

  // arrival order
  genvar k;

  head_pending :
  assert property (@(posedge clk) disable iff (!on)
      !ig_sc_head_valid || pend_q[ig_sc_head_slot]);

  head_not_skipping :
  assert property (@(posedge clk) disable iff (!on)
      !ig_sc_head_valid || !older_pending[ig_sc_head_slot]);

  head_descriptor :
  assert property (@(posedge clk) disable iff (!on)
      !ig_sc_head_valid || (ig_sc_head_tag == tag_q[ig_sc_head_slot*TAG_W+:TAG_W]));

  // ownership, and no slot freed while its codeword is pending or owned
  generate
    for (k = 0; k < ING_SLOTS; k = k + 1) begin : g_slot
      slot_busy_exactly :
      assert property (@(posedge clk) disable iff (!on)
          ig_slot_free[k] == !(pend_q[k] || own_q[k]));

      slot_single_owner :
      assert property (@(posedge clk) disable iff (!on) !(pend_q[k] && own_q[k]));

      slot_tag_held :
      assert property (@(posedge clk) disable iff (!on)
          !(pend_q[k] || own_q[k]) || (ig_slot_tags[k*TAG_W+:TAG_W] == tag_q[k*TAG_W+:TAG_W]));
    end
  endgenerate

endmodule

bind nh_ig_slots nh_ig_slots_sva #(
    .ZMAX(ZMAX)
) u_nh_ig_slots_sva (
    .clk                (clk),
    .rst_n              (rst_n),
    .ig_alloc_valid     (ig_alloc_valid),
    .ig_alloc_slot0     (ig_alloc_slot0),
    .ig_alloc_slot1     (ig_alloc_slot1),
    .ig_alloc_tag0      (ig_alloc_cwd0[CWD_TAG_LSB+:TAG_W]),
    .ig_alloc_tag1      (ig_alloc_cwd1[CWD_TAG_LSB+:TAG_W]),
    .gs_tag_aborted     (gs_tag_aborted),
    .sc_ig_admit        (sc_ig_admit),
    .dc_ig_release_valid(dc_ig_release_valid),
    .dc_ig_release_slot (dc_ig_release_slot),
    .ig_slot_free       (ig_slot_free),
    .ig_sc_head_valid   (ig_sc_head_valid),
    .ig_sc_head_slot    (ig_sc_head_slot),
    .ig_sc_head_tag     (ig_sc_head_cwd[CWD_TAG_LSB+:TAG_W]),
    .ig_slot_tags       (ig_slot_tags)
);
