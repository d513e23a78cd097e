# Niihau-FEC

Niihau-FEC is the upstream burst receiver of one 50G-PON OLT port. The MAC
announces each burst with a grant, the receiver DSP delivers 144 soft bits per
cycle, and the block finds the burst's delimiter at any bit offset, cuts the
payload into codewords and decodes them with a quasi-cyclic LDPC decoder whose
code firmware loads at run time. Each granted codeword leaves on a 128-bit
AXI4-Stream as a status record followed by its information bits. Everything
runs on one 360 MHz clock.

```
soft bits --> correlator --> aligner --> ingest (8 slots) --> decoder (4 slots) --> reorder --> AXI4-Stream out
               ^                           ^     |              ^        ^             ^
grants ----> grant sequencer --------------+     +--> scheduler  code table            |
APB -------> registers and statistics <--------------------------------------------- records
```

## Features

- 144 soft bits of 4 bits per cycle, no stall, frame and word counting with a
  firmware-loaded frame number.
- A 128-entry burst table that queues grants ahead of time, with a snapshot of
  the profile and code at acceptance, acceptance checks, late grants, windows
  that close early when the next one opens, and aborts on miss, collision,
  late grant and ingest overflow.
- 144 Hamming-distance correlators on the sign bits for delimiters of up to
  64 bits with a per-profile threshold, and a barrel aligner.
- Codeword cut with puncturing, shortening, a shortened last codeword and
  padding, into eight single-port slot memories.
- Layered offset min-sum decoder for base graphs of up to 12 by 64 blocks and
  lifting sizes from 16 to `ZMAX`, four codewords interleaved, one block row
  per cycle, exact early stop.
- Two code slots loaded over APB with checks, so one code can be reloaded
  while the other decodes.
- An iteration scheduler with a floor, a cap, a credit pool shared by deficit
  round robin across ONUs, and soft and high-water marks on the ingest level
  that first stop extra iterations and then stop codewords early. It grants
  extra iterations one boundary ahead, so the decoder learns each codeword's
  last iteration in time to overlap the next load.
- A reorder buffer of descriptors and pages that delivers codewords in order
  within each burst while bursts overtake each other, with exactly one
  record per granted codeword, aborted ones included.
- APB4 registers, eight burst profiles with shadow registers, error counters
  and an interrupt.

The interface is specified in [doc/interface.rst](doc/interface.rst), the
design in [doc/design.rst](doc/design.rst), the review findings with their
fixes and tests in [doc/design_review.rst](doc/design_review.rst), and the
formal proofs in [doc/formal.rst](doc/formal.rst). Software sees
the block through [sw/nh_regs.h](sw/nh_regs.h).

## Layout

| Folder | Contents |
| --- | --- |
| `rtl/` | Verilog-2005 RTL, one folder per unit, file lists `rtl/nh_*.f`, bound checkers in `rtl/sva/`, simulation models of the memory macros in `rtl/macros/` |
| `dv/` | cocotb testbench: reference model `dv/model`, environment `dv/tb`, top-level tests `dv/tests`, unit testbenches `dv/units`, the team's codes in `dv/tests/cases`, mutants in `dv/mutants`, the coverage report and its exclusions in `dv/coverage_check` |
| `formal/` | Proof wrappers and runner for SymbiYosys |
| `doc/` | Specification, design description and design review |
| `syn/` | Flow configuration and constraints for the OpenROAD flow on ASAP7 |
| `sw/` | C register header |

## Running

The CI entry point is `bash .ci/run`. It checks the tools, creates a Python
environment in `build/venv` and runs `make test` with `make lint`, `make elab`
and `make formal` beside it, then `make coverage` and `make mutants`. On a
single core it leaves out the mutants and prints that it did.

Single tests take the knobs of the Makefile, for example

```
make test TESTS=test_burst_mix ZMAX=64 SEED=11
make test TESTS=test_noisy_onu ONUS=32 NOISY=4 SEED=3
```

The first top-level test of a tree builds the simulation model of `nh_top`,
and later runs reuse it while the RTL and the build command are unchanged.
The decoder's column slice and check-node group are compiled once per `ZMAX`
as libraries that every model links, so their code is not repeated for each
of the 64 instances. `make test` builds the top and the unit testbenches side
by side as far as memory allows, and runs every test in its own simulator
process, as many at a time as there are cores (`JOBS` overrides this).

