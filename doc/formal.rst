Formal proofs
=============

SymbiYosys proves the properties that simulation is least likely to break by
chance: the order in which ingest offers codewords and reorder delivers them,
the single owner of every slot, descriptor, page and burst table entry, that
no codeword is lost or delivered twice, and that a complete codeword is
delivered within a bound. ``make formal`` runs every proof and fails on any
proof that does not pass, including an undecided or timed-out one.

How a proof is built
--------------------

The properties live in the bound checkers (``rtl/sva``), so every Verilator
simulation checks them too. Each is a clocked ``assert property`` of a single
expression with ``disable iff (!rst_n)``, which is the form that Yosys can
prove. The checker keeps a shadow of the unit built only from its ports (for
example the slots that were allocated and not yet admitted), and the
properties compare the unit against that shadow. A few properties are helper
invariants on internal state, which k-induction needs to close.

A proof wrapper in ``formal/`` instantiates one unit with its checker and
states, as ``assume``, what the interface specification and design
description promise about the unit's inputs. Every assumption carries its
reason in a comment next to it. Reset is asserted in the first cycle only,
and registers without reset start from any value.

Sizes are cut in the shared constants. ``formal/run.py`` writes a copy of
``nh_defs.vh`` with the proof's values under ``build/formal`` and puts it
first on the include path, so every module of a proof sees the same small
table or pool. Pure data paths (the page memory, the burst snapshot RAM) and
the sequencer's line counters and head queue are cut to free values, which
only widens what the rest of the unit can see. The other checkers in
``rtl/sva`` are written for the full size and are left out of the proofs with
``ifndef FORMAL``.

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
     - A commit takes a free entry, the allocation map and entry count match
       the shadow, an abort names an allocated tag, at most once per burst,
       and the aborted map matches the broadcasts.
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
       ingest, and a commit, an abort and a returned code slot use in the
       sequencer.
     - smtbmc cover, 12 and 40 cycles
   * - ``rg_count``
     - ``nh_rg_cnt`` (every global and histogram counter)
     - A counter starts at zero, steps by one per event, holds at
       0xFFFFFFFF, and a clearing write leaves it at the event of that cycle.
     - abc pdr, unbounded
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
``(RO_DESC - 1) * (1 + 2^CWPAGE_W * PAGE_BITS / 128) + RO_PAGES + 2``. Every
older complete descriptor can go first with its record and pages, each
reserved page can hold the page memory for a cycle of unload writes, and 2
covers selection and the take. Cycles in which the front end emits aborted
records or discards descriptors are not counted, because aborts have no bound
in number. The bound is 9 cycles in ``ro_progress`` and 1,697 at ``ZMAX=64``
with the full pool, where the simulations check it. ``ro_progress`` keeps only
this property, which lets it reach 30 cycles.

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
     - Reorder releases only an allocated tag. Grants, profiles, code slots,
       correlator and overflow events are free.
   * - ``rg_count``
     - None.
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

``make formal-faults`` applies each of these deliberate test bugs to a copy of
the RTL under ``build/formal/faults`` and checks that its proof fails. They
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
   * - ``gs_uses``
     - ``nh_gs_table.v``
     - A returned use is never taken off the count
     - ``use_count``
   * - ``rg_count``
     - ``nh_rg_cnt.v``
     - The event of a clearing write is lost
     - ``count_cleared``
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

Not covered
-----------

No fault was planted in the saturation of ``nh_rg_cnt``, because the counter
saturates only after 2^32 events, which no search reaches. The unbounded
proof covers that state all the same.

The proofs do not cover ingest's cut and write path, the correlator,
the decoder, the scheduler, the code table or the per-ONU counters of the
register unit. The payload beat count of a packet is not checked by a proof,
only that a record opens every packet and an aborted record is a packet
alone. The ingest write path is checked instead by ``make ingest-sweep``, a
sweep of a cycle model over its geometry classes (see the design description,
Ingest write path).
