// Assertions of the grant sequencer, bound into every nh_gs
module nh_gs_sva #(
    parameter ZMAX = 64
) (
    clk,
    rst_n,
    grant_tvalid,
    grant_tready,
    gs_rg_synced,
    gs_rg_entries,
    gs_ct_acquire_valid,
    gs_ct_release_valid,
    gs_co_valid,
    gs_co_open,
    gs_co_search,
    gs_abort_valid,
    gs_abort_tag,
    gs_tag_aborted,
    ro_gs_release_valid,
    ro_gs_release_tag,
    table_alloc,
    table_records,
    commit_valid,
    commit_tag,
    head_pop,
    fetch_valid,
    head_tag,
    accept_idle,
    gs_rg_reject
);

  `include "nh_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire grant_tvalid;
  input wire grant_tready;
  input wire gs_rg_synced;
  input wire [BTCNT_W-1:0] gs_rg_entries;
  input wire gs_ct_acquire_valid;
  input wire gs_ct_release_valid;
  input wire gs_co_valid;
  input wire gs_co_open;
  input wire gs_co_search;
  input wire gs_abort_valid;
  input wire [TAG_W-1:0] gs_abort_tag;
  input wire [BT_DEPTH-1:0] gs_tag_aborted;
  input wire ro_gs_release_valid;
  input wire [TAG_W-1:0] ro_gs_release_tag;
  input wire [BT_DEPTH-1:0] table_alloc;
  input wire [BT_DEPTH-1:0] table_records;
  input wire commit_valid;
  input wire [TAG_W-1:0] commit_tag;
  input wire head_pop;
  input wire fetch_valid;
  input wire [TAG_W-1:0] head_tag;
  input wire accept_idle;
  input wire gs_rg_reject;

  // Checks wait for the unit's first reset, because until then its flops hold
  // random start-up values. The flag is set at a clock edge inside the reset,
  // because the prove flow of the pdr engine turned an asynchronous set of it
  // into a latch and left every property vacuous.
  reg armed_q = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) armed_q <= 1'b1;
  end

  wire on = rst_n && armed_q;

  localparam ACCEPT_CYCLES = 32;

  // grant handshake
  tready_in_reset :
  assert property (@(posedge clk) armed_q && !rst_n |-> !grant_tready);

  tready_unsynced :
  assert property (@(posedge clk) disable iff (!on) !gs_rg_synced |-> !grant_tready);

  tready_full :
  assert property (@(posedge clk) disable iff (!on) (gs_rg_entries == BT_DEPTH) |-> !grant_tready);

  acquire_on_handshake :
  assert property (@(posedge clk) disable iff (!on)
      gs_ct_acquire_valid |-> grant_tvalid && grant_tready);

  accept_bounded :
  assert property (@(posedge clk) disable iff (!on)
      grant_tvalid && grant_tready |=> ##[0:ACCEPT_CYCLES-2] accept_idle);

  // every accepted grant ends in exactly one reject or one commit
  reg  checking_q;
  wire grant_taken = grant_tvalid && grant_tready;
  wire grant_done = gs_rg_reject || commit_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) checking_q <= 1'b0;
    else checking_q <= (checking_q && !grant_done) || grant_taken;
  end

  grant_outcome :
  assert property (@(posedge clk) disable iff (!on) grant_tready |-> !checking_q || grant_done);

  grant_single_outcome :
  assert property (@(posedge clk) disable iff (!on) grant_done |-> checking_q && !(gs_rg_reject && commit_valid));

  // code slot uses, never more returned than taken
  reg [BTCNT_W+1:0] uses_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) uses_q <= 0;
    else uses_q <= uses_q + gs_ct_acquire_valid - gs_ct_release_valid;
  end

  uses_returned :
  assert property (@(posedge clk) disable iff (!on) gs_ct_release_valid |-> uses_q != 0);

  uses_bounded :
  assert property (@(posedge clk) disable iff (!on) uses_q <= BT_DEPTH + 1);

  // burst table
  commit_free_entry :
  assert property (@(posedge clk) disable iff (!on) commit_valid |-> !table_alloc[commit_tag]);

  snapshot_port :
  assert property (@(posedge clk) disable iff (!on) !(commit_valid && fetch_valid));

  release_allocated :
  assert property (@(posedge clk) disable iff (!on)
      ro_gs_release_valid |-> table_records[ro_gs_release_tag]);

  // aborts
  abort_allocated :
  assert property (@(posedge clk) disable iff (!on) gs_abort_valid |-> table_records[gs_abort_tag]);

  abort_once :
  assert property (@(posedge clk) disable iff (!on)
      gs_abort_valid |-> !gs_tag_aborted[gs_abort_tag]);

  reg [TAG_W-1:0] abort_tag_q;

  always @(posedge clk) abort_tag_q <= gs_abort_tag;

  abort_marked :
  assert property (@(posedge clk) disable iff (!on)
      gs_abort_valid && !(ro_gs_release_valid && (ro_gs_release_tag == gs_abort_tag))
      |=> gs_tag_aborted[abort_tag_q]);

  aborted_allocated :
  assert property (@(posedge clk) disable iff (!on) (gs_tag_aborted & ~table_records) == 0);

  // window
  open_searches :
  assert property (@(posedge clk) disable iff (!on) gs_co_open |-> gs_co_valid && gs_co_search);

  search_valid :
  assert property (@(posedge clk) disable iff (!on) gs_co_search |-> gs_co_valid);

  // queue order, tags leave the head in commit order
  reg [TAG_W-1:0] order_tag  [0:BT_DEPTH-1];
  reg [  TAG_W:0] order_wr_q;
  reg [  TAG_W:0] order_rd_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_wr_q <= 0;
      order_rd_q <= 0;
    end else begin
      if (commit_valid) begin
        order_tag[order_wr_q[TAG_W-1:0]] <= commit_tag;
        order_wr_q <= order_wr_q + 1'b1;
      end
      if (head_pop) order_rd_q <= order_rd_q + 1'b1;
    end
  end

  queue_not_empty :
  assert property (@(posedge clk) disable iff (!on) head_pop |-> order_wr_q != order_rd_q);

  queue_order :
  assert property (@(posedge clk) disable iff (!on)
      head_pop |-> head_tag == order_tag[order_rd_q[TAG_W-1:0]]);

endmodule

// The proofs read this file at their own sizes and cannot take these properties.
`ifndef FORMAL

