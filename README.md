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
  late grant and ingest overflow. An entry is reused only after reorder has
  delivered the burst's last record and the line can no longer name it, so a
  collision in a delivered burst's padding is counted and aborts nothing.
- 144 Hamming-distance correlators on the sign bits for delimiters of up to
  64 bits with a per-profile threshold, and a barrel aligner.
- Codeword cut with puncturing, shortening, a shortened last codeword and
  padding. Four run sources place the cut into eight slot memories as whole
  64-position tiles, one macro column each, with no write queue.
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
  and an interrupt. Per-ONU counters of corrected bits, failed codewords and
  delimiter misses take one event per counter in every cycle, with APB reads
  and clears in between, and an iteration histogram counts every record.

The interface is specified in [doc/interface.rst](doc/interface.rst), the
design in [doc/design.rst](doc/design.rst), the review findings with their
fixes and tests in [doc/design_review.rst](doc/design_review.rst), and the
formal proofs in [doc/formal.rst](doc/formal.rst). Software sees
the block through [sw/nh_regs.h](sw/nh_regs.h).

## Layout

| Folder | Contents |
| --- | --- |
| `rtl/` | Verilog-2005 RTL, one folder per unit, file lists `rtl/nh_*.f`, bound checkers in `rtl/sva/`, simulation models of the memory macros in `rtl/macros/` |
| `dv/` | cocotb testbench: reference model `dv/model`, environment `dv/tb`, top-level tests `dv/tests`, unit testbenches and the ingest sweep `dv/units`, the team's codes in `dv/tests/cases`, mutants in `dv/mutants`, the coverage report and its exclusions in `dv/coverage_check`, the gate-level harness `dv/gl` |
| `formal/` | Proof wrappers and runner for SymbiYosys |
| `doc/` | Specification, design description and design review |
| `syn/` | Flow configuration, constraints, corner and layout reports for the OpenROAD flow on ASAP7 |
| `sw/` | C register header |

## Running

The CI entry point is `bash .ci/run`. It checks the tools, creates a Python
environment in `build/venv` and runs `make test`, with `make lint` and
then `make elab` beside everything that follows. The test models are built with
line coverage, so the one test run also leaves the coverage data, and
`make coverage` then only merges and checks it, beside `make formal`.
`make mutants` runs last and starts from the test run's models. On a single
core it leaves out the mutants and prints that it did.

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
`make test COVER=0` builds the models without coverage.

| Target | What it runs |
| --- | --- |
| `lint` | Verilator `-Wall` and slang on the whole top with its bound checkers, at `ZMAX` 64 and 256 |
| `test` | TLM self-check, model self-tests, the top-level tests at `ZMAX=64`, and the correlator, decoder, scheduler and per-ONU counter unit testbenches |
| `formal` | SymbiYosys proofs at small sizes (see `doc/formal.rst`); `formal-faults` plants a fault for each and expects every proof to fail |
| `coverage` | Merges the coverage data of the last `make test` run of the CI list and checks it against 90 % of lines and branches, with every cover point of the test plan (exclusions in `dv/coverage_check/exclusions.csv`, each with its reason) |
| `mutants` | Every row of the mutant table (deliberate test bugs), each built once at `ZMAX=64` from the objects of the test run's model. A row that `make equiv` proves equivalent is listed as equivalent and not simulated (see `dv/mutants/README.rst`) |
| `equiv` | The equivalence proofs of the mutant rows that no test can catch, outside CI |
| `elab` | Yosys reads the whole design and fails on latches, loops, undriven and multiply driven nets |
| `ingest-sweep` | The ingest write path over every geometry class on a cycle model, then three deliberate faults of that model, each of which the sweep must catch |
| `test TESTS=test_shortening_sweep_full` | The shortening sweep over every RAM offset, outside the CI list for its length |
| `operating-point` | The Eb/N0 of target 1, from isolated decodes of the burst mix on the fixed-point model |
| `target1`, `target2` | Targets 1 and 2 at `TARGET_ZMAX` (256 unless set) with 200 and 128 bursts |
| `forced-stops-256` | The three forced-stop tests at `ZMAX=256` with full-size codewords |
| `delivery-rate` | The line-rate delivery test at `ZMAX` 128 and 256 with `Z = ZMAX` codewords, 600 of them unless `DELIVERY_CODEWORDS` is set |
| `checker-faults` | Planted faults (deliberate test bugs) in copies of the decoder and scheduler, each of which must fire a named assertion of their bound checkers |
| `test-co`, `test-dc`, `test-sc`, `test-rg` | One unit testbench |
| `equiv-col COL_REV=<rev>`, `equiv-dc-links` | The column slice, or the decoder's wiring, proved equal to an earlier revision after a rewrite |
| `delineation` | Target 4 on the correlator unit, 10,000 bursts and 10,000 noise-only windows |
| `accuracy` | Target 3 on the reference model |
| `synth-units` | Each unit and decoder and ingest part at `ZMAX=64` through synthesis and timing at both corners |
| `synth` | Every distinct module of the full-size design once at `ZMAX=256`, then the decoder, ingest and the top over black-box timing models |
| `syn-reset` | `nh_top` at `ZMAX=64` with its units as black boxes, and the timing of its reset release registers at both corners |
| `pnr`, `pnr-<module>` | Each distinct module at `ZMAX=64` through the OpenROAD flow to a routed layout, then one line per module from the flow's reports (`syn/nh_pnr_report.py`) |
| `gl-netlists`, `gl-reset`, `gl-test`, `gl-test-<group>` | The units, decoder parts and ingest parts synthesized once each at `ZMAX=64`, and the top built from those netlists and the RTL above them: the reset check from X in Icarus with every netlist in, and `test_burst_mix` in Verilator with one group of netlists at a time (`decoder`, `line`, `output`, `ingest`, `ingest-write`) |

