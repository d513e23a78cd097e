Design review
=============

The plan was reviewed before design work by reviewers who had not written it.
They worked concrete cases through it and reported only faults they could show.
A second reading of the plan against the requirements added four cases (R1 to
R4), and a review of the decoder's shorter slot turnaround, a scheduler
test and the decoder unit tests added D1 to D4. Moving the scheduler's grants
one boundary ahead, so that it can announce a codeword's last iteration, added
S1 to S4, and a test of a code slot open against a grant added C1. Tests written to
close coverage gaps added C2, the fix of the burst table's entry lifetime
added C3 to C5, and moving the per-ONU counters to full rate added P1. The
ingest write path that writes whole tiles in place of the assembly engines
was reviewed the same way, and added W1 to W5. A test of delivery at the full
line rate added O1, and a review of its fix, the page memory's read port,
added O2 to O4. That review worked through reads and writes of one page in
one cycle, aborts during an unload, the read-ahead cycle by cycle at
``ZMAX=64``, the abort and progress bounds and the pool sizing, and found no
fault in the fix itself. The table keeps each failing
case, its severity, the fix that is now in
the design, and the test or run that covers it. The status column says whether
that test or run exists and passes in this tree, as run with the make target
named in the README.

.. list-table::
   :header-rows: 1
   :widths: 4 36 7 28 17 8

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
     - Status
   * - 1
     - Codeword 4 of a burst is loaded into the decoder slot that codeword 0
       used. Both carry the same tag, so codeword 4 starts from codeword 0's
       final check messages. Rows above a smaller code's ``M_b`` keep stale
       entries too.
     - High
     - Old messages read as zero during a codeword's first iteration, under a
       per-slot flag set at load. The tag stays for an assertion.
     - ``test_long_burst``; ``test_slot_reuse`` of the decoder unit testbench,
       an ``M_b = 4`` code after an ``M_b = 12`` code
     - ``test_long_burst`` passes; ``test_slot_reuse`` passes at ``ZMAX=16``
       and ``ZMAX=64``
   * - 2
     - Back-to-back two-codeword bursts bring a codeword every 72 to 88 cycles,
       which sustains only 5.6 to 6.9 iterations, so the high-water mark stops
       codewords below the floor.
     - High
     - The one-row-per-cycle decoder is kept. Capacity is stated per codeword,
       the high-water mark protects the line, and the line-rate figure is
       measured on a mix with short bursts.
     - ``make target1``; ``test_short_burst_stress``; ``test_overflow_above_capacity``
     - pass at ``ZMAX=64`` (5.78 iterations on average, no overflow); the
       line-rate run passes at ``ZMAX=128`` and has not been run at 256
   * - 3
     - The codeword count was taken at acceptance but the profile at window
       open, so a rewrite in between made ingest cut ten codewords against a
       count of eight. A code reload in between did the same.
     - High
     - The burst table entry takes a snapshot of profile and code parameters
       at acceptance, and the burst holds a use of its code slot until its last
       record leaves.
     - ``test_profile_snapshot``; ``test_code_reload_refused``;
       ``test_code_reload_traffic``
     - pass
   * - 4
     - A line word crosses a RAM word of a single-port slot memory with no
       write mask, so two accesses are needed in one cycle.
     - High
     - Each slot memory is split into 256-bit columns with a port each, and
       ingest writes whole 64-position tiles. A run of the line word fills at
       most four consecutive tiles, which fall in four different columns.
     - ``test_lane_offsets_full_rate``
     - passes
   * - 5
     - An abort lands while a codeword's packet is on the output, so the
       codeword gets a normal and an aborted record, or its packet is cut
       without ``tlast``.
     - High
     - A codeword whose record beat has left counts as delivered and its
       packet completes.
     - ``test_abort_in_payload``; ``test_abort_stages``
     - pass
   * - 6
     - The frame counter is never aligned to the MAC's frame numbers, so after
       a reset one ONU's payload can be delivered as another's.
     - High
     - Firmware writes the coming frame number, loaded at the next frame
       start, and the grant port stays closed until then.
     - ``test_reset_mid_traffic``
     - passes
   * - 7
     - With the sink stalled, aborted bursts hold every burst table entry and
       later bursts have nowhere to keep their records.
     - High
     - Entries are allocated at acceptance and ``grant_tready`` falls while
       none is free. A grant held back is late and still gets its records.
     - ``test_long_sink_stall``
     - passes
   * - 8
     - The message memory needs a read and a write every cycle, but the large
       macros have one port.
     - High
     - One single-port bank per decoder slot. The read and the write of a
       cycle always belong to different slots.
     - Assertion in the decoder checker; synthesis maps the banks to single-port macros
     - 164 single-port macros at ``ZMAX=256``, 41 per slot
   * - 9
     - Fixed full-size reorder entries overflow ingest while a slow first
       codeword holds back its burst.
     - High
     - Descriptor pool and paged payload memory reserved by size at
       admission.
     - ``test_slow_first_codeword`` (line scaled for ``ZMAX=64``)
     - passes
   * - 10
     - The 64-input two-minimum tree takes about 2.6 ns at the slow corner,
       so a one-stage check node fails setup at 360 MHz.
     - Medium
     - Stages re-partitioned with three tree levels in each of two stages, and
       the old message read two cycles ahead.
     - Synthesis and timing of the decoder loop
     - each stage meets in its sub-unit before placement, and the decoder top
       over its parts' models has +181 ps
   * - 11
     - The decoder is far past one layout run and at the limit of flat
       synthesis.
     - Medium
     - Replicated column slices and check-node groups, hierarchical synthesis
       and per-unit layout.
     - ``make synth`` at full size
     - every distinct module synthesized once at ``ZMAX=256``, the top over
       its unit models not yet run (see Known issues in the README)
   * - R1
     - After more than eight idle frames, a grant for frame 12 following one
       for frame 2 looks six frames early and is rejected, and so is every
       later grant.
     - High
     - The order check applies only while the predecessor has not opened.
       Otherwise a start in the past is accepted and becomes late. A grant can
       be placed up to seven frames ahead.
     - ``test_idle_frames``
     - passes
   * - R2
     - With ``ZMAX=64``, ``Z = 32``, ``p = 0`` and ``s = 214`` one input word
       ends RAM word 5, completes word 6 and starts word 7, so two writes are
       due in one cycle for one single-port memory. At ``Z = 16``,
       ``N_b = 49``, ``M_b = 4``, ``p = 200`` and ``s = 440`` every codeword
       is 144 bits and completes four RAM words in one input word, so two
       engines overflow with free slots at any queue depth.
     - High
     - Tiles are written from four run sources, each in the cycle it is
       placed, with parity runs one cycle late so that no two sources name one
       slot in a cycle. There is no write queue to overrun, and the ingest
       checker asserts one access per slot column per cycle.
     - ``test_shortening_sweep`` (``test_shortening_sweep_full`` for every
       RAM offset)
     - ``test_shortening_sweep`` passes
   * - R3
     - A grant accepted between the two writes of a 64-bit delimiter takes
       half of each, so its burst is missed.
     - High
     - Profile writes go to shadow registers, and a commit copies the whole
       profile to the active set in one cycle.
     - ``test_profile_snapshot``
     - passes; ``test_code_reload_refused`` commits one cycle before, in and
       after the acceptance cycle
   * - R4
     - The high-water mark stops the slot with the most iterations, but the
       level stays high for about 20 cycles until that slot has drained and
       loaded, so clean codewords in other slots are stopped too.
     - Medium
     - Decoder slots already stopping, draining, unloading or loading are
       subtracted from the ingest level before another slot is chosen.
     - ``test_high_water``; ``test_sched_high_mark``
     - pass
   * - D1
     - Cutting the slot turnaround frees a slot at its stop decision. An
       aborted codeword then leaves an unload entry that does not mark its
       slot, and its pop cleared the mark of a later stopped codeword in the
       same slot, so the next load overwrote columns that unload had still to
       read.
     - High
     - The pop of an aborted entry leaves the slot's mark alone.
     - ``test_aborted_pop_keeps_mark`` of the decoder unit testbench, which
       fails on the design before the fix
     - passes
   * - D2
     - With slots freed at once, aborts in a row can queue more unload entries
       than the four-entry queue holds, and the fifth push was dropped, so a
       codeword never completed and its burst hung.
     - High
     - The queue holds eight entries and no slot is offered to the scheduler
       while four wait, so at most one push per slot can follow.
     - ``test_abort_train_unload_queue`` of the decoder unit testbench, which
       fails on the design before the fix
     - passes
   * - D3
     - Three noisy ONUs reach the floor together with an ample pool. The
       third ONU's first request meets two ONUs that still hold deficit, loses
       and stops at the floor with the pool nearly full. With a quantum of 2
       the second ONU always loses its first request.
     - Medium
     - An ONU's first request starts a new round: it wins and every asking
       ONU is refilled to the quantum.
     - ``test_sched_fairness_three_onus``; ``test_sched_fairness_quantum``
     - pass
   * - D4
     - The fix of D2 holds back the free-slot offer while four unloads wait,
       and it can withdraw a slot between the scheduler's decision and its
       load pulse. The decoder's checker fired on a load into a slot that was
       no longer offered, and the scheduler's checks the same condition.
     - Low
     - The decoder accepts a load into a slot that was free in the decision
       cycle, and both checkers check the slot against that cycle.
     - ``test_abort_train_unload_queue``
     - passes
   * - S1
     - An iteration granted one boundary ahead is debited at once. When the
       codeword converges, is stopped by the high-water mark or is aborted
       before that iteration runs, the credit would be lost to the pool.
     - Medium
     - The credit of an unused grant goes back one cycle after the slot stops,
       up to four at once when a burst aborts in every slot.
     - ``test_announce_refund`` of the scheduler unit testbench
     - passes
   * - S2
     - A high-water mark set in the cycle of an announcement would count the
       announced slot twice, once as stopping and once as marked, so the net
       level would drop too far and the next stop come late.
     - Low
     - An announced slot counts as stopping from the announcement on, is never
       marked, and loses any mark it had.
     - None directed. The scheduler checker and the high-water tests run over
       it (``test_high_mark``, ``test_high_water_no_overflow``)
     - not directed
   * - S3
     - With ``SC_FLOOR`` at 1 no boundary comes before the first extra
       iteration, so an iteration past the floor could never be granted ahead.
     - Low
     - Such an iteration is decided late, at its own boundary, and nothing is
       announced.
     - The late path of ``test_floor_and_cap`` of the scheduler unit testbench
     - passes
   * - S4
     - A codeword asks for its first grant one boundary before the floor, but
       the round robin counted a slot as asking only from the floor on, so it
       dropped the entry in between and the deficit reset.
     - Low
     - A slot counts as asking from its first boundary with ``i + 1`` at or
       above the floor.
     - None directed. The fairness tests of the scheduler unit testbench run
       over it
     - not directed
   * - C1
     - A ``CT_CMD`` open is decided two cycles before its APB write completes.
       The specification counted the open from an unnamed cycle, and a test
       that counted it from the completion saw a grant in between rejected for
       an open slot while the specification gave the grant its use.
     - Low
     - The specification names the decision cycle. The outcome was always
       exclusive: either the grant takes its use and the open is refused, or
       the open succeeds and the grant is rejected.
     - ``test_open_at_acceptance``, with the open landing from 0 to 4 cycles
       after the acceptance
     - passes
   * - C2
     - A burst's last record leaves while the line still carries its padding,
       and its entry is freed. A grant accepted next takes the freed tag, then
       the next window opens inside the old burst's padding, and the collision
       names the tag, which now belongs to the new burst. The new burst is
       aborted and reorder releases an entry that is not allocated.
     - High
     - An entry has two holders, reorder until the last record has left and
       the line until the correlator can no longer name the burst (last
       payload word, miss or collision event, late pop, or abort), and
       returns to the free search only when both have let go and no abort of
       it waits. Only commits take entries, so an offered entry stays free
       through its acceptance. A fixed hold of the window's recent tags was
       tried first and dropped, because it let an offered entry leave the
       free set during an acceptance.
     - ``test_tag_reuse_after_delivery``; the naming checks of
       ``nh_gs_name_sva`` in every top-level test and in ``gs_table``
     - passes
   * - C3
     - The same collision, with no grant in between, found the entry free and
       was dropped, so ``CNT_COLLISION`` missed it.
     - Medium
     - The held entry takes the collision. It is counted against the burst
       (``gs_rg_abort_valid``) and not broadcast, because the burst has no
       record left and reorder would emit its records again.
     - ``test_abort_after_delivery``
     - passes
   * - C4
     - An abort picked in the cycle in which reorder releases its burst was
       dropped without being counted. Found by reading the abort unit.
     - Low
     - The pick is always counted, and broadcast only while reorder holds the
       entry.
     - ``abort_counted`` and ``abort_count_only_delivered`` in ``gs_table``;
       no directed test
     - proved
   * - C5
     - The specification gave no time from an abort to the output, so
       ``test_abort_stages`` assumed that a record first presented 16 cycles
       after the abort broadcast is an aborted one.
     - Low
     - The specification gives the bound from the deciding word, with its
       conditions (Aborts), and the test checks that figure.
     - ``test_abort_stages``
     - passes
   * - P1
     - A miss on every word pushes one per-ONU counter update per cycle, and a
       record in the same cycle adds a second, while the single-port counter
       RAM applies one read-modify-write every two cycles. With 64 one-word
       windows that miss on consecutive words, the queue of 16 overflows and
       ``ONU_MISS`` falls short.
     - High
     - No queue. Each counter has its own engine, a three-stage
       read-modify-write at one event per cycle in a two-port RAM, with the
       last written row forwarded. APB reads use a second copy of the RAM and a
       clear sets a zero flag, so APB never takes a cycle from the events.
     - ``test_miss_storm_counters``, ``test_onu_storm`` of the per-ONU unit
       testbench, the proof ``rg_onu`` and the checker's ``exactly_once``
     - passes
   * - W1
     - The cut's shared-gap flag compares RAM words, not tiles. At
       ``ZMAX=64`` with ``Z = 16``, ``N_b = 49``, ``M_b = 4``, ``K = 720``,
       ``p = 0`` and ``s = 40`` the information bits end at 679 in tile 10
       and ``K`` lies in tile 11 of the same RAM word. Tile 10 would be kept
       open and ORed into tile 11.
     - Medium
     - The flag is ``(K - s - 1) div 64 = K div 64``, computed on tiles.
     - ``make ingest-sweep``; ``test_shortening_sweep``
     - both pass; the sweep fails with the flag on RAM words, as it must
   * - W2
     - An empty run clears the open tile. With the rate-0.81 code at
       ``Z = 64`` (``K = 3328``), ``p = 0`` and ``s = 128``, segment 0 of word
       23 is parity only, so ``I0`` is empty while ``P0`` of word 22, which
       left tile 53 open, names the same slot. Positions 3392 to 3439 become 0.
     - Medium
     - A source is valid only when its run is longer than 0. An empty run
       selects no slot and leaves the open tile alone, and a merge is gated by
       the open tile's valid bit.
     - ``make ingest-sweep``; ``test_burst_mix``; the checker's assertion that
       no slot has two sources in a cycle
     - all pass; the sweep fails when an empty run clears the open tile, as it
       must
   * - W3
     - ``nh_ram_sp_tiled`` maps each column by the rule of ``nh_ram_sp``, but
       a column of 16 words of 256 bits holds exactly 4,096 bits and so would
       be built from flops, 131 kbit at ``ZMAX=64``.
     - Low
     - The wrapper places one ``fakeram7_64x256`` per column, and the flop
       limit applies to the whole array.
     - ``make syn-nh_ig-64`` (macro count in the synthesis report)
     - 32 macros at ``ZMAX=64``, as before
   * - W4
     - The evidence for the bound had gaps. The sweep took puncturing below 64
       only, with no reason why larger values reduce to those, and ran only at
       ``ZMAX=64``, so the mapping of a window onto columns and RAM words at 8
       and 16 tiles per word was not checked in CI.
     - Low
     - The design description gives the reduction of larger puncturing, and
       the sweep checks the column and RAM word mapping at ``ZMAX`` of 64, 128
       and 256.
     - ``make ingest-sweep``
     - passes
   * - W5
     - Rows 4 and R2 of this table and the coverage exclusions of the ingest
       overrun guard still described the write queues of the assembly engines.
     - Low
     - Rows 4 and R2 describe the tile writes, and the exclusions of the
       overrun guard are gone with the guard.
     - ``make coverage``
     - not run with the tile writes
   * - O1
     - At ``ZMAX=64`` a reorder page holds two output beats, and the unload of
       a full codeword writes 13 pages in as many cycles. Delivery read the
       single-port page memory only in cycles without a write, so the output
       stalled for about 12 cycles per codeword and delivered a full codeword
       about every 39 cycles, while the line brings one every 30. With the
       sink always ready, reorder filled and bursts overflowed ingest.
       ``ZMAX=128`` lost a few cycles per codeword the same way.
     - High
     - The page memory has a read port of its own (rows of
       ``fakeregfile_128x64`` macros), so delivery never waits for the unload.
     - ``test_line_rate_delivery`` at ``ZMAX=64``; ``make delivery-rate`` at
       ``ZMAX`` 128 and 256
     - passes
   * - O2
     - The output takes one record beat and ``ceil((K - s) / 128)`` payload
       beats per codeword, punctured positions included. The 12-row code at
       ``Z = 256`` with ``p = 4,096`` needs 105 output cycles for a codeword
       that arrives every 88.5 cycles, and a 4-row, 64-column code at
       ``Z = 64`` needs 31 for 29.5, so reorder fills and ingest overflows with
       the sink always ready.
     - Medium
     - None yet. The limit is not stated in the interface specification.
     - None
     - open, listed in the README's known issues
   * - O3
     - A record of the burst taken for delivery before an abort takes effect
       can leave after a held packet as a normal record. The Aborts section
       allows that split, but the table of meeting requests says the aborted
       records follow the held packet.
     - Low
     - None yet
     - ``test_abort_in_payload`` at ``SEED=3``
     - open. The test expects such a record to be aborted and fails this way
       at seeds 3 and 4 (listed in the README's known issues)
   * - O4
     - A reset in the middle of a packet stops it without ``out_tlast``, which
       the new rule for the beats of a packet did not allow.
     - Low
     - The specification states the cut and that the first beat after reset
       is a record.
     - None
     - not checked by a test
