Niihau-FEC design description
=============================

This document describes how the block is built: the units, the signals that
pass between them and the rules each unit keeps. What is seen at the ports and
registers is specified in the Niihau-FEC interface specification, and this
document does not repeat it.

Units
-----

.. code-block:: text

   soft bits --> [co] correlator --> aligner --> [ig] ingest (8 slots) --> [dc] decoder (4 slots) --> [ro] reorder --> out
                   ^                               ^     |                   ^        ^                 ^
   grants ----> [gs] grant sequencer --------------+     +--> [sc] scheduler  [ct] code table           |
   APB -------> [rg] registers and statistics <----------------------------------------------------- records

.. list-table::
   :header-rows: 1

   * - Prefix
     - Unit
     - Top module
     - Job
   * - ``gs``
     - Grant sequencer
     - ``nh_gs``
     - Burst table and grant queue, acceptance checks, frame and word
       counters, windows, late grants, abort broadcast
   * - ``co``
     - Correlator and aligner
     - ``nh_co``
     - 144 Hamming-distance correlators, earliest match, miss and collision
       detection, barrel aligner
   * - ``ig``
     - Ingest
     - ``nh_ig``
     - Codeword cut, four run sources that write whole tiles, open tile
       registers, eight slot memories, free list, load path with puncturing
       and shortening, overflow detection
   * - ``dc``
     - Decoder array
     - ``nh_dc``
     - Column slices and check-node groups, four interleaved slots, message
       memory, early stop, load and unload
   * - ``ct``
     - Code table and shifter network
     - ``nh_ct``
     - Two code slots, APB load with checks, row fetch, the cyclic rotator
       ``nh_ct_rot``
   * - ``sc``
     - Iteration scheduler
     - ``nh_sc``
     - Admission, floor, cap, pool, deficit round robin, marks
   * - ``ro``
     - Reorder and delivery
     - ``nh_ro``
     - Descriptor pool, page memory, in-order delivery per burst, aborted
       records, output stream
   * - ``rg``
     - Registers and statistics
     - ``nh_rg``
     - APB slave, profiles, scheduler registers, counters, histogram,
       interrupt

Conventions
-----------

Each unit's file list ``rtl/nh_<unit>.f`` names only that unit's files, with
paths relative to ``rtl/``. ``rtl/nh_top.f`` adds the include folder, the RAM
wrappers and the macro models once and reads the unit lists with ``-F``.

Every module includes ``nh_defs.vh`` after its ``ZMAX`` parameter and takes its
widths and field positions from there. Signals between units are named
``<source>_<destination>_<name>``, or ``<source>_<name>`` when several units
listen. Pipeline stages carry the suffix ``_s1``, ``_s2`` and so on, and other
registers ``_q``. All control state is reset. Data registers and RAM
contents are not.

``rst_n`` goes through one two-flop synchronizer (``nh_rst_sync``) in
``nh_top`` and then through nine release registers (``nh_rst_release``, one
flop each), one for each unit and one for the input registers of ``nh_top``.
Every unit's ``rst_n`` port comes from its own register. A release register
is cleared by ``rst_n`` at once and takes the synchronizer's output as data,
so reset still asserts everywhere without a clock, and its end reaches each
register as an ordinary timed path inside ``nh_top``. The removal of
``rst_n`` at a release register needs no timing, because the synchronizer
holds the register's data low for two more edges. Each unit's layout run
checks the path from its register against the budget of its ``rst_n`` port.
The release register adds one cycle to the synchronizer's two (see Clock and
reset in the interface specification).

Memories go through ``nh_ram_sp`` (one port), ``nh_ram_sp_tiled`` (one port
per 256-bit column) and ``nh_ram_1r1w`` (one read and one write port). All
three have one cycle of read latency. Arrays over 4,096 bits map to the ASAP7
fakeram macros (``fakeram7_64x256``, ``fakeram7_256x256``,
``fakeregfile_32x46``, ``fakeregfile_128x64``), whose simulation models are
in ``rtl/macros``. ``nh_ram_1r1w`` takes ``fakeregfile_32x46`` up to 32 words
and stacks rows of ``fakeregfile_128x64`` beyond that. For
``nh_ram_sp_tiled`` the limit applies to the whole array, not to one column,
because a column of a slot memory (16 words of 256 bits) holds exactly 4,096
bits and would otherwise become flops.

Burst tags
----------

A burst's tag is the index of its burst table entry (7 bits). It is given at
acceptance. Every item that belongs to a burst carries the tag: the
correlator's payload words and events, ingest slots, the codeword descriptor,
decoder slots, message memory entries and reorder descriptors.

An entry has two holders, and it returns to the free search only when both
have let go and no abort of the tag waits in the sequencer's abort queue:

- Reorder holds it from acceptance until the last record of the burst has
  left, when it pulses ``ro_gs_release_*``.
- The line holds it from acceptance until the correlator can no longer name
  the burst. That is when the head finds the grant late, when the correlator
  sends the last payload word (``co_ig_last``, padding included), when it
  reports a miss or a collision for the burst, or when the burst's bit in
  ``gs_tag_aborted`` is set, because the correlator drops an aborted burst in
  that cycle.

The line usually lets go long before reorder. The exception is a short burst
on a slow line, whose only codeword can be decoded and delivered while its
padding still arrives. A collision found in that padding names the burst
after reorder has released it. We keep the entry, so the collision is counted
against the right ONU and a later grant cannot take the tag in the meantime.
Such an abort is counted (``gs_rg_abort_valid``) but not broadcast, because
nothing of the burst is left and reorder would emit its records again. Only
commits take entries, so the free tag search, which is two cycles old, can
never offer an entry that has been taken since.

The sequencer keeps ``gs_tag_aborted``, one bit per tag, set when the burst is
aborted and cleared when reorder releases it. Every unit that holds an item
checks this vector each cycle and drops the item. The one exception is a
codeword that the scheduler admits in the cycle the bit is set. It goes on to
the decoder, which ends it as aborted, so every admission still produces one
decoder completion.

