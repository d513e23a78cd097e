Niihau-FEC interface specification
==================================

Niihau-FEC receives the upstream bursts of one 50G-PON OLT port. The MAC
announces every burst in advance with a grant, the receiver DSP delivers 144
soft bits per cycle, and the block returns one status record per granted
codeword followed by the decoded information bits. This document describes
everything that can be seen at the ports and registers. A verifier should be
able to predict every output from it without reading the RTL.

The block is built with one parameter, ``ZMAX``, the largest lifting size. It
is a power of two from 64 to 256. The product is built at ``ZMAX=256`` and
simulation mostly uses ``ZMAX=64``.

Clock and reset
---------------

There is one clock, ``clk`` (360 MHz), for the soft bits, the core, the grant
port, APB and the output. ``rst_n`` is asynchronous and active low. It is
synchronized inside the block and released to each unit through a register of
its own, so internal reset ends on the third rising edge of ``clk`` after
``rst_n`` rises.

Reset clears every piece of state: the burst table, the frame counter and its
synchronization, every ingest slot, decoder slot, reorder descriptor and page,
the code slots (both become invalid), the profiles (all disabled), the
counters, and every register to its default. Bursts in progress are forgotten
and yield no further records. A packet on the output is cut without
``out_tlast``, and the first beat after reset is a record.

While the logic behind a port is in reset, the port accepts no transfer:
``grant_tready`` and ``out_tvalid`` are low, ``pready`` is low, and soft bits
are ignored. After reset the grant port stays closed until the frame counter
has been loaded (see Frame and word counting). APB accepts an access in the
first cycle after internal reset ends. A transfer whose setup phase falls in
reset, which APB leaves undefined, is taken as if its setup phase were the
first cycle after internal reset ends, so a write held through reset completes
one cycle later, with one wait state, and lands.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - Clock
   * - ``rst_n``
     - in
     - 1
     - Asynchronous reset, active low
   * - ``soft_valid``
     - in
     - 1
     - A soft-bit word is present
   * - ``soft_frame_start``
     - in
     - 1
     - This word is word 0 of a new upstream frame (sampled with ``soft_valid``)
   * - ``soft_llr``
     - in
     - 576
     - 144 LLRs of 4 bits, lane ``i`` in bits ``4i+3:4i``, lane 0 first in time
   * - ``grant_tvalid``
     - in
     - 1
     - Grant stream, AXI4-Stream slave
   * - ``grant_tready``
     - out
     - 1
     -
   * - ``grant_tdata``
     - in
     - 64
     - One grant per transfer
   * - ``psel``, ``penable``, ``pwrite``
     - in
     - 1
     - APB4 slave
   * - ``paddr``
     - in
     - 16
     - Byte address, bits 1:0 ignored
   * - ``pwdata``
     - in
     - 32
     -
   * - ``pstrb``
     - in
     - 4
     - Ignored: every write writes the whole register
   * - ``pprot``
     - in
     - 3
     - Ignored
   * - ``prdata``
     - out
     - 32
     -
   * - ``pready``
     - out
     - 1
     -
   * - ``pslverr``
     - out
     - 1
     - Unmapped address or refused write
   * - ``out_tvalid``
     - out
     - 1
     - Output stream, AXI4-Stream master
   * - ``out_tready``
     - in
     - 1
     -
   * - ``out_tdata``
     - out
     - 128
     -
   * - ``out_tkeep``
     - out
     - 16
     - Bytes of ``out_tdata`` that carry record or payload
   * - ``out_tlast``
     - out
     - 1
     - Last beat of a codeword's packet
   * - ``out_tuser``
     - out
     - 1
     - Set on the record beat
   * - ``irq``
     - out
     - 1
     - Level interrupt, ``|(IRQ_STATUS & IRQ_ENABLE)``

Both streams follow AXI4-Stream rules: a beat moves when valid and ready are
both high, and a master holds its beat stable until it moves.

Soft bits
---------

Each LLR is a 4-bit two's complement number from -8 to +7. A positive value
favours bit 0 and a negative value favours bit 1. The hard decision of an LLR
is its sign bit, so 0 and positive values decide 0 and negative values decide
1. The correlator uses only the hard decisions. The block never stalls the
soft-bit stream. Cycles with ``soft_valid`` low carry nothing and are not
counted.

We number the bits of the stream globally. Bit ``144*w + i`` is lane ``i`` of
the ``w``-th valid word. All windows, delimiters and payloads below are defined
on this numbering, so invalid cycles never matter.

Frame and word counting
-----------------------

The word number of a valid word is 0 when it is flagged ``soft_frame_start``,
and otherwise one more than the word number of the previous valid word (16
bits, wrapping). Reset sets the word number to 0, so the first valid word after
reset that is not a frame start is word 1. The frame number (4 bits) advances
by one, modulo 16, at every ``soft_frame_start``.

