"""Deliberate test bugs in the decoder and the scheduler, each aimed at a property of their bound checkers.

Each is applied to a copy of the RTL under build/ and never to the product.
The runner expects the named unit tests to fail on an assertion of the
bound checker, not on the scoreboard alone.
"""

from dataclasses import dataclass


@dataclass
class Fault:
    name: str
    unit: str
    file: str
    old: str
    new: str
    target: str
    tests: tuple
    # a second line of the same fault, as (old, new)
    also: tuple = ()
    # reason why the fault is a listed miss, which does not fail the run
    known: str = ""


FAULTS = [
    # decoder
    Fault(
        name="dc_offer_running_slot",
        unit="dc",
        file="dc/nh_dc_ctl.v",
        old="((st_q[c] == ST_IDLE) || stop_free[c] ||",
        new="((st_q[c] != ST_LOAD) || stop_free[c] ||",
        target="load_apart_from_rows",
        tests=("test_slot_reuse",),
    ),
    Fault(
        name="dc_boundary_wrong_slot",
        unit="dc",
        file="dc/nh_dc_ctl.v",
        old="dc_sc_bnd_dslot <= bnd_slot;",
        new="dc_sc_bnd_dslot <= s3_slot;",
        target="boundary_after_write_back",
        tests=("test_codes_and_sizes",),
    ),
    Fault(
        name="dc_boundary_after_last",
        unit="dc",
        file="dc/nh_dc_ctl.v",
        old="(st_q[bnd_slot] == ST_RUN) && !s5_final_q &&",
        new="(st_q[bnd_slot] == ST_RUN) &&",
        target="no_boundary_after_last",
        tests=("test_codes_and_sizes",),
    ),
    Fault(
        name="dc_message_tag_early",
        unit="dc",
        file="dc/nh_dc_ctl.v",
        old="s4_tag <= s3_tag_q;",
        new="s4_tag <= s2_tag_q;",
        target="message_tag_matches",
        tests=("test_codes_and_sizes",),
    ),
    Fault(
        name="dc_row_on_missing_column",
        unit="dc",
        file="dc/nh_dc_ctl.v",
        old="((st_q[p2_slot] == ST_LOAD) && !p2_last_q && !(|missing_p2));",
        new="((st_q[p2_slot] == ST_LOAD) && !p2_last_q);",
        target="row_on_loaded_columns",
        tests=("test_codes_and_sizes",),
    ),
    Fault(
        name="dc_write_into_read_bank",
        unit="dc",
        file="dc/nh_dc_msg.v",
        old="wire write = s4_write && (s4_slot == b);",
        new="wire write = s4_write && (p3_slot == b);",
        target="message_requests_reach_banks",
        tests=("test_slot_reuse",),
    ),
    Fault(
        name="dc_load_before_queued_unload",
        unit="dc",
        file="dc/nh_dc_load.v",
        old="wire behind_unload = ul_queued[dslot_q] || ul_due[dslot_q] ||",
        new="wire behind_unload = ul_due[dslot_q] ||",
        target="load_after_queued_unload",
        tests=("test_slot_reuse", "test_abort"),
    ),
    # scheduler
    Fault(
        name="sc_load_into_busy_slot",
        unit="sc",
        file="sc/nh_sc.v",
        old="admit_dslot_q <= free_slot;",
        new="admit_dslot_q <= free_slot + 1'b1;",
        target="admission_within_resources",
        tests=("test_admission",),
    ),
    Fault(
        name="sc_admission_back_to_back",
        unit="sc",
        file="sc/nh_sc.v",
        old="wire admit_now = !admit_q && ig_sc_head_valid",
        new="wire admit_now = ig_sc_head_valid",
        target="admission_every_other_cycle",
        tests=("test_admission",),
        known="the second decision's command is dropped, because ingest presents the next codeword by then "
              "and the head check fails, so no test sees the fault at the ports (not proved equivalent)",
    ),
    # The command of a second decision is dropped while the head check stands,
    # because ingest presents the next codeword by then, so the second fault
    # takes the check away too.
    Fault(
        name="sc_admission_twice",
        unit="sc",
        file="sc/nh_sc.v",
        old="wire admit_now = !admit_q && ig_sc_head_valid",
        new="wire admit_now = ig_sc_head_valid",
        also=("wire admit_go = admit_q && ig_sc_head_valid && (ig_sc_head_slot == admit_islot_q);",
              "wire admit_go = admit_q && ig_sc_head_valid;"),
        target="admission_every_other_cycle",
        tests=("test_admission",),
    ),
    Fault(
        name="sc_decision_wrong_slot",
        unit="sc",
        file="sc/nh_sc.v",
        old="dec_dslot_q <= bnd_slot;",
        new="dec_dslot_q <= dc_sc_bnd_clean ? bnd_slot + 1'b1 : bnd_slot;",
        target="decision_follows_boundary",
        tests=("test_random_busy_line",),
    ),
    Fault(
        name="sc_announce_with_stop",
        unit="sc",
        file="sc/nh_sc.v",
        old="dec_last_q  <= dc_sc_bnd_valid && bnd_last;",
        new="dec_last_q  <= dc_sc_bnd_valid && (bnd_last || dc_sc_bnd_clean);",
        target="last_only_with_continue",
        tests=("test_random_busy_line",),
    ),
    Fault(
        name="sc_forced_stop_ignored",
        unit="sc",
        file="sc/nh_sc.v",
        old="dec_stop_q  <= bnd_stop;",
        new="dec_stop_q  <= bnd_stop && !bnd_forced;",
        target="marked_slot_stops",
        tests=("test_high_mark",),
    ),
    Fault(
        name="sc_floor_one_short",
        unit="sc",
        file="sc/nh_sc.v",
        old="wire bnd_floor = dc_sc_bnd_iters < rg_sc_floor;",
        new="wire bnd_floor = dc_sc_bnd_iters + 1'b1 < rg_sc_floor;",
        target="floor_continues",
        tests=("test_floor_and_cap",),
    ),
    Fault(
        name="sc_grant_past_cap",
        unit="sc",
        file="sc/nh_sc.v",
        old="wire bnd_next_cap_ok = bnd_next < {1'b0, rg_sc_cap};",
        new="wire bnd_next_cap_ok = bnd_next <= {1'b0, rg_sc_cap};",
        target="ahead_within_cap",
        tests=("test_announce_cap", "test_floor_and_cap"),
    ),
    Fault(
        name="sc_grant_from_empty_pool",
        unit="sc",
        file="sc/nh_sc.v",
        old="wire bnd_extra_ok = (pool_q >= ONE_ITER) && soft_ok_q;",
        new="wire bnd_extra_ok = soft_ok_q;",
        target="pool_falls_only_by_grant",
        tests=("test_announce_pool_empty", "test_random_tight_pool"),
    ),
    Fault(
        name="sc_pool_past_maximum",
        unit="sc",
        file="sc/nh_sc.v",
        old="pool_q <= (pool_sum > pool_ceiling) ? rg_sc_pool_max : pool_sum[POOL_W-1:0];",
        new="pool_q <= pool_sum[POOL_W-1:0];",
        target="pool_within_maximum",
        tests=("test_pool_accounting",),
    ),
    Fault(
        name="sc_refusal_unannounced",
        unit="sc",
        file="sc/nh_sc.v",
        old="wire bnd_last = !bnd_stop && !bnd_late && bnd_ask && !bnd_grant_ahead;",
        new="wire bnd_last = !bnd_stop && !bnd_late && bnd_ask && !bnd_grant_ahead && soft_ok_q;",
        target="refusal_announced",
        tests=("test_announce_soft_mark",),
    ),
    Fault(
        name="sc_mark_every_slot",
        unit="sc",
        file="sc/nh_sc.v",
        old="({{(DEC_SLOTS - 1) {1'b0}}, 1'b1} << victim_slot) : {DEC_SLOTS{1'b0}};",
        new="slot_running : {DEC_SLOTS{1'b0}};",
        target="one_mark_per_cycle",
        tests=("test_high_mark",),
    ),
]