| Target | What it runs |
| --- | --- |
| `lint` | Verilator `-Wall` and slang on the whole top with its bound checkers, at `ZMAX` 64 and 256 |
| `test` | TLM self-check, model self-tests, the top-level tests at `ZMAX=64`, and the correlator, decoder, scheduler and per-ONU counter unit testbenches |
| `formal` | SymbiYosys proofs at small sizes: reorder order, single owners and progress, ingest slot ownership and order, burst table entries and aborts, counter saturation (see `doc/formal.rst`); `formal-faults` plants a fault for each and expects every proof to fail |
| `coverage` | The CI list again on models built with Verilator line coverage, merged, against 90 % of lines and branches, with every cover point of the test plan (exclusions in `dv/coverage_check/exclusions.csv`, each with its reason) |
| `mutants` | Every row of the mutant table (deliberate test bugs), each built once at `ZMAX=64` from the objects of the unmutated model, then the equivalence proofs (see `dv/mutants/README.rst`) |
| `equiv` | The equivalence proofs of the mutant rows that no test can catch, on their own |
| `elab` | Yosys reads the whole design and fails on latches, loops, undriven and multiply driven nets |
| `test TESTS=test_shortening_sweep_full` | The shortening sweep over every RAM offset, outside the CI list for its length |
| `target1`, `target2` | Targets 1 and 2 at `TARGET_ZMAX` (256 unless set) with 200 and 128 bursts |
| `forced-stops-256` | The two forced-stop tests at `ZMAX=256` with full-size codewords |
| `checker-faults` | Planted faults (deliberate test bugs) in copies of the decoder and scheduler, each of which must fire a named assertion of their bound checkers |
| `test-co`, `test-dc`, `test-sc`, `test-rg` | One unit testbench |
| `equiv-col COL_REV=<rev>`, `equiv-dc-links` | The column slice, or the decoder's wiring, proved equal to an earlier revision after a rewrite |
| `delineation` | Target 4 on the correlator unit, 10,000 bursts and 10,000 noise-only windows |
| `accuracy` | Target 3 on the reference model |
| `synth-units` | Each unit and decoder sub-unit at `ZMAX=64` through synthesis and timing at the slow corner |
| `synth` | Every distinct module of the full-size design once at `ZMAX=256`, then the decoder and the top over black-box timing models |

## Results