Firmware aligns the frame number with the MAC by writing ``FRAME_NEXT``. The
write arms a load, and the next word flagged ``soft_frame_start`` takes that
frame number instead of the incremented one. ``STATUS.synced`` is set by the
first such load after reset. Until then ``grant_tready`` stays low. A later
write of ``FRAME_NEXT`` resynchronizes the counter at the following frame start
without closing the grant port.

The position of a word is the pair (frame, word number). For a grant, the
distance ``d = (grant frame - current frame) mod 16`` decides where it lies. A
start with ``d`` from 1 to 7, or with ``d = 0`` and a start word after the word
number of the most recent valid word, is in the future. Every other start is in
the past. A grant can therefore be placed at most seven frames ahead.

Grants
------

.. list-table:: ``grant_tdata``
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 3:0
     - ``frame``
     - Frame of the start word, modulo 16
   * - 19:4
     - ``start_word``
     - Word number at which the search window opens
   * - 35:20
     - ``words``
     - Burst payload length in 144-bit words
   * - 43:36
     - ``onu``
     - ONU number, 0 to 255
   * - 46:44
     - ``profile``
     - Burst profile, 0 to 7
   * - 63:47
     - reserved
     - Ignored

Grants must be sent in time order. The grant port accepts a grant into the
burst table, which also serves as the grant queue. The table has 128 entries.
``grant_tready`` is low while no entry is free or while the previous grant is
still being checked. After each acceptance, ``grant_tready`` stays low for at
most 32 cycles while the grant is checked.

An entry is allocated at acceptance and becomes free again only when both of
these hold:

- the last record of the burst has left the output;
- the line is done with the burst: its grant was found late, its window closed
  on a miss, its last payload word (padding included) has arrived, or the
  burst was aborted.

Either can come first. On a slow line a burst can deliver its last record
while its padding still arrives. Its entry then stays allocated until the
padding has passed or the next window has opened, because a collision in that
padding still belongs to this burst (see Aborts).

On acceptance the grant is checked. It is rejected when any of these holds:

- the profile is disabled;
- the profile's code slot is not valid;
- the delimiter length is 0 or over 64, or the window is 0;
- puncturing plus shortening is not below ``K`` of the code slot;
- a full codeword would carry fewer than 144 payload bits
  (``N - p - s < 144``), because ingest takes at most two codewords from one
  input word;
- the payload holds no codeword (see Codeword cut), or more than 65,535;
- the previous accepted grant is still waiting in the queue (neither opened
  nor found late) and this grant's start is not strictly after that grant's
  start.

A rejected grant yields no record, uses no burst number, does not count as a
predecessor, and increments ``CNT_REJECT``. An accepted grant takes the next
burst number (16 bits, wrapping, starting at 0 after reset) and a snapshot of
its profile, its code slot's ``N`` and ``K``, and its codeword count. Nothing
later reads the profile registers for this burst. The burst holds a use of its
code slot from acceptance until the use is returned, at the earliest in the
fifth cycle after its last record beat has left, and later while uses of other
bursts are being returned, one per cycle. Until then ``CT_STATUS`` counts the
use and an open of the slot is refused, so an open decided up to four cycles
after the last record beat has left is always refused.

The grant at the head of the queue is opened when the valid word at its start
position arrives. If that word arrived before the grant reached the head, the
grant is late and its burst is aborted with cause late. A grant at the head
whose start is no longer in the future, for example after a resync, is late at
once. A grant whose start has passed at its acceptance is found late when it
reaches the head, two cycles after its check ends when nothing is queued ahead
of it. Because the grant port and the sequencer are pipelined, a grant is
certain to be opened only if it is accepted at least 64 cycles before its start
word is presented at ``soft_llr``. One accepted later may be opened or late.

Search window and delimiter
---------------------------

The search window of a burst covers ``window`` valid words from the start word
on. It closes early, before the start word of the next grant, when that grant's
window opens first. Only one window is open at a time.

A delimiter of length ``L`` is the bit string ``D[0..L-1]`` of the profile's
64-bit ``DELIM`` value. ``D[i]`` is bit ``i`` of ``DELIM``, and ``D[0]`` is sent
first. A delimiter ends at stream bit ``e`` when the Hamming distance between the hard
decisions of bits ``e-L+1 .. e`` and ``D[0..L-1]`` is at most the profile's
``max_err``. Candidate end bits are every bit of every word in the window. The
bits before ``e`` may lie in the word before the window, and bits before the
first valid word after reset count as 0. The earliest candidate that matches
wins, and the burst is locked. When the window closes without a match the burst
is aborted with cause miss.

Burst payload
-------------

The payload of a burst locked at bit ``e`` is the ``144 * words`` bits from
``e + 1`` on. The burst ends normally when its last payload bit has arrived.
When the next grant's window opens at a word that holds, or comes before, the
last payload bit, the burst is aborted with cause collision.

Codeword cut
------------