## Results

| Figure | Value | Make target |
| --- | --- | --- |
| Delimiter misses at sign-bit error rate 1e-2 (target 4: at most 10 in 10,000) | 0 in 10,000 bursts (64-bit delimiter, `max_err` 8, 4-word window), on an earlier tree with the same correlator | `make delineation SEED=4` |
| False locks in noise-only windows (target 4: none in 10,000) | 0 in 10,000, on the same earlier tree | `make delineation SEED=4` |
| Fixed point against floating normalized min-sum at FER 1e-2 (target 3: within 0.25 dB) | 0.117 dB (3.048 against 2.931 dB Eb/N0, rate-0.81 code at `Z = 256`, 20,000 codewords per point, 16 iterations) | `make accuracy` |
| Tests in the CI list | 64 passed, 0 failed, 2 known failures (listed below) at seed 1: TLM self-check, model self-tests, 56 top-level tests, the correlator, decoder, scheduler and per-ONU counter unit testbenches, and the decodes of the two decoder turnaround runs, whose turnaround figures are the two known failures | `make test` |
| Target 1 operating point: the Eb/N0 at which the burst mix, each codeword decoded on its own, averages the most iterations without going above 8 | 3.10 dB at `Z = 256` (8.69, 7.88 and 7.28 iterations at 3.05, 3.10 and 3.15 dB over 1,000 bursts) | `make operating-point` |
| Target 1, line rate at minimum guard, a quarter of the bursts short, 3.10 dB, sink always ready (target: no codeword dropped or stopped by the high-water mark, at up to 8 iterations on average, at `ZMAX=256`) | 1,140 codewords in 200 bursts (53 short), none dropped, none stopped, 7.88 iterations on average (7.91 when each is decoded on its own), 30 failed | `make target1` |
| Target 2, 4 noisy ONUs of 32 at 2.0 dB, quiet ones at 3.15 dB, line at 0.965 words per cycle (target: quiet codewords bit-exact and within 1,500 cycles at `ZMAX=256`) | 496 of 496 quiet codewords match their isolated decode, at most 903 cycles (mean 642) from the last coded bit to the last beat | `make target2` |
| Decoder slot turnaround at 8 iterations on the 12-row code (plan: 20 cycles, 101 cycles per floor codeword) | 20 cycles (24 once in 36), 101.0 cycles per floor codeword, when the last iteration is announced, as the scheduler does for codewords that end at the floor, the cap or a refused grant. 24 cycles (28 once), 102.0, when the stop is decided at the boundary, as for converged codewords and forced stops | `make test TESTS="dc_turnaround dc_turnaround_decided"` |
| Forced stops, 987-bit codewords at `Z = 16` (specification: no overflow while four consecutive codewords start at least 72 cycles apart) | no overflow at one codeword every 30 cycles, and none at 75 cycles for four. Above the limit, at 7.4 cycles per codeword, bursts are aborted on overflow and counted | `make test TESTS="test_high_water_no_overflow test_overflow_above_capacity"` |
| Forced stops at full size, `Z = 256` codewords of the 12-row code at the full line rate, and a 64-column code at `Z = 256` | the two overflow tests pass with no overflow, and `test_sched_stop_per_lift` stops exactly one codeword below the floor for each codeword that lifts the ingest level to the high-water mark, 8 of 8 over its eight spacings | `make forced-stops-256` |
| Delivery at the full line rate: full codewords of the 64-column code at minimum guard, each converging in its first iteration, sink always ready (specification: the beats of a packet leave in consecutive cycles; target 1: no codeword dropped) | At `ZMAX=64`, 131 codewords in 15 bursts at seed 1: none aborted, no gap inside a packet, decoded records 29.6 cycles apart while the line runs, as the codewords start (3,537 beats in 3,876 cycles). At `ZMAX` 128 and 256 with `Z = ZMAX`, 601 codewords each: none aborted, no gap, records 59.1 and 118.1 cycles apart, as the codewords start. 7.1 minutes on two cores for both | `make test TESTS=test_line_rate_delivery`, `make delivery-rate` |
| Ingest write path over every geometry class at `ZMAX=64` (a cycle model of the cut and the four run sources) | 194,878 geometries, every transmitted position written exactly once, no slot fed by two sources in a cycle; each of 3 deliberate faults of the model caught | `make ingest-sweep` |
| Shortening sweep over every RAM offset at the top level | passes | `make test TESTS=test_shortening_sweep_full` |
| RTL coverage over the CI list (target: 90 % of lines and branches) | 100 % of lines (2,340) and branches (820) that remain after the exclusions: checker files, macro models and library wrappers, and 6 lines each with its reason (four state defaults and the paths of a codeword under one word). All 11 cover points of the test plan with every bin, the high-water case with noisy codewords in all four decoder slots among them, and the checkers' cover properties | `make coverage` |
| Formal proofs | 17 of 17 runs pass, 224 s on 2 cores in the CI run below: the proofs of ingest slots, the burst table (with the naming of free entries), the global counters and the per-ONU counters unbounded; reorder order and owners bounded to 18 cycles, its progress to 30, code slot uses in the sequencer to 40, decoder slot control and message banks to 30, the decoder's push budget and held codewords on 4-row codes to 56, the scheduler to 24, code table uses to 30; 6 cover runs reached. 27 of 27 planted faults caught | `make formal`, `make formal-faults` |
| Decoder and scheduler checkers against planted faults | 18 of 19 faults stopped by an assertion of the bound checkers, 1 missed, on the tree before the scheduler checker was rewritten on ports. Its 12 scheduler faults again after the rewrite: 11 caught, the same one missed | `make checker-faults` |
| Mutants (30 rows, deliberate test bugs) | 22 killed, 7 proved equivalent and not simulated, 1 survivor waived with its reason (M33, listed below), 0 not counted, 353 s on 2 cores in the CI run below. M01, M12, M13, M14 and M19 stop the line, and each runs a shorter test that ends on its cycle watchdog | `make mutants` |
| Equivalence proofs of 7 mutant rows from reset | 7 proved, the control row refuted, 91 s | `make equiv` |
| Gate-level reset from X in Icarus, every unit, decoder part and ingest engine as its netlist at `ZMAX=64` (the 15 netlists below, column slices, check-node groups, `nh_dc` and `nh_top` at RTL), on this tree | 0 unknown control outputs in the 32 cycles after reset. 9.5 minutes on two cores (8.1 GB), with eight of the netlists made again first | `make gl-reset` |
| Gate-level netlists at `ZMAX=64` on this tree | `nh_dc_msg` 19,822 cells, `nh_dc_load` 28,074, `nh_dc_unload` 35,068, `nh_dc_ctl` 16,151, `nh_co` 100,764, `nh_gs` 66,674, `nh_ro` 70,960 (with 8 `fakeregfile_128x64`), `nh_rg` 43,127, `nh_ct` 7,586, `nh_sc` 3,965, `nh_ig` 18,122, `nh_ig_place` 18,599, `nh_ig_write` 43,222, `nh_ig_open` 27,649 and `nh_ig_rd` 22,227, 522,010 in all with each module counted once. All 15 were made in about 5 minutes with four jobs on four cores, the longest being `nh_co` at 3.9 minutes | `make gl-netlists` |
| `test_burst_mix` with the decoder parts in gates (`nh_dc_msg`, `nh_dc_load`, `nh_dc_unload`, `nh_dc_ctl`, 99,115 cells), the column slices and check-node groups at RTL, on this tree | passes at seed 1: 40 bursts, 79 records, 78 decoded and 1 aborted, each matched against the model. The model builds in 417 s on two cores (2.1 GB) and the test runs in 8 s | `make gl-test-decoder` |
| `test_burst_mix` with `nh_ig` and its four `nh_ig_place` in gates (92,518 cells), the rest at RTL, on this tree | passes at seed 1: 40 bursts, 79 records, 78 decoded and 1 aborted, each matched against the model. The model builds in 250 s on two cores (1.6 GB) and the test runs in 6 s | `make gl-test-ingest` |
| `test_burst_mix` with `nh_co` and `nh_gs` in gates (167,438 cells), the rest at RTL, on this tree | passes at seed 1: 40 bursts, 79 records, 78 decoded and 1 aborted, each matched against the model. The model builds in 480 s on two cores (3.5 GB) and the test runs in 6 s | `make gl-test-line` |
| `test_burst_mix` with `nh_ro`, `nh_rg`, `nh_ct` and `nh_sc` in gates (125,638 cells), the rest at RTL, on this tree | passes at seed 1: 40 bursts, 79 records, 78 decoded and 1 aborted, each matched against the model. The model builds in 341 s on two cores and the test runs in 7 s | `make gl-test-output` |
| `bash .ci/run` on a clean clone with an empty HOME, under `taskset -c 2,3` | 28.2 minutes (1,689 s), exit 0, with the machine's other cores running a layout and gate-level simulations: `make test` 1,095 s with `make lint` (866 s) and then `make elab` (129 s) beside it, then `make formal` 224 s beside `make coverage` 2 s, then `make mutants` 353 s. The top-level model took 365 s to build. Lint at `ZMAX=256` took the most memory (7.3 GB) when last measured, on an earlier tree | |

