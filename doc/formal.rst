Formal proofs
=============

SymbiYosys proves the properties that simulation is least likely to break by
chance: the order in which ingest offers codewords and reorder delivers them,
the single owner of every slot, descriptor, page and burst table entry, that
no codeword is lost or delivered twice, that every statistics event is
counted exactly once, and that a complete codeword is delivered within a
bound. The decoder's slot control and message memory, the iteration
scheduler and the code table have proofs of their own, described below.
``make formal`` runs every proof and fails on any proof that does not pass,
including an undecided or timed-out one.

How a proof is built
--------------------

The properties live in the bound checkers (``rtl/sva``), so every Verilator
simulation checks them too. Each is a clocked ``assert property`` of a single
expression with ``disable iff (!on)``, which is the form that Yosys can prove.
``on`` is the unit's ``rst_n`` once the checker has seen that reset asserted.
In simulation the flops start from random values, and the clock can have an
edge before ``rst_n`` first falls, so a checker judges nothing until its unit
has been reset. A proof asserts reset in its first cycle, so there the checker
is armed from the start. Induction starts from any state, though, and the
burst table proof is told by a helper invariant (``checkers_armed``) that its
checkers stay armed. The checker keeps a shadow of the unit built only from
its ports (for example the slots that were allocated and not yet admitted),
and the properties compare the unit against that shadow. A few properties are
helper invariants on internal state, which k-induction needs to close.

A proof wrapper in ``formal/`` instantiates one unit with its checker and
states, as ``assume``, what the interface specification and design
description promise about the unit's inputs. Every assumption carries its
reason in a comment next to it. Reset is asserted in the first cycle only,
and registers without reset start from any value.

The per-ONU counter proof is the exception to this form. Its property
compares every read with a model of all counters, and the bound checker's
model holds 768 counters of 32 bits. The proof wrapper therefore keeps its
own model of the same rules at the proof's size and states the property as an
immediate ``assert`` of one expression (``exactly_once``), while the checker
states it as the concurrent ``exactly_once`` for Verilator. The wrapper also
asserts two invariants on the engines' state through hierarchical names, which
k-induction needs: the stored counts with the events and clears still in the
pipelines replayed onto them equal the model (``stored_is_model``), and the
read copy agrees with the event copy wherever the zero flag is clear
(``read_copy_agrees``).

Every proof is a task of ``formal/nh_proofs.sby``, which gives its files,
engine, mode and depth. Sizes are cut in the shared constants.
``formal/run.py`` writes a copy of ``nh_defs.vh`` for each set of sizes under
``build/formal``, and a task copies the set it names in as its
``nh_defs.vh``, so every module of a proof sees the same small table or pool. The reorder and burst table proofs run with every part of
their units in place, page memory and snapshot RAM included. The code table
proof cuts the outcome of the commit checks to a free value, which only
widens what the rest of the unit can see, and a cut that names nothing fails
the proof's script. The other checkers in
``rtl/sva`` are written for the full size and are left out of the proofs with
``ifndef FORMAL``. Data that no property reads (posteriors, messages, code
table rows) is removed by Yosys before the proof, so the decoder proof sees
only the control of the slots and the row pipeline.

Proofs
------