The code slot gives ``N = N_b * Z`` and ``K = (N_b - M_b) * Z``. The profile
gives the puncturing ``p`` and the shortening ``s``. Codeword positions 0 to
``K - 1`` are the information bits and ``K`` to ``N - 1`` the parity bits.
Punctured positions are the first ``p`` information bits and shortened
positions are the last ``s`` information bits. Neither is transmitted.

A full codeword carries ``N_tx = N - p - s`` payload bits in codeword order:
positions ``p`` to ``K - s - 1``, then ``K`` to ``N - 1``. Codewords follow
each other in the payload with nothing between them. With ``T = 144 * words``
the burst has ``T div N_tx`` full codewords and a remainder
``r = T mod N_tx``. When ``r > N - K`` the remainder is one more codeword with
the effective shortening ``s' = N - p - r``, so it carries positions ``p`` to
``K - s' - 1`` and ``K`` to ``N - 1``. Otherwise the remainder is padding and
is dropped. A burst whose count comes to zero is rejected at acceptance.

For example, the rate-0.81 code at ``Z = 64`` has ``N = 4096`` and
``K = 3328``. With ``p = 0`` and ``s = 128``, ``N_tx = 3968``. A grant of 60
words carries 8,640 bits, so two full codewords and ``r = 704``. That is below
``N - K = 768``, so the 704 bits are padding. With 61 words ``r = 848`` and a
third codeword follows with ``s' = 3248`` and 80 transmitted information bits.

Codewords are numbered from 0 within their burst. The decoder input for a
codeword is the received LLR at every transmitted position, 0 at punctured
positions and +7 at shortened positions (including the extra shortening of a
last codeword).

Decoder arithmetic
------------------

The decoder is a layered offset min-sum decoder. Every quantity below is an
integer, and the RTL matches this description bit for bit.

Let ``sat(x) = min(max(x, -63), 63)`` and ``sgn(x) = 1`` when ``x < 0``, else
0. The code slot holds, for each row ``r < M_b`` and column ``c < N_b``, an
enable bit and a shift ``h(r, c) < Z``. Check node ``z`` of row ``r`` connects
to the variable ``v(r, z, c) = c * Z + ((z + h(r, c)) mod Z)`` of every
enabled column ``c``.

1. Load. The posterior of every position is its decoder input LLR,
   ``P[v] = LLR[v]``. Every old check message ``R(r, z, c)`` is 0.