Synthesis at `ZMAX=256` with the stock flow on ASAP7, before placement
(ideal clocks, no buffering, no wire load, 972 ps assumed on each unit's
ports), each distinct module once, with both corners, as `make synth` runs it.
Ingest, the decoder and the top are timed over the models of their parts. The
table is the last full `make synth` run, before the ingest, burst table,
per-ONU counter and reorder page memory changes, so its ingest rows give the
assembly engines that the tile writes replaced. The whole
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

Every module and every path between units met setup at both corners in that
run. The worst paths between units after `nh_dc` to `nh_sc` were `nh_rg` to
`nh_sc` (+1,121 ps), `nh_gs` to `nh_ct` (+1,126) and `nh_dc` to `nh_ig`
(+1,128). `nh_dc_msg`'s worst path ends at `bank_read`, which only the checker
uses. Hold is negative before placement wherever a port or flop drives a flop
or macro directly, by 13 to 60 ps, against 40 ps of minimum input delay, 50 ps
of clock uncertainty and the macros' 50 ps hold time, and is left to the
layout flow's repair.

Ingest before and after the tile write path, before placement, as
`make synth-units` (`ZMAX=64`) and `make syn-nh_ig-256` (the ingest part of
`make synth`) map it, with its parts as black boxes of `nh_ig` and each part
mapped once. The figures of the assembly engines are those of the previous
synthesis runs.