.. list-table::
   :header-rows: 1

   * - Proof
     - Unit and size
     - Properties
     - Engine and depth
   * - ``ig_slots``
     - ``nh_ig_slots``, eight slots (full size)
     - A slot is busy exactly while its codeword is pending or owned, and a
       pending slot is never owned. The head is always pending, carries the
       tag it was allocated with, and never has an older pending slot.
     - abc pdr, unbounded
   * - ``gs_table``
     - ``nh_gs``, 16 tags
     - A commit takes a free entry, and an entry offered by the free search
       is still free when the commit comes. Reorder's hold matches the
       shadow, the entry count matches the allocation map, an entry is freed
       only when reorder, the line and the abort queue have all let go, and no
       event of the correlator, ingest, scheduler or reorder names an entry
       that neither reorder nor the line holds (``nh_gs_name_sva``). An abort
       names an allocated tag, at most once per burst, every pick is counted,
       one that is not broadcast names a burst that reorder has released, and
       the aborted map matches the broadcasts.
     - smtbmc k-induction, depth 40, unbounded
   * - ``gs_uses``
     - ``nh_gs``, 16 tags
     - The code slot use of every released entry and rejected grant is given
       back once, never more.
     - smtbmc, bounded to 40 cycles
   * - ``ig_reach``, ``gs_reach``
     - as above
     - Covers: two codewords start in one cycle, an admission with more than
       one busy slot, an abort that drops a pending slot and a release in
       ingest, and a commit, an abort, an abort counted without a broadcast
       and a returned code slot use in the sequencer.
     - smtbmc cover, 12 and 40 cycles
   * - ``dc_ctl``
     - ``nh_dc_ctl`` and ``nh_dc_msg`` wired as in ``nh_dc``, ``ZMAX=16``,
       8 block columns, 4 tags
     - No message bank gets a read and a write in one cycle, and every
       request reaches its own bank in the next. A load writes no column of a
       slot while a row of the slot's previous codeword (a rotate-back row, or
       a row issued before the load landed) is between pre-stage p1 and its
       write back. Every push to unload belongs to a load, the oldest of its
       slot, with that load's descriptor, and a load lands only on a slot
       whose previous codeword was pushed or has its push due. A slot holds
       at most one codeword that is neither pushed nor due for its push. A
       slot's boundaries are at least four cycles apart.
     - smtbmc bitwuzla, bounded to 30 cycles
   * - ``dc_progress``
     - as ``dc_ctl``, with 4-row codes only
     - Every loaded codeword is pushed to unload within its budget (see Push
       budget below), and a slot holds at most one codeword that is neither
       pushed nor due for its push.
     - smtbmc bitwuzla, bounded to 56 cycles
   * - ``sc_rules``
     - ``nh_sc``, ``ZMAX=16``, 4 tags, 4 ONUs
     - Every property of the scheduler's checker (below): admission, the
       answer to each boundary, floor, cap, announced last iterations, the
       pool between zero and its maximum, forced stops with the loads in
       flight counted until their release, and no extra iteration at or
       above the soft mark.
     - smtbmc bitwuzla, bounded to 24 cycles
   * - ``ct_uses``
     - ``nh_ct``, ``ZMAX=16``
     - No open and no row write of a code slot while a burst holds a use of
       it, whether seen at the APB answer or at the row RAM's write port. The
       geometry of a valid slot does not change, a used slot is valid, and
       the use count never goes below zero or past the burst table size.
     - smtbmc, bounded to 30 cycles
   * - ``dc_reach``, ``sc_reach``, ``ct_reach``
     - as above
     - Covers: a message bank write, a stop pushed while a load writes and a
       second load of a slot in the decoder, an extra iteration granted, an
       announced last iteration, a slot marked at high water, a mark on a
       slot whose load is in flight, a release at high water and a stop below
       the floor in the scheduler, and a valid code slot in use, a refused
       access and a row write in the code table.
     - smtbmc cover, 30, 16 and 16 cycles (bitwuzla for the decoder and
       the scheduler)
   * - ``rg_count``
     - ``nh_rg_cnt`` (every global and histogram counter)
     - A counter starts at zero, steps by one per event, holds at
       0xFFFFFFFF, and a clearing write leaves it at the event of that cycle.
     - abc pdr, unbounded
   * - ``rg_onu``
     - ``nh_rg_onu``, 4 ONUs two to a row, 3-bit counters
     - A read returns the model's count of its field and ONU as it stood when
       the read was accepted, where the model counts every record and miss
       once, saturates, and takes a clear before the events of its cycle.
       Events, reads and clears are free in every cycle.
     - smtbmc k-induction, depth 8, unbounded
   * - ``ro_flow``
     - ``nh_ro``, 4 tags, 4 descriptors, 4 pages
     - Records of a burst leave in index order from 0, none after the one
       flagged last and the burst is released only after it, an aborted
       record is a packet of its own, a descriptor and a page each have one
       owner, reserved pages are accounted, and delivery reads exactly the
       page that was written for that descriptor and page index.
     - smtbmc, bounded to 18 cycles
   * - ``ro_reach``
     - ``nh_ro``, 2 tags, 2 descriptors, 2 pages
     - Covers: a second codeword of a burst is admitted, a normal record with
       index 1 and an aborted record leave, a payload beat ends a packet, and
       a burst is released. This shows that the assumptions leave room for
       traffic.
     - smtbmc cover, 17 cycles
   * - ``ro_progress``
     - ``nh_ro``, 2 tags, 2 descriptors, 2 pages
     - Delivery progress (below).
     - smtbmc, bounded to 30 cycles