Line side
---------

The top registers the soft bits once (``in_*_s1``). The sequencer counts words
and frames from ``in_valid_s1`` and ``in_frame_start_s1`` and presents the
window control of word ``w`` one cycle later, registered, on ``gs_co_*``. The
correlator registers the LLRs once so that both meet in the same cycle.

.. list-table:: Sequencer to correlator, one cycle after the word's ``in_valid_s1``
   :header-rows: 1

   * - Signal
     - Meaning
   * - ``gs_co_valid``
     - The word is valid
   * - ``gs_co_open``
     - The word is the start word of the grant at the head of the queue, and
       opens its window. The fields below are valid with it.
   * - ``gs_co_search``
     - The word lies in the open window (the open word included)
   * - ``gs_co_tag``
     - Tag of the window's burst
   * - ``gs_co_delim``, ``gs_co_delim_len``, ``gs_co_max_err``
     - Snapshot of the delimiter, its length and threshold
   * - ``gs_co_words``
     - Payload length in words
   * - ``gs_co_ctx``
     - Burst context for ingest (``CTX_*`` fields): ``N``, ``K``, ``p``, ``s``,
       ``s'`` of the last codeword (equal to ``s`` when there is none), the
       codeword count, ONU, burst number and code slot

The correlator reports the aborts it finds on ``co_gs_evt_*``, at most one per
cycle: a miss when a searching burst sees a valid word with ``gs_co_search``
low or sees the next ``gs_co_open``, and a collision when ``gs_co_open`` arrives
on a word that holds or comes before the current burst's last payload bit. The
sequencer turns them into aborts.

.. list-table:: Aligned payload to ingest
   :header-rows: 1

   * - Signal
     - Meaning
   * - ``co_ig_valid``, ``co_ig_llr``
     - One payload word of 144 LLRs, payload bit ``144j`` on lane 0
   * - ``co_ig_tag``
     - The burst
   * - ``co_ig_first``
     - First payload word of the burst, ``co_ig_ctx`` valid with it
   * - ``co_ig_last``
     - Last payload word of a burst that was not aborted

Payload words of a burst arrive in order, with gaps where the line has
invalid cycles. The first word of the next burst can follow the last word of
the previous one in the next cycle. A burst that is aborted stops sending and
never sends ``co_ig_last``.

Abort broadcast
---------------

``gs_abort_valid`` pulses for one cycle with ``gs_abort_tag``,
``gs_abort_cause`` and ``gs_abort_onu``. The bit of the tag in
``gs_tag_aborted`` is set from the following cycle. The sequencer issues at most
one abort per cycle and queues simultaneous ones (an overflow and a collision
can meet). Causes: miss and collision from the correlator, overflow from
``ig_gs_overflow_*``, late from the sequencer's own head check.

The registers unit counts ``gs_rg_abort_valid``, which pulses with every
``gs_abort_valid`` and also for an abort of a burst that reorder has already
released. Only the second kind is counted without a broadcast (see Burst tags).

Ingest, scheduler and decoder
-----------------------------

Ingest presents the oldest complete codeword that has not been admitted on
``ig_sc_head_*`` with its slot and its codeword descriptor (``CWD_*`` fields:
tag, index, ONU, burst number, code slot, last flag, ``p``, the effective
shortening, ``K`` and ``N``). ``ig_sc_level`` counts slots that are not free.

The scheduler admits the head when its tag is not aborted, a decoder slot is
free (``dc_sc_slot_free``), reorder has a descriptor (``ro_sc_desc_avail``)
and at least ``ceil((K - s) / PAGE_BITS)`` free pages. In one cycle it pulses
``sc_ig_admit``, ``sc_dc_load_valid`` (decoder slot, ingest slot, descriptor,
``ro_sc_next_desc``) and ``sc_ro_alloc_valid`` (descriptor fields and page
count). The scheduler decides in one cycle and pulses in the next, passing
``ig_sc_head_cwd`` and ``ro_sc_next_desc`` through in the pulse cycle, and drops
the pulse if the head changed in between. Ingest and reorder update their
outputs at the end of the pulse cycle, so the scheduler admits at most once every
two cycles. An admitted ingest slot is
freed only by ``dc_ig_release``, never by an abort.

The decoder reads ingest with ``dc_ig_rd_*`` (slot and RAM word) and receives
``ig_dc_rd_data`` ``IG_RD_LAT`` (2) cycles later, with punctured positions at 0
and shortened ones at +7. Positions at or above ``N`` are unspecified. After
the last word it pulses ``dc_ig_release`` for the slot.

At the end of each iteration the decoder pulses ``dc_sc_bnd_valid`` with the
slot, the number of completed iterations and whether the iteration was clean.
Exactly one cycle later the scheduler answers ``sc_dc_dec_valid`` for the same
slot with ``sc_dc_dec_stop``. Stop is 1 for a clean iteration. The decoder
issues the slot's next row speculatively and cancels its write back on a stop,
so the decoded bits are those after the boundary. The decoder ends a slot whose
tag is aborted on its own without asking.

With stop 0 the scheduler can also set ``sc_dc_dec_last``, which makes the
iteration it grants the codeword's last one. The decoder ends the codeword
after that iteration whatever its outcome, reports no boundary for it and
offers the slot before the iteration has written back (see Decoder slots), so
the scheduler counts the slot as stopping from the announcement on. A
scheduler announces only an iteration after which it would grant no other,
for example one that reaches ``SC_CAP``. ``nh_sc`` announces every refused
grant in this way (see Iteration scheduler).

The decoder fetches the row of the slot whose turn it is with ``dc_ct_rd_*``
and receives ``ct_dc_row_en`` and ``ct_dc_row_shift`` ``CT_RD_LAT`` (1) cycle
later. The geometry of a code slot (``ct_slot_*``) cannot change while a burst
uses it.