| Ingest | Cells | Flops | Macros | Worst setup slack WC (ps) |
| --- | --- | --- | --- | --- |
| `ZMAX=64`, assembly engines | 423,811 | not measured | 32 | not measured |
| `ZMAX=64`, tile writes: `nh_ig` 18,115, `nh_ig_place` 4 × 18,599, `nh_ig_write` 43,222, `nh_ig_open` 27,649, `nh_ig_rd` 22,227 | 185,609 | 13,873 | 32 | +377 (`nh_ig_write`) |
| `ZMAX=256`, assembly engines: `nh_ig` 178,863, `nh_ig_asm` 4 × 270,932 | 1,262,591 | 100,945 | 128 | +12 (`nh_ig_asm`) |
| `ZMAX=256`, tile writes: `nh_ig` 18,243, `nh_ig_place` 4 × 18,847, `nh_ig_write` 119,669, `nh_ig_open` 27,855, `nh_ig_rd` 82,673 | 323,828 | 16,999 | 128 | +294 (`nh_ig_write`); `nh_ig`'s own logic not timed, its timing run was killed for memory |

The burst table's and the per-ONU counters' changes were mapped at
`ZMAX=64` (`make syn-unit-nh_gs-64`, `make syn-unit-nh_rg-64`): `nh_gs` is 66,674 cells and 10,977 flops with +231 ps of
setup slack, and `nh_rg` 43,127 cells, 7,047 flops and 36 macros with
+1,149 ps. The table above gives both as they were before.