The use counts of ``gs_uses`` pass no induction, because only the grant rate
bounds them, so they are checked to a depth. The reorder proofs are bounded.
An abc pdr run of an earlier form of ``ro_flow``, whose environment was later
found to be too tight, had proved none of its properties after about seven
minutes, and pdr has not been tried on the present one. The depth is short:
the first record leaves about 12 cycles after reset and the run time grows
steeply past 17 cycles, so ``ro_flow`` sees about two codewords per burst.
The first descriptor completes about 6 cycles after reset, so a wait of the
full progress bound fits well inside the depth of ``ro_progress``.

A complete descriptor whose predecessor in its burst has left is taken for
delivery within ``PROGRESS_CYCLES`` cycles in which the sink is ready:
``(RO_DESC - 1) * (1 + 2^CWPAGE_W * PAGE_BITS / 128) + 2``. Every older
complete descriptor can go first with its record and pages, and 2 covers
selection and the take. Unload writes take no cycle from delivery, because
the page memory has a read port of its own. Cycles in which the front end emits aborted
records or discards descriptors are not counted, because aborts have no bound
in number. The bound is 7 cycles in ``ro_progress`` and 1,553 at ``ZMAX=64``
with the full pool, where the simulations check it. ``ro_progress`` keeps only
this property, which lets it reach 30 cycles.

Until the line's hold was added, the burst table proof let reorder release
any allocated tag and left the correlator's events free, and the table
dropped an event for a tag that was not allocated. That environment could not
express the fix, because an entry then stays allocated after reorder's release
while the correlator can still name it. A first fix that kept the window's
recent tags out of the free search broke ``free_tag_ready``: a tag that the
search had offered could become held during the acceptance. The environment
now follows each neighbour's own view of a burst (queued, held by the
correlator, held by reorder, opened), and the checks ``line_covers_queue``,
``line_covers_correlator`` and ``records_match_reorder`` tie the table to that
view. They are also what closes the induction. A tag's reuse lies beyond the
cover depth, because acceptance alone takes about 30 cycles per grant.

Decoder control
---------------

The decoder proof takes the slot control and the message memory, the two
parts of the decoder that decide who owns a slot and a bank, and leaves out
the column slices, the check-node groups, load and unload. Their outputs into
the control (load writes and completions, unload state, row enables, check
results) are free inputs under the assumptions listed below. We track each
row from pre-stage p1 to stage 4 with its slot and the generation of its
codeword, which steps at every load of the slot. A rotate-back row always
belongs to the previous codeword, because it is issued after the stop. A
load write that meets such a row would corrupt the old codeword's unload or
the new codeword's channel values.

The depth of ``dc_ctl`` covers one codeword per slot from load to its first
boundary and stop (about 26 cycles at the shortest code of 4 rows), the push
to unload and the next load of the slot. An announced last iteration ends one
iteration later, so ``dc_progress`` takes only 4-row codes and runs to 50
cycles, with the push budget and the count of held codewords alone. A cover
run in this environment reached a load that lands while the push of an
announced last iteration is due at step 39, so that path lies within the
depth. Its cover of the push itself had not finished after 900 seconds, and
the run is not kept as a task. The other properties of slot reuse (load
writes apart from old rows, one push per load, a load only after the push)
are checked on that path only in simulation, where the same checker is bound
into every ``nh_dc_ctl`` and ``nh_dc_msg``. Induction was not tried on these
proofs.

