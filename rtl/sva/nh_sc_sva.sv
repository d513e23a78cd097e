// Checker of the iteration scheduler, bound into nh_sc
module nh_sc_sva (
    input wire        clk,
    input wire        rst_n,
    input wire        sc_ig_admit,
    input wire        sc_dc_load_valid,
    input wire        sc_ro_alloc_valid,
    input wire [ 1:0] sc_dc_load_dslot,
    input wire [ 3:0] dc_sc_slot_free,
    input wire        ro_sc_desc_avail,
    input wire [ 7:0] ro_sc_pages_free,
    input wire [ 4:0] sc_ro_alloc_pages,
    input wire        dc_sc_bnd_valid,
    input wire [ 1:0] dc_sc_bnd_dslot,
    input wire [ 5:0] dc_sc_bnd_iters,
    input wire        dc_sc_bnd_clean,
    input wire        sc_dc_dec_valid,
    input wire [ 1:0] sc_dc_dec_dslot,
    input wire        sc_dc_dec_stop,
    input wire        sc_dc_dec_last,
    input wire [ 5:0] rg_sc_floor,
    input wire [ 5:0] rg_sc_cap,
    input wire [15:0] rg_sc_pool_max,
    input wire [15:0] sc_rg_pool_level,
    input wire        bnd_grant,
    input wire        bnd_ask,
    input wire        bnd_stop,
    input wire        bnd_late,
    input wire        bnd_next_cap_ok,
    input wire        drr_win,
    input wire [ 3:0] slot_ahead_q,
    input wire        bnd_forced,
    input wire        bnd_stopping,
    input wire        soft_ok_q,
    input wire        high_water,
    input wire [ 3:0] slot_marked_q
);

  default clocking cb @(posedge clk);
  endclocking

  // Checks start at the first reset, because $past before it sees the random
  // start-up state of the flops.
  reg reset_seen_q = 1'b0;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) reset_seen_q <= 1'b1;
  end

  default disable iff (!rst_n || !reset_seen_q);

  // The decoder can withdraw a free slot in the pulse cycle while its unload
  // queue is crowded, and the load still lands, so admission is checked
  // against the decision cycle.
  reg [3:0] slot_free_q;
  always @(posedge clk) slot_free_q <= dc_sc_slot_free;

  // admission
  admission_pulses_agree :
  assert property (sc_ig_admit == sc_dc_load_valid && sc_ig_admit == sc_ro_alloc_valid);

  admission_every_other_cycle :
  assert property (sc_ig_admit |=> !sc_ig_admit);

  admission_within_resources :
  assert property (sc_ig_admit |->
                   slot_free_q[sc_dc_load_dslot] && ro_sc_desc_avail &&
                   ({3'd0, sc_ro_alloc_pages} <= ro_sc_pages_free));

  // every boundary is answered in the next cycle, and only then
  decision_follows_boundary :
  assert property (dc_sc_bnd_valid |=> sc_dc_dec_valid && sc_dc_dec_dslot == $past(
      dc_sc_bnd_dslot
  ));

  decision_only_after_boundary :
  assert property (!dc_sc_bnd_valid |=> !sc_dc_dec_valid);

  // iteration rules
  clean_stops :
  assert property (dc_sc_bnd_valid && dc_sc_bnd_clean |=> sc_dc_dec_stop);

  floor_continues :
  assert property (dc_sc_bnd_valid && !dc_sc_bnd_clean && (dc_sc_bnd_iters < rg_sc_floor) &&
                   !bnd_forced && !bnd_stopping |=> !sc_dc_dec_stop);

  granted_ahead_continues :
  assert property (dc_sc_bnd_valid && !dc_sc_bnd_clean && slot_ahead_q[dc_sc_bnd_dslot] &&
                   (dc_sc_bnd_iters < rg_sc_cap) && !bnd_forced && !bnd_stopping |=> !sc_dc_dec_stop);

  cap_stops :
  assert property (dc_sc_bnd_valid && (dc_sc_bnd_iters >= rg_sc_cap) &&
                   (dc_sc_bnd_iters >= rg_sc_floor) |=> sc_dc_dec_stop);

  // announced last iteration
  // An announced slot reports no further boundary and gets no further grant
  // until its next load.
  reg [3:0] last_due_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_due_q <= 4'd0;
    end else begin
      for (int m = 0; m < 4; m = m + 1) begin
        if (sc_dc_load_valid && (sc_dc_load_dslot == m[1:0])) last_due_q[m] <= 1'b0;
        else if (sc_dc_dec_valid && sc_dc_dec_last && (sc_dc_dec_dslot == m[1:0]))
          last_due_q[m] <= 1'b1;
      end
    end
  end

  last_only_with_continue :
  assert property (sc_dc_dec_last |-> sc_dc_dec_valid && !sc_dc_dec_stop);

  last_only_past_floor :
  assert property (sc_dc_dec_last |-> $past({1'b0, dc_sc_bnd_iters} + 7'd1 >= {1'b0, rg_sc_floor}));

  last_only_without_grant :
  assert property (sc_dc_dec_last |-> !$past(
      bnd_grant
  ) && ($past(
      !bnd_next_cap_ok || (sc_rg_pool_level < 16'd16) || !soft_ok_q || !drr_win
  )));

  no_grant_after_last :
  assert property (bnd_grant |-> !last_due_q[dc_sc_bnd_dslot]);

  // An ahead decision that is refused must be announced, or the decoder
  // loses the early load.
  refusal_announced :
  assert property (dc_sc_bnd_valid && !bnd_stop && !bnd_late && bnd_ask && !bnd_grant |=>
                   sc_dc_dec_last);

  // pool
  // The pool falls only by one grant of 16 in a cycle, from at least 16, so it
  // never goes below zero.
  pool_falls_only_by_grant :
  assert property ((sc_rg_pool_level < $past(
      sc_rg_pool_level
  )) |-> ($past(
      bnd_grant
  ) && (sc_rg_pool_level + 16'd16 >= $past(
      sc_rg_pool_level
  ))) || (rg_sc_pool_max != $past(
      rg_sc_pool_max
  )) || (sc_rg_pool_level == rg_sc_pool_max));

  ahead_only_by_grant :
  assert property ((slot_ahead_q & ~$past(slot_ahead_q)) != 4'd0 |-> $past(bnd_grant && !bnd_late));

  // forced stops
  marked_slot_stops :
  assert property (dc_sc_bnd_valid && bnd_forced |=> sc_dc_dec_stop);

  one_mark_per_cycle :
  assert property ($onehot0(slot_marked_q & ~$past(slot_marked_q)));

  mark_only_at_high_water :
  assert property ((slot_marked_q & ~$past(slot_marked_q)) != 4'd0 |-> $past(high_water));

  extra_needs_pool_and_soft_mark :
  assert property (bnd_grant |-> (sc_rg_pool_level >= 16'd16) && soft_ok_q &&
                   (dc_sc_bnd_iters < rg_sc_cap));

  // At boundary i a grant ahead is for iteration i + 2, which must not pass
  // the cap.
  ahead_within_cap :
  assert property (bnd_grant && !bnd_late |-> {1'b0, dc_sc_bnd_iters} + 7'd2 <= {1'b0, rg_sc_cap});

  pool_within_maximum :
  assert property ((sc_rg_pool_level <= rg_sc_pool_max) || (rg_sc_pool_max != $past(
      rg_sc_pool_max
  )));

endmodule

bind nh_sc nh_sc_sva u_sc_sva (
    .clk              (clk),
    .rst_n            (rst_n),
    .sc_ig_admit      (sc_ig_admit),
    .sc_dc_load_valid (sc_dc_load_valid),
    .sc_ro_alloc_valid(sc_ro_alloc_valid),
    .sc_dc_load_dslot (sc_dc_load_dslot),
    .dc_sc_slot_free  (dc_sc_slot_free),
    .ro_sc_desc_avail (ro_sc_desc_avail),
    .ro_sc_pages_free (ro_sc_pages_free),
    .sc_ro_alloc_pages(sc_ro_alloc_pages),
    .dc_sc_bnd_valid  (dc_sc_bnd_valid),
    .dc_sc_bnd_dslot  (dc_sc_bnd_dslot),
    .dc_sc_bnd_iters  (dc_sc_bnd_iters),
    .dc_sc_bnd_clean  (dc_sc_bnd_clean),
    .sc_dc_dec_valid  (sc_dc_dec_valid),
    .sc_dc_dec_dslot  (sc_dc_dec_dslot),
    .sc_dc_dec_stop   (sc_dc_dec_stop),
    .sc_dc_dec_last   (sc_dc_dec_last),
    .rg_sc_floor      (rg_sc_floor),
    .rg_sc_cap        (rg_sc_cap),
    .rg_sc_pool_max   (rg_sc_pool_max),
    .sc_rg_pool_level (sc_rg_pool_level),
    .bnd_grant        (bnd_grant),
    .bnd_ask          (bnd_ask),
    .bnd_stop         (bnd_stop),
    .bnd_late         (bnd_late),
    .bnd_next_cap_ok  (bnd_next_cap_ok),
    .drr_win          (drr_win),
    .slot_ahead_q     (slot_ahead_q),
    .bnd_forced       (bnd_forced),
    .bnd_stopping     (bnd_stopping),
    .soft_ok_q        (soft_ok_q),
    .high_water       (high_water),
    .slot_marked_q    (slot_marked_q)
);