Layout at `ZMAX=64` with the stock flow on ASAP7, one module at a time, 360
MHz at both corners, as `make pnr` runs it (`syn/nh_pnr_report.py` reads the
figures). Ports are timed against the clock as it reaches the block's
registers, because each port meets a register of a neighbouring unit at the
same depth of the clock tree. Every input is driven by a `BUFx2` cell. Every
output drives 100 um of wire and four `BUFx2` inputs, or one input per
instance that reads it at the level above for the broadcast ports (the
decoder control's slot and stage ports into the 64 column slices, for
example). An output must hold until 40 ps after the clock, which is the hold
that its neighbour's input is credited with. `rst_n` stands for the unit's
release register, and each run times recovery and removal from it against the
port's input delay. The check-node group (about 72,000 cells) is past what one
run routes here, so its check node runs on its own. The correlator holds nine
copies of one 16-lane group (`nh_co_group`, 9,005 cells before placement in
`make syn-unit-nh_co_group-64`), and the group runs in its place. Only the
modules below have been through the whole flow with these constraints. Each
has 0 router DRC violations, 0 unrouted nets and no port without drive or
load. All ran on this tree, on two threads, and on four for the reorder
modules. The flow's macro placer places the page memory's 8 macros.

| Module | Cells | Area (um2) | Setup WC / BC (ps) | Hold WC / BC (ps) | Recovery WC / BC (ps) | Removal WC / BC (ps) | Run time, peak memory |
| --- | --- | --- | --- | --- | --- | --- | --- |
| `nh_dc_col` | 33,951 | 4,538.8 | +66.8 / +460.7 | +36.7 / +1.8 | +1,499.2 / +1,642.5 | +80.7 / +22.6 | 79 min, 10.3 GB |
| `nh_dc_ctl` | 21,882 | 3,146.9 | +53.6 / +440.4 | +39.3 / +10.6 | +1,219.8 / +1,489.0 | +80.4 / +33.3 | 36 min, 6.7 GB |
| `nh_dc_cnode` | 10,675 | 1,053.9 | +159.5 / +484.4 | +81.8 / +25.3 | no reset | no reset | 16 min, 3.7 GB |
| `nh_sc` | 4,138 | 459.3 | +67.5 / +557.4 | +36.3 / +7.4 | +1,346.7 / +1,554.4 | +83.9 / +35.5 | 8 min, 2.8 GB |
| `nh_gs_line` | 280 | 30.6 | +363.9 / +597.2 | +28.9 / +7.7 | +1,607.9 / +1,690.2 | +79.8 / +30.5 | 2 min, 1.0 GB |
| `nh_ro_pages` | 13,004 | 4,046.1 | +576.5 / +1,214.2 | +53.5 / +6.7 | +1,201.7 / +1,476.6 | +80.0 / +32.6 | 17 min, 6.1 GB |
| `nh_ro_out` | 7,132 | 990.6 | +583.6 / +692.2 | +36.3 / +5.8 | +1,476.3 / +1,621.8 | +83.8 / +28.1 | 8 min, 3.3 GB |
| `nh_ro_abort` | 17,196 | 2,305.9 | +698.3 / +1,270.3 | +43.5 / +6.4 | +1,229.2 / +1,513.8 | +66.9 / +26.1 | 18 min, 5.9 GB |
| `nh_ro_age` | 7,037 | 977.4 | +178.8 / +494.2 | +72.9 / +6.9 | +1,013.2 / +1,386.8 | +72.9 / +29.1 | 14 min, 3.7 GB |
| `nh_ro_feed` | 4,016 | 526.4 | +370.1 / +592.9 | +30.7 / +6.7 | +1,438.1 / +1,608.1 | +74.5 / +29.3 | 5 min, 2.5 GB |

The reset of each unit comes from its own release register in `nh_top`,
which the two-flop synchronizer feeds as data. `make syn-reset` synthesizes
`nh_top` at `ZMAX=64` with its units as black boxes and times those paths at
both corners, before placement: setup +2,558.6 ps at WC and +2,653.3 ps at BC,
hold +39.6 ps at WC and -4.5 ps at BC into every release register, removal
-22.2 ps at BC at the two input flops of `nh_top` that its own register
clears, and each unit register's arrival at the unit's `rst_n` within 42.8 to
101.7 ps, inside the 40 to 972 ps that the unit runs assume. `nh_top` is not
laid out, so no run repairs the two hold figures (see the known issues).

## Known issues