Push budget
~~~~~~~~~~~

Every load must yield exactly one push to unload. The checker counts, per
slot, the loads less the pushes, and a codeword whose push is due
(``ul_due``) counts as pushed. That count is 0 or 1 and a push falls due only
for a held codeword (``one_codeword_per_slot``). A push belongs to the oldest
held load of its slot (``unload_once_per_load``), and a load finds its slot
empty or its codeword's push due (``load_after_push``).

For progress, the checker gives each loaded codeword a budget in cycles and
asserts that it is pushed before the budget runs out
(``push_within_budget``). A slot plans one row every four cycles, so one
iteration of a code with ``M_b`` rows takes ``4 * M_b`` cycles, including the
wait for the slot's first turn. The budget starts at one iteration and grows
by one iteration with every continue decision for the slot. On top of that
come 29 cycles:

* 3 for the previous codeword's due push and the move from load to run,
* 10 from a row's plan to the scheduler's decision (three pre-stages, five
  stages, the boundary report and the decision),
* 16 for an abort push, which waits for its slot's turn and gives way to the
  pushes of the three other slots, one turn each.

Cycles in which the codeword's load has not reported done, or in which unload
holds the slot queued or reads it, are not counted, because load and unload
are outside the proof. The scheduler ends every codeword at ``SC_CAP``
(``sc_rules`` checks this to its depth), so a codeword is pushed within
``4 * M_b * SC_CAP + 29`` counted cycles of its load. That is 45 cycles for a
4-row code with a cap of 1, 61 with a cap of 2, and 797 for the 12-row code at
the default cap of 16.

``dc_progress`` runs to 56 cycles. The earliest load lands in cycle 2 and
its budget of 45 counted cycles runs out at about cycle 49, so the proof
checks the whole budget only of codewords that are loaded in the first few
cycles and run one iteration. At 50 cycles it reached no budget's end and the
planted fault below passed, and at 56 it fails at step 50. The same
assertion runs in every Verilator simulation of the decoder, with the real
load and unload, at every size and iteration count.

Scheduler on its ports
----------------------

The scheduler's checker does not read its decision terms (``high_water``,
``bnd_grant``, ``soft_ok_q``, ``drr_win`` and the like). It keeps a shadow of
every decoder slot from the ports: the tag and ONU of its codeword, whether
its burst was aborted or the ingest level reached the high-water mark since
the load, whether it has asked for a grant, whether it holds an iteration
granted ahead, and whether its load is in flight. A load is in flight from
its command until the decoder releases the ingest slot that the command named
(``dc_ig_release_*``). A grant is seen at the ports as a decision that continues, is
not announced as the last, and follows a boundary at which the next iteration
is past the floor. The rules are then checked against the pool level
(``sc_rg_pool_level``) and the registers, as in this table.

.. list-table::
   :header-rows: 1

   * - Rule
     - Checked as
   * - The pool never goes below zero
     - A grant needs a pool of at least 16 (one iteration) at the boundary.
       The pool falls by no more than 16 in a cycle with a grant, and
       otherwise only to a lowered maximum.
   * - The pool never passes its maximum
     - The level is at most the maximum of the cycle before.
   * - No codeword stops below the floor unless it converged or was marked
       at high water
     - A decision after a boundary below the floor that was not clean
       continues, unless the slot's burst was aborted or the ingest level
       reached ``rg_sc_high_mark`` at some cycle since its load.
   * - A codeword that lifts the level to the high-water mark marks one slot
     - Every new mark follows a cycle in which the ingest level was at or
       above ``rg_sc_high_mark`` plus the loads in flight and the slots
       already marked. A release names the ingest slot of a load in flight,
       and the decoder neither offers a slot nor reports its boundary before
       its load's release.
   * - No extra iteration at or above the soft mark
     - A grant follows a cycle in which the ingest level was under
       ``rg_sc_soft_mark``, the level that the grant decision reads.
   * - A refused grant is announced
     - A codeword past the floor that continues on an iteration granted
       before is announced as the last when the pool, the soft mark or the
       cap refuse the next one. An announcement needs one of those refusals,
       or another ONU asking at the same time, which is the only way the
       deficit round robin refuses.