bind nh_gs nh_gs_sva #(
    .ZMAX(ZMAX)
) u_nh_gs_sva (
    .clk                (clk),
    .rst_n              (rst_n),
    .grant_tvalid       (grant_tvalid),
    .grant_tready       (grant_tready),
    .gs_rg_synced       (gs_rg_synced),
    .gs_rg_entries      (gs_rg_entries),
    .gs_ct_acquire_valid(gs_ct_acquire_valid),
    .gs_ct_release_valid(gs_ct_release_valid),
    .gs_co_valid        (gs_co_valid),
    .gs_co_open         (gs_co_open),
    .gs_co_search       (gs_co_search),
    .gs_abort_valid     (gs_abort_valid),
    .gs_abort_tag       (gs_abort_tag),
    .gs_tag_aborted     (gs_tag_aborted),
    .ro_gs_release_valid(ro_gs_release_valid),
    .ro_gs_release_tag  (ro_gs_release_tag),
    .table_alloc        (table_alloc),
    .table_records      (table_records),
    .commit_valid       (commit_valid),
    .commit_tag         (table_free_tag),
    .head_pop           (u_head.head_pop),
    .fetch_valid        (fetch_valid),
    .head_tag           (head_tag),
    .accept_idle        (grant_tready || !gs_rg_synced || (gs_rg_entries == BT_DEPTH)),
    .gs_rg_reject       (gs_rg_reject)
);