| Issue | Reason or figure |
| --- | --- |
| Decoder slot turnaround after a stop decided at the boundary is 24 cycles against the planned 20 | The scheduler announces the last iteration of every codeword that ends at the floor, the cap or a refused grant, and those get 20 cycles, except one pair in 36 that gets 24 when a slot stops within about 20 cycles of another and its load or unload waits (`dc_turnaround_figure`, a listed failing result). Converged codewords and forced stops are decided at the boundary and cost 24, and 28 once in 36 (`dc_turnaround_decided_figure`, a listed failing result). The decode of every codeword of both runs is checked against the model as `dc_turnaround` and `dc_turnaround_decided`, which pass |
| Target 1 failures at its operating point | At 3.10 dB, 30 of the 1,140 codewords end failed, against about 4 that the model does not converge within the cap when each is decoded on its own. The others are refused extra iterations by the shared pool at full load. The target counts no dropped codeword, and none is dropped |
| The forced-stop limit is run outside CI at full size | `make forced-stops-256` runs the forced-stop tests at `ZMAX=256` with `Z = 256` codewords, so the specification's rate above which overflow always follows is checked only at `ZMAX=64` in CI. The limit itself comes from the design's figures and a cycle model that is not in the tree |
| The output cannot keep up with the line for some legal profiles | The output takes one record beat and `ceil((K - s) / 128)` payload beats per codeword, punctured positions included, while the line brings a codeword every `(N - p - s) / 138.9` cycles. Puncturing shortens the line time but not the output time, and codes with more information columns need more beats. For example, the 12-row code at `Z = 256` with `p = 4,096` needs 105 output cycles for a codeword that arrives every 88.5 cycles, and a 4-row, 64-column code at `Z = 64` needs 31 cycles for 29.5. With the sink ready in every cycle such a line fills reorder and overflows ingest, although the specification's 89 % and its forced-stop limit suggest that it would not. The specification does not state this limit. Found by reading the specification, not run |
| The decoder is 2.6 times the planned size | About 11.7 million cells at `ZMAX=256` against 4.5 million (`make syn-model-nh_dc_col-256` and the other decoder parts). The column slice is 139,638 cells, of which the posterior flops with their hold selects (ASAP7 has no enable flop, and the flow does not use its clock gate) and the per-entry subtract and add dominate |
| Synthesis is before placement and partly dated | `make synth` was not run on this tree. The table's figures are before placement, with negative hold wherever a port or flop drives a flop or macro directly. `nh_dc`, `nh_top`, `nh_co`, `nh_ro`, `nh_ct` and `nh_sc` were timed over earlier models. The control unit's `p1_slot` drives the 64 column slices unbuffered (fanout 65, 3.3 ns slew) in synthesis, and its layout, which drives the load of those 65 inputs, meets every check. `make synth` from a clean tree takes hours one job at a time |
| Layout is incomplete | Ten modules of `make pnr` have been through the whole flow with the port loads, driving cells, output hold and reset checks of the current constraints, and each passes every check: the column slice, the decoder control, the check node, the scheduler, the sequencer's line unit and the five sub-modules of reorder. The message memory (69,750 cells and 44 macros, without the global placer's routability mode) was run twice. In the second run placement, clock tree and global routing finished with no overflow and +387 ps of setup at global route, and detailed routing on two threads brought its violations from 17,573 to 4 in six passes and to 1 within the seventh, at 18.7 GB of peak memory after 2.5 hours, when it was killed for memory beside other builds. The first run was stopped at 13 GB in its first pass. The load engine, on a die sized for its pins (1.2 % utilization), spent 90 minutes in the timing-driven buffering of global placement in an earlier run without an end in sight and was stopped. The unload engine, the ingest parts, `nh_rg_onu`, `nh_ct`, the other sub-modules of `nh_gs`, and the correlator's group have not been run. `nh_gs` (66,674 cells) and `nh_ro` (70,960) are past the 60,000 cells that one run routes here, so only their sub-modules are listed, and their own logic, the rest of `nh_co` (about 27,000 cells) and the own logic of `nh_ig`, `nh_dc`, `nh_rg` and `nh_top` are in no run |
| Reset release hold before placement | `make syn-reset` fails at the fast corner before placement: hold from the synchronizer into the release registers is -4.5 ps and removal at the two input flops of `nh_top` that its own release register clears is -22.2 ps, both flop-to-flop paths with ideal clocks and no hold buffering. Setup, recovery and every unit register's arrival at its unit's `rst_n` pass at both corners. `nh_top` is not laid out, so no run repairs them |
| Gate-level test is partial | On this tree all 15 netlists have been synthesized, `make gl-reset` passes with every one of them in, and the `decoder`, `line`, `output` and `ingest` groups of `test_burst_mix` pass at seed 1. The `ingest-write` group (`nh_ig_write`, `nh_ig_open`, `nh_ig_rd`, 93,098 cells) has never run. The column slices, check-node groups, `nh_dc`'s own wiring and `nh_top` stay at RTL, the bound checkers are left out, and Verilator uses the harness's own flop models, because it cannot read the PDK's flop tables. One model with every netlist would need about 15 GB. The build of one model with all 185,577 cells of ingest passed 3.4 GB and was terminated (signal 15) after 58 minutes in Verilator, so ingest is tested in two groups |
| The ingest write path's bound is shown on a model | `make ingest-sweep` checks a cycle model of the cut and the four run sources, not the RTL, and sweeps codes with `K` up to 160 after reducing puncturing of 64 or more to a swept case. Longer codes and the mapping of tiles to RAM words at `ZMAX` 128 and 256 are covered by the RTL tests (the shortening sweeps, the lane offsets, the forced stops at full size) and by the ingest checker's assertions in every test, not exhaustively |
| The per-ONU counters are large in memory | Each of the three counters has a RAM for its read-modify-write and a second copy for APB reads, 36 `fakeregfile_32x46` macros in all, against one 256-word RAM before, so that APB never takes a cycle from the events |
| Lint at full size takes minutes and memory | `make lint-verilator-256` took 817 s of CPU time and 7.5 GB (its command with `--stats`, on one core). Half of that is Verilator's DFG optimization of the flattened design: 243 s breaking cycles, 83 s of peephole, 77 s of synthesis and 32 s in its other steps. No flag was found that honestly cuts it. Turning off the peephole and the passes after scheduling gave 789 s, within the noise of a loaded machine. `-fno-dfg` at `ZMAX=64` took more CPU time (226 s against 176 s) and twice the memory, and brought 12 UNOPTFLAT warnings in `nh_dc_unload`, `nh_dc_sum`, `nh_dc_load`, `nh_ig_place`, `nh_ro_ffs` and `nh_ct_rot`, so it is not used. Models that link the decoder libraries print UNOPTFLAT warnings, because a library's wrapper makes every output depend on every input |
| The equivalence proofs are not run through eqy or mcy | Each proof is a SymbiYosys run (`abc` signal correspondence and `pdr`) on a Yosys miter of the whole module from reset, because eqy's partitioned proof cannot hold a reset-value fault in the partition of the mutated register. M29's proof runs at `ZMAX=16`, a size no build ships. The proofs tie off x bits of out-of-range selects as 0 in both copies, and two rows (M03, M30) rely on a rule about a neighbouring module's output that is proved on that module |
| One mutant row is waived | M33, a reset value of the cut's open-codeword flag, survives every test: each burst's first word ignores the flag and writes it, and before that it reaches only `ig_cmd_fresh` while no command is valid. The miter compares outputs without their valid, so `make equiv` refutes it in cycle 0 and the row is waived with that reason |
| Assertion changes | The decoder can withdraw a free slot in the cycle of the scheduler's load pulse while four unloads wait (the fix of D2), and the load still lands. The decoder's and the scheduler's checkers check the slot against the decision cycle (row D4) |
| The abort bound's conditions | The specification bounds the time from a collision or miss to the first aborted record (16 + 3·`ZMAX`/16 cycles) while the sink is always ready and no other abort is decided. It was derived by reading the design, not proved. `test_abort_stages` checks it with a sink that is ready in 80 % of cycles and stalls on purpose in some stages |
| Not checked by a test | Saturation of `ONU_FAILED` and `ONU_MISS`, which count by one and would need 2^32 updates in simulation. It is proved on 3-bit counters (`rg_onu`), and `ONU_CORR` saturates in `make test-rg`. The cut of a packet on the output by a reset (no `out_tlast`, and a record as the first beat after reset), which the specification states, is not checked either |
| Checker weaknesses | In `make checker-faults` a scheduler fault that issues admissions in back-to-back cycles is not caught: the second command is dropped at the head check, so nothing is seen at the ports, and it is not proved equivalent. The decoder unit test `test_abort_train_unload_queue` does not reach its crowded queue at `ZMAX=16` and runs at 64 only. The scheduler unit testbench's decoder model releases a queued load one cycle after the load before it, and any load as early as 12 cycles after its command, while the decoder's load takes at least six cycles plus one per ingest RAM word from its start (22 for a full codeword at `ZMAX=64`). Its random tests therefore also drive releases that the decoder cannot produce. Aborted loads follow the decoder, which releases them within five cycles of the abort, or three cycles after the load before them if they have not started. Found by reading the decoder's load engine |
| Hangs are bounded in simulated time only | Every cocotb test of `dv/tests` and of the unit testbenches fails with a message that names the cycle watchdog once its simulated time passes a bound in clock cycles (`CYCLE_LIMITS` in each test file). Each bound is about three times the test's simulated time at seed 1 and CI's sizes, scaled by `ZMAX`/64 and, where a test reads them, by its bursts, codewords, ONUs or noise windows. The bounds at other seeds and at the sizes of `make target1`, `make target2`, `make forced-stops-256`, `make delivery-rate`, `make delineation`, `dc_unit_z256` and `test_shortening_sweep_full` are derived, not measured. The top-level drain also ends its test after 200,000 cycles. The decoder and scheduler unit testbenches' own waits still record an error and go on, so there the test's bound ends the run. A hang in which simulated time stops (a testbench loop that never awaits, or a model that never settles) is not bounded, because `make test` sets no wall-clock limit. The TLM self-check, the model tests, the ingest sweep and `make accuracy` run no simulator and have no bound. With the sink held not ready in a copy of the testbench, `test_abort_causes` failed on the watchdog at 18,000 cycles. Every test of the CI list passes with the bounds at seed 1 (`make test`), the reset tests at seeds 1 to 8 (on the tree before the reorder page memory gained its own read port, where `test_reset_midtraffic` failed at seeds 2 and 3, which now pass), and the unit testbenches at seeds 1 and 6 but for the case listed below. Mutants M01, M12, M13, M14 and M19, which stop the line, end on the watchdog |
| Forced stops in the random tests | Seventeen tests, among them `test_burst_mix`, `test_short_burst_stress`, `test_stats_random_mix` and the shortening sweep, let every ONU stop below `SC_FLOOR`, and their scoreboard takes a failed codeword below the floor at any time without checking that the ingest level stood at `SC_HIGH_MARK`. The directed tests (`test_high_water`, `test_sched_high_mark`, `test_noisy_onu`, `test_target1_line_rate`) check when a forced stop may happen. Found by reading the testbench |
| Unit testbenches at `SEED=6` | The unit testbenches of `nh_co`, `nh_dc`, `nh_sc` and `nh_rg` start like the top-level environment, with `rst_n` falling before the first clock edge. `make test-co`, `make test-sc`, `make test-rg` and `make test-dc` pass at `SEED=1`, and all but `make test-dc` at `SEED=6`. There the decoder's `test_abort_train_unload_queue` fails its stimulus check (no stop met a crowded unload queue), as it does with the old start, so the seed decides it and not the reset. `make test-sc` also passes at seeds 2 to 5, 7 and 8. Other seeds of the other unit testbenches were not run |
| Top-level failures at other seeds | The CI list was run at seeds 2, 3 and 4 on the tree before the checkers' arming flag moved to a clock edge, and two tests fail at seeds 3 and 4. `test_abort_in_payload` finds a codeword after the held packet of a collision delivered and not aborted (case 0, codeword 2 of ONU 60). `test_reject_short_codeword` finds a codeword of the last accepted burst recorded as failed after 2 iterations, which the model decodes in 3 (ONU 62, codeword 1). Both fail in the same way at seed 3 on the tree before the current scheduler and reset release, and again at seed 3 on this tree. Their causes have not been found (`make test TESTS=test_abort_in_payload SEED=3`). A reading of the specification found that its table of meeting requests (an abort while a packet of the burst is on the output, after which the aborted records follow) and its Aborts section (any split of the burst into normal and aborted records) disagree about a record taken before the abort took effect. Whether the failure of `test_abort_in_payload` comes from that has not been checked |
| Formal proofs are bounded in reorder, the decoder, the scheduler and the code table | Reorder is bounded to 18 cycles (about two codewords per burst), decoder control to 30, the scheduler to 24 and the code table to 30. `pdr` and k-induction did not close the last three. The decoder's push budget is bounded to 56 cycles on 4-row codes (`dc_progress`), which reaches the whole budget (45 counted cycles) only of codewords loaded in the first few cycles that run one iteration; at 50 cycles it reached none and missed its planted fault. The budget also leaves out the cycles in which a slot waits for load or unload, whose own progress is not proved. On an announced last iteration (reached at about 40 cycles) the proofs check only the push budget and the count of held codewords, and load writes apart from old rows, one push per load and a load only after the push are checked there in simulation only. Some assumptions of the proof environments are not checked by an assertion (listed in `doc/formal.rst`). `ro_flow` passed its 600-second limit once under load and passed alone. Not proved: the ingest cut and write path, the correlator, the column slices, the check-node groups, load and unload |
| Coverage limits | The report excludes, each with its reason in `dv/coverage_check/exclusions.csv`, four state-register defaults, and the paths of a non-last codeword shorter than one word (acceptance refuses it). Toggle and expression coverage are not collected, and code that elaborates only at other `ZMAX` values is not measured. |