The high-water excuse is wider than the design's own rule, so the floor
property does not check which slot is marked or when. The mark rule counts
the loads in flight and the marks, but not the stopping slots and the free
slot about to take the head, which the design also takes off the level, so
it catches a mark that a load in flight should have prevented but not every
mark too many. The round robin is not checked beyond the rule
that it refuses only when another ONU asks. The mark and grant-ahead flags of
each slot (``slot_marked_q``, ``slot_ahead_q``) are read only to check that a
marked slot stops and that both flags rise only as the rules allow.

Code table
----------

The code table proof makes the outcome of the commit checks a free value, so
a commit can pass or fail at any time. The checker counts the uses of each
code slot from the grant sequencer's acquire and release ports.
An open or a row write is applied one cycle before its answer, so the checker
compares an accepted open or write-row command with the count of that cycle,
and a use taken in the same cycle counts as held. The row RAM's write port is
checked as well, because a write that is applied but answered with an error
would not show at the APB.

Why these proofs are bounded
----------------------------

Each of the three was first run unbounded. abc pdr had not finished
``sc_rules`` or ``ct_uses`` after 600 seconds. k-induction at depth 12 did
not close either: it returned induction traces for ``floor_continues`` in the
scheduler and ``a_ct_row_write_only_unused`` in the code table, starting from
states that the bounded runs never reach and that would need helper
invariants to exclude. Induction was not tried on the decoder proofs. The
depths were then chosen so that each run finishes in a few minutes on one
core.

Assumptions
-----------

