// Checker of the iteration scheduler, bound into nh_sc
// Properties take the scheduler's ports, its pool level, its slot marks and
// grant-ahead flags, and a shadow of each decoder slot and its load kept here
// from the ports. The scheduler's own decision terms are not used.
module nh_sc_sva #(
    parameter ZMAX = 64
) (
    clk,
    rst_n,
    ig_sc_level,
    sc_ig_admit,
    gs_tag_aborted,
    sc_dc_load_valid,
    sc_ro_alloc_valid,
    sc_dc_load_dslot,
    sc_dc_load_islot,
    sc_dc_load_cwd,
    dc_ig_release_valid,
    dc_ig_release_slot,
    dc_sc_slot_free,
    ro_sc_desc_avail,
    ro_sc_pages_free,
    sc_ro_alloc_pages,
    dc_sc_bnd_valid,
    dc_sc_bnd_dslot,
    dc_sc_bnd_iters,
    dc_sc_bnd_clean,
    sc_dc_dec_valid,
    sc_dc_dec_dslot,
    sc_dc_dec_stop,
    sc_dc_dec_last,
    rg_sc_floor,
    rg_sc_cap,
    rg_sc_pool_max,
    rg_sc_soft_mark,
    rg_sc_high_mark,
    sc_rg_pool_level,
    slot_ahead_q,
    slot_marked_q
);

  `include "nh_defs.vh"

  localparam POOL_W = 16;
  localparam [POOL_W-1:0] ONE_ITER = 16;
  localparam HELD_W = $clog2(2 * DEC_SLOTS + 1);

  input wire clk;
  input wire rst_n;
  input wire [LEVEL_W-1:0] ig_sc_level;
  input wire sc_ig_admit;
  input wire [BT_DEPTH-1:0] gs_tag_aborted;
  input wire sc_dc_load_valid;
  input wire sc_ro_alloc_valid;
  input wire [DSLOT_W-1:0] sc_dc_load_dslot;
  input wire [ISLOT_W-1:0] sc_dc_load_islot;
  // only the tag and ONU fields are kept
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [CWD_W-1:0] sc_dc_load_cwd;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire dc_ig_release_valid;
  input wire [ISLOT_W-1:0] dc_ig_release_slot;
  input wire [DEC_SLOTS-1:0] dc_sc_slot_free;
  input wire ro_sc_desc_avail;
  input wire [PCNT_W-1:0] ro_sc_pages_free;
  input wire [CWPAGE_W:0] sc_ro_alloc_pages;
  input wire dc_sc_bnd_valid;
  input wire [DSLOT_W-1:0] dc_sc_bnd_dslot;
  input wire [ITER_W-1:0] dc_sc_bnd_iters;
  input wire dc_sc_bnd_clean;
  input wire sc_dc_dec_valid;
  input wire [DSLOT_W-1:0] sc_dc_dec_dslot;
  input wire sc_dc_dec_stop;
  input wire sc_dc_dec_last;
  input wire [ITER_W-1:0] rg_sc_floor;
  input wire [ITER_W-1:0] rg_sc_cap;
  input wire [POOL_W-1:0] rg_sc_pool_max;
  input wire [LEVEL_W-1:0] rg_sc_soft_mark;
  input wire [LEVEL_W-1:0] rg_sc_high_mark;
  input wire [POOL_W-1:0] sc_rg_pool_level;
  input wire [DEC_SLOTS-1:0] slot_ahead_q;
  input wire [DEC_SLOTS-1:0] slot_marked_q;

  // Checks wait for the unit's first reset, because until then its flops hold
  // random start-up values, and so do the values kept here from the cycle
  // before. The flag keeps an else branch, which the Yosys frontend needs to
  // read it as a flop with asynchronous load.
  reg armed_q = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) armed_q <= 1'b1;
  end

  wire on = rst_n && armed_q;

  // The decoder can withdraw a free slot in the pulse cycle while its unload
  // queue is crowded, and the load still lands, so admission is checked
  // against the decision cycle.
  reg [DEC_SLOTS-1:0] slot_free_q;
  always @(posedge clk) slot_free_q <= dc_sc_slot_free;

  // decoder slots as seen at the ports
  reg [DEC_SLOTS-1:0] live_q;
  reg [DEC_SLOTS-1:0] asked_q;
  reg [DEC_SLOTS-1:0] ahead_q;
  reg [DEC_SLOTS-1:0] aborted_q;
  reg [DEC_SLOTS-1:0] high_seen_q;
  reg [DEC_SLOTS-1:0] last_due_q;
  reg [TAG_W-1:0] tag_q[0:DEC_SLOTS-1];
  reg [ONU_W-1:0] onu_q[0:DEC_SLOTS-1];

  wire level_high = ig_sc_level >= rg_sc_high_mark;

  // loads from the command until the release of the ingest slot it named
  reg [DEC_SLOTS-1:0] loading_q;
  reg [ISLOT_W-1:0] load_islot_q[0:DEC_SLOTS-1];
  reg [DEC_SLOTS-1:0] released;
  reg [HELD_W-1:0] held_count;

  always @(*) begin
    held_count = {HELD_W{1'b0}};
    for (int m = 0; m < DEC_SLOTS; m = m + 1) begin
      released[m] = dc_ig_release_valid && loading_q[m] && (load_islot_q[m] == dc_ig_release_slot);
      held_count = held_count + {{(HELD_W - 1) {1'b0}}, loading_q[m]} +
                   {{(HELD_W - 1) {1'b0}}, slot_marked_q[m]};
    end
  end

  // level less the loads in flight and the marks already set
  wire [LEVEL_W:0] net_mark = {1'b0, rg_sc_high_mark} + {{(LEVEL_W + 1 - HELD_W) {1'b0}}, held_count};
  wire level_net_high = {1'b0, ig_sc_level} >= net_mark;

  // the boundary of this cycle, kept for the decision in the next
  wire [DSLOT_W-1:0] slot = dc_sc_bnd_dslot;
  wire [ITER_W:0] next_iter = {1'b0, dc_sc_bnd_iters} + 1'b1;
  reg contest;

  always @(*) begin
    contest = 1'b0;
    for (int m = 0; m < DEC_SLOTS; m = m + 1) begin
      if ((m[DSLOT_W-1:0] != slot) && live_q[m] && asked_q[m] && (onu_q[m] != onu_q[slot]))
        contest = 1'b1;
    end
  end

  reg under_soft_q;
  reg bnd_q;
  reg [DSLOT_W-1:0] bnd_slot_q;
  reg [ITER_W-1:0] bnd_iters_q;
  reg [ITER_W-1:0] bnd_cap_q;
  reg bnd_clean_q;
  reg bnd_floor_q;
  reg bnd_ask_q;
  reg bnd_cap_ok_q;
  reg bnd_next_cap_ok_q;
  reg bnd_pool_ok_q;
  reg bnd_soft_ok_q;
  reg bnd_excused_q;
  reg bnd_ahead_q;
  reg bnd_marked_q;
  reg bnd_contest_q;
  reg bnd_last_due_q;
  reg [POOL_W-1:0] pool_q;
  reg [POOL_W-1:0] pool_max_q;
  reg [DEC_SLOTS-1:0] marked_q;
  reg [DEC_SLOTS-1:0] ahead_flag_q;
  reg level_net_high_q;
  reg admit_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      admit_q <= 1'b0;
      under_soft_q <= 1'b0;
      bnd_q <= 1'b0;
      pool_q <= {POOL_W{1'b0}};
      pool_max_q <= {POOL_W{1'b0}};
      marked_q <= {DEC_SLOTS{1'b0}};
      ahead_flag_q <= {DEC_SLOTS{1'b0}};
      level_net_high_q <= 1'b0;
    end else begin
      admit_q <= sc_ig_admit;
      under_soft_q <= ig_sc_level < rg_sc_soft_mark;
      bnd_q <= dc_sc_bnd_valid;
      pool_q <= sc_rg_pool_level;
      pool_max_q <= rg_sc_pool_max;
      marked_q <= slot_marked_q;
      ahead_flag_q <= slot_ahead_q;
      level_net_high_q <= level_net_high;
    end
  end

  always @(posedge clk) begin
    bnd_slot_q <= slot;
    bnd_iters_q <= dc_sc_bnd_iters;
    bnd_cap_q <= rg_sc_cap;
    bnd_clean_q <= dc_sc_bnd_clean;
    bnd_floor_q <= dc_sc_bnd_iters < rg_sc_floor;
    bnd_ask_q <= next_iter >= {1'b0, rg_sc_floor};
    bnd_cap_ok_q <= dc_sc_bnd_iters < rg_sc_cap;
    bnd_next_cap_ok_q <= next_iter < {1'b0, rg_sc_cap};
    bnd_pool_ok_q <= sc_rg_pool_level >= ONE_ITER;
    bnd_soft_ok_q <= under_soft_q;
    bnd_excused_q <= aborted_q[slot] || gs_tag_aborted[tag_q[slot]] || high_seen_q[slot] || level_high;
    bnd_ahead_q <= ahead_q[slot];
    bnd_marked_q <= slot_marked_q[slot];
    bnd_contest_q <= contest;
    bnd_last_due_q <= last_due_q[slot];
  end

  // The decision of a boundary past the floor's last iteration is a grant
  // when it continues and is not announced as the last, and a grant of an
  // iteration that the slot had not been granted ahead is late.
  wire late = !bnd_floor_q && !bnd_ahead_q;
  wire grant = sc_dc_dec_valid && !sc_dc_dec_stop && !sc_dc_dec_last && bnd_ask_q;
  wire refused = !bnd_next_cap_ok_q || !bnd_pool_ok_q || !bnd_soft_ok_q;
  wire [DEC_SLOTS-1:0] bnd_slot_hot = {{(DEC_SLOTS - 1) {1'b0}}, 1'b1} << bnd_slot_q;
  wire [DEC_SLOTS-1:0] ahead_rise = slot_ahead_q & ~ahead_flag_q;
  wire [DEC_SLOTS-1:0] mark_rise = slot_marked_q & ~marked_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= {DEC_SLOTS{1'b0}};
      asked_q <= {DEC_SLOTS{1'b0}};
      ahead_q <= {DEC_SLOTS{1'b0}};
      aborted_q <= {DEC_SLOTS{1'b0}};
      high_seen_q <= {DEC_SLOTS{1'b0}};
      last_due_q <= {DEC_SLOTS{1'b0}};
      loading_q <= {DEC_SLOTS{1'b0}};
    end else begin
      for (int m = 0; m < DEC_SLOTS; m = m + 1) begin
        if (released[m]) loading_q[m] <= 1'b0;
        if (sc_dc_load_valid && (sc_dc_load_dslot == m[DSLOT_W-1:0])) loading_q[m] <= 1'b1;

        if (sc_dc_load_valid && (sc_dc_load_dslot == m[DSLOT_W-1:0])) begin
          live_q[m] <= 1'b1;
          asked_q[m] <= 1'b0;
          ahead_q[m] <= 1'b0;
          aborted_q[m] <= 1'b0;
          high_seen_q[m] <= 1'b0;
          last_due_q[m] <= 1'b0;
        end else begin
          if (gs_tag_aborted[tag_q[m]]) aborted_q[m] <= 1'b1;
          if (level_high) high_seen_q[m] <= 1'b1;
          if (dc_sc_bnd_valid && (slot == m[DSLOT_W-1:0]))
            asked_q[m] <= next_iter >= {1'b0, rg_sc_floor};
          if (sc_dc_dec_valid && (sc_dc_dec_dslot == m[DSLOT_W-1:0])) begin
            if (sc_dc_dec_stop || sc_dc_dec_last) live_q[m] <= 1'b0;
            if (!sc_dc_dec_stop) ahead_q[m] <= grant && !late;
            if (sc_dc_dec_last) last_due_q[m] <= 1'b1;
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    for (int m = 0; m < DEC_SLOTS; m = m + 1) begin
      if (sc_dc_load_valid && (sc_dc_load_dslot == m[DSLOT_W-1:0])) begin
        tag_q[m] <= sc_dc_load_cwd[CWD_TAG_LSB+:TAG_W];
        onu_q[m] <= sc_dc_load_cwd[CWD_ONU_LSB+:ONU_W];
        load_islot_q[m] <= sc_dc_load_islot;
      end
    end
  end

  // admission
  admission_pulses_agree :
  assert property (@(posedge clk) disable iff (!on)
      sc_ig_admit == sc_dc_load_valid && sc_ig_admit == sc_ro_alloc_valid);

  admission_every_other_cycle :
  assert property (@(posedge clk) disable iff (!on) !(admit_q && sc_ig_admit));

  admission_within_resources :
  assert property (@(posedge clk) disable iff (!on)
      !sc_ig_admit || (slot_free_q[sc_dc_load_dslot] && ro_sc_desc_avail &&
      ({{(PCNT_W - CWPAGE_W - 1) {1'b0}}, sc_ro_alloc_pages} <= ro_sc_pages_free)));

  // The decoder releases only an ingest slot that a load in flight named, and
  // offers the slot or reports its first boundary only after that release.
  release_of_a_load :
  assert property (@(posedge clk) disable iff (!on) !dc_ig_release_valid || (|released));

  load_after_release :
  assert property (@(posedge clk) disable iff (!on)
      !(sc_dc_load_valid && loading_q[sc_dc_load_dslot]));

  boundary_after_release :
  assert property (@(posedge clk) disable iff (!on)
      !(dc_sc_bnd_valid && loading_q[dc_sc_bnd_dslot]));

  // every boundary is answered in the next cycle, and only then
  decision_follows_boundary :
  assert property (@(posedge clk) disable iff (!on)
      !bnd_q || (sc_dc_dec_valid && (sc_dc_dec_dslot == bnd_slot_q)));

  decision_only_after_boundary :
  assert property (@(posedge clk) disable iff (!on) bnd_q || !sc_dc_dec_valid);

  // iteration rules
  clean_stops :
  assert property (@(posedge clk) disable iff (!on) !(bnd_q && bnd_clean_q) || sc_dc_dec_stop);

  // Below the floor a codeword stops only when it converged, its burst was
  // aborted, or the level reached the high-water mark since its load.
  floor_continues :
  assert property (@(posedge clk) disable iff (!on)
      !(bnd_q && bnd_floor_q && !bnd_clean_q && !bnd_excused_q) || !sc_dc_dec_stop);

  granted_ahead_continues :
  assert property (@(posedge clk) disable iff (!on)
      !(bnd_q && bnd_ahead_q && bnd_cap_ok_q && !bnd_clean_q && !bnd_excused_q) || !sc_dc_dec_stop);

  cap_stops :
  assert property (@(posedge clk) disable iff (!on)
      !(bnd_q && !bnd_cap_ok_q && !bnd_floor_q) || sc_dc_dec_stop);

  // announced last iteration
  // An announced slot reports no further boundary and gets no further grant
  // until its next load.
  last_only_with_continue :
  assert property (@(posedge clk) disable iff (!on)
      !sc_dc_dec_last || (sc_dc_dec_valid && !sc_dc_dec_stop));

  last_only_past_floor :
  assert property (@(posedge clk) disable iff (!on) !sc_dc_dec_last || bnd_ask_q);

  // A refusal for lack of credit, cap or soft mark, or a round lost to
  // another ONU that is asking too, is the only reason for an announcement.
  last_only_without_grant :
  assert property (@(posedge clk) disable iff (!on)
      !sc_dc_dec_last || (!late && (refused || bnd_contest_q)));

  no_grant_after_last :
  assert property (@(posedge clk) disable iff (!on) !grant || !bnd_last_due_q);

  // An ahead decision that is refused must be announced, or the decoder
  // loses the early load.
  refusal_announced :
  assert property (@(posedge clk) disable iff (!on)
      !(bnd_q && !sc_dc_dec_stop && bnd_ask_q && !late && refused) || sc_dc_dec_last);

  // pool
  // A grant takes one iteration of 16 from a pool that holds it, so the pool
  // never goes below zero. It falls by no more than that, or to a lowered
  // maximum, and never passes the maximum.
  pool_never_below_zero :
  assert property (@(posedge clk) disable iff (!on) !grant || bnd_pool_ok_q);

  pool_falls_only_by_grant :
  assert property (@(posedge clk) disable iff (!on)
      (sc_rg_pool_level >= pool_q) ||
      (grant && ({1'b0, sc_rg_pool_level} + {1'b0, ONE_ITER} >= {1'b0, pool_q})) ||
      ((sc_rg_pool_level == pool_max_q) && (pool_max_q < pool_q)));

  pool_within_maximum :
  assert property (@(posedge clk) disable iff (!on) sc_rg_pool_level <= pool_max_q);

  ahead_only_by_grant :
  assert property (@(posedge clk) disable iff (!on)
      (ahead_rise == {DEC_SLOTS{1'b0}}) || (grant && !late && (ahead_rise == bnd_slot_hot)));

  // forced stops
  marked_slot_stops :
  assert property (@(posedge clk) disable iff (!on) !(bnd_q && bnd_marked_q) || sc_dc_dec_stop);

  one_mark_per_cycle :
  assert property (@(posedge clk) disable iff (!on) (mark_rise & (mark_rise - 1'b1)) == {DEC_SLOTS{1'b0}});

  // A load counts until its release, however long it takes, and a mark until
  // its slot stops.
  mark_only_at_high_water :
  assert property (@(posedge clk) disable iff (!on)
      (mark_rise == {DEC_SLOTS{1'b0}}) || level_net_high_q);

  // no extra iteration at or above the soft mark, nor past the cap
  extra_needs_pool_and_soft_mark :
  assert property (@(posedge clk) disable iff (!on)
      !grant || (bnd_pool_ok_q && bnd_soft_ok_q && bnd_cap_ok_q));

  extra_under_soft_mark :
  assert property (@(posedge clk) disable iff (!on) !grant || bnd_soft_ok_q);

  // At boundary i a grant ahead is for iteration i + 2, which must not pass
  // the cap.
  ahead_within_cap :
  assert property (@(posedge clk) disable iff (!on)
      !(grant && !late) || ({1'b0, bnd_iters_q} + 7'd2 <= {1'b0, bnd_cap_q}));

endmodule

bind nh_sc nh_sc_sva #(
    .ZMAX(ZMAX)
) u_sc_sva (
    .clk                (clk),
    .rst_n              (rst_n),
    .ig_sc_level        (ig_sc_level),
    .sc_ig_admit        (sc_ig_admit),
    .gs_tag_aborted     (gs_tag_aborted),
    .sc_dc_load_valid   (sc_dc_load_valid),
    .sc_ro_alloc_valid  (sc_ro_alloc_valid),
    .sc_dc_load_dslot   (sc_dc_load_dslot),
    .sc_dc_load_islot   (sc_dc_load_islot),
    .sc_dc_load_cwd     (sc_dc_load_cwd),
    .dc_ig_release_valid(dc_ig_release_valid),
    .dc_ig_release_slot (dc_ig_release_slot),
    .dc_sc_slot_free    (dc_sc_slot_free),
    .ro_sc_desc_avail   (ro_sc_desc_avail),
    .ro_sc_pages_free   (ro_sc_pages_free),
    .sc_ro_alloc_pages  (sc_ro_alloc_pages),
    .dc_sc_bnd_valid    (dc_sc_bnd_valid),
    .dc_sc_bnd_dslot    (dc_sc_bnd_dslot),
    .dc_sc_bnd_iters    (dc_sc_bnd_iters),
    .dc_sc_bnd_clean    (dc_sc_bnd_clean),
    .sc_dc_dec_valid    (sc_dc_dec_valid),
    .sc_dc_dec_dslot    (sc_dc_dec_dslot),
    .sc_dc_dec_stop     (sc_dc_dec_stop),
    .sc_dc_dec_last     (sc_dc_dec_last),
    .rg_sc_floor        (rg_sc_floor),
    .rg_sc_cap          (rg_sc_cap),
    .rg_sc_pool_max     (rg_sc_pool_max),
    .rg_sc_soft_mark    (rg_sc_soft_mark),
    .rg_sc_high_mark    (rg_sc_high_mark),
    .sc_rg_pool_level   (sc_rg_pool_level),
    .slot_ahead_q       (slot_ahead_q),
    .slot_marked_q      (slot_marked_q)
);