| Figure | Value | Make target |
| --- | --- | --- |
| Delimiter misses at sign-bit error rate 1e-2 (target 4: at most 10 in 10,000) | 0 in 10,000 bursts (64-bit delimiter, `max_err` 8, 4-word window) | `make delineation SEED=4` |
| False locks in noise-only windows (target 4: none in 10,000) | 0 in 10,000 | `make delineation SEED=4` |
| Fixed point against floating normalized min-sum at FER 1e-2 (target 3: within 0.25 dB) | 0.117 dB (3.048 against 2.931 dB Eb/N0, rate-0.81 code at `Z = 256`, 20,000 codewords per point, 16 iterations) | `make accuracy` |
| Tests in the CI list | 55 passed, 0 failed, 5 known failures (listed below) at seed 1: TLM self-check, model self-tests, 52 top-level tests, the correlator, decoder, scheduler and per-ONU counter unit testbenches and two decoder turnaround measurements | `make test` |
| Target 1, line rate at minimum guard, a quarter of the bursts short, 3.15 dB, sink always ready (target: no codeword dropped or stopped by the high-water mark at `ZMAX=256`) | 1,140 codewords in 200 bursts (53 short), none dropped, none stopped, 7.32 iterations on average, 2 failed at the cap | `make target1` |
| Target 2, 4 noisy ONUs of 32 at 2.0 dB, quiet ones at 3.15 dB, line at 0.965 words per cycle (target: quiet codewords bit-exact and within 1,500 cycles at `ZMAX=256`) | 496 of 496 quiet codewords match their isolated decode, at most 903 cycles (mean 642) from the last coded bit to the last beat | `make target2` |
| Decoder slot turnaround at 8 iterations on the 12-row code (plan: 20 cycles, 101 cycles per floor codeword) | 20 cycles (24 once in 36), 101.0 cycles per floor codeword, when the last iteration is announced, as the scheduler does for codewords that end at the floor, the cap or a refused grant. 24 cycles (28 once), 102.0, when the stop is decided at the boundary, as for converged codewords and forced stops | `make test TESTS="dc_turnaround dc_turnaround_decided"` |
| Forced stops, 987-bit codewords at `Z = 16` (specification: no overflow while four consecutive codewords start at least 72 cycles apart) | no overflow at one codeword every 30 cycles (34 codewords stopped below the floor), and none at 75 cycles for four. Above the limit, at 7.4 cycles per codeword, 6 bursts aborted on overflow and counted | `make test TESTS="test_high_water_no_overflow test_overflow_above_capacity"` |
| Forced stops at full size, `Z = 256` codewords of the 12-row code at the full line rate | no overflow: 2-codeword bursts at 30 cycles per codeword (closest four 88 cycles apart), 3,400-bit codewords that do not converge with four consecutive ones 74 cycles apart, and the shortest codewords 65 cycles apart | `make forced-stops-256` |
| Short two-codeword bursts at minimum guard, `ZMAX=64` at a quarter of the line rate | 5.69 iterations on average, 3 codewords stopped below the floor, no overflow | `make test TESTS=test_short_burst_stress` |
| RTL coverage over the CI list (target: 90 % of lines and branches) | 100 % of lines (2,429) and branches (846) that remain after the exclusions: checker files, macro models and library wrappers, and 12 lines each with its reason (four state defaults, the ingest overrun guards, paths of a codeword under one word, the scheduler's boundary while loading). All 10 cover points of the test plan with every bin, and the checkers' cover properties | `make coverage` |
| Formal proofs | 9 of 9 pass: ingest slots, burst table and counters unbounded; reorder order and owners bounded to 18 cycles, its progress bound to 30, code slot uses to 40; 3 cover runs reached. 7 of 7 planted faults caught | `make formal`, `make formal-faults` |
| Decoder and scheduler checkers against planted faults | 18 of 19 faults stopped by an assertion of the bound checkers (4 of them by another assertion than the one aimed at), 1 missed, 438 s with 3 jobs | `make checker-faults` |
| Mutants (30 rows, deliberate test bugs) | 23 killed, 7 proved equivalent, 0 waived, 0 not counted, 702 s on a clean clone with 8 cores | `make mutants` |
| Equivalence proofs of 7 mutant rows from reset | 7 proved, the control row refuted, 117 s | `make equiv` |
| Build of the `nh_top` simulation model at `ZMAX=64` (figure: under 5 minutes on 8 cores) | 127 s on a clean clone with 8 cores (verilate 51, C++ 50) after the two decoder libraries (28 and 49 s). At `ZMAX=256` about 5 minutes and 1.2 GB | `make test` in `bash .ci/run`, `make target1` |
| `bash .ci/run` on a clean clone with an empty HOME | 32 minutes with 8 cores, exit 0: `make test` 354 s with `make lint` (754 s) and `make elab` (257 s) beside it, then `make formal` 154 s, `make coverage` 307 s and `make mutants` 702 s | |

Synthesis at `ZMAX=256` with the stock flow on ASAP7, before placement
(ideal clocks, no buffering, no wire load, 972 ps assumed on each unit's
ports), each distinct module once, with both corners, as `make synth` runs it.
Ingest maps its assembly engine once and is timed over the engine's model, as
the decoder is over its parts and the top over the units' models. The whole
design is 13.2 million cells, of which the decoder is 11.7 million against the
plan's 4.5 million, almost all of it the 64 column slices.

| Module | Instances | Cells | Cells in all | Flops | Macros | Setup slack WC (ps) | Hold slack BC (ps) |
| --- | --- | --- | --- | --- | --- | --- | --- |
| `nh_top` (paths between units) | 1 | 1,867 | 1,867 | 580 | 0 | +1,109 (`nh_dc` to `nh_sc`) | -52.3 |
| `nh_dc_col` | 64 | 139,638 | 8,936,832 | 14,413 | 0 | +432 | -19.2 |
| `nh_dc_cng` | 32 | 71,646 | 2,292,672 | 1,128 | 0 | +468 | -13.3 |
| `nh_dc_msg` | 1 | 78,821 | 78,821 | 20,518 | 164 | +29 | -42.8 |
| `nh_dc_load` | 1 | 196,025 | 196,025 | 4,241 | 0 | +1,117 | -17.6 |
| `nh_dc_unload` | 1 | 130,911 | 130,911 | 3,190 | 0 | +978 | -16.5 |
| `nh_dc_ctl` | 1 | 17,244 | 17,244 | 4,412 | 0 | +130 | -19.2 |
| `nh_dc` (its own logic over the parts' models) | 1 | 11 | 11 | 0 | 0 | +296 | -17.9 |
| `nh_ig_asm` | 4 | 270,932 | 1,083,728 | 23,346 | 0 | +12 | -17.9 |
| `nh_ig` (its own logic over the engine's model) | 1 | 178,863 | 178,863 | 7,561 | 128 | +287 | -20.0 |
| `nh_co` | 1 | 100,681 | 100,681 | 7,094 | 0 | +1,209 | -20.0 |
| `nh_gs` | 1 | 64,423 | 64,423 | 10,720 | 1 | +480 | -52.0 |
| `nh_ro` | 1 | 79,262 | 79,262 | 14,050 | 4 | +502 | -60.0 |
| `nh_rg` | 1 | 27,740 | 27,740 | 4,800 | 1 | +1,165 | -31.8 |
| `nh_ct` | 1 | 7,679 | 7,679 | 1,201 | 13 | +1,435 | -60.0 |
| `nh_sc` | 1 | 4,029 | 4,029 | 221 | 0 | +124 | -20.0 |

Every module and every path between units meets setup at both corners. The
worst paths between units after `nh_dc` to `nh_sc` are `nh_rg` to `nh_sc`
(+1,121 ps), `nh_gs` to `nh_ct` (+1,126) and `nh_dc` to `nh_ig` (+1,128).
`nh_dc_msg`'s worst path ends at `bank_read`, which only the checker uses.
Hold is negative before placement wherever a port or flop drives a flop or
macro directly, by 13 to 60 ps, against 40 ps of minimum input delay, 50 ps of
clock uncertainty and the macros' 50 ps hold time, and is left to the layout
flow's repair. `nh_dc` and `nh_top` were timed over the models of the column
slice and scheduler as they were before this version's changes to both, and
the burst table's held-tag mask in `nh_gs` was added after the run.

## Known issues

| Issue | Reason or figure |
| --- | --- |
| CI on 2 cores | A tree of this version before its last few changes took 87 minutes under `taskset -c 0,1`, on a machine shared with other jobs: `make test` 31 minutes with `make lint` (36) and `make elab` beside it, `make coverage` 18, `make mutants` 37. Its proofs ran beside lint and the tests then, and two of them passed their wall-clock limit, so the proofs now run on their own after the tests. The final tree has not been run on 2 cores. Inside the 120-minute limit, but far over the 30-minute aim, and with 8 cores the run is 32 minutes |
| A collision in the padding of a delivered burst | The burst table entry is freed when the burst's last record leaves, while the line may still carry the burst's padding. A collision that lands there is dropped, so `CNT_COLLISION` misses it (`test_abort_after_delivery`, 5 of 8 counted, a listed failing test). Worse, if a later grant has taken the freed tag meanwhile, the collision lands on the new burst and reorder releases an entry that is not allocated (`test_tag_reuse_after_delivery`, a listed failing test), so one burst's abort reaches another. A fix that keeps the entries of the line's recent bursts out of the free search passed that test, but it broke the burst table's proofs (a held entry can leave the offered set during an acceptance, which the proof's free mask allowed), so it is not in this tree |
| Per-ONU miss counts under a miss storm | Misses on consecutive words at full rate push per-ONU counter updates faster than the queue of 16 drains at one update every two cycles, so updates are lost and `ONU_MISS` falls short (`test_miss_storm_counters`, a listed failing test). The specification's statement that the queue is far above the record rate holds for records, not for misses |
| Decoder slot turnaround after a stop decided at the boundary is 24 cycles against the planned 20 | The scheduler announces the last iteration of every codeword that ends at the floor, the cap or a refused grant, and those get 20 cycles, except one pair in 36 that gets 24 when a slot stops within about 20 cycles of another and its load or unload waits (`dc_turnaround`, a listed failing test). Converged codewords and forced stops are decided at the boundary and cost 24 (`dc_turnaround_decided`, a listed failing test) |
| The forced-stop limit is run outside CI at full size | `make forced-stops-256` runs the forced-stop tests at `ZMAX=256` with `Z = 256` codewords: no overflow with four consecutive codewords 74 cycles apart, nor at 65 cycles, the closest the line brings the shortest codewords at that size, so the specification's rate above which overflow always follows is checked only at `ZMAX=64` in CI. The limit itself comes from the design's figures and a cycle model that is not in the tree. Found by reasoning and not run: if the decoder delays a load, a mark can land on a slot that did not need it, so one codeword stops earlier than needed (no overflow follows) |
| The decoder is 2.6 times the planned size | About 11.7 million cells at `ZMAX=256` against 4.5 million (`make syn-model-nh_dc_col-256` and the other decoder parts). The column slice is 139,638 cells, of which the posterior flops with their hold selects (ASAP7 has no enable flop, and the flow does not use its clock gate) and the per-entry subtract and add dominate. A rewrite of the slice's selects, rotator and adders took 6.5 % off at 256 and 17 % at 64 |
| Synthesis is before placement and partly dated | Figures are before placement, with negative hold everywhere a port or flop drives a flop or macro directly. `nh_dc` and `nh_top` were timed over the earlier column slice and scheduler, and `nh_gs` was not run again after its held-tag mask. The control unit's `p1_slot` drives the 64 column slices unbuffered (fanout 65, 3.3 ns slew) and needs buffering at placement. `make synth` from a clean tree takes about 2.5 hours one job at a time, most of it the ingest engine's timing models (28 minutes per corner) |
| Ingest grew by three quarters | Four assembly engines, each with its own rotators, take `nh_ig` from 242,623 to 423,811 cells at `ZMAX=64` (`make synth-units`) and to 1.26 million at `ZMAX=256`. Sharing the rotators per cut segment is not built |
| Lint at full size takes minutes | `make lint-verilator-256` takes about 6 minutes and 5.4 GB, spent in Verilator's optimization of the whole flattened design. `-fno-dfg` halves it but brings UNOPTFLAT warnings in other units, so it is not used. Models that link the decoder libraries print UNOPTFLAT warnings, because a library's wrapper makes every output depend on every input. Building one side without the library did not finish in 15 minutes at 3.5 GB |
| The equivalence proofs are not run through eqy or mcy | Each proof is a SymbiYosys run (`abc` signal correspondence and `pdr`) on a Yosys miter of the whole module from reset, because eqy's partitioned proof cannot hold a reset-value fault in the partition of the mutated register. M29's proof is undecided after 400 s at `ZMAX=64` and is proved at 16, a size no build ships. The proofs tie off x bits of out-of-range selects as 0 in both copies, and two rows (M03, M30) rely on a rule about a neighbouring module's output that is proved on that module |
| Assertion changes | The decoder can withdraw a free slot in the cycle of the scheduler's load pulse while four unloads wait (the fix of D2), and the load still lands. The decoder's and the scheduler's checkers now check the slot against the decision cycle (row D4) |
| Assumptions of the abort tests | The specification gives no time from an abort to the output, so `test_abort_stages` expects a record first shown more than 16 cycles after the abort to be aborted. Only collisions can be timed into a chosen stage from the ports |
| Not checked by a test | Saturation of `ONU_FAILED` and `ONU_MISS`, which count by one and would need 2^32 updates (`ONU_CORR` saturates in `make test-rg`, and the global counters are proved in `make formal`) |
| Checker weaknesses | In `make checker-faults` a scheduler fault that issues admissions in back-to-back cycles is not caught: the second command is dropped at the head check, so nothing is seen at the ports, and it is not proved equivalent. Several scheduler properties take the design's own terms (`high_water`, `bnd_grant`, `soft_ok_q`, `drr_win`) as inputs, so a fault in how those are computed passes the checker and only the scheduler testbench's rule checker sees it. The decoder unit test `test_abort_train_unload_queue` does not reach its crowded queue at `ZMAX=16` and runs at 64 only |
| Formal proofs are shallow in reorder | `ro_flow` is bounded to 18 cycles and sees about two codewords per burst; run time grows steeply beyond. `gs_uses` reaches about one accepted grant. Some assumptions of the proof environments are not in the specification: a descriptor is loaded at least 2 cycles after admission, at most 2 pages per codeword at the reduced size, a fixed codeword count per tag. Not proved at all: the cut and assembly in ingest, the correlator, the decoder, the scheduler, the code table and the per-ONU counters |
| Coverage limits | The report excludes, each with its reason in `dv/coverage_check/exclusions.csv`, four state-register defaults, the ingest overrun guards (bounded by the design description's enumeration of five write-queue entries, which was not run again), the paths of a non-last codeword shorter than one word (acceptance refuses it), and the scheduler's boundary of a slot still counted as loading (the fastest legal code reaches its first boundary 24 cycles after the load command, against the 20-cycle load timer). Toggle and expression coverage are not collected, code that elaborates only at other `ZMAX` values is not measured, and the case of high water while noisy codewords hold all four decoder slots has no cover point |
| Layout | `make pnr` is not built |