.. list-table::
   :header-rows: 1

   * - Proof
     - Assumed about the inputs
   * - ``ig_slots``, ``ig_reach``
     - The cut allocates free slots only, two different ones in a cycle. The
       scheduler admits only the offered head. The decoder releases only an
       admitted slot. The aborted vector and the two completions of the
       parity sources are free.
   * - ``gs_table``, ``gs_uses``, ``gs_reach``
     - The neighbours name a burst only while they hold it, as the proof's
       shadow follows them. The head opens or finds late each committed grant
       once. The correlator names a burst from its open until its last payload
       word, its miss or collision event, or the cycle in which its aborted
       bit is first set. Ingest and the scheduler name a burst only after its
       open and before its release, and reorder releases only a burst it
       holds. Grants, profiles and code slots are free.
   * - ``dc_ctl``, ``dc_reach``, ``dc_progress``
     - The scheduler loads only a slot offered in the cycle before, at most
       every second cycle (``sc_rules`` proves both), answers every boundary
       in the next cycle with the boundary's slot and only then, and never
       announces a stop as the last iteration (``sc_rules``). A committed
       code has 4 to 12 rows (the code table's commit check). The load unit
       reports each load done once, writes only while a load of the slot
       runs, writes nothing to a slot whose push is due, and writes a column
       only after unload has read it, which unload does no earlier than the
       settle time given with the push. The decoder checker asserts the last
       two in simulation (``load_after_queued_unload``,
       ``load_behind_unload``, ``unload_reads_settled_columns``). Unload's
       queue state, the check results and the row enables are free.
       ``dc_progress`` takes 4-row codes only. Nothing
       bounds how long load and unload take, and the push budget does not
       count their waits instead.
   * - ``sc_rules``, ``sc_reach``
     - The decoder offers only a slot that does not decode, whose burst was
       aborted, or that is stopped or announced in that cycle, which follows
       from its slot states and is not checked by an assertion. It reports a
       boundary only for a decoding slot that is not aborted (seen one cycle
       late, as the decoder does), never in the cycle of the slot's load,
       and a slot's boundaries at least four cycles apart. A release names
       the ingest slot of a load in flight, and a slot is neither offered nor
       reports a boundary while its load is in flight. The scheduler's
       checker asserts these three in every simulation with the real decoder
       (``release_of_a_load``, ``load_after_release``,
       ``boundary_after_release``). The decoder's
       checker asserts the first in part (``no_boundary_after_last``) and
       ``dc_ctl`` proves the spacing. Reorder hands out descriptors and pages only to the
       scheduler's allocation, so what it offered in the decision cycle is
       still there for the command. This follows from ``nh_ro`` and is not
       checked by an assertion. Ingest, the registers, the aborted map and
       the iteration counts are free.
   * - ``ct_uses``, ``ct_reach``
     - The register unit waits for each answer before the next request, the
       grant sequencer takes a use of a valid slot only, holds at most one
       per burst table entry (128) and gives back only a use it holds. The
       code table checker asserts the first two and the last in simulation
       (``a_ct_one_request``, ``a_ct_acquire_valid_slot``,
       ``a_ct_use_no_underflow``). The bound of 128 follows from the burst
       table, whose entries each take one use, and ``gs_uses`` checks to a
       depth that each use is given back once.
   * - ``rg_count``
     - None.
   * - ``rg_onu``
     - No unmapped field (3) is accessed. Corrected-bit counts stay below 16,
       because any count of 8 or more saturates a 3-bit counter in one step.
   * - ``ro_flow``, ``ro_reach``, ``ro_progress``
     - Each tag has a codeword count of at least one, taken in the reset
       cycle and kept, which the table read returns one cycle later. Codewords of a burst are
       admitted in index order from 0 below the count, flagged last on the
       final one. A burst is aborted at most once until its release, and the
       aborted map follows the broadcast as the sequencer keeps it.
       Admission needs a descriptor, at least one page and no more than are
       free, comes at most every second cycle, and not for a tag that was
       aborted in the decision cycle. The decoder writes each reserved page of
       a loaded descriptor at most once, all of them unless it completes as
       aborted, completes once, no earlier than two cycles after admission,
       and completes as aborted only for an aborted burst. The sink and
       ingest's slot map are free.

Deliberate faults
-----------------

``make formal-faults`` applies each of these deliberate test bugs
(``formal/faults.csv``) to a copy of the RTL under ``build/formal/faults`` and
checks that its proof fails. They
are never switches in the product.

.. list-table::
   :header-rows: 1

   * - Proof
     - File
     - Fault
     - Failing property
   * - ``ig_slots``
     - ``nh_ig_slots.v``
     - The head waits only for older waiting slots, not filling ones
     - ``head_not_skipping``
   * - ``gs_table``
     - ``nh_gs_abort.v``
     - An abort event is taken again for a tag already taken
     - ``abort_stages_apart``
   * - ``gs_table``
     - ``nh_gs_table.v``
     - The line lets go of a burst at any payload word, not only the last
     - ``line_covers_correlator``
   * - ``gs_uses``
     - ``nh_gs_table.v``
     - A returned use is never taken off the count
     - ``use_count``
   * - ``rg_count``
     - ``nh_rg_cnt.v``
     - The event of a clearing write is lost
     - ``count_cleared``
   * - ``rg_onu``
     - ``nh_rg_field.v``
     - The row written two events ahead is not forwarded to the row read
     - ``stored_is_model``
   * - ``rg_onu``
     - ``nh_rg_field.v``
     - The zero flag of an ONU is not seen as cleared by the write of the
       event just ahead
     - ``stored_is_model``
   * - ``ro_flow``
     - ``nh_ro.v``
     - A new descriptor is never blocked behind its predecessor
     - ``record_in_index_order``
   * - ``ro_flow``
     - ``nh_ro_pages.v``
     - A written page is not taken from the free map
     - ``page_single_owner``
   * - ``ro_progress``
     - ``nh_ro.v``
     - Delivery never selects a descriptor
     - ``delivery_progress``
   * - ``dc_ctl``
     - ``nh_dc_ctl.v``
     - Stage 4 names the slot of the message read
     - ``message_bank_one_access``
   * - ``dc_ctl``
     - ``nh_dc_msg.v``
     - A write goes to the bank of the read
     - ``message_requests_reach_banks``
   * - ``dc_ctl``
     - ``nh_dc_ctl.v``
     - The settle time after a stop is 2 cycles instead of 5
     - ``load_apart_from_old_rows``
   * - ``dc_ctl``
     - ``nh_dc_ctl.v``
     - An aborted slot stays running after its push
     - ``unload_once_per_load``
   * - ``dc_ctl``
     - ``nh_dc_ctl.v``
     - A running slot is offered for a load
     - ``load_after_push``
   * - ``dc_ctl``
     - ``nh_dc_ctl.v``
     - The boundary names slot 0 or 1 only
     - ``boundaries_four_apart``
   * - ``dc_progress``
     - ``nh_dc_ctl.v``
     - The push of an announced last iteration leaves its push due
     - ``one_codeword_per_slot``
   * - ``dc_progress``
     - ``nh_dc_ctl.v``
     - An aborted slot never moves from load to run, so it is never pushed
     - ``push_within_budget``
   * - ``sc_rules``
     - ``nh_sc.v``
     - An extra iteration is granted from an empty pool
     - ``pool_never_below_zero``, ``extra_needs_pool_and_soft_mark``
   * - ``sc_rules``
     - ``nh_sc.v``
     - The pool does not saturate at its maximum
     - ``pool_within_maximum``
   * - ``sc_rules``
     - ``nh_sc.v``
     - High water is seen one below the mark
     - ``mark_only_at_high_water``
   * - ``sc_rules``
     - ``nh_sc.v``
     - A load stops counting when the release port names its ingest slot
       without a valid release
     - ``mark_only_at_high_water``
   * - ``sc_rules``
     - ``nh_sc.v``
     - A codeword stops at the soft mark as if it were stopping
     - ``floor_continues``
   * - ``sc_rules``
     - ``nh_sc.v``
     - Grants are allowed at the soft mark
     - ``extra_under_soft_mark``, ``refusal_announced``
   * - ``ct_uses``
     - ``nh_ct.v``
     - An open ignores the use count
     - ``a_ct_open_only_unused``, ``a_ct_no_open_while_used``
   * - ``ct_uses``
     - ``nh_ct.v``
     - A row write is applied to a slot that is not open
     - ``a_ct_row_write_only_unused``
   * - ``ct_uses``
     - ``nh_ct.v``
     - A row write to a slot that is not open is answered as accepted, and
       not applied (two lines)
     - ``a_ct_row_answer_only_unused``

Not covered
-----------

No fault was planted in the saturation of ``nh_rg_cnt``, because the counter
saturates only after 2^32 events, which no search reaches. The unbounded
proof covers that state all the same.

Both ``rg_onu`` faults are caught first by the invariant ``stored_is_model``,
which checks every cycle, before a read makes ``exactly_once`` fail. The
per-ONU counters are proved with 3-bit counters, two to a row, where the
product has 32-bit counters eight to a row. The unit testbench saturates
``ONU_CORR`` at 32 bits, while ``ONU_FAILED`` and ``ONU_MISS`` saturate only
in the proof, because they count by one.

The proofs do not cover ingest's cut and write path, the correlator,
the decoder's column slices, check-node groups, load and unload. That every
load is pushed to unload within its budget is not proved, because the depth
of ``dc_progress`` ends before the earliest budget runs out. The budget also
leaves out the cycles spent waiting for load and unload, whose own progress
is not proved. The
payload beat count of a packet is not checked by a proof,
only that a record opens every packet and an aborted record is a packet
alone. The ingest write path is checked instead by ``make ingest-sweep``, a
sweep of a cycle model over its geometry classes (see the design description,
Ingest write path).