Decoder to reorder
------------------

After a codeword stops, the decoder unloads its information bits as pages of
``PAGE_BITS = 4 * ZMAX`` bits, page ``u`` holding bits ``u * PAGE_BITS`` on,
with ``dc_ro_wr_*`` (descriptor, page index, data; bits past ``K - s`` are 0).
Reorder accepts a page write in every cycle. Then ``dc_ro_done_*`` gives the
descriptor, the iteration count, the failed flag and the corrected-bit count. An
aborted codeword writes no more pages and completes with ``dc_ro_done_aborted``.
Every load produces exactly one completion.

Reorder reads the burst table for aborted records with ``ro_gs_rd_tag`` and
gets ``gs_ro_rd_*`` one cycle later. When the last record of a burst has left
it pulses ``ro_gs_release_*``, and the sequencer clears the tag's aborted bit,
returns the code slot use (``gs_ct_release_*``) and frees the entry once the
line has let go of it too (see Burst tags). For an
aborted burst, reorder emits the aborted records once no ingest slot
(``ig_slot_busy``, ``ig_slot_tags``) and no descriptor of the tag waits for the
decoder. Each record that leaves is copied to ``ro_rg_rec`` for the statistics.

Registers and code table
------------------------

The registers unit holds the active profiles and presents them flattened on
``rg_prof_active`` (``PRF_*`` fields, profile ``n`` at ``n * PRF_W``). A write
of ``FRAME_NEXT`` pulses ``rg_frame_load`` with the value on
``rg_frame_next``. APB accesses to 0x400 to 0x5FF go to the code table as a
one-cycle ``rg_ct_req`` with ``rg_ct_write``, ``rg_ct_addr`` (byte address less
0x400) and ``rg_ct_wdata``. The code table answers with a one-cycle
``ct_rg_ack`` carrying ``ct_rg_rdata`` and ``ct_rg_err``, and ``pready`` waits
for it. ``ct_rg_refused`` pulses for each refused command.

The code table counts uses per slot from ``gs_ct_acquire_*`` (acceptance) and
``gs_ct_release_*`` (last record). An open in the same cycle as an acquire of
the slot is refused.

Per-ONU counters
----------------

The statistics must take a record and a miss in every cycle without limit,
with APB reads and clears in between, so the per-ONU counters have no queue.
Each of ``ONU_CORR``, ``ONU_FAILED`` and ``ONU_MISS`` has its own engine
(``nh_rg_field``), and a record feeds the corrected-bit or the failed engine
while a miss feeds the miss engine. Every engine therefore sees at most one
event per cycle, and a record and a miss never compete for a port.

An engine keeps its 256 counters eight to a row, in a ``nh_ram_1r1w`` of 32
rows by 256 bits. That maps to six ``fakeregfile_32x46`` macros. An event is a
read-modify-write of its row in three stages:

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - ``s0``
     - The event register (``nh_rg_onu``) drives the RAM read of the row.
   * - ``s1``
     - The row comes back. If the row written in the previous cycle (held in
       ``s3``) is the same row, it replaces the RAM data, and the lane of the
       event is selected. The zero flag of the ONU and the forwarding
       selects for ``s2`` are registered here.
   * - ``s2``
     - The old count is 0 if the zero flag is set, the previous event's result
       if that event was for the same ONU, and the selected lane otherwise.
       The saturating add and the row write follow in the same cycle.
   * - ``s3``
     - The written row, its address and the new count are held for
       forwarding.

The RAM read of an event misses the writes of the two events ahead of it.
The one two ahead is in ``s3`` while the event is in ``s1``, and the one
directly ahead is in ``s3`` while the event is in ``s2``, so one register set
covers both. A whole row is forwarded, not only the lane, because the write of
``s2`` carries all eight lanes and must not put back a stale neighbour. The
lane select, the zero flag look-up and the forwarding compares sit in ``s1``,
so the ``s2`` path holds one 32-bit add between registers and the RAM write
data.

APB needs a read port of its own, because the event port may be busy in every
cycle. A second RAM with the same writes serves the reads. A read of row ``r``
in cycle ``t`` misses the write at the end of ``t``, which ``s3`` holds in the
next cycle and forwards in the same way. A clear writes nothing. It sets the
ONU's zero flag, one of 256 per engine, and the flag makes both the next event
and every read treat the count as 0. The event clears the flag when it writes.
A clear and the write of an event of the same ONU in one cycle leave the flag
set, so the clear takes that event too. Reset sets every flag, so the RAMs are
not swept after reset and hold no meaningful data until an event is written.

``nh_rg_onu`` delays every APB operation by two cycles before it reaches the
engines. An event that reaches the block in cycle ``m`` writes in cycle
``m + 3``, and a clear accepted in cycle ``a`` sets its flag at the end of
cycle ``a + 2``. A
clear therefore takes the events before ``a`` and not those of ``a``, which is
the order of the global counters. A read accepted in cycle ``a`` reads the RAM
in ``a + 2`` and returns the count with every event before ``a``. The answer
leaves the engine two cycles later and ``pready`` follows, so a per-ONU read
has five wait states.

The price of full rate is storage. Two copies of three engines take 36
``fakeregfile_32x46`` macros and 768 zero flags. A single-port RAM with one
word per ONU would fit in one ``fakeram7_256x256``, but it gives only one
read-modify-write every two cycles. Synthesis of the registers unit at
``ZMAX=64`` (``make syn-unit-nh_rg-64``) gives 8,885 µm² including the
macros, of which the three engines' logic is 2,435 µm², and a worst setup
slack of 1,149 ps at the slow corner on a path into the histogram.

Ingest write path
-----------------