`endif

// Burst table entries and the abort broadcast, against a shadow of reorder's
// hold that follows commits and releases. It is also the property set of the
// burst table proof.
module nh_gs_table_sva #(
    parameter ZMAX = 64
) (
    clk,
    rst_n,
    commit_valid,
    commit_tag,
    commit_cslot,
    accept_giveback_valid,
    accept_giveback_slot,
    table_alloc,
    table_records,
    table_line,
    table_freed,
    abort_hold,
    gs_rg_entries,
    gs_ct_release_valid,
    gs_ct_release_slot,
    gs_abort_valid,
    gs_rg_abort_valid,
    gs_abort_tag,
    gs_tag_aborted,
    ro_gs_release_valid,
    ro_gs_release_tag,
    accept_state,
    free_valid,
    entry_cslots,
    abort_taken,
    abort_pending,
    pick_valid,
    pick_tag,
    uses,
    return_valid,
    return_slot
);

  `include "nh_defs.vh"

  localparam USES_W = BTCNT_W + 1;

  input wire clk;
  input wire rst_n;
  input wire commit_valid;
  input wire [TAG_W-1:0] commit_tag;
  input wire [CSLOT_W-1:0] commit_cslot;
  input wire accept_giveback_valid;
  input wire [CSLOT_W-1:0] accept_giveback_slot;
  input wire [BT_DEPTH-1:0] table_alloc;
  input wire [BT_DEPTH-1:0] table_records;
  input wire [BT_DEPTH-1:0] table_line;
  input wire [BT_DEPTH-1:0] table_freed;
  input wire [BT_DEPTH-1:0] abort_hold;
  input wire [BTCNT_W-1:0] gs_rg_entries;
  input wire gs_ct_release_valid;
  input wire [CSLOT_W-1:0] gs_ct_release_slot;
  input wire gs_abort_valid;
  input wire gs_rg_abort_valid;
  input wire [TAG_W-1:0] gs_abort_tag;
  input wire [BT_DEPTH-1:0] gs_tag_aborted;
  input wire ro_gs_release_valid;
  input wire [TAG_W-1:0] ro_gs_release_tag;
  input wire [2:0] accept_state;
  input wire free_valid;
  input wire [BT_DEPTH*CSLOT_W-1:0] entry_cslots;
  input wire [BT_DEPTH-1:0] abort_taken;
  input wire [BT_DEPTH-1:0] abort_pending;
  input wire pick_valid;
  input wire [TAG_W-1:0] pick_tag;
  input wire [CSLOT_N*USES_W-1:0] uses;
  input wire return_valid;
  input wire [CSLOT_W-1:0] return_slot;

  // armed by the first reset
  reg armed_q = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) armed_q <= 1'b1;
  end

  wire on = rst_n && armed_q;

  localparam OWED_W = BTCNT_W + 2;

  // shadow table
  reg [BT_DEPTH-1:0] alloc_q;
  reg [BT_DEPTH-1:0] aborted_q;
  reg [BT_DEPTH*CSLOT_W-1:0] cslot_q;
  reg [CSLOT_N*OWED_W-1:0] owed_q;

  wire [BT_DEPTH-1:0] one = {{(BT_DEPTH - 1) {1'b0}}, 1'b1};
  wire [BT_DEPTH-1:0] commit_hot = commit_valid ? (one << commit_tag) : {BT_DEPTH{1'b0}};
  wire [BT_DEPTH-1:0] release_hot = ro_gs_release_valid ? (one << ro_gs_release_tag) : {BT_DEPTH{1'b0}};
  wire [BT_DEPTH-1:0] abort_hot = gs_abort_valid ? (one << gs_abort_tag) : {BT_DEPTH{1'b0}};
  wire released_live = ro_gs_release_valid && alloc_q[ro_gs_release_tag];
  wire [CSLOT_W-1:0] released_cslot = cslot_q[ro_gs_release_tag*CSLOT_W+:CSLOT_W];

  // A released entry owes one code slot use, and so does a rejected grant.
  reg [CSLOT_N*OWED_W-1:0] owed_next;
  integer c;

  always @* begin
    owed_next = owed_q;
    for (c = 0; c < CSLOT_N; c = c + 1) begin
      owed_next[c*OWED_W+:OWED_W] = owed_q[c*OWED_W+:OWED_W]
          + (released_live && (released_cslot == CSLOT_W'(c)))
          + (accept_giveback_valid && (accept_giveback_slot == CSLOT_W'(c)))
          - (gs_ct_release_valid && (gs_ct_release_slot == CSLOT_W'(c)));
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_q   <= {BT_DEPTH{1'b0}};
      aborted_q <= {BT_DEPTH{1'b0}};
      owed_q    <= {(CSLOT_N * OWED_W) {1'b0}};
    end else begin
      alloc_q   <= (alloc_q & ~release_hot) | commit_hot;
      aborted_q <= (aborted_q | abort_hot) & ~release_hot;
      owed_q    <= owed_next;
    end
  end

  always @(posedge clk) begin
    if (commit_valid) cslot_q[commit_tag*CSLOT_W+:CSLOT_W] <= commit_cslot;
  end

  // allocation and release
  // Commits alone take entries, so a tag that the free search offered stays
  // free until the commit, however late in the acceptance it comes.
  entry_allocated_once :
  assert property (@(posedge clk) disable iff (!on) !commit_valid || !table_alloc[commit_tag]);

  // From the decision on, the free tag search has seen the previous commit.
  wire accept_late = (accept_state >= 3'd2) && (accept_state <= 3'd5);

  free_tag_ready :
  assert property (@(posedge clk) disable iff (!on)
      !accept_late || (free_valid && !table_alloc[commit_tag]));

  entry_map :
  assert property (@(posedge clk) disable iff (!on) table_records == alloc_q);

  entry_holders :
  assert property (@(posedge clk) disable iff (!on)
      ((table_records | table_line | abort_hold) & ~table_alloc) == 0);

  entry_freed_unheld :
  assert property (@(posedge clk) disable iff (!on)
      (table_freed & (table_records | table_line | abort_hold | ~table_alloc)) == 0);

  entry_count :
  assert property (@(posedge clk) disable iff (!on) gs_rg_entries == BTCNT_W'($countones(
      table_alloc
  )));

  use_returned_once :
  assert property (@(posedge clk) disable iff (!on)
      !gs_ct_release_valid || (owed_q[gs_ct_release_slot*OWED_W+:OWED_W] != 0));

  // The table counts the uses still to give back, one cycle after a release.
  genvar k;

  generate
    for (k = 0; k < BT_DEPTH; k = k + 1) begin : g_entry
      entry_cslot_held :
      assert property (@(posedge clk) disable iff (!on)
          !alloc_q[k] || (entry_cslots[k*CSLOT_W+:CSLOT_W] == cslot_q[k*CSLOT_W+:CSLOT_W]));
    end
  endgenerate

  generate
    for (k = 0; k < CSLOT_N; k = k + 1) begin : g_cslot
      use_count :
      assert property (@(posedge clk) disable iff (!on)
          owed_q[k*OWED_W+:OWED_W] == uses[k*USES_W+:USES_W]
              + (return_valid && (return_slot == CSLOT_W'(k)))
              + (gs_ct_release_valid && (gs_ct_release_slot == CSLOT_W'(k))));

      use_count_bounded :
      assert property (@(posedge clk) disable iff (!on) owed_q[k*OWED_W+:OWED_W] <= BT_DEPTH + 1);
    end
  endgenerate

  // abort broadcast
  abort_names_allocated :
  assert property (@(posedge clk) disable iff (!on) !gs_abort_valid || alloc_q[gs_abort_tag]);

  abort_once_per_burst :
  assert property (@(posedge clk) disable iff (!on) !gs_abort_valid || !aborted_q[gs_abort_tag]);

  aborted_map :
  assert property (@(posedge clk) disable iff (!on) gs_tag_aborted == aborted_q);

  // An abort is taken once per burst and is then pending, picked, broadcast
  // or done, one stage at a time.
  wire [BT_DEPTH-1:0] picked = pick_valid ? (one << pick_tag) : {BT_DEPTH{1'b0}};
  wire [BT_DEPTH-1:0] sent = abort_hot;

  abort_taken_allocated :
  assert property (@(posedge clk) disable iff (!on) (abort_taken & ~table_alloc) == 0);

  abort_held :
  assert property (@(posedge clk) disable iff (!on) ((abort_pending | picked) & ~abort_hold) == 0);

  // every broadcast abort is counted, and a counted one that is not broadcast
  // names a burst whose records have all left
  reg count_valid_q;
  reg [TAG_W-1:0] count_tag_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_valid_q <= 1'b0;
      count_tag_q   <= {TAG_W{1'b0}};
    end else begin
      count_valid_q <= pick_valid;
      count_tag_q   <= pick_tag;
    end
  end

  abort_counted :
  assert property (@(posedge clk) disable iff (!on)
      gs_rg_abort_valid == count_valid_q && (!gs_abort_valid || gs_rg_abort_valid));

  abort_count_only_delivered :
  assert property (@(posedge clk) disable iff (!on)
      !gs_rg_abort_valid || gs_abort_valid || !alloc_q[count_tag_q]);

  abort_stages_taken :
  assert property (@(posedge clk) disable iff (!on)
      ((abort_pending | (sent & alloc_q) | aborted_q) & ~abort_taken) == 0);

  abort_stages_apart :
  assert property (@(posedge clk) disable iff (!on)
      ((abort_pending & (picked | sent | aborted_q)) | (picked & (sent | aborted_q)) |
       (sent & aborted_q)) == 0);

endmodule

bind nh_gs nh_gs_table_sva #(
    .ZMAX(ZMAX)
) u_nh_gs_table_sva (
    .clk                  (clk),
    .rst_n                (rst_n),
    .commit_valid         (commit_valid),
    .commit_tag           (table_free_tag),
    .commit_cslot         (commit_cslot),
    .accept_giveback_valid(accept_giveback_valid),
    .accept_giveback_slot (accept_giveback_slot),
    .table_alloc          (table_alloc),
    .table_records        (table_records),
    .table_line           (u_table.line_q),
    .table_freed          (table_freed),
    .abort_hold           (abort_hold),
    .gs_rg_entries        (gs_rg_entries),
    .gs_ct_release_valid  (gs_ct_release_valid),
    .gs_ct_release_slot   (gs_ct_release_slot),
    .gs_abort_valid       (gs_abort_valid),
    .gs_rg_abort_valid    (gs_rg_abort_valid),
    .gs_abort_tag         (gs_abort_tag),
    .gs_tag_aborted       (gs_tag_aborted),
    .ro_gs_release_valid  (ro_gs_release_valid),
    .ro_gs_release_tag    (ro_gs_release_tag),
    .accept_state         (u_accept.state_q),
    .free_valid           (table_free_valid),
    .entry_cslots         (u_table.cslot_entries),
    .abort_taken          (u_abort.taken_q),
    .abort_pending        (u_abort.pending_q),
    .pick_valid           (u_abort.abort_pick_valid),
    .pick_tag             (abort_pick_tag),
    .uses                 (u_table.uses_q),
    .return_valid         (u_table.release_s1_q),
    .return_slot          (u_table.release_slot_s1_q)
);

// Every event of the units after the sequencer names an entry that the table
// still holds, for reorder or for the line, so no entry is handed to a new
// grant while any unit can still name it. The burst table proof checks it
// against its neighbours' promises, and the top level against the units.
module nh_gs_name_sva #(
    parameter ZMAX = 64
) (
    clk,
    rst_n,
    table_alloc,
    table_held,
    co_gs_evt_valid,
    co_gs_evt_tag,
    co_ig_valid,
    co_ig_tag,
    ig_gs_overflow_valid,
    ig_gs_overflow_tag,
    ig_sc_head_valid,
    ig_sc_head_tag,
    sc_dc_load_valid,
    sc_dc_load_tag,
    sc_ro_alloc_valid,
    sc_ro_alloc_tag,
    ro_gs_release_valid,
    ro_gs_release_tag
);

  `include "nh_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire [BT_DEPTH-1:0] table_alloc;
  input wire [BT_DEPTH-1:0] table_held;
  input wire co_gs_evt_valid;
  input wire [TAG_W-1:0] co_gs_evt_tag;
  input wire co_ig_valid;
  input wire [TAG_W-1:0] co_ig_tag;
  input wire ig_gs_overflow_valid;
  input wire [TAG_W-1:0] ig_gs_overflow_tag;
  input wire ig_sc_head_valid;
  input wire [TAG_W-1:0] ig_sc_head_tag;
  input wire sc_dc_load_valid;
  input wire [TAG_W-1:0] sc_dc_load_tag;
  input wire sc_ro_alloc_valid;
  input wire [TAG_W-1:0] sc_ro_alloc_tag;
  input wire ro_gs_release_valid;
  input wire [TAG_W-1:0] ro_gs_release_tag;

  // armed by the first reset
  reg armed_q = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) armed_q <= 1'b1;
  end

  wire on = rst_n && armed_q;

  held_allocated :
  assert property (@(posedge clk) disable iff (!on) (table_held & ~table_alloc) == 0);

  // correlator
  name_co_event :
  assert property (@(posedge clk) disable iff (!on) !co_gs_evt_valid || table_held[co_gs_evt_tag]);

  name_co_word :
  assert property (@(posedge clk) disable iff (!on) !co_ig_valid || table_held[co_ig_tag]);

  // ingest
  name_ig_overflow :
  assert property (@(posedge clk) disable iff (!on)
      !ig_gs_overflow_valid || table_held[ig_gs_overflow_tag]);

  name_ig_head :
  assert property (@(posedge clk) disable iff (!on) !ig_sc_head_valid || table_held[ig_sc_head_tag]);

  // scheduler
  name_sc_load :
  assert property (@(posedge clk) disable iff (!on) !sc_dc_load_valid || table_held[sc_dc_load_tag]);

  name_sc_alloc :
  assert property (@(posedge clk) disable iff (!on) !sc_ro_alloc_valid || table_held[sc_ro_alloc_tag]);

  // reorder
  name_ro_release :
  assert property (@(posedge clk) disable iff (!on)
      !ro_gs_release_valid || table_held[ro_gs_release_tag]);

endmodule

`ifndef FORMAL

bind nh_top nh_gs_name_sva #(
    .ZMAX(ZMAX)
) u_nh_gs_name_sva (
    .clk                 (clk),
    .rst_n               (rst_n_gs),
    .table_alloc         (u_gs.table_alloc),
    .table_held          (u_gs.table_records | u_gs.u_table.line_q),
    .co_gs_evt_valid     (co_gs_evt_valid),
    .co_gs_evt_tag       (co_gs_evt_tag),
    .co_ig_valid         (co_ig_valid),
    .co_ig_tag           (co_ig_tag),
    .ig_gs_overflow_valid(ig_gs_overflow_valid),
    .ig_gs_overflow_tag  (ig_gs_overflow_tag),
    .ig_sc_head_valid    (ig_sc_head_valid),
    .ig_sc_head_tag      (ig_sc_head_cwd[CWD_TAG_LSB+:TAG_W]),
    .sc_dc_load_valid    (sc_dc_load_valid),
    .sc_dc_load_tag      (sc_dc_load_cwd[CWD_TAG_LSB+:TAG_W]),
    .sc_ro_alloc_valid   (sc_ro_alloc_valid),
    .sc_ro_alloc_tag     (sc_ro_alloc_cwd[CWD_TAG_LSB+:TAG_W]),
    .ro_gs_release_valid (ro_gs_release_valid),
    .ro_gs_release_tag   (ro_gs_release_tag)
);

`endif
