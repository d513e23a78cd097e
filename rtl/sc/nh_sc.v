// Iteration scheduler. It admits the ingest head into a free decoder slot when
// reorder has a descriptor and the pages, and answers every iteration boundary
// one cycle later with continue or stop: the floor first, then extra
// iterations granted from the shared pool by deficit round robin over ONUs,
// and forced stops while the ingest level is at the high-water mark. Grants
// are made one boundary ahead, so a codeword that will get no further
// iteration has its last one announced to the decoder.
module nh_sc #(
    parameter ZMAX = 64
) (
    clk,
    rst_n,
    ig_sc_head_valid,
    ig_sc_head_slot,
    ig_sc_head_cwd,
    ig_sc_level,
    sc_ig_admit,
    gs_tag_aborted,
    dc_sc_slot_free,
    sc_dc_load_valid,
    sc_dc_load_dslot,
    sc_dc_load_islot,
    sc_dc_load_cwd,
    sc_dc_load_desc,
    dc_ig_release_valid,
    dc_ig_release_slot,
    dc_sc_bnd_valid,
    dc_sc_bnd_dslot,
    dc_sc_bnd_iters,
    dc_sc_bnd_clean,
    sc_dc_dec_valid,
    sc_dc_dec_dslot,
    sc_dc_dec_stop,
    sc_dc_dec_last,
    ro_sc_desc_avail,
    ro_sc_next_desc,
    ro_sc_pages_free,
    sc_ro_alloc_valid,
    sc_ro_alloc_cwd,
    sc_ro_alloc_pages,
    rg_sc_floor,
    rg_sc_cap,
    rg_sc_pool_credit,
    rg_sc_pool_max,
    rg_sc_soft_mark,
    rg_sc_high_mark,
    rg_sc_quantum,
    sc_rg_pool_level
);

  `include "nh_defs.vh"

  localparam PBIT_W = $clog2(PAGE_BITS);
  localparam POOL_W = 16;
  localparam LEAVE_W = $clog2(3 * DEC_SLOTS + 1);
  localparam ONE_ITER = 16;

  localparam SLOT_FREE = 2'd0;
  localparam SLOT_RUN = 2'd1;
  localparam SLOT_STOP = 2'd2;

  input wire clk;
  input wire rst_n;
  input wire ig_sc_head_valid;
  input wire [ISLOT_W-1:0] ig_sc_head_slot;
  input wire [CWD_W-1:0] ig_sc_head_cwd;
  input wire [LEVEL_W-1:0] ig_sc_level;
  output wire sc_ig_admit;
  input wire [BT_DEPTH-1:0] gs_tag_aborted;
  input wire [DEC_SLOTS-1:0] dc_sc_slot_free;
  output wire sc_dc_load_valid;
  output wire [DSLOT_W-1:0] sc_dc_load_dslot;
  output wire [ISLOT_W-1:0] sc_dc_load_islot;
  output wire [CWD_W-1:0] sc_dc_load_cwd;
  output wire [DESC_W-1:0] sc_dc_load_desc;
  input wire dc_ig_release_valid;
  input wire [ISLOT_W-1:0] dc_ig_release_slot;
  input wire dc_sc_bnd_valid;
  input wire [DSLOT_W-1:0] dc_sc_bnd_dslot;
  input wire [ITER_W-1:0] dc_sc_bnd_iters;
  input wire dc_sc_bnd_clean;
  output wire sc_dc_dec_valid;
  output wire [DSLOT_W-1:0] sc_dc_dec_dslot;
  output wire sc_dc_dec_stop;
  output wire sc_dc_dec_last;
  input wire ro_sc_desc_avail;
  input wire [DESC_W-1:0] ro_sc_next_desc;
  input wire [PCNT_W-1:0] ro_sc_pages_free;
  output wire sc_ro_alloc_valid;
  output wire [CWD_W-1:0] sc_ro_alloc_cwd;
  output wire [CWPAGE_W:0] sc_ro_alloc_pages;
  input wire [ITER_W-1:0] rg_sc_floor;
  input wire [ITER_W-1:0] rg_sc_cap;
  input wire [11:0] rg_sc_pool_credit;
  input wire [POOL_W-1:0] rg_sc_pool_max;
  input wire [LEVEL_W-1:0] rg_sc_soft_mark;
  input wire [LEVEL_W-1:0] rg_sc_high_mark;
  input wire [ITER_W-1:0] rg_sc_quantum;
  output wire [POOL_W-1:0] sc_rg_pool_level;

  // decoder slots as seen from here
  reg [1:0] slot_state_q[0:DEC_SLOTS-1];
  reg [DEC_SLOTS-1:0] slot_busy_seen_q;
  reg [DEC_SLOTS-1:0] slot_loading_q;
  reg [ISLOT_W-1:0] slot_islot_q[0:DEC_SLOTS-1];
  reg [ITER_W-1:0] slot_iters_q[0:DEC_SLOTS-1];
  reg [ONU_W-1:0] slot_onu_q[0:DEC_SLOTS-1];
  reg [TAG_W-1:0] slot_tag_q[0:DEC_SLOTS-1];
  reg [DEC_SLOTS-1:0] slot_asked_q;
  reg [DEC_SLOTS-1:0] slot_ahead_q;

  // admission
  // The decision is registered and the command goes out in the next cycle,
  // with the head's descriptor as presented then. The other units update at
  // the end of the command cycle, so no decision is taken in that cycle.
  reg admit_q;
  reg [DSLOT_W-1:0] admit_dslot_q;
  reg [ISLOT_W-1:0] admit_islot_q;
  reg [CWPAGE_W:0] admit_pages_q;

  wire [TAG_W-1:0] head_tag = ig_sc_head_cwd[CWD_TAG_LSB+:TAG_W];
  // an information length stays under 16 pages, so its upper bits are 0
  /* verilator lint_off UNUSEDSIGNAL */
  wire [CW_W-1:0] head_info = ig_sc_head_cwd[CWD_K_LSB+:CW_W] - ig_sc_head_cwd[CWD_S_LSB+:CW_W];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [CWPAGE_W:0] head_pages = head_info[PBIT_W+CWPAGE_W:PBIT_W] + (head_info[PBIT_W-1:0] != 0);

  reg [DEC_SLOTS-1:0] slot_open;
  reg free_found;
  reg [DSLOT_W-1:0] free_slot;
  integer f;

  always @(*) begin
    free_found = 1'b0;
    free_slot  = {DSLOT_W{1'b0}};
    for (f = DEC_SLOTS - 1; f >= 0; f = f - 1) begin
      slot_open[f] = dc_sc_slot_free[f] && (slot_state_q[f] == SLOT_FREE);
      if (slot_open[f]) begin
        free_found = 1'b1;
        free_slot  = f[DSLOT_W-1:0];
      end
    end
  end

  wire admit_now = !admit_q && ig_sc_head_valid && !gs_tag_aborted[head_tag] && free_found &&
                   ro_sc_desc_avail && ({{(PCNT_W - CWPAGE_W - 1) {1'b0}}, head_pages} <= ro_sc_pages_free);

  // the command is dropped if ingest no longer presents the decided codeword
  wire admit_go = admit_q && ig_sc_head_valid && (ig_sc_head_slot == admit_islot_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      admit_q <= 1'b0;
      admit_dslot_q <= {DSLOT_W{1'b0}};
      admit_islot_q <= {ISLOT_W{1'b0}};
      admit_pages_q <= {(CWPAGE_W + 1) {1'b0}};
    end else begin
      admit_q <= admit_now;
      if (admit_now) begin
        admit_dslot_q <= free_slot;
        admit_islot_q <= ig_sc_head_slot;
        admit_pages_q <= head_pages;
      end
    end
  end

  assign sc_ig_admit = admit_go;
  assign sc_dc_load_valid = admit_go;
  assign sc_dc_load_dslot = admit_dslot_q;
  assign sc_dc_load_islot = admit_islot_q;
  assign sc_dc_load_cwd = ig_sc_head_cwd;
  assign sc_dc_load_desc = ro_sc_next_desc;
  assign sc_ro_alloc_valid = admit_go;
  assign sc_ro_alloc_cwd = ig_sc_head_cwd;
  assign sc_ro_alloc_pages = admit_pages_q;

  // loads in flight
  // A slot is loading from its load command until the decoder releases the
  // ingest slot that the command named. Ingest lowers its level at the same
  // edge, so the level and the count change together. A level registered on
  // the way here would need the count held for the same cycles.
  reg [DEC_SLOTS-1:0] slot_released;
  integer e;

  always @(*) begin
    for (e = 0; e < DEC_SLOTS; e = e + 1) begin
      slot_released[e] = dc_ig_release_valid && slot_loading_q[e] &&
                         (dc_ig_release_slot == slot_islot_q[e]);
    end
  end

  // high water
  // Every load in flight, every decoder slot that is stopping or about to take
  // the head, and every mark for a forced stop frees an ingest slot soon, so
  // each is taken off the level before it is compared. A slot counts once for
  // its load and once more if it is also marked or stopping.
  reg [DEC_SLOTS-1:0] slot_leaving;
  reg [DEC_SLOTS-1:0] slot_running;
  reg [DEC_SLOTS-1:0] slot_marked_q;
  reg [LEAVE_W-1:0] leaving_count;
  integer c;

  always @(*) begin
    leaving_count = {LEAVE_W{1'b0}};
    for (c = 0; c < DEC_SLOTS; c = c + 1) begin
      slot_leaving[c] = (slot_state_q[c] == SLOT_STOP) ||
                        (admit_q && (admit_dslot_q == c[DSLOT_W-1:0])) ||
                        (!admit_q && ig_sc_head_valid && free_found && (free_slot == c[DSLOT_W-1:0]));
      slot_running[c] = (slot_state_q[c] == SLOT_RUN);
      leaving_count = leaving_count + {{(LEAVE_W - 1) {1'b0}}, slot_loading_q[c]} +
                      {{(LEAVE_W - 1) {1'b0}}, slot_leaving[c]} +
                      {{(LEAVE_W - 1) {1'b0}}, slot_marked_q[c]};
    end
  end

  wire [LEVEL_W:0] high_level = {1'b0, rg_sc_high_mark} + {{(LEVEL_W - LEAVE_W + 1) {1'b0}}, leaving_count};
  wire high_water = {1'b0, ig_sc_level} >= high_level;

  // the unmarked running slot with the most iterations, lowest slot on a tie
  reg victim_found;
  reg [DSLOT_W-1:0] victim_slot;
  reg [ITER_W-1:0] victim_iters;
  integer v;

  always @(*) begin
    victim_found = 1'b0;
    victim_slot  = {DSLOT_W{1'b0}};
    victim_iters = {ITER_W{1'b0}};
    for (v = 0; v < DEC_SLOTS; v = v + 1) begin
      if (slot_running[v] && !slot_marked_q[v] &&
          (!victim_found || (slot_iters_q[v] > victim_iters))) begin
        victim_found = 1'b1;
        victim_slot  = v[DSLOT_W-1:0];
        victim_iters = slot_iters_q[v];
      end
    end
  end

  // One slot is marked per cycle while the level stays high, and the mark
  // counts as leaving from the next cycle. Waiting for each stop before
  // marking the next one lets the level run away when codewords come faster
  // than boundaries.
  wire [DEC_SLOTS-1:0] mark_hot = (high_water && victim_found) ?
      ({{(DEC_SLOTS - 1) {1'b0}}, 1'b1} << victim_slot) : {DEC_SLOTS{1'b0}};

  reg soft_ok_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) soft_ok_q <= 1'b0;
    else soft_ok_q <= ig_sc_level < rg_sc_soft_mark;
  end

  // boundary decision
  // At boundary i the scheduler decides whether iteration i + 1 runs and,
  // from the floor's last iteration on, already whether i + 2 would. A slot
  // whose iteration i + 1 was neither in the floor nor granted ahead (a floor
  // of 1, or one lowered under a running codeword) is granted late, as a
  // decision for i + 1 alone.
  reg [POOL_W-1:0] pool_q;

  wire [DSLOT_W-1:0] bnd_slot = dc_sc_bnd_dslot;
  wire bnd_stopping = (slot_state_q[bnd_slot] == SLOT_STOP);
  wire bnd_forced = slot_marked_q[bnd_slot];
  wire bnd_ahead = slot_ahead_q[bnd_slot];
  wire [ITER_W:0] bnd_next = {1'b0, dc_sc_bnd_iters} + 1'b1;
  wire bnd_floor = dc_sc_bnd_iters < rg_sc_floor;
  wire bnd_ask = bnd_next >= {1'b0, rg_sc_floor};
  wire bnd_late = !bnd_floor && !bnd_ahead;
  wire bnd_cap_ok = dc_sc_bnd_iters < rg_sc_cap;
  wire bnd_next_cap_ok = bnd_next < {1'b0, rg_sc_cap};
  wire bnd_extra_ok = (pool_q >= ONE_ITER) && soft_ok_q;
  wire drr_win;

  wire bnd_continue = bnd_floor || (bnd_cap_ok && (bnd_ahead || (bnd_extra_ok && drr_win)));
  wire bnd_stop = dc_sc_bnd_clean || bnd_stopping || bnd_forced || !bnd_continue;
  wire bnd_grant_ahead = !bnd_late && bnd_ask && bnd_next_cap_ok && bnd_extra_ok && drr_win;
  wire bnd_grant = dc_sc_bnd_valid && !bnd_stop && (bnd_late || bnd_grant_ahead);
  wire bnd_last = !bnd_stop && !bnd_late && bnd_ask && !bnd_grant_ahead;

  reg dec_valid_q;
  reg [DSLOT_W-1:0] dec_dslot_q;
  reg dec_stop_q;
  reg dec_last_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_valid_q <= 1'b0;
      dec_dslot_q <= {DSLOT_W{1'b0}};
      dec_stop_q  <= 1'b0;
      dec_last_q  <= 1'b0;
    end else begin
      dec_valid_q <= dc_sc_bnd_valid;
      dec_last_q  <= dc_sc_bnd_valid && bnd_last;
      if (dc_sc_bnd_valid) begin
        dec_dslot_q <= bnd_slot;
        dec_stop_q  <= bnd_stop;
      end
    end
  end

  assign sc_dc_dec_valid = dec_valid_q;
  assign sc_dc_dec_dslot = dec_dslot_q;
  assign sc_dc_dec_stop  = dec_stop_q;
  assign sc_dc_dec_last  = dec_last_q;

  // deficit round robin among slots that have asked for a grant
  reg [DEC_SLOTS-1:0] slot_pending;
  wire [DEC_SLOTS*ONU_W-1:0] slot_onus;

  genvar g;
  generate
    for (g = 0; g < DEC_SLOTS; g = g + 1) begin : g_slot
      assign slot_onus[g*ONU_W+:ONU_W] = slot_onu_q[g];

      always @(*) begin
        slot_pending[g] = slot_running[g] && slot_asked_q[g];
      end
    end
  endgenerate

  nh_sc_drr #(
      .ZMAX(ZMAX)
  ) u_drr (
      .clk          (clk),
      .rst_n        (rst_n),
      .rg_sc_quantum(rg_sc_quantum),
      .slot_pending (slot_pending),
      .slot_onus    (slot_onus),
      .req_valid    (dc_sc_bnd_valid && bnd_ask),
      .req_onu      (slot_onu_q[bnd_slot]),
      .req_win      (drr_win),
      .req_grant    (bnd_grant)
  );

  // pool, in sixteenths of an iteration
  // An iteration granted ahead that its codeword does not run goes back one
  // cycle after the slot stops, whether at a boundary or by an abort. A tag
  // can be aborted in every slot at once, so up to four come back together.
  reg [DEC_SLOTS-1:0] slot_refund;
  reg [2:0] refund_count;
  integer r;

  always @(*) begin
    refund_count = 3'd0;
    for (r = 0; r < DEC_SLOTS; r = r + 1) begin
      slot_refund[r] = slot_ahead_q[r] && (slot_state_q[r] == SLOT_STOP);
      refund_count   = refund_count + {2'b00, slot_refund[r]};
    end
  end

  wire [POOL_W-1:0] pool_admit = admit_go ? {{(POOL_W - 12) {1'b0}}, rg_sc_pool_credit} : {POOL_W{1'b0}};
  wire [ITER_W-1:0] unused_floor = rg_sc_floor - dc_sc_bnd_iters;
  wire [POOL_W-1:0] pool_return = (dc_sc_bnd_valid && dc_sc_bnd_clean && bnd_floor) ?
      {{(POOL_W - ITER_W - 4) {1'b0}}, unused_floor, 4'b0000} : {POOL_W{1'b0}};
  wire [POOL_W:0] pool_refund = {{(POOL_W - 6) {1'b0}}, refund_count, 4'b0000};
  wire [POOL_W:0] pool_sum = {1'b0, pool_q} + {1'b0, pool_admit} + {1'b0, pool_return} + pool_refund -
                             (bnd_grant ? ONE_ITER : 0);
  wire [POOL_W:0] pool_ceiling = {1'b0, rg_sc_pool_max};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pool_q <= {POOL_W{1'b0}};
    end else begin
      pool_q <= (pool_sum > pool_ceiling) ? rg_sc_pool_max : pool_sum[POOL_W-1:0];
    end
  end

  assign sc_rg_pool_level = pool_q;

  // slot state
  wire [DEC_SLOTS-1:0] bnd_hot = dc_sc_bnd_valid ? ({{(DEC_SLOTS - 1) {1'b0}}, 1'b1} << bnd_slot) :
                                                   {DEC_SLOTS{1'b0}};
  wire [DEC_SLOTS-1:0] load_hot = admit_go ? ({{(DEC_SLOTS - 1) {1'b0}}, 1'b1} << admit_dslot_q) :
                                             {DEC_SLOTS{1'b0}};
  integer k;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_busy_seen_q <= {DEC_SLOTS{1'b0}};
      slot_loading_q <= {DEC_SLOTS{1'b0}};
      slot_marked_q <= {DEC_SLOTS{1'b0}};
      slot_asked_q <= {DEC_SLOTS{1'b0}};
      slot_ahead_q <= {DEC_SLOTS{1'b0}};
      for (k = 0; k < DEC_SLOTS; k = k + 1) begin
        slot_state_q[k] <= SLOT_FREE;
        slot_islot_q[k] <= {ISLOT_W{1'b0}};
        slot_iters_q[k] <= {ITER_W{1'b0}};
        slot_onu_q[k]   <= {ONU_W{1'b0}};
        slot_tag_q[k]   <= {TAG_W{1'b0}};
      end
    end else begin
      for (k = 0; k < DEC_SLOTS; k = k + 1) begin
        if (slot_state_q[k] != SLOT_FREE && !dc_sc_slot_free[k]) slot_busy_seen_q[k] <= 1'b1;
        if (mark_hot[k]) slot_marked_q[k] <= 1'b1;
        if (slot_released[k]) slot_loading_q[k] <= 1'b0;

        // an aborted codeword is ended by the decoder without a boundary
        if (slot_running[k] && gs_tag_aborted[slot_tag_q[k]]) begin
          slot_state_q[k]  <= SLOT_STOP;
          slot_marked_q[k] <= 1'b0;
        end

        // An announced slot stops here for the marks, because it reports no
        // further boundary.
        if (bnd_hot[k]) begin
          slot_iters_q[k] <= dc_sc_bnd_iters;
          slot_asked_q[k] <= bnd_ask;
          if (!bnd_stop) slot_ahead_q[k] <= bnd_grant_ahead;
          if (bnd_stop || bnd_last) begin
            slot_state_q[k]  <= SLOT_STOP;
            slot_marked_q[k] <= 1'b0;
          end
        end

        if (slot_refund[k]) slot_ahead_q[k] <= 1'b0;

        if (slot_state_q[k] != SLOT_FREE && slot_busy_seen_q[k] && dc_sc_slot_free[k]) begin
          slot_state_q[k] <= SLOT_FREE;
          slot_busy_seen_q[k] <= 1'b0;
        end

        if (load_hot[k]) begin
          slot_state_q[k] <= SLOT_RUN;
          slot_busy_seen_q[k] <= 1'b0;
          slot_loading_q[k] <= 1'b1;
          slot_islot_q[k] <= admit_islot_q;
          slot_marked_q[k] <= 1'b0;
          slot_iters_q[k] <= {ITER_W{1'b0}};
          slot_asked_q[k] <= 1'b0;
          slot_ahead_q[k] <= 1'b0;
          slot_onu_q[k] <= ig_sc_head_cwd[CWD_ONU_LSB+:ONU_W];
          slot_tag_q[k] <= head_tag;
        end
      end
    end
  end

endmodule