Ingest writes each slot memory in tiles of 64 positions (256 bits), the width
of one macro. A slot memory is ``TPW = ZMAX / 16`` tiles side by side, and tile
column ``c`` of RAM word ``w`` holds positions ``64 * (TPW * w + c)`` on. We call
``g = TPW * w + c`` the tile number. Each column is its own single-port macro
with its own enable, write enable and address, so one cycle can write any set
of columns of one slot, each at its own RAM word. The wrapper
``nh_ram_sp_tiled`` gives these per-column ports and places one
``fakeram7_64x256`` per column. The load path reads every column at one
address and is unchanged.

The cut splits every aligned input word into at most two segments as before,
and each segment into an information run and a parity run. A run is a range of
lanes ``[l, l + len)`` that carries the consecutive codeword positions
``[q, q + len)`` of one slot, with ``len`` at most 144. The four runs of a word
go to four fixed sources:

.. list-table::
   :header-rows: 1

   * - Source
     - Run
     - Timing
   * - ``I0``
     - Information run of segment 0
     - Placed in the word's own cycle
   * - ``P0``
     - Parity run of segment 0
     - Placed one cycle later
   * - ``I1``
     - Information run of segment 1
     - Placed in the word's own cycle
   * - ``P1``
     - Parity run of segment 1
     - Placed one cycle later

Each source rotates its run into a window of four tiles that starts at tile
``g0 = q div 64``. Lane ``i`` lands on window offset
``(i + q mod 64 - l) mod 256``, and lanes outside the run are zeroed first. The
run ends at offset ``q mod 64 + len``, at most 207, so it always fits. A
window tile is complete when its last transmitted position is in the run. That
holds for every touched tile but the last, and for the last one when the run
reaches the tile's end, when an information run ends the codeword's
information bits and position ``K`` lies in a later tile, or when a parity run
ends the codeword. Complete tiles are written at once. Untransmitted positions
inside a tile are written as zero, and tiles that hold no transmitted position
are never written, because the load path fills both.

A run of length 0 is no run. Its source selects no slot, writes nothing and
leaves the open tile alone, so a source is valid only when its run is longer
than 0, not whenever its segment is. This matters in a word whose segment 0
carries only parity: ``I0`` is then empty while ``P0`` of the word before
places parity of the same codeword in the same cycle.

Every slot has an open tile register (256 bits, its tile number and a valid
bit). It holds the codeword's last tile while that tile is incomplete. A run
that continues a codeword always starts in that tile, because the next
transmitted position lies in it, so the source ORs the register into window
tile 0. When the run's last touched tile stays incomplete, the source writes
it back to the register, otherwise it clears the valid bit. The first run of a
codeword carries a fresh flag and merges nothing, so the register needs no
clearing when a slot is taken.

Parity runs are placed one cycle late so that one slot never has two sources
in a cycle. In the word where a codeword jumps over its shortening, the
information tiles and the parity tiles can fall in the same column at
different RAM words, and the macro has one port. With the delay, the sources of
any cycle are the information runs of word ``t`` and the parity runs of word
``t - 1``. The two information runs belong to two codewords, the two parity
runs too, and no codeword has information in a later word than parity. Within
one source the written tiles are at most four consecutive tile numbers, so they
fall in four different columns whenever ``TPW`` is at least 4. That is why
``ZMAX`` must be 64 or more. There is therefore no write queue. Every
complete tile is written in the cycle it leaves its source, and the slot's
open tile register is read and written by at most one source per cycle.

For example, take the code with ``Z = 16``, ``N_b = 49`` and ``M_b = 4`` at
``ZMAX=64`` (``K = 720``, ``N = 784``, ``TPW = 4``) with ``p = 200`` and
``s = 440``. A codeword carries positions 200 to 279 and 720 to 783. When it
starts on lane 0, ``I0`` places lanes 0 to 79 at offsets 8 to 87 of the window
at tile 3. Tile 3 (positions 192 to 255) is complete and goes to column 3 of
RAM word 0. Tile 4 holds positions 256 to 279 and the rest of it is shortened,
so it is complete too and goes to column 0 of RAM word 1. One cycle later
``P0`` places lanes 80 to 143 at tile 11 (positions 704 to 767), which is
complete, and tile 12 (768 to 783), which ends the codeword. They go to
column 3 of RAM word 2 and column 0 of RAM word 3, the columns that ``I0``
used in the cycle before. Written together they would have collided.

.. list-table:: Pipeline, cycle 0 being the word's ``co_ig_valid``
   :header-rows: 1

   * - Cycle
     - Stage
     - Work
   * - 1
     - ``s1``
     - Input register
   * - 2
     - ``s2``
     - Cut: segments and runs, slot allocation, overflow, registered as four
       run commands
   * - 3
     - ``s3``
     - Lane mask, rotate amount, window end and completion flags, the low four
       bits of the rotation (shifts of 1 to 8 lanes). ``P0`` and ``P1`` take
       the previous word's commands and LLRs from a one-word delay register.
   * - 4
     - ``s4``
     - The high four bits of the rotation (16 to 128), read of the slot's open
       tile, merge into window tile 0, write back of the open tile
   * - 5
     - ``s5``
     - Each window tile moves to column ``(g0 + k) mod TPW`` at RAM word
       ``(g0 + k) div TPW``. Each slot column takes the tile of the one source
       that holds its slot (an AND-OR over four sources), and the macro
       writes at the end of the cycle. A tile that ends its codeword pulses
       the slot's completion to the slot states.

``P0`` and ``P1`` reach every stage one cycle after ``I0`` and ``I1``. The open
tile is read and written in the same stage, so a codeword's next run, one
cycle behind, sees the update without a bypass. This also holds across the
delay, because a codeword's last information run is placed in cycle ``t`` and
its first parity run in cycle ``t + 1``. The rotator needs no knowledge of
``ZMAX``. Only stage ``s5`` grows with it.

