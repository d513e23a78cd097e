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
  input wire commit_valid;
  input wire [TAG_W-1:0] commit_tag;
  input wire head_pop;
  input wire fetch_valid;
  input wire [TAG_W-1:0] head_tag;
  input wire accept_idle;
  input wire gs_rg_reject;

  localparam ACCEPT_CYCLES = 32;

  // grant handshake
  tready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !grant_tready);

  tready_unsynced :
  assert property (@(posedge clk) disable iff (!rst_n) !gs_rg_synced |-> !grant_tready);

  tready_full :
  assert property (@(posedge clk) disable iff (!rst_n) (gs_rg_entries == BT_DEPTH) |-> !grant_tready);

  acquire_on_handshake :
  assert property (@(posedge clk) disable iff (!rst_n)
      gs_ct_acquire_valid |-> grant_tvalid && grant_tready);

  accept_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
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
  assert property (@(posedge clk) disable iff (!rst_n) grant_tready |-> !checking_q || grant_done);

  grant_single_outcome :
  assert property (@(posedge clk) disable iff (!rst_n) grant_done |-> checking_q && !(gs_rg_reject && commit_valid));

  // code slot uses, never more returned than taken
  reg [BTCNT_W+1:0] uses_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) uses_q <= 0;
    else uses_q <= uses_q + gs_ct_acquire_valid - gs_ct_release_valid;
  end

  uses_returned :
  assert property (@(posedge clk) disable iff (!rst_n) gs_ct_release_valid |-> uses_q != 0);

  uses_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) uses_q <= BT_DEPTH + 1);

  // burst table
  commit_free_entry :
  assert property (@(posedge clk) disable iff (!rst_n) commit_valid |-> !table_alloc[commit_tag]);

  snapshot_port :
  assert property (@(posedge clk) disable iff (!rst_n) !(commit_valid && fetch_valid));

  release_allocated :
  assert property (@(posedge clk) disable iff (!rst_n)
      ro_gs_release_valid |-> table_alloc[ro_gs_release_tag]);

  // aborts
  abort_allocated :
  assert property (@(posedge clk) disable iff (!rst_n) gs_abort_valid |-> table_alloc[gs_abort_tag]);

  abort_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      gs_abort_valid |-> !gs_tag_aborted[gs_abort_tag]);

  reg [TAG_W-1:0] abort_tag_q;

  always @(posedge clk) abort_tag_q <= gs_abort_tag;

  abort_marked :
  assert property (@(posedge clk) disable iff (!rst_n)
      gs_abort_valid && !(ro_gs_release_valid && (ro_gs_release_tag == gs_abort_tag))
      |=> gs_tag_aborted[abort_tag_q]);

  aborted_allocated :
  assert property (@(posedge clk) disable iff (!rst_n) (gs_tag_aborted & ~table_alloc) == 0);

  // window
  open_searches :
  assert property (@(posedge clk) disable iff (!rst_n) gs_co_open |-> gs_co_valid && gs_co_search);

  search_valid :
  assert property (@(posedge clk) disable iff (!rst_n) gs_co_search |-> gs_co_valid);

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
  assert property (@(posedge clk) disable iff (!rst_n) head_pop |-> order_wr_q != order_rd_q);

  queue_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      head_pop |-> head_tag == order_tag[order_rd_q[TAG_W-1:0]]);

endmodule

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
    .commit_valid       (commit_valid),
    .commit_tag         (table_free_tag),
    .head_pop           (u_head.head_pop),
    .fetch_valid        (fetch_valid),
    .head_tag           (head_tag),
    .accept_idle        (grant_tready || !gs_rg_synced || (gs_rg_entries == BT_DEPTH)),
    .gs_rg_reject       (gs_rg_reject)
);