2. Iterations. Iteration 1, 2, ... processes the rows in order 0 to
   ``M_b - 1``. For row ``r`` and every check node ``z`` (the check nodes of a
   row touch distinct variables, so their order is free):

   - ``Q(c) = sat(P[v] - R(r, z, c))`` for each enabled column ``c``, with
     ``v = v(r, z, c)``.
   - ``min1`` is the smallest ``|Q(c)|``, ``idx`` the lowest column that has
     it, and ``min2`` the smallest ``|Q(c)|`` over the other enabled columns.
   - ``m1 = min(max(min1 - 1, 0), 31)`` and likewise ``m2`` from ``min2``. The
     offset is 1.
   - ``S`` is the XOR of ``sgn(Q(c))`` over the enabled columns.
   - The new message is ``R'(c) = m`` or ``-m``, with ``m = m2`` for
     ``c = idx`` and ``m1`` otherwise, negative when ``S XOR sgn(Q(c))`` is 1.
   - ``P[v] = sat(Q(c) + R'(c))`` and ``R(r, z, c) = R'(c)``.

3. Early stop. Iteration ``i`` is clean when, for every row, the XOR of
   ``sgn(P[v])`` over the enabled columns of every check node is 0 with the
   posteriors as read by that row (before its update), and no posterior written
   during the iteration changed its ``sgn`` from the value read. A clean
   iteration means the hard decisions stayed constant and satisfied every
   check, so the codeword has converged at iteration ``i``.
4. Stop and output. After each iteration the codeword stops when it is clean
   (converged), when the iteration scheduler ends it (see Iteration budget) or
   when its burst is aborted. The record's iteration count is the number of
   iterations completed, including the clean one. The decoded bit at position
   ``v`` is ``sgn(P[v])`` after the last completed iteration.

The code table requires row weights from 2 to 24, so ``min2`` always exists.
Because messages restart at zero, the result for a codeword depends only on its
decoder input, its code and its iteration count.

Iteration budget
----------------

Every codeword runs at least ``SC_FLOOR`` iterations (default 8) unless it
converges earlier. After iteration ``i >= SC_FLOOR`` that is not clean, one more
iteration runs only when ``i < SC_CAP`` and the scheduler grants it, so a codeword
that does not converge stops after ``SC_FLOOR`` to ``SC_CAP`` iterations. The
pool, the deficit round robin over ONUs, the soft mark and the high-water mark
decide the grants. Their registers are listed in the register map and their
rules in the iteration scheduler section of the design description. A codeword
whose count ends below ``SC_FLOOR`` without converging was stopped by the
high-water mark. Iteration counts of converged codewords are exact, and the
payload of any codeword is the fixed-point result for its reported count.

An iteration past the floor is granted one boundary early, at the boundary at
which the iteration before it starts, and ``SC_POOL_LEVEL`` falls by 16 then.
The conditions are those of that earlier boundary. For example, with the
default floor, iteration 9 is granted at boundary 7 against the ingest level
and pool of that moment. A codeword that then does not run the granted
iteration, because it converges, is stopped by the high-water mark or by a
lowered ``SC_CAP``, or is aborted, gives the 16 back. ``SC_POOL_LEVEL`` is
never below zero and never above ``SC_POOL_MAX``. While no gain meets the
maximum, the level of an idle block is the credits and returned floors less 16
for every iteration past the floor that was run. A codeword earns its credit
(``SC_POOL_CREDIT``) when it is admitted to a decoder slot, whether or not its
burst is aborted later, so after an abort the level holds credits that the
records do not show. With ``SC_FLOOR`` at 1 no boundary comes early enough, so
every grant is made at the boundary just before its iteration.

With ``SC_QUANTUM`` at 1, when the codewords of two ONUs reach the floor within
one iteration of each other, the grants made to the two ONUs differ by at most
one more than the larger number of those codewords that either ONU has. A
grant that a converging codeword gives back still counts, because the round
robin has charged it. For codewords that do not converge the grants are the
iterations past the floor.

Decoder capacity
~~~~~~~~~~~~~~~~

One iteration of a code with ``M_b`` block rows takes ``4 * M_b`` cycles of
its decoder slot, because the four slots take turns cycle by cycle,
and a slot loses a turnaround of ``T`` cycles between codewords for the drain
and the next load. ``T`` is 20 cycles for a codeword whose last iteration the
scheduler announced (one that runs to the floor, to the cap or to a refused
grant) and 24 for one that stops at a boundary (converged or forced). These
figures are those of a full codeword at ``Z = ZMAX``. Load and unload are
shorter for fewer information bits or a smaller ``Z``, so such a codeword
turns around faster, down to about 8 and 12 cycles for a codeword with one
information bit. With all four slots busy, the decoder finishes one codeword of
``i`` iterations every ``(i * 4 * M_b + T) / 4`` cycles.

.. list-table:: Decoder capacity on the 12-row code
   :header-rows: 1

   * - Iterations per codeword
     - ``T``
     - One codeword every
   * - 8 (the default floor), last iteration announced
     - 20
     - 101 cycles
   * - 1, forced stop
     - 24
     - 18 cycles

At 50 Gb/s a full codeword of the 12-row code at ``Z = 256`` arrives every 118
cycles, so full codewords get the floor and the pool collects the difference. A
burst's shortened last codeword costs nearly as much as a full one, so short
bursts raise the codeword rate without raising the bit rate. Back-to-back bursts of
one full codeword and one just above ``N - K`` bring one codeword every 72 to
88 cycles, which allows 5.5 to 6.8 iterations each.

When codewords come faster than the floor allows, they queue in ingest and the
two marks take effect in turn. While the ingest level (``STATUS`` bits 11:8) is
at or above ``SC_SOFT_MARK``, no iteration past the floor is granted. While the
level, less the decoder slots that are already on their way to free an ingest
slot, is at or above ``SC_HIGH_MARK``, the scheduler marks decoder slots to
stop at their next iteration boundary, one more slot in every such cycle, the
one with the most iterations first. A codeword stopped this way ends below the
floor, with ``failed`` set unless its last iteration was clean.

Forced stops keep ingest from overflowing on the 12-row code while codewords
start no faster than one every 24 cycles on average over any four consecutive
codewords, that is, while the first and the fourth of any four consecutive
codewords start at least 72 cycles apart. Two limits set this figure. The
decoder cannot take more than one codeword every 18 cycles, at one iteration
each. A forced stop also comes late, because a marked slot runs on to its next
boundary, up to one iteration (48 cycles), and the codeword that takes its
place leaves ingest about 24 cycles later. Up to 72 cycles therefore pass
between the codeword that lifts the level to the mark and the ingest slot that
its stop frees. Under steady load the level rests above the mark by the number
of slots on their way out, and codewords that start close together must fit
into the slots that are left. The figure keeps a margin of a third over the
sustained limit for them, and at that rate a codeword still gets 1.5
iterations on average. ``test_overflow_above_capacity`` runs 987-bit
codewords of the 12-row code at ``Z = 16`` and ``ZMAX=64`` just inside this
limit, with any four consecutive codewords at least 75 cycles apart, and checks
that nothing overflows (``make test TESTS=test_overflow_above_capacity``). A
load at ``Z = 16`` reads fewer RAM words than at ``Z = 256``, so that run has a
shorter turnaround than the figure assumes. ``make forced-stops-256`` runs the
same test at ``ZMAX=256`` with ``Z = 256`` codewords at the full line rate.
Codewords of 3,400 bits that do not converge, with any four consecutive ones
at least 74 cycles apart, cause no overflow. Neither do the shortest codewords
(3,073 bits, with LLRs that carry nothing), at least 65 cycles apart, which is
as close as the line brings them at that size.

Faster than that, ingest can overflow, and it always does once codewords come
faster than one every 18 cycles for longer than the free ingest slots can
absorb. A codeword that starts while all eight ingest
slots are busy aborts its burst with cause overflow (see Aborts), the abort is
counted in ``CNT_OVERFLOW``, and every codeword of the burst still gets exactly
one record.

``SC_HIGH_MARK`` defaults to 4, so four ingest slots are free when forced stops
begin. The shortest codeword the line can carry (``N - K + 1`` = 3,073 bits on
the 12-row code at ``Z = 256``) arrives every 22 cycles at 50 Gb/s, so four of
them can start in the 72 cycles before the first forced stop frees a slot.
``SC_SOFT_MARK`` defaults to 3, one below, so that the pool is no longer spent
once codewords wait in ingest (one filling and two waiting), before any
codeword is forced below the floor.

Output packets
--------------

Each granted codeword leaves as one packet. The first beat is the status record
with ``out_tuser`` set and ``out_tkeep`` all ones. The information bits follow,
128 per beat, bit ``128*j + b`` of the codeword in ``out_tdata[b]`` of payload
beat ``j``. The information bits are positions 0 to ``K - s - 1`` (punctured
positions included, shortened ones not), so a codeword carries ``K - s`` bits,
or ``K - s'`` for a shortened last codeword. ``out_tkeep`` marks the bytes that
hold at least one information bit, and unused bits of the last beat are 0.
``out_tlast`` is set on the last beat. An aborted codeword's packet is the
record beat alone.

.. list-table:: Status record
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 7:0
     - ``onu``
     - From the grant
   * - 23:8
     - ``burst``
     - Burst number given at acceptance
   * - 39:24
     - ``index``
     - Codeword index within the burst
   * - 45:40
     - ``iters``
     - Iterations completed, 0 when aborted
   * - 46
     - ``corrected``
     - Converged and ``corr_bits`` is not 0
   * - 47
     - ``failed``
     - Decoded but not converged
   * - 48
     - ``aborted``
     - Burst aborted before this codeword was delivered
   * - 51:49
     - ``cause``
     - 0 none, 1 miss, 2 collision, 3 late, 4 overflow
   * - 52
     - ``last``
     - Last codeword of the burst
   * - 53
     - ``code_slot``
     - Code slot of the burst
   * - 55:54
     - reserved
     - 0
   * - 71:56
     - ``info_bits``
     - Information bits that follow, 0 when aborted
   * - 87:72
     - ``corr_bits``
     - Transmitted positions whose decoded bit differs from the channel hard
       decision, 0 when aborted
   * - 127:88
     - reserved
     - 0

``corr_bits`` counts positions ``p`` to ``K - s - 1`` and ``K`` to ``N - 1``
(with ``s'`` for a shortened last codeword) whose decoded bit differs from the
hard decision of the received LLR.

Records of one burst leave in index order, each burst yields exactly one record
per codeword of its count, and a packet is never interleaved with another.
Packets of different bursts can leave in any order. A burst's codewords can
overtake those of an earlier burst, for example when the earlier one is still
decoding a slow codeword.

While the sink is ready, the beats of a packet leave in consecutive cycles,
unless a reset cuts the packet.

The sink must keep up with the line. A full codeword of the 12-row code at
``Z = 256`` arrives every 118 cycles and leaves as 105 beats (one record and
104 payload beats), so the sink must accept at least 89 % of cycles averaged
over a few codewords. A sink that accepts fewer fills the reorder pool, which
holds back admission, and ingest then overflows. The bursts caught by it are
aborted with cause overflow and counted in ``CNT_OVERFLOW``, and every one of
their codewords still gets exactly one record. A stall is absorbed by reorder
and ingest. With the sink stopped, reorder takes up to 48 codewords within its
144 pages of ``4 * ZMAX`` bits, a codeword taking ``ceil((K - s) / (4 * ZMAX))``
pages, and ingest holds eight more before the next codeword start overflows.
For example, 56 one-page codewords pass a stopped sink, and 60 overflow it.

Aborts
------

A burst is aborted on a delimiter miss, a collision, a late grant, or an ingest
overflow (a codeword starts while no ingest slot is free). Everything of the
burst still inside the block is discarded. A codeword counts as delivered once
its record beat has left the output, and its packet then completes normally.
Every codeword of the burst that has not been delivered gets one aborted record
with the burst's cause, in index order, after the delivered ones. Which
codewords are delivered before the abort depends on timing, so a verifier
accepts any split of the burst into a first part of normal records and a second
part of aborted records. An aborted burst whose codewords were all delivered
already yields no further record.

The split is bounded for collisions and misses. Count from the cycle in which
the valid word that decides the abort is presented on ``soft_llr``: the word
at which the next window opens, or the first valid word after a window that
closed without a match. A record of the burst that is first presented more
than ``16 + 3 * ZMAX / 16`` cycles later (28 at ``ZMAX=64``, 64 at
``ZMAX=256``) is an aborted record. This holds while the sink is ready in
every cycle and no other abort is decided within those cycles.

The figure adds up as follows. The abort takes effect inside the block 10
cycles after the word, and from then on no codeword of the burst is taken for
delivery. A record taken in that cycle reaches the output 5 cycles later when
nothing is ahead of it. Otherwise up to six items wait ahead of it on the way
out, each a record beat or a page of at most ``ZMAX / 32`` payload beats,
which adds up to ``15 + 3 * ZMAX / 16`` cycles and leaves one cycle to spare.

Each abort increments its global counter (``CNT_MISS``, ``CNT_COLLISION``,
``CNT_LATE`` or ``CNT_OVERFLOW``) and sets its interrupt status bit, and a miss
also increments the ONU's miss counter.

A collision can land in the padding of a burst whose records have all left
(see the burst table above). It is counted against that burst in
``CNT_COLLISION`` and sets the collision interrupt bit like any other, and it
aborts nothing: no record follows, and the next burst, which opened the
window, is not affected.

Register map
------------

All registers are 32 bits wide. Reserved bits read as 0 and ignore writes.
Reads take at least one wait state and writes none, except writes to the code
table registers (0x400 to 0x5FF), which take one or more. A read of a per-ONU
counter takes exactly five wait states, whatever the traffic. ``pslverr`` is set for an unmapped address, a write to a
read-only register, a write of a value out of range, and a refused code table
command. A refused write changes nothing. Writing a counter clears it to 0,
whatever the data.

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Reset
     - Description
   * - 0x000
     - ``ID``
     - RO
     - 0x4E484643
     - Block identifier
   * - 0x004
     - ``CONFIG``
     - RO
     - see text
     - 3:0 log2 ``ZMAX``, 15:8 burst table entries (128, read as 0x80)
   * - 0x010
     - ``STATUS``
     - RO
     - 0
     - 0 ``synced``, 1 frame load armed, 11:8 ingest level, 23:16 burst table
       entries in use
   * - 0x014
     - ``FRAME_NEXT``
     - RW
     - 0
     - 3:0 frame number for the next frame start. A write arms the load.
   * - 0x018
     - ``FRAME_NOW``
     - RO
     - 0
     - 3:0 current frame, 31:16 word number of the last valid word
   * - 0x020
     - ``IRQ_STATUS``
     - W1C
     - 0
     - 0 reject, 1 late, 2 collision, 3 overflow, 4 miss, 5 code table refusal
   * - 0x024
     - ``IRQ_ENABLE``
     - RW
     - 0
     - Same bits as ``IRQ_STATUS``
   * - 0x030
     - ``CNT_REJECT``
     - RC
     - 0
     - Rejected grants
   * - 0x034
     - ``CNT_LATE``
     - RC
     - 0
     - Late grants
   * - 0x038
     - ``CNT_COLLISION``
     - RC
     - 0
     - Collisions
   * - 0x03C
     - ``CNT_OVERFLOW``
     - RC
     - 0
     - Ingest overflows
   * - 0x040
     - ``CNT_MISS``
     - RC
     - 0
     - Delimiter misses
   * - 0x044
     - ``CNT_CT_REFUSED``
     - RC
     - 0
     - Refused code table commands
   * - 0x080
     - ``SC_FLOOR``
     - RW
     - 8
     - 5:0 iteration floor, 1 to 63
   * - 0x084
     - ``SC_CAP``
     - RW
     - 16
     - 5:0 iteration cap, 1 to 63
   * - 0x088
     - ``SC_POOL_CREDIT``
     - RW
     - 22
     - 11:0 pool credit per admitted codeword in 1/16 iteration
   * - 0x08C
     - ``SC_POOL_MAX``
     - RW
     - 1024
     - 15:0 pool ceiling in 1/16 iteration
   * - 0x090
     - ``SC_SOFT_MARK``
     - RW
     - 3
     - 3:0 extra iterations only while the ingest level is below this
   * - 0x094
     - ``SC_HIGH_MARK``
     - RW
     - 4
     - 3:0 forced stops while the ingest level is at or above this
   * - 0x098
     - ``SC_QUANTUM``
     - RW
     - 1
     - 5:0 deficit round robin quantum in iterations, 1 to 63
   * - 0x09C
     - ``SC_POOL_LEVEL``
     - RO
     - 0
     - 15:0 pool level in 1/16 iteration
   * - 0x100 + 0x20 * n
     - ``PRF_DELIM_LO``
     - RW
     - 0
     - Profile ``n`` (0 to 7) shadow: delimiter bits 31:0
   * - 0x104 + 0x20 * n
     - ``PRF_DELIM_HI``
     - RW
     - 0
     - Delimiter bits 63:32
   * - 0x108 + 0x20 * n
     - ``PRF_SEARCH``
     - RW
     - 0
     - 6:0 delimiter length ``L``, 14:8 ``max_err``, 23:16 window in words
   * - 0x10C + 0x20 * n
     - ``PRF_CUT``
     - RW
     - 0
     - 13:0 puncturing ``p``, 29:16 shortening ``s``
   * - 0x110 + 0x20 * n
     - ``PRF_MODE``
     - RW
     - 0
     - 0 code slot, 31 enable
   * - 0x114 + 0x20 * n
     - ``PRF_COMMIT``
     - WO
     - 
     - Any write copies the shadow of profile ``n`` to its active set
   * - 0x400
     - ``CT_CMD``
     - WO
     -
     - 1:0 command (1 open, 2 commit, 3 write row), 4 code slot, 11:8 row
   * - 0x404
     - ``CT_STATUS``
     - RO
     - 0
     - 1:0 valid per slot, 3:2 open per slot, 15:8 uses of slot 0, 23:16 uses of
       slot 1
   * - 0x410 + 4 * n
     - ``CT_GEOM``
     - RW
     - 0
     - Code slot ``n``: 3:0 ``M_b``, 14:8 ``N_b``, 19:16 log2 ``Z``
   * - 0x500 + 4 * c
     - ``CT_ROW``
     - RW
     - 0
     - Row staging, column ``c`` (0 to 63): 7:0 shift, 8 enable
   * - 0x800 + 4 * i
     - ``HIST``
     - RC
     - 0
     - Records with iteration count ``i`` (0 to 63), aborted records excluded
   * - 0x1000 + 16 * u
     - ``ONU_CORR``
     - RC
     - 0
     - ONU ``u``: corrected bits of converged codewords
   * - 0x1004 + 16 * u
     - ``ONU_FAILED``
     - RC
     - 0
     - ONU ``u``: failed codewords
   * - 0x1008 + 16 * u
     - ``ONU_MISS``
     - RC
     - 0
     - ONU ``u``: delimiter misses

Access RO is read only, RW read and write, WO write only (reads return 0), W1C
write one to clear, and RC a counter that a write clears. Counters are 32 bits
and saturate at their maximum. ``irq`` is high while ``IRQ_STATUS & IRQ_ENABLE``
is not zero, and a status bit is set by its event whether or not it is enabled.

Range checks on writes look at the register's field bits only:
``SC_FLOOR``, ``SC_CAP`` and ``SC_QUANTUM`` refuse a value whose bits 5:0 are
0. A W1C write that meets the event of the same bit leaves the bit set.
``FRAME_NEXT`` and the profile shadows accept any value, because a profile is
checked when a grant uses it.

Every counter counts every event at any rate the ports can produce. The
per-ONU counters take a record and a miss in every cycle, on the same ONU or on
different ones, without limit and while APB reads and clears them. A record
reaches ``HIST`` and its ONU's ``ONU_CORR`` or ``ONU_FAILED`` in the cycle after
its record beat leaves the output, and a miss reaches its ONU's ``ONU_MISS`` in
the same cycle as ``CNT_MISS``. A converged record adds its corrected-bit
count to ``ONU_CORR``, so a record with no corrected bits leaves it unchanged,
and a failed record adds one to ``ONU_FAILED``. Aborted records count nowhere.

A counter read returns the count as it stood at the start of the first access
cycle of the read (the cycle after setup). It includes every event that
reached the counter before that cycle and none from that cycle on, although
``pready`` comes later. A clearing write takes effect in the cycle in which it
completes (``pready`` high). Events that reached the counter before that cycle
are wiped, and an event of that cycle or later is counted after the clear. For
example, if ``ONU_MISS`` of ONU 9 is cleared in cycle 100 and misses of ONU 9
reach it in cycles 99, 100, 101 and 102, then a read whose first access cycle
is 102 returns 2. Global, histogram and per-ONU counters follow the same
rules.

Status registers lag their events by a few cycles. A read of ``STATUS``,
``FRAME_NOW`` or ``SC_POOL_LEVEL`` returns the state of its first access cycle,
and a read of ``CT_STATUS`` that of its second access cycle.

- ``FRAME_NOW`` and ``STATUS`` bits 1:0 show the valid words presented up to
  two cycles before the first access cycle.
- A burst table entry counts in ``STATUS`` bits 23:16 from the end of its
  grant's check, the cycle in which ``grant_tready`` rises again, until the
  third cycle after its last record beat has left. When the line is done with
  the burst only after that beat, the entry counts until the second cycle after
  that.
- A codeword counts in the ingest level (``STATUS`` bits 11:8) from the tenth
  cycle after the valid word that holds its first bit, or after the next valid
  word when that bit lies in a higher lane than the last bit of the delimiter.
  It counts until the decoder has read it, or until its burst is aborted before
  that.
- ``CT_STATUS`` shows a code table command's new slot state from the cycle
  after the command is decided, and a use from the cycle after its grant's
  handshake until the use is returned (see Grants).

The scheduler registers are not checked against each other. With ``SC_CAP``
below ``SC_FLOOR`` the floor wins, so a codeword that does not converge stops
after exactly ``SC_FLOOR`` iterations and nothing is taken from the pool. With
``SC_SOFT_MARK`` above ``SC_HIGH_MARK`` the high-water mark acts first, and a
decoder slot marked to stop ends at its next boundary even where the pool would
grant it another iteration.

Profiles
~~~~~~~~

Firmware writes a profile's shadow registers in any order and then writes
``PRF_COMMIT``, which copies the whole shadow to the active set in one cycle. A
grant takes the active set as it stands in its acceptance cycle. A commit whose
APB write completes in the same cycle as an acceptance takes effect from the
next cycle, so that grant sees the old profile. A grant therefore sees either
the old or the new profile, never a mixture. Reads return the shadow.

Code table
~~~~~~~~~~

The block has two code slots. Each holds ``M_b`` (4 to 12), ``N_b`` (``M_b + 1``
to 64), log2 ``Z`` (4 to log2 ``ZMAX``) and, for each of 12 rows and 64
columns, an enable bit and a shift. Firmware loads a slot with these commands:

1. ``CT_CMD`` open. The slot becomes invalid and open. Open is refused while
   the slot has a use, that is while a grant naming it is being checked or
   an accepted burst holds a use of it (see Grants). Opening an open slot is
   allowed.
2. ``CT_GEOM`` for the slot. Refused unless the slot is open. Any value is
   stored and the ranges are checked at commit.
3. For each row, the 64 columns into ``CT_ROW``, then ``CT_CMD`` write row with
   the slot and row number. Write row is refused unless the slot is open and
   the row is below 12. ``CT_ROW`` accepts writes at any time and keeps its
   contents after a write row.
4. ``CT_CMD`` commit. It is refused unless the slot is open, every row below
   ``M_b`` was written since the open, each such row has a weight from 2 to 24,
   no enabled column is at or above ``N_b``, every enabled shift is below ``Z``,
   and the geometry is in range. A refused commit leaves the slot open and
   invalid. A successful one closes it and makes it valid.

Every refused command, including a refused ``CT_GEOM`` write, sets
``pslverr``, increments ``CNT_CT_REFUSED`` and sets the code table refusal bit
of ``IRQ_STATUS``. A ``CT_CMD`` write with command 0 is an out-of-range write:
it sets ``pslverr`` and is not counted.

A ``CT_CMD`` command is decided two cycles before its APB write completes, and
the slot's new state holds from the next cycle. A grant accepted in the
decision cycle or earlier takes its use first, so an open of its code slot is
refused. A grant accepted one cycle before the write completes, or later, finds
the slot open and is rejected. A profile that names an invalid code slot
makes its grants be rejected.

Meeting requests
----------------

Where two requests meet on one resource, the outcome is as follows.

.. list-table::
   :header-rows: 1

   * - Requests
     - Outcome
   * - Profile commit and grant acceptance in the same cycle
     - The grant sees the old profile
   * - Code slot open and a grant acceptance that names the slot, same cycle
     - The grant takes its use, the open is refused
   * - Abort and the record beat of one of the burst's codewords, same cycle
     - The beat leaves, so the codeword counts as delivered
   * - Abort while a packet of the burst is on the output
     - The packet completes; the aborted records follow it
   * - ``FRAME_NEXT`` write and a frame start in the same cycle
     - The write arms the load for the next frame start
   * - Counter clear and a counter event in the same cycle
     - The clear applies first and the event is then counted, so the counter
       reads 1. The same holds for a per-ONU counter and its event.
   * - Counter read and a counter event in its first access cycle
     - The read returns the count without that event
   * - Record and miss of the same ONU in the same cycle
     - Both are counted
   * - Two grants with the same start position
     - The second is rejected while the first is still waiting (neither opened
       nor found late). After a first grant that was late at its acceptance, a
       second one accepted in the cycle in which ``grant_tready`` rises again
       is rejected, and one accepted later is taken and found late

Error cases
-----------

.. list-table::
   :header-rows: 1

   * - Case
     - Result
   * - Grant fails a check
     - No record. ``CNT_REJECT`` counts it and interrupt bit 0 is set in the
       cycle after its check ends, the first in which ``grant_tready`` can rise
       again
   * - Grant late
     - Aborted records for all its codewords, cause late
   * - No delimiter in the window
     - Aborted records, cause miss
   * - Next window opens before the payload ends
     - Aborted records for the undelivered codewords, cause collision
   * - A codeword starts while all eight ingest slots are busy
     - Aborted records for the undelivered codewords, cause overflow
   * - Unmapped APB address, read-only register written, value out of range
     - ``pslverr``, nothing changes
   * - Refused code table command
     - ``pslverr``, ``CNT_CT_REFUSED``, interrupt bit 5