A codeword ends with a parity run, so its completion reaches the slot states
in cycle 6 after its last word, and the slot waits for admission from cycle 7.
The assembly engines completed a codeword in cycle 6 at the earliest and later
when their queue held words, so the scheduler and the decoder load see a
completion no later than before.

.. list-table:: Registers per source and per slot, at ``ZMAX=64``
   :header-rows: 1

   * - Register
     - Width
   * - Run command of the cut, per segment (slot, ``l``, ``len``, ``q`` of
       both runs, fresh, completion flags), with the tag and the LLRs
     - 64 bits per segment, 7 + 576 bits shared
   * - One-word delay for ``P0`` and ``P1`` (LLRs, tag and two parity runs)
     - 651 bits
   * - ``s3`` to ``s4``: 159 lanes of 4 bits after the low rotation, and
       control
     - 661 bits per source
   * - ``s4`` to ``s5``: window of four tiles, mask, ``g0``, slot, completion
     - 1,039 bits per source
   * - Open tile per slot (data, tile number, valid)
     - 256 + 6 + 1 bits

The cut keeps its segments, slot allocation and overflow check. It now hands
its runs to the sources by segment, not to engines in turn, and its
shared-gap flag is computed on tiles. The flag tells an information run that
ends the information bits whether position ``K`` lies in the same tile
(``(K - s - 1) div 64 = K div 64``). Computed on RAM words, as before, it
would keep a complete tile open. For example, at ``ZMAX=64`` with ``Z = 16``,
``N_b = 49``, ``M_b = 4`` (``K = 720``), ``p = 0`` and ``s = 40`` the
information bits end at 679 in tile 10, and ``K`` is in tile 11. Both are in
RAM word 2, so a flag on RAM words would leave tile 10 open and merge it into
tile 11. ``ig_gs_overflow_*`` comes from the cut alone, because nothing
downstream can overrun.

Aborts and reset
~~~~~~~~~~~~~~~~

Each stage register drops its run when the run's tag is set in
``gs_tag_aborted``, and the delay register does the same. A tile that is in
``s5`` in the first cycle the bit is visible is still written. Its slot is
freed at the end of that cycle, the cut can take it in the next cycle at the
earliest, and the new codeword's first write comes three cycles after that, so
the stale tile is never read. A stale open tile is harmless because the new
codeword's first run is fresh. The macro enables do not depend on the abort
vector. Reset clears every valid bit in the stages, the delay register and
the open tile registers.

How the bounds are shown
~~~~~~~~~~~~~~~~~~~~~~~~

The ingest checker asserts in every test that each slot column has at most
one access per cycle, that no slot is named by two sources in the open tile
stage or the write stage, that a merge finds the open tile at ``g0``, that a
run is never empty and its window end is at most 207, and that tiles are
written only to filling slots. The last holds in the abort cycle too, because
the slot is freed only at its end.

``make ingest-sweep`` runs a cycle model of the cut, the four sources with the
parity delay and the open tiles over bursts of three codewords. It checks the
same properties and that every transmitted position of every codeword lands
exactly once in its tile, that no tile is written twice and that every
codeword completes. The geometries are the codes at ``ZMAX=64`` with ``Z`` of
16, 32 and 64, ``M_b`` of 4, 5, 7 and 12 and ``K`` up to 160 (every ``K``
modulo 64 and every parity count modulo 64), every puncturing below 64, every
shortening that leaves at least 144 transmitted bits, and a last codeword
shortened like the others or by one more. That is 194,878 geometries.

Puncturing of 64 or more reduces to a case of the sweep. The write path sees a
codeword only through its run boundaries, the tile boundaries and the
shared-gap flag. Taking ``p`` and ``K`` both down by a multiple of 64, with
``s`` and ``N - K`` unchanged, keeps every run length and start lane, every
position modulo 64 and the flag, and moves every tile number by the same
amount. Such a ``K`` is a legal code at every ``Z`` of 64 or less, so the sweep
covers every geometry whose ``K - 64 * (p div 64)`` is at most 160. Tile
numbers then matter only for the mapping onto columns and RAM words, which
the sweep checks separately for every first tile at ``ZMAX`` of 64, 128 and
256. Within one source the tiles of a window are four consecutive tile
numbers, so they fall in four columns whatever the first tile is. Longer
codes, whose information runs span many words, are not in the sweep. They
are covered by the RTL tests below, not exhaustively.

