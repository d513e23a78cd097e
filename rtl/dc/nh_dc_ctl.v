// Decoder slot control: the life of the four decoder slots and the control of
// the row pipeline. Slot k owns the cycles in which the turn counter equals k.
// A row is planned four cycles ahead of its stage 1, fetches its code table row
// and old message in the pre-stages and issues unless its slot has stopped, been
// aborted or still lacks a column of the row. A stopped codeword goes to unload
// with one rotate-back row and its slot is offered at once, or while its last
// row is in stage 3 when the scheduler announced the last iteration, so the
// next load follows unload column by column and the first rows of the next
// codeword start while its last columns load.
module nh_dc_ctl #(
    parameter ZMAX = 64
) (
    clk,
    rst_n,
    sc_dc_load_valid,
    sc_dc_load_dslot,
    sc_dc_load_cwd,
    sc_dc_load_desc,
    dc_sc_slot_free,
    dc_sc_bnd_valid,
    dc_sc_bnd_dslot,
    dc_sc_bnd_iters,
    dc_sc_bnd_clean,
    sc_dc_dec_valid,
    sc_dc_dec_dslot,
    sc_dc_dec_stop,
    sc_dc_dec_last,
    gs_tag_aborted,
    ct_slot_zlog,
    ct_slot_mb,
    dc_ct_rd_valid,
    dc_ct_rd_slot,
    dc_ct_rd_row,
    ct_dc_row_en,
    ct_dc_row_shift,
    ld_done_valid,
    ld_done_slot,
    ld_done_aborted,
    ld_we,
    ld_slot,
    ul_push_valid,
    ul_push_slot,
    ul_push_desc,
    ul_push_tag,
    ul_push_p,
    ul_push_s,
    ul_push_k,
    ul_push_n,
    ul_push_zlog,
    ul_push_iters,
    ul_push_failed,
    ul_push_aborted,
    ul_push_settle,
    ul_due,
    ul_queued,
    ul_crowded,
    ul_reading,
    ul_slot,
    p2_read,
    p2_slot,
    p2_row,
    p1_valid,
    p1_slot,
    p1_zero,
    p1_en,
    p1_shift,
    s1_slot,
    s1_move,
    s1_check,
    s1_tag,
    s3_zmask,
    s3_fail,
    s4_slot,
    s4_write,
    s4_rot,
    s4_msg_write,
    s4_row,
    s4_tag,
    s4_zmask,
    s4_move,
    s5_flip
);

  `include "nh_defs.vh"

  localparam ST_W = 2;
  localparam [ST_W-1:0] ST_IDLE = 2'd0;
  localparam [ST_W-1:0] ST_LOAD = 2'd1;
  localparam [ST_W-1:0] ST_RUN = 2'd2;

  localparam MOVE_W = COL_W * NB_MAX;
  localparam SETTLE_W = 3;

  // The rotate-back row issues in the cycle after the stop decision and writes
  // back four cycles later, so unload may read from the fifth cycle after the
  // push. This holds because the decision always follows the boundary by one
  // cycle.
  localparam [SETTLE_W-1:0] SETTLE = 3'd5;

  // After an announced last iteration the push comes with the last row's
  // stage 5, and the rotate-back row, issued at the slot's next turn, writes
  // back three cycles later.
  localparam [SETTLE_W-1:0] SETTLE_LAST = 3'd3;

  input wire clk;
  input wire rst_n;

  // admission
  input wire sc_dc_load_valid;
  input wire [DSLOT_W-1:0] sc_dc_load_dslot;
  input wire [CWD_W-1:0] sc_dc_load_cwd;
  input wire [DESC_W-1:0] sc_dc_load_desc;
  output wire [DEC_SLOTS-1:0] dc_sc_slot_free;

  // iteration boundary
  output reg dc_sc_bnd_valid;
  output reg [DSLOT_W-1:0] dc_sc_bnd_dslot;
  output reg [ITER_W-1:0] dc_sc_bnd_iters;
  output reg dc_sc_bnd_clean;
  input wire sc_dc_dec_valid;
  input wire [DSLOT_W-1:0] sc_dc_dec_dslot;
  input wire sc_dc_dec_stop;
  input wire sc_dc_dec_last;

  input wire [BT_DEPTH-1:0] gs_tag_aborted;

  // code table
  input wire [CSLOT_N*ZLOG_W-1:0] ct_slot_zlog;
  input wire [CSLOT_N*ROW_W-1:0] ct_slot_mb;
  output reg dc_ct_rd_valid;
  output reg [CSLOT_W-1:0] dc_ct_rd_slot;
  output reg [ROW_W-1:0] dc_ct_rd_row;
  input wire [NB_MAX-1:0] ct_dc_row_en;
  input wire [NB_MAX*SHIFT_W-1:0] ct_dc_row_shift;

  // load and unload
  input wire ld_done_valid;
  input wire [DSLOT_W-1:0] ld_done_slot;
  input wire ld_done_aborted;
  input wire [NB_MAX-1:0] ld_we;
  input wire [DSLOT_W-1:0] ld_slot;
  output wire ul_push_valid;
  output wire [DSLOT_W-1:0] ul_push_slot;
  output wire [DESC_W-1:0] ul_push_desc;
  output wire [TAG_W-1:0] ul_push_tag;
  output wire [CW_W-1:0] ul_push_p;
  output wire [CW_W-1:0] ul_push_s;
  output wire [CW_W-1:0] ul_push_k;
  output wire [CW_W-1:0] ul_push_n;
  output wire [ZLOG_W-1:0] ul_push_zlog;
  output wire [ITER_W-1:0] ul_push_iters;
  output wire ul_push_failed;
  output wire ul_push_aborted;
  output wire [SETTLE_W-1:0] ul_push_settle;
  output wire [DEC_SLOTS-1:0] ul_due;
  input wire [DEC_SLOTS-1:0] ul_queued;
  input wire ul_crowded;
  input wire ul_reading;
  input wire [DSLOT_W-1:0] ul_slot;

  // row pipeline
  output wire p2_read;
  output wire [DSLOT_W-1:0] p2_slot;
  output wire [ROW_W-1:0] p2_row;
  output wire p1_valid;
  output wire [DSLOT_W-1:0] p1_slot;
  output wire p1_zero;
  output wire [NB_MAX-1:0] p1_en;
  output wire [NB_MAX*SHIFT_W-1:0] p1_shift;
  output wire [DSLOT_W-1:0] s1_slot;
  output reg [MOVE_W-1:0] s1_move;
  output wire s1_check;
  output reg [TAG_W-1:0] s1_tag;
  output reg [ZMAX-1:0] s3_zmask;
  input wire s3_fail;
  output wire [DSLOT_W-1:0] s4_slot;
  output wire s4_write;
  output wire s4_rot;
  output wire s4_msg_write;
  output wire [ROW_W-1:0] s4_row;
  output reg [TAG_W-1:0] s4_tag;
  output reg [ZMAX-1:0] s4_zmask;
  output reg [MOVE_W-1:0] s4_move;
  input wire [NB_MAX-1:0] s5_flip;

  integer k;
  genvar c;
  genvar l;

  function [DEC_SLOTS-1:0] slot_bit;
    input [DSLOT_W-1:0] slot;
    begin
      slot_bit = {{(DEC_SLOTS - 1) {1'b0}}, 1'b1} << slot;
    end
  endfunction

  // turn: slot in stage 1, the other stages follow from it
  reg  [DSLOT_W-1:0] turn_q;

  wire [DSLOT_W-1:0] plan_slot = turn_q;
  wire [DSLOT_W-1:0] issue_slot = turn_q + 2'd1;
  wire [DSLOT_W-1:0] bnd_slot = turn_q;

  wire [DSLOT_W-1:0] s3_slot = turn_q + 2'd2;

  assign p2_slot = turn_q + 2'd2;
  assign p1_slot = issue_slot;
  assign s1_slot = turn_q;
  assign s4_slot = issue_slot;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) turn_q <= {DSLOT_W{1'b0}};
    else turn_q <= turn_q + 1'b1;
  end

  // slot state
  reg [ST_W-1:0] st_q[0:DEC_SLOTS-1];
  reg [DEC_SLOTS-1:0] abt_q;
  reg [DEC_SLOTS-1:0] stop_q;
  reg [DEC_SLOTS-1:0] clean_acc_q;
  reg [DEC_SLOTS-1:0] last_clean_q;
  reg [ROW_W-1:0] row_q[0:DEC_SLOTS-1];
  reg [ITER_W-1:0] iter_q[0:DEC_SLOTS-1];
  reg [ITER_W-1:0] last_iters_q[0:DEC_SLOTS-1];
  reg [DEC_SLOTS-1:0] back_q;
  reg [DEC_SLOTS-1:0] filled_q;
  reg [DEC_SLOTS-1:0] final_q;
  reg [DEC_SLOTS-1:0] ending_q;
  reg [DEC_SLOTS-1:0] pend_q;
  reg [NB_MAX-1:0] loaded_q[0:DEC_SLOTS-1];

  // slot context, valid while the slot is not idle
  reg [CWD_W-1:0] cwd_q[0:DEC_SLOTS-1];
  reg [DESC_W-1:0] desc_q[0:DEC_SLOTS-1];
  reg [ZLOG_W-1:0] zlog_q[0:DEC_SLOTS-1];
  reg [ROW_W-1:0] mb_q[0:DEC_SLOTS-1];

  wire [CSLOT_W-1:0] load_cslot = sc_dc_load_cwd[CWD_CSLOT_LSB+:CSLOT_W];

  always @(posedge clk) begin
    if (sc_dc_load_valid) begin
      cwd_q[sc_dc_load_dslot]  <= sc_dc_load_cwd;
      desc_q[sc_dc_load_dslot] <= sc_dc_load_desc;
      zlog_q[sc_dc_load_dslot] <= ct_slot_zlog[load_cslot*ZLOG_W+:ZLOG_W];
      mb_q[sc_dc_load_dslot]   <= ct_slot_mb[load_cslot*ROW_W+:ROW_W];
    end
  end

  // stop decision
  // A stopped codeword is pushed to unload in the decision cycle, while its
  // context is still in place, and the slot is free from that cycle on. A load
  // lands in the next cycle at the earliest, together with the rotate-back row,
  // which takes nothing from the slot's context after its pre-stage. A stop
  // that meets the push of a last iteration waits, and its slot is not offered
  // until it is pushed.
  wire dec_stop = sc_dc_dec_valid && sc_dc_dec_stop;
  wire [DSLOT_W-1:0] dec_slot = sc_dc_dec_dslot;
  wire stop_take = dec_stop && (st_q[dec_slot] == ST_RUN) && !abt_q[dec_slot];
  wire [DEC_SLOTS-1:0] stop_want = pend_q | (stop_take ? slot_bit(dec_slot) : {DEC_SLOTS{1'b0}});

  // announced last iteration
  // Its codeword is pushed with the last row's stage 5 and reports no
  // boundary. The slot is offered from the cycle in which that row is in
  // stage 3, so a load can land while the row is still in stage 4, and the
  // push takes its context from a copy made in that cycle.
  wire dec_last = sc_dc_dec_valid && !sc_dc_dec_stop && sc_dc_dec_last;
  reg s3_final_q;
  reg s4_final_q;
  reg s5_final_q;
  wire last_push = s5_final_q;

  wire stop_push = !last_push && (|stop_want);
  reg [DSLOT_W-1:0] stop_slot;
  integer f;

  always @(*) begin
    stop_slot = dec_slot;
    for (f = DEC_SLOTS - 1; f >= 0; f = f - 1) begin
      if (pend_q[f]) stop_slot = f[DSLOT_W-1:0];
    end
  end

  wire [DEC_SLOTS-1:0] stop_free = stop_push ? slot_bit(stop_slot) : {DEC_SLOTS{1'b0}};
  wire [DEC_SLOTS-1:0] last_free = (s3_final_q ? slot_bit(
      s3_slot
  ) : {DEC_SLOTS{1'b0}}) | (s4_final_q ? slot_bit(
      s4_slot
  ) : {DEC_SLOTS{1'b0}}) | (s5_final_q ? slot_bit(
      bnd_slot
  ) : {DEC_SLOTS{1'b0}});

  // A crowded unload queue holds back every offer. A load that the scheduler
  // decided in the cycle before still lands.
  for (c = 0; c < DEC_SLOTS; c = c + 1) begin : g_free
    assign dc_sc_slot_free[c] = !ul_crowded &&
        ((st_q[c] == ST_IDLE) || stop_free[c] || (last_free[c] && (st_q[c] == ST_RUN)));
  end

  // slots whose previous codeword unload has still to read
  wire [DEC_SLOTS-1:0] ul_pending;

  for (c = 0; c < DEC_SLOTS; c = c + 1) begin : g_pending
    assign ul_pending[c] = ul_queued[c] || ending_q[c] || (ul_reading && (ul_slot == c));
  end

  assign ul_due = ending_q;

  // plan four cycles ahead of stage 1
  wire plan_live = (st_q[plan_slot] == ST_RUN) || (st_q[plan_slot] == ST_LOAD);
  wire plan_go = plan_live && !stop_q[plan_slot] && !abt_q[plan_slot] && !ending_q[plan_slot];
  wire plan_last = (row_q[plan_slot] == mb_q[plan_slot] - 1'b1);

  reg p2_valid_q;
  reg p2_first_q;
  reg [ROW_W-1:0] p2_row_q;
  reg [ITER_W-1:0] p2_iter_q;
  reg p2_last_q;
  reg p1_valid_q;
  reg p1_first_q;
  reg [ROW_W-1:0] p1_row_q;
  reg [ITER_W-1:0] p1_iter_q;
  reg p1_last_q;
  reg [ITER_W-1:0] p3_iter_q;
  reg p3_last_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dc_ct_rd_valid <= 1'b0;
      dc_ct_rd_slot <= {CSLOT_W{1'b0}};
      dc_ct_rd_row <= {ROW_W{1'b0}};
      p3_iter_q <= {ITER_W{1'b0}};
      p3_last_q <= 1'b0;
      p2_valid_q <= 1'b0;
      p2_first_q <= 1'b0;
      p2_row_q <= {ROW_W{1'b0}};
      p2_iter_q <= {ITER_W{1'b0}};
      p2_last_q <= 1'b0;
      p1_valid_q <= 1'b0;
      p1_first_q <= 1'b0;
      p1_row_q <= {ROW_W{1'b0}};
      p1_iter_q <= {ITER_W{1'b0}};
      p1_last_q <= 1'b0;
    end else begin
      dc_ct_rd_valid <= plan_go;
      dc_ct_rd_slot <= plan_go ? cwd_q[plan_slot][CWD_CSLOT_LSB+:CSLOT_W] : {CSLOT_W{1'b0}};
      dc_ct_rd_row <= row_q[plan_slot];
      p3_iter_q <= iter_q[plan_slot];
      p3_last_q <= plan_last;
      p2_valid_q <= dc_ct_rd_valid;
      p2_first_q <= (p3_iter_q == 1);
      p2_row_q <= dc_ct_rd_row;
      p2_iter_q <= p3_iter_q;
      p2_last_q <= p3_last_q;
      p1_valid_q <= p2_valid_q;
      p1_first_q <= p2_first_q;
      p1_row_q <= p2_row_q;
      p1_iter_q <= p2_iter_q;
      p1_last_q <= p2_last_q;
    end
  end

  // pre-stage p2: old message read, code table row arrives
  assign p2_read = p2_valid_q && !p2_first_q;
  assign p2_row  = p2_row_q;

  // A row of a slot that is still loading may issue once every column it
  // enables is written, counting the write of this cycle. The last row of an
  // iteration waits for the whole load, so no boundary and no rotate-back row
  // can meet a load write.
  wire [NB_MAX-1:0] fresh_p2 = (ld_slot == p2_slot) ? ld_we : {NB_MAX{1'b0}};
  wire [NB_MAX-1:0] missing_p2 = ct_dc_row_en & ~(loaded_q[p2_slot] | fresh_p2);
  wire ready_p2 = (st_q[p2_slot] == ST_RUN) ||
                  ((st_q[p2_slot] == ST_LOAD) && !p2_last_q && !(|missing_p2));
  reg ready_p1_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) ready_p1_q <= 1'b0;
    else ready_p1_q <= ready_p2;
  end

  // columns written by the load of each slot's codeword
  integer m;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (m = 0; m < DEC_SLOTS; m = m + 1) loaded_q[m] <= {NB_MAX{1'b0}};
    end else begin
      for (m = 0; m < DEC_SLOTS; m = m + 1) begin
        if (sc_dc_load_valid && (sc_dc_load_dslot == m[DSLOT_W-1:0])) begin
          loaded_q[m] <= {NB_MAX{1'b0}};
        end else if (ld_slot == m[DSLOT_W-1:0]) begin
          loaded_q[m] <= loaded_q[m] | ld_we;
        end
      end
    end
  end

  // Count the disabled columns below each column as soon as the row arrives.
  // The count gives every enabled column's distance to its packed position.
  for (l = 0; l <= COL_W; l = l + 1) begin : g_scan
    localparam STEP = (1 << l) >> 1;

    wire [NB_MAX*COL_W-1:0] count;

    for (c = 0; c < NB_MAX; c = c + 1) begin : g_col
      if (l == 0) begin : g_init
        if (c == 0) begin : g_first
          assign count[c*COL_W+:COL_W] = {COL_W{1'b0}};
        end else begin : g_rest
          assign count[c*COL_W+:COL_W] = {{(COL_W - 1) {1'b0}}, !ct_dc_row_en[c-1]};
        end
      end else if (c >= STEP) begin : g_add
        assign count[c*COL_W+:COL_W] = g_scan[l-1].count[c*COL_W+:COL_W] +
            g_scan[l-1].count[(c-STEP)*COL_W+:COL_W];
      end else begin : g_keep
        assign count[c*COL_W+:COL_W] = g_scan[l-1].count[c*COL_W+:COL_W];
      end
    end
  end

  reg [NB_MAX-1:0] en_p1;
  reg [NB_MAX*SHIFT_W-1:0] shift_p1;
  reg [NB_MAX*COL_W-1:0] gap_p1;

  always @(posedge clk) begin
    en_p1 <= ct_dc_row_en;
    shift_p1 <= ct_dc_row_shift;
    gap_p1 <= g_scan[COL_W].count;
  end

  // pre-stage p1: issue or rotate back
  // A stopped slot issues one row with every column enabled at shift 0, which
  // brings its posteriors back to natural order for unload. A planned row that
  // lacks a column is dropped and planned again at the slot's next turn.
  wire issue_live = ((st_q[issue_slot] == ST_RUN) || (st_q[issue_slot] == ST_LOAD)) &&
                    !abt_q[issue_slot] && !stop_q[issue_slot] && !ending_q[issue_slot];
  wire issue_rot = back_q[issue_slot];
  wire issue_try = issue_live && !issue_rot && p1_valid_q;
  wire issue_dec = issue_try && ready_p1_q;
  wire issue_miss = issue_try && !ready_p1_q;
  wire issue_final = issue_dec && p1_last_q && final_q[issue_slot];

  // An aborted slot goes to unload at its turn, when its last row is writing
  // back. It yields to any other push and tries again at its next turn.
  wire abort_push = (st_q[issue_slot] == ST_RUN) && abt_q[issue_slot] && !ending_q[issue_slot] &&
      !pend_q[issue_slot] && !last_push && !stop_push;

  assign p1_valid = issue_dec || issue_rot;
  wire [ZLOG_W-1:0] p1_zlog = zlog_q[issue_slot];
  assign p1_zero = !issue_dec || p1_first_q;
  assign p1_en = issue_rot ? {NB_MAX{1'b1}} : en_p1;
  assign p1_shift = issue_rot ? {(NB_MAX * SHIFT_W) {1'b0}} : shift_p1;

  // pack moves: step l moves an enabled column down by 2^l when bit l of its
  // remaining distance is set
  wire [MOVE_W-1:0] move_p1;

  for (l = 0; l < COL_W; l = l + 1) begin : g_move
    localparam STEP = (1 << l) >> 1;

    wire [NB_MAX-1:0] here;
    wire [NB_MAX*COL_W-1:0] gap;
    wire [NB_MAX-1:0] move;

    if (l == 0) begin : g_init
      assign here = en_p1;
      assign gap  = gap_p1;
    end else begin : g_step
      for (c = 0; c < NB_MAX; c = c + 1) begin : g_col
        wire stay = g_move[l-1].here[c] && !g_move[l-1].move[c];

        if (c + STEP < NB_MAX) begin : g_in
          wire arrive = g_move[l-1].move[c+STEP];

          assign here[c] = stay || arrive;
          assign gap[c*COL_W+:COL_W] = arrive ? g_move[l-1].gap[(c+STEP)*COL_W+:COL_W] :
              g_move[l-1].gap[c*COL_W+:COL_W];
        end else begin : g_edge
          assign here[c] = stay;
          assign gap[c*COL_W+:COL_W] = g_move[l-1].gap[c*COL_W+:COL_W];
        end
      end
    end

    for (c = 0; c < NB_MAX; c = c + 1) begin : g_bit
      assign move[c] = here[c] && gap[c*COL_W+l];
    end

    assign move_p1[l*NB_MAX+:NB_MAX] = issue_rot ? {NB_MAX{1'b0}} : move;
  end

  // check-node mask of the lifting size
  reg [ZMAX-1:0] zmask_p1;

  always @(*) begin
    for (k = 0; k < ZMAX; k = k + 1) zmask_p1[k] = ((k >> p1_zlog) == 0);
  end

  // stage pipeline
  reg s1_valid_q;
  reg s2_valid_q;
  reg s3_valid_q;
  reg s4_valid_q;
  reg s5_valid_q;
  reg s1_rot_q;
  reg s2_rot_q;
  reg s3_rot_q;
  reg s4_rot_q;
  reg s5_rot_q;
  reg s1_first_q;
  reg s1_last_q;
  reg s2_last_q;
  reg s3_last_q;
  reg s4_last_q;
  reg s5_last_q;
  reg [ROW_W-1:0] s1_row_q;
  reg [ROW_W-1:0] s2_row_q;
  reg [ROW_W-1:0] s3_row_q;
  reg [ROW_W-1:0] s4_row_q;
  reg [ITER_W-1:0] s1_iter_q;
  reg [ITER_W-1:0] s2_iter_q;
  reg [ITER_W-1:0] s3_iter_q;
  reg [ITER_W-1:0] s4_iter_q;
  reg [ITER_W-1:0] s5_iter_q;
  reg s4_fail_q;
  reg s5_fail_q;
  reg s5_cancel_q;
  reg s1_final_q;
  reg s2_final_q;
  reg [TAG_W-1:0] s2_tag_q;
  reg [TAG_W-1:0] s3_tag_q;
  reg [MOVE_W-1:0] s2_move_q;
  reg [MOVE_W-1:0] s3_move_q;
  reg [ZMAX-1:0] s1_zmask_q;
  reg [ZMAX-1:0] s2_zmask_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
      s3_valid_q <= 1'b0;
      s4_valid_q <= 1'b0;
      s5_valid_q <= 1'b0;
      s1_rot_q <= 1'b0;
      s2_rot_q <= 1'b0;
      s3_rot_q <= 1'b0;
      s4_rot_q <= 1'b0;
      s5_rot_q <= 1'b0;
      s1_first_q <= 1'b0;
      s1_last_q <= 1'b0;
      s2_last_q <= 1'b0;
      s3_last_q <= 1'b0;
      s4_last_q <= 1'b0;
      s5_last_q <= 1'b0;
      s4_fail_q <= 1'b0;
      s5_fail_q <= 1'b0;
      s5_cancel_q <= 1'b0;
      s1_final_q <= 1'b0;
      s2_final_q <= 1'b0;
      s3_final_q <= 1'b0;
      s4_final_q <= 1'b0;
      s5_final_q <= 1'b0;
      s1_row_q <= {ROW_W{1'b0}};
      s2_row_q <= {ROW_W{1'b0}};
      s3_row_q <= {ROW_W{1'b0}};
      s4_row_q <= {ROW_W{1'b0}};
      s1_iter_q <= {ITER_W{1'b0}};
      s2_iter_q <= {ITER_W{1'b0}};
      s3_iter_q <= {ITER_W{1'b0}};
      s4_iter_q <= {ITER_W{1'b0}};
      s5_iter_q <= {ITER_W{1'b0}};
    end else begin
      s1_valid_q <= p1_valid;
      s2_valid_q <= s1_valid_q;
      s3_valid_q <= s2_valid_q;
      s4_valid_q <= s3_valid_q;
      s5_valid_q <= s4_valid_q;
      s1_rot_q <= issue_rot;
      s2_rot_q <= s1_rot_q;
      s3_rot_q <= s2_rot_q;
      s4_rot_q <= s3_rot_q;
      s5_rot_q <= s4_rot_q;
      s1_first_q <= p1_first_q;
      s1_last_q <= p1_last_q;
      s2_last_q <= s1_last_q;
      s3_last_q <= s2_last_q;
      s4_last_q <= s3_last_q;
      s5_last_q <= s4_last_q;
      s4_fail_q <= s3_valid_q && s3_fail;
      s5_fail_q <= s4_fail_q;
      s5_cancel_q <= !s4_write;
      s1_final_q <= issue_final;
      s2_final_q <= s1_final_q;
      s3_final_q <= s2_final_q;
      s4_final_q <= s3_final_q;
      s5_final_q <= s4_final_q;
      s1_row_q <= p1_row_q;
      s2_row_q <= s1_row_q;
      s3_row_q <= s2_row_q;
      s4_row_q <= s3_row_q;
      s1_iter_q <= p1_iter_q;
      s2_iter_q <= s1_iter_q;
      s3_iter_q <= s2_iter_q;
      s4_iter_q <= s3_iter_q;
      s5_iter_q <= s4_iter_q;
    end
  end

  always @(posedge clk) begin
    s1_tag <= cwd_q[issue_slot][CWD_TAG_LSB+:TAG_W];
    s1_move <= move_p1;
    s2_tag_q <= s1_tag;
    s3_tag_q <= s2_tag_q;
    s4_tag <= s3_tag_q;
    s2_move_q <= s1_move;
    s3_move_q <= s2_move_q;
    s4_move <= s3_move_q;
    s1_zmask_q <= zmask_p1;
    s2_zmask_q <= s1_zmask_q;
    s3_zmask <= s2_zmask_q;
    s4_zmask <= s3_zmask;
  end

  // tag check of the old message after the first iteration
  assign s1_check = s1_valid_q && !s1_rot_q && !s1_first_q;

  // stage 4: the row issued after a boundary is cancelled when the slot stops
  wire s4_cancel = !s4_rot_q && stop_q[s4_slot];

  assign s4_write = s4_valid_q && !s4_cancel;
  assign s4_rot = s4_rot_q;
  assign s4_msg_write = s4_write && !s4_rot_q;
  assign s4_row = s4_row_q;

  // stage 5: iteration boundary
  wire row_dirty = s5_fail_q || (|s5_flip);
  wire row_counts = s5_valid_q && !s5_rot_q && !s5_cancel_q;
  wire bnd_go = row_counts && s5_last_q && (st_q[bnd_slot] == ST_RUN) && !s5_final_q &&
                !abt_q[bnd_slot] && !stop_q[bnd_slot];
  wire bnd_clean = clean_acc_q[bnd_slot] && !row_dirty;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dc_sc_bnd_valid <= 1'b0;
      dc_sc_bnd_dslot <= {DSLOT_W{1'b0}};
      dc_sc_bnd_iters <= {ITER_W{1'b0}};
      dc_sc_bnd_clean <= 1'b0;
    end else begin
      dc_sc_bnd_valid <= bnd_go;
      dc_sc_bnd_dslot <= bnd_slot;
      dc_sc_bnd_iters <= s5_iter_q;
      dc_sc_bnd_clean <= bnd_clean;
    end
  end

  // copy of the context for the push of a last iteration, made while its
  // last row is in stage 4
  reg [TAG_W-1:0] last_tag_q;
  reg [CW_W-1:0] last_p_q;
  reg [CW_W-1:0] last_s_q;
  reg [CW_W-1:0] last_k_q;
  reg [CW_W-1:0] last_n_q;
  reg [DESC_W-1:0] last_desc_q;
  reg [ZLOG_W-1:0] last_zlog_q;
  reg last_clean_acc_q;
  reg last_abt_q;

  always @(posedge clk) begin
    if (s4_final_q) begin
      last_tag_q <= cwd_q[s4_slot][CWD_TAG_LSB+:TAG_W];
      last_p_q <= cwd_q[s4_slot][CWD_P_LSB+:CW_W];
      last_s_q <= cwd_q[s4_slot][CWD_S_LSB+:CW_W];
      last_k_q <= cwd_q[s4_slot][CWD_K_LSB+:CW_W];
      last_n_q <= cwd_q[s4_slot][CWD_N_LSB+:CW_W];
      last_desc_q <= desc_q[s4_slot];
      last_zlog_q <= zlog_q[s4_slot];
      last_clean_acc_q <= clean_acc_q[s4_slot];
      last_abt_q <= abt_q[s4_slot];
    end
  end

  // completion to unload
  wire [DSLOT_W-1:0] live_slot = stop_push ? stop_slot : issue_slot;

  assign ul_push_valid = last_push || stop_push || abort_push;
  assign ul_push_slot = last_push ? bnd_slot : live_slot;
  assign ul_push_desc = last_push ? last_desc_q : desc_q[live_slot];
  assign ul_push_tag = last_push ? last_tag_q : cwd_q[live_slot][CWD_TAG_LSB+:TAG_W];
  assign ul_push_p = last_push ? last_p_q : cwd_q[live_slot][CWD_P_LSB+:CW_W];
  assign ul_push_s = last_push ? last_s_q : cwd_q[live_slot][CWD_S_LSB+:CW_W];
  assign ul_push_k = last_push ? last_k_q : cwd_q[live_slot][CWD_K_LSB+:CW_W];
  assign ul_push_n = last_push ? last_n_q : cwd_q[live_slot][CWD_N_LSB+:CW_W];
  assign ul_push_zlog = last_push ? last_zlog_q : zlog_q[live_slot];
  assign ul_push_iters = last_push ? s5_iter_q : last_iters_q[live_slot];
  assign ul_push_failed = last_push ? !(last_clean_acc_q && !row_dirty) : !last_clean_q[live_slot];
  assign ul_push_aborted = last_push ? last_abt_q : !stop_push;
  assign ul_push_settle = last_push ? SETTLE_LAST : stop_push ? SETTLE : {SETTLE_W{1'b0}};

  // slot state updates
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (k = 0; k < DEC_SLOTS; k = k + 1) begin
        st_q[k] <= ST_IDLE;
        row_q[k] <= {ROW_W{1'b0}};
        iter_q[k] <= {ITER_W{1'b0}};
        last_iters_q[k] <= {ITER_W{1'b0}};
      end
      abt_q <= {DEC_SLOTS{1'b0}};
      stop_q <= {DEC_SLOTS{1'b0}};
      clean_acc_q <= {DEC_SLOTS{1'b0}};
      last_clean_q <= {DEC_SLOTS{1'b0}};
      back_q <= {DEC_SLOTS{1'b0}};
      filled_q <= {DEC_SLOTS{1'b0}};
      final_q <= {DEC_SLOTS{1'b0}};
      ending_q <= {DEC_SLOTS{1'b0}};
      pend_q <= {DEC_SLOTS{1'b0}};
    end else begin
      for (k = 0; k < DEC_SLOTS; k = k + 1) begin
        // abort is sticky until the slot is loaded again
        if (st_q[k] != ST_IDLE) begin
          abt_q[k] <= abt_q[k] || gs_tag_aborted[cwd_q[k][CWD_TAG_LSB+:TAG_W]];
        end

        // row sequence, stepped back for a dropped row
        if (plan_go && (plan_slot == k[DSLOT_W-1:0])) begin
          if (plan_last) begin
            row_q[k]  <= {ROW_W{1'b0}};
            iter_q[k] <= iter_q[k] + 1'b1;
          end else begin
            row_q[k] <= row_q[k] + 1'b1;
          end
        end

        if (issue_miss && (issue_slot == k[DSLOT_W-1:0])) begin
          row_q[k]  <= p1_row_q;
          iter_q[k] <= p1_iter_q;
        end

        // load progress
        if (ld_done_valid && (ld_done_slot == k[DSLOT_W-1:0])) begin
          filled_q[k] <= 1'b1;
          if (ld_done_aborted) abt_q[k] <= 1'b1;
        end

        // clean iteration
        if (row_counts && (bnd_slot == k[DSLOT_W-1:0])) begin
          if (s5_last_q) begin
            clean_acc_q[k] <= 1'b1;
          end else begin
            clean_acc_q[k] <= clean_acc_q[k] && !row_dirty;
          end
        end

        if (bnd_go && (bnd_slot == k[DSLOT_W-1:0])) begin
          last_iters_q[k] <= s5_iter_q;
          last_clean_q[k] <= bnd_clean;
        end

        // scheduler decision
        if (dec_stop && (dec_slot == k[DSLOT_W-1:0]) && (st_q[k] == ST_RUN)) begin
          stop_q[k] <= 1'b1;
        end
        if (dec_last && (dec_slot == k[DSLOT_W-1:0]) && (st_q[k] == ST_RUN)) begin
          final_q[k] <= 1'b1;
        end
        pend_q[k] <= stop_want[k] && !(stop_push && (stop_slot == k[DSLOT_W-1:0]));

        // rotate-back row due at the slot's next turn
        if (issue_rot && (issue_slot == k[DSLOT_W-1:0])) back_q[k] <= 1'b0;
        if (stop_take && (dec_slot == k[DSLOT_W-1:0])) back_q[k] <= 1'b1;

        // last row of an announced last iteration issued, push due
        if (issue_final && (issue_slot == k[DSLOT_W-1:0])) begin
          back_q[k]   <= 1'b1;
          ending_q[k] <= 1'b1;
        end
        if (last_push && (bnd_slot == k[DSLOT_W-1:0])) ending_q[k] <= 1'b0;

        // life cycle
        // A load can land while the old codeword of a last iteration still
        // waits for its push, which then takes the copied context.
        if (sc_dc_load_valid && (sc_dc_load_dslot == k[DSLOT_W-1:0])) begin
          st_q[k] <= ST_LOAD;
          abt_q[k] <= 1'b0;
          stop_q[k] <= 1'b0;
          final_q[k] <= 1'b0;
          clean_acc_q[k] <= 1'b1;
          last_clean_q[k] <= 1'b0;
          last_iters_q[k] <= {ITER_W{1'b0}};
          row_q[k] <= {ROW_W{1'b0}};
          iter_q[k] <= {{(ITER_W - 1) {1'b0}}, 1'b1};
          filled_q[k] <= 1'b0;
        end else begin
          case (st_q[k])
            ST_IDLE: ;
            ST_LOAD: begin
              // the previous codeword's unload must have read every column too
              if (filled_q[k] && !ul_pending[k]) st_q[k] <= ST_RUN;
            end
            ST_RUN: begin
              if (ul_push_valid && (ul_push_slot == k[DSLOT_W-1:0])) st_q[k] <= ST_IDLE;
            end
            default: st_q[k] <= ST_IDLE;
          endcase
        end
      end
    end
  end

endmodule