The sweep also runs with each of three deliberate faults of the model (the
shared-gap flag on RAM words, an empty run that clears the open tile, and
parity placed in the word's own cycle) and must fail with each. The sweep
checks the model, not the RTL. The RTL is checked against the same properties
by the checker's assertions in every test, and against the reference model by
the shortening sweeps (``test_shortening_sweep_full`` covers every RAM word
offset).

Cost
~~~~

Ingest is synthesized part by part, as the decoder is: ``nh_ig_place``,
``nh_ig_write``, ``nh_ig_open`` and ``nh_ig_rd`` on their own, then
``nh_ig`` (cut, delay register, slot states and the 32 macros) over their
models. The figures were measured by ``make syn-nh_ig-64`` at ``ZMAX=64``,
with both corners and before placement. Hold slack is negative on input ports
before clock tree synthesis, as in every other unit.

.. list-table::
   :header-rows: 1

   * - Part
     - Instances
     - Cells
     - Flops
     - Setup slack WC (ps)
   * - ``nh_ig_place`` (mask, rotation, merge, completion)
     - 4
     - 18,599
     - 1,701
     - +411
   * - ``nh_ig_write`` (windows to columns, slot selects)
     - 1
     - 43,222
     - 0
     - +377
   * - ``nh_ig_open`` (open tile registers and their selects)
     - 1
     - 27,649
     - 2,104
     - +468
   * - ``nh_ig_rd`` (load path)
     - 1
     - 22,227
     - 1,056
     - +935
   * - ``nh_ig`` (its own logic over the parts' models)
     - 1
     - 18,115
     - 3,909
     - +841
   * - ``nh_ig`` in all
     -
     - 185,609
     - 13,873
     -

The assembly engines made ``nh_ig`` 423,811 cells at ``ZMAX=64`` (``make
synth-units``). Every part is now below 60,000 cells. ``nh_ig_write`` is the
largest and the only one that grows with ``ZMAX``, because it routes four
windows onto ``4 * ZMAX`` positions and selects among four sources at every
slot column. It has not been synthesized at ``ZMAX=256``. The macros stay at
32 at ``ZMAX=64`` and 128 at ``ZMAX=256``.

Decoder pipeline
----------------

Slot ``k`` owns every fourth cycle. A row issued in cycle ``t`` goes through
four stages and writes its posteriors back at the end of cycle ``t + 3``, so
the same slot's next row at ``t + 4`` reads updated values. The stages are:

1. posterior read, rotate by the difference to the column's current rotation,
   subtract of the old message, magnitude and sign;
2. three compare-select levels of the two-minimum tree;
3. three more levels, and the sign product;
4. offset, message select, add and write back of the posteriors and the
   compressed message.

The old message of a row is read from the slot's message bank two cycles before
its issue into a holding register. The new message is registered after stage 4
and written in the cycle after. Each bank's enable and address are registered
per bank, the read's from the code table request in pre-stage p3, so that
flops rather than gates drive the pins of the bank's macros. In any cycle the
message write belongs to slot ``t mod 4`` (the row issued four cycles earlier)
and the read to slot ``(t + 2) mod 4``, so the single port of each bank sees
at most one access. A row's message is next read in the slot's next
iteration, at least 10 cycles after its write (``M_b = 4``). During a codeword's first iteration the old
message reads as zero under a per-slot flag set at load, because the bank
still holds the previous codeword's messages. The read is issued all the same,
which is harmless because the bank has no other access in that cycle.

Each of the 64 column slices holds the posteriors of its column for the four
slots, rotated by the shift of the last row that touched the column, with a
per-slot record of that rotation. A lifting size below ``ZMAX`` is stored
Z-periodic: load writes each column's ``Z`` values ``ZMAX / Z`` times over, so
a rotation by any amount is a plain ``ZMAX``-entry barrel shift (one four-way
stage per two shift bits) that needs no knowledge of ``Z``, and the replicas stay equal
through every row. The check nodes at and above ``Z`` compute the same messages
as their originals, and the ``Z`` mask keeps them out of the parity and the
sign-change checks. Unload reads the first ``Z`` entries.

Check-node groups of eight each take all 64 columns with the row's enable
mask. Messages are stored compressed: the two offset magnitudes, the index of
the first minimum and the signs of the enabled edges in column order. A bank
word holds one row for every check node and the row's burst tag once, which an
assertion checks against the slot's tag.

Decoder slots
-------------

A decoder slot holds one codeword at a time and goes through load, run and
unload. The scheduler sees the slot as free (``dc_sc_slot_free``) from the
cycle of the stop decision on, so the next codeword loads while the old one
unloads, and the new codeword's first rows issue before its load has finished.
After an announced last iteration the slot is free from the cycle in which the
iteration's last row is in stage 3.

When the scheduler stops a slot, the decoder queues the codeword for unload in
the decision cycle, with everything unload needs, and issues one rotate-back
row at the slot's next turn. That row enables every column at shift 0 and adds
no message, so four cycles later it writes the posteriors back in natural
order. Unload takes the queued codewords in order, starts reading a slot once
that write back is done and then reads one ingest RAM word per cycle without a
stall. An aborted codeword is queued at the slot's turn after the abort, when
its last row is writing back, and unload reads nothing of it. A codeword that
is aborted after it was queued is noticed by unload, which stops reading and
completes it as aborted.

After an announced last iteration no row is planned behind the last one, and
the rotate-back row takes the slot's next turn. The codeword is queued for
unload in the cycle in which its last row is in stage 5, with the outcome of
that row's checks. A load can land a cycle earlier, so the codeword's context
is copied for the push while the last row is in stage 4. A stop decision that
meets this push in the same cycle waits for the next free cycle, and its slot
is not offered until it has been pushed. An idle unload with an empty queue
takes a push in the same cycle, so that the next load of the slot can start
reading ingest in the following one.

Because an aborted codeword frees its slot at once, one slot can have several
aborted entries queued behind a long unload. No slot is offered to the
scheduler while four entries are waiting, so at most one more push per slot
can follow. A load that the scheduler decided in the cycle before the queue
became crowded still lands, because it saw the slot free then. That slot holds
no codeword, unless the push of its announced last iteration is still due,
which adds one entry. The queue therefore holds nine entries. Only a stopped
codeword marks its slot as queued, and only its own pop clears the mark, so
popping an older aborted entry of the same slot never lets the next load past
an unload that is still due.

``test_aborted_pop_keeps_mark`` pops an aborted entry while a later stop of
the same slot waits behind it. Two long codewords stop and queue for unload,
the codeword in slot 3 is aborted, a third long codeword stops behind its
entry, and the next codeword of slot 3 runs one short iteration and stops
before the aborted entry is popped. ``test_abort_train_unload_queue`` aborts
codewords at admission one after another behind two long unloads, until a stop
finds its slot held back by the crowded queue.

The load of the next codeword does not start while the slot's old codeword is
still due or queued for unload. After that, it reads RAM word ``w`` only if unload
reads the columns of ``w`` no later than the cycle in which the load writes
them, three cycles after the ingest read. Unload registers what it reads, so a read
and a write of the same column in one cycle are safe. A RAM word spans more
columns at a smaller lifting size, so the comparison is made in columns.

While the slot loads, a planned row issues only if every column it enables has
been written, counting the write of the cycle two before its stage 1.
Otherwise the row is dropped in pre-stage p1 and planned again at the slot's
next turn. The last row of an iteration also waits until the whole load has
landed and unload has read every column of the old codeword, so no boundary,
stop or rotate-back row can meet a load write. An abort during the load stops
the reads, and once the writes in flight have landed the slot goes to unload
like any aborted slot.

These rules are checked by assertions in ``nh_dc_sva``:

.. list-table::
   :header-rows: 1

   * - Rule
     - Assertion
   * - A row reads only columns its codeword's load has written
     - ``row_on_loaded_columns``
   * - No load write to a column that a row of the slot holds in stages 1 to 4
     - ``load_apart_from_rows``
   * - A load writes only columns that the previous unload of the slot has read
     - ``load_behind_unload``, ``load_after_queued_unload``
   * - Unload reads a column only after the last write back of its codeword
     - ``unload_reads_settled_columns``
   * - A last iteration is announced with a continue, and no boundary follows it
     - ``last_only_with_continue``, ``no_boundary_after_last``

The table follows one slot at the 12-row code, counting from the cycle ``T``
in which the last row of a codeword is in stage 1. The scheduler issues the
load two cycles after it first sees the slot free. The left column is a last
iteration that the scheduler announced at the boundary before, the right one a
stop decided at the last boundary.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Announced last iteration
     - Stop decided at the boundary
   * - ``T + 2``
     - Slot free
     -
   * - ``T + 4``
     - Rotate-back row in stage 1, unload queue, load command
     - The slot's next row issues speculatively
   * - ``T + 5``
     -
     - ``dc_sc_bnd_valid``
   * - ``T + 6``
     - First ingest read
     - Stop decision, unload queue, slot free
   * - ``T + 7``
     -
     - Rotate-back row in p1, the speculative row cancelled in stage 4
   * - ``T + 8``
     - Unload reads word 0
     - Load command
   * - ``T + 9``
     - Load writes word 0
     -
   * - ``T + 10``
     -
     - First ingest read
   * - ``T + 12``
     -
     - Unload reads word 0
   * - ``T + 13``
     -
     - Load writes word 0
   * - ``T + 22``
     - Load writes word 13, the last one that row 0 needs (column 53)
     -
   * - ``T + 24``
     - Row 0 of the next codeword in stage 1
     -
   * - ``T + 26``
     -
     - Load writes word 13
   * - ``T + 28``
     -
     - Row 0 of the next codeword in stage 1

An announced last iteration therefore loses 20 cycles between codewords, and
a stop decided at the boundary loses 24. A codeword that runs the floor of 8
iterations (384 cycles) then takes 404 or 408 cycles of slot time, and four
slots finish one every 101 or 102 cycles, against the planned turnaround of 20
cycles and 101 cycles per codeword. Row 0 needs 14 of the 16 RAM words, and
each word lands three cycles after its ingest read, so the load must be
commanded by ``T + 4``. Only a stop known before the boundary allows that,
which is why the scheduler announces the last iteration. Load and unload each
serve one slot at a time, so a slot that stops within about 20 cycles of
another one waits a turn longer.

.. list-table::
   :header-rows: 1

   * - Measure (12-row code, floor of 8 iterations, four slots busy)
     - Plan
     - Announced last iteration
     - Stop decided at the boundary
   * - Turnaround per slot
     - 20 cycles
     - 20 cycles, 24 once in 36 codeword pairs
     - 24 cycles, 28 once in 36 codeword pairs
   * - Cycles per floor codeword
     - 101
     - 101.0
     - 102.0

The figures come from ``test_slot_turnaround_figure`` and
``test_slot_turnaround_decided_figure`` in the decoder unit testbench
(``make test TESTS=dc_turnaround`` and ``make test
TESTS=dc_turnaround_decided``) at ``ZMAX=64``. ``ZMAX=16`` and ``ZMAX=256``
were not run with this timing. The 12-row code spans 16 RAM words at every
``ZMAX``, so the timing above does not depend on it. At the top level
``nh_sc`` announces the last iteration of every codeword that runs to the
floor, to the cap or to a refused grant. Converged codewords and forced stops
are still decided at the boundary.

Iteration scheduler
-------------------

Every codeword gets ``SC_FLOOR`` iterations unless it converges first or the
high-water mark stops it. Iterations past the floor are granted one boundary
ahead, so that the decoder hears of a codeword's last iteration while that
iteration still runs and can load the next codeword early (see Decoder slots).
At the boundary after iteration ``i`` with ``i + 1 >= SC_FLOOR``, iteration
``i + 1`` runs because it is within the floor or was granted at the boundary
before, and the scheduler decides at once whether the codeword gets iteration
``i + 2``. It grants it when all of these hold in the boundary cycle:

* the pool holds at least one iteration (16),
* the ingest level is below ``SC_SOFT_MARK``,
* ``i + 1`` is below ``SC_CAP``,
* the codeword's ONU wins the deficit round robin among the ONUs of the slots
  that are asking.

A grant takes 16 from the pool in that cycle. Without a grant the answer is
continue with ``sc_dc_dec_last`` set, and the codeword ends after iteration
``i + 1``. For example, with a floor of 8 and a cap of 10, a codeword that
never converges gets continue and a grant of iteration 9 at boundary 7,
continue and a grant of iteration 10 at boundary 8, and continue with
``sc_dc_dec_last`` at boundary 9, because iteration 10 reaches the cap. It
ends after 10 iterations, as it would if every decision were taken at the last
possible boundary, and its slot turns around in 20 cycles instead of 24.

A granted iteration can still go unused. The codeword may converge at the
boundary before it, the high-water mark may stop it there, ``SC_CAP`` may have
been lowered under it, or its burst may be aborted. In each case the 16 return
to the pool in the cycle after the scheduler sees the slot stop, which is the
cycle after the boundary or after the tag shows aborted. A tag can be aborted
in all four slots at once, so up to 64 can come back together. The pool also
gains ``SC_POOL_CREDIT`` per admitted codeword and ``16 * (SC_FLOOR - i)`` for a
codeword that converges at iteration ``i`` below the floor. Every gain
saturates at ``SC_POOL_MAX``. A grant needs 16 in the pool and at most one
grant is made per cycle, so the pool never goes below zero.

A boundary at which the next iteration is neither within the floor nor granted
ahead is decided late. The scheduler then grants or refuses iteration ``i + 1``
itself under the same four conditions (with ``i`` below ``SC_CAP``), stops the
codeword on a refusal and announces nothing. With ``SC_FLOOR`` at 1 every
boundary is decided this way, because no boundary comes before the first
iteration. A floor lowered under a running codeword causes one late boundary.

Forced stops work by marking decoder slots. In every cycle in which the net
level is at or above ``SC_HIGH_MARK``, the scheduler marks one more slot, the
unmarked running or loading slot with the most iterations (the lowest slot
number on a tie). A marked slot stops at its next boundary, whatever its count,
and its mark is cleared when it stops. The net level is the ingest level less
one for each load in flight and one for each decoder slot that is stopping,
free and about to take the ingest head, or marked. A load is in flight from its
load command until the decoder releases the ingest slot that the command named
(``dc_ig_release``), so a marked or aborted slot whose load is still in flight
counts twice. Each of these frees an ingest slot, so a codeword that lifts the
level to the mark marks exactly one slot, and a level that keeps rising marks
one slot per codeword. Without the correction, a second and third clean
codeword would be stopped in the cycles in which the first stop has not yet
lowered the level. A slot whose last iteration has been announced counts as
stopping from the announcement on and is never marked, because it reports no
further boundary and its slot is offered at the end of that iteration.

A load has to count until its release and not for a fixed time, because the
decoder reads one ingest word per cycle only while the load is not behind the
unload of the slot's previous codeword, and loads wait for each other. For
example, a load of 16 RAM words that follows the unload of 52 information
columns can release its ingest slot more than 20 cycles after its command. A
count that ended earlier would let the net level read the mark again and stop
a second codeword. Ingest lowers its level at the clock edge after the
release, which is the edge at which the load stops counting, so the net level
never counts the slot twice or misses it. Every load ends in a release. A load
whose burst is aborted stops reading and releases once its reads in flight
have landed, and a codeword of one RAM word releases after that word.

The mark stays with its slot until the boundary. Choosing the victim afresh in
every cycle and stopping it only when its boundary comes does not hold the
line, because among slots with equal counts the one that has just passed its
boundary moves to the top, so the victim is nearly always a whole iteration
away from its next boundary. With that rule, ``test_high_water_no_overflow``
saw 79 of 90 boundaries of unconverged codewords continue while the level was
at the mark, and ingest overflowed.

The deficit round robin keeps a deficit in iterations for each ONU with an
asking slot. A slot asks at every boundary with ``i + 1 >= SC_FLOOR`` and
counts as asking from its first such boundary until it stops or its last
iteration is announced. A request wins if its ONU's deficit is above 0, or if
no other asking ONU has any deficit left, in which case all of them are first
refilled by ``SC_QUANTUM``. The first request of an ONU that has no deficit
entry also starts a new round: it wins, takes ``SC_QUANTUM`` and every other
asking ONU is refilled to ``SC_QUANTUM``, so a newcomer never stops a codeword
of an ONU that was already asking. A grant takes 1 from the deficit, and an
ONU's deficit is dropped once it has no asking slot. A grant whose credit goes
back to the pool is not given back to the deficit. A refused request announces
its codeword's last iteration, or stops the codeword when the boundary is
decided late. The soft and high marks use the ingest level of the previous
cycle.

With the last iteration announced, the decoder delivers one floor codeword per
101 cycles at the 12-row code and ``ZMAX=256`` (four slots of 8 iterations of
48 cycles plus 20 cycles of turnaround). A codeword stopped at its boundary,
because it converged or was forced, costs a turnaround of 24 cycles, and the
decoder takes at most one codeword every 18 cycles at one iteration each. The
measured turnarounds are given under Decoder slots. The rate up to which forced stops keep ingest from
overflowing, and the reason, are given under Iteration budget in the interface
specification.

The boundary answer is computed in the boundary cycle from the slot's
registered state, the pool, the registered soft-mark flag and the round robin,
and registered, so it leaves exactly one cycle after ``dc_sc_bnd_valid``. The
returned credit is counted from registered slot state and added to the pool in
the next cycle. The mark decision reads the ingest level and head, the slot
states, the loads in flight and the registered iteration counts, and its
result is registered. Its path is a sum of twelve bits, a compare and a
four-way maximum of 6-bit counts.

Reorder and delivery
--------------------

Reorder holds 48 descriptors and 144 pages of ``PAGE_BITS``. A codeword
reserves a descriptor and its pages at admission and frees them once its last
page has been read for delivery, or once it has been discarded after an
abort. Delivery picks the oldest complete descriptor whose predecessor in
its burst has been delivered, so bursts can overtake each other while the
codewords of one burst keep their order.

The page memory has a write port for the unload and a read port of its own
for delivery. A page holds only two beats at ``ZMAX=64``, and the unload of a
full codeword writes 13 pages in as many cycles, so delivery could not keep
up with the line if it had to wait for those writes. Delivery reads ahead
into two page buffers of flops, so the beats of a packet leave one per cycle
while the sink is ready, and full codewords of a 12-row, 64-column code
without puncturing leave as fast as the line brings them. The two ports never
meet on one page. Delivery reads only pages of descriptors it has taken,
which are complete and are never discarded, and the unload writes only free
pages. The reorder checker asserts in every simulation that a read names
neither a free page nor the page being written.
At 144 pages the memory is two rows of ``fakeregfile_128x64`` macros,
``PAGE_BITS / 64`` wide (8 macros at ``ZMAX=64``, 32 at ``ZMAX=256``).
