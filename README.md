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
- Iteration floor and cap, and a reorder buffer that delivers codewords in
  order within each burst while bursts overtake each other.
- APB4 registers, eight burst profiles with shadow registers, error counters
  and an interrupt.

The interface is specified in [doc/interface.rst](doc/interface.rst), the
design in [doc/design.rst](doc/design.rst), and the review findings with their
fixes and tests in [doc/design_review.rst](doc/design_review.rst). Software sees
the block through [sw/nh_regs.h](sw/nh_regs.h).

## Layout

| Folder | Contents |
| --- | --- |
| `rtl/` | Verilog-2005 RTL, one folder per unit, file lists `rtl/nh_*.f`, bound checkers in `rtl/sva/`, simulation models of the memory macros in `rtl/macros/` |
| `dv/` | cocotb testbench: reference model `dv/model`, environment `dv/tb`, top-level tests `dv/tests`, unit testbenches `dv/units`, the team's codes in `dv/tests/cases`, mutants in `dv/mutants` |
| `doc/` | Specification, design description and design review |
| `syn/` | Flow configuration and constraints for the OpenROAD flow on ASAP7 |
| `sw/` | C register header |

## Running

The CI entry point is `bash .ci/run`. It checks the tools, creates a Python
environment in `build/venv` and runs

```
make lint test mutants elab
```

On a machine with fewer than 8 cores it leaves out `make mutants`, which
would not fit the CI time limit there, and prints that it did.

Single tests take the knobs of the Makefile, for example

```
make test TESTS=test_burst_mix ZMAX=64 SEED=11
make test TESTS=test_noisy_onu ONUS=32 NOISY=4 SEED=3
```

The first top-level test of a tree builds the simulation model of `nh_top`,
and later runs reuse it while the RTL and the build command are unchanged.
`make test` builds the top, the correlator unit and the decoder unit side by
side as far as memory allows, and runs every test in its own simulator
process, as many at a time as there are cores (`JOBS` overrides this).

| Target | What it runs |
| --- | --- |
| `lint` | Verilator `-Wall` and slang on the whole top with its bound checkers, at `ZMAX` 64 and 256 |
| `test` | TLM self-check, model self-tests, the top-level tests at `ZMAX=64`, the correlator unit testbench and the decoder unit testbench at `ZMAX=64` |
| `mutants` | Every row of the mutant table (deliberate test bugs), each built once at `ZMAX=64` (see `dv/mutants/README.rst`) |
| `test TESTS=test_shortening_sweep_full` | The shortening sweep over every RAM offset, outside the CI list for its length |
| `elab` | Yosys reads the whole design and fails on latches, loops, undriven and multiply driven nets |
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
| Tests in the CI list (TLM self-check, model self-tests, 33 top-level tests, correlator and decoder unit testbenches, decoder turnaround) | 36 passed, 0 failed, 2 known failures (listed below) at seed 1 | `make test` |
| Quiet codeword latency, 4 noisy ONUs of 32, `ZMAX=64` with the line scaled to one codeword per 118 cycles (target 2: 1,500 cycles; the target itself is for `ZMAX=256`) | at most 280 cycles from the last coded bit over 56 quiet codewords, every noisy codeword at the cap of 16 | `make test TESTS=test_noisy_onu ONUS=32 NOISY=4 SEED=3` |
| Decoder slot turnaround at 8 iterations on the 12-row code (plan: 20 cycles, 101 cycles per floor codeword) | 24 cycles (28 once in 36), 102.0 cycles per floor codeword | `make test TESTS=dc_turnaround` |
| Short two-codeword bursts at minimum guard, `ZMAX=64` at a quarter of the line rate | 5.46 iterations on average, no overflow | `make test TESTS=test_short_burst_stress` |
| Build of the `nh_top` simulation model at `ZMAX=64`, 8 cores | about 8 minutes (verilate 3, C++ 5) | `make test` |
| Verilator `-Wall` of the whole top | about 2 minutes at `ZMAX=64`, 6 at `ZMAX=256` | `make lint` |
| Mutants (29 rows, deliberate test bugs) | 22 killed, 7 survivors waived as equivalent, 26 minutes on a clean clone with 8 cores | `make mutants` |

Synthesis at `ZMAX=256` with the stock flow on ASAP7, before placement
(ideal clocks, no buffering, 972 ps assumed on each unit's ports), each
distinct module once, measured by `make syn-unit-<module>-256`. The decoder's
total is 12.3 million cells against the plan's 4.5 million, almost all of it
the 64 column slices.

| Module | Instances | Cells | Cells in all | Flops | Macros | Worst setup slack at WC (ps) |
| --- | --- | --- | --- | --- | --- | --- |
| `nh_dc_col` | 64 | 149,300 | 9,555,200 | 14,413 | 0 | +410 |
| `nh_dc_cng` | 32 | 71,325 | 2,282,400 | 1,128 | 0 | +468 |
| `nh_dc_msg` | 1 | 80,466 | 80,466 | 12,032 | 188 | -1,818 |
| `nh_dc_load` | 1 | 216,570 | 216,570 | 4,242 | 0 | +1,152 |
| `nh_dc_unload` | 1 | 136,266 | 136,266 | 2,712 | 0 | not obtained |
| `nh_dc_ctl` | 1 | 14,497 | 14,497 | 4,051 | 0 | +894 |
| `nh_ig` | 1 | 712,220 | 712,220 | 45,834 | 128 | -77 |
| `nh_co` | 1 | 100,681 | 100,681 | 7,094 | 0 | +1,209 |
| `nh_gs` | 1 | 64,423 | 64,423 | 10,720 | 1 | +480 |
| `nh_ro` | 1 | 79,262 | 79,262 | 14,050 | 4 | +502 |
| `nh_rg` | 1 | 27,740 | 27,740 | 4,800 | 1 | +1,165 |
| `nh_ct` | 1 | 7,679 | 7,679 | 1,201 | 13 | +1,435 |
| `nh_sc` | 1 | 3,710 | 3,710 | 211 | 0 | +287 |

The column slice's stage 1 (posterior read, rotator, subtract and magnitude)
arrives at 1,249 ps against the 2,778 ps period, and the check-node tree
stages have at least +783 ps. The message memory maps to 188 single-port
macros, 47 per decoder slot. The decoder top was timed over the models of its
sub-units except `nh_dc_unload`, and `nh_top` has not been synthesized. These
figures predate the last changes to ingest, the decoder's slot control and
the scheduler's round robin.

## Known issues

| Issue | Reason or figure |
| --- | --- |
| `make mutants` runs in CI only on 8 cores or more | Every mutant is a build of its own, and the mutants take about half an hour on 8 cores, so `.ci/run` skips them on a smaller machine and says so. On a clean clone with 8 cores shared with other jobs, `make lint` took 9 minutes and `make test` 9, and `make elab` takes about 3, against an aim of ten for the three |
| Seven equivalent mutants are waived against a limit of two | The draw put seven faults on reset values of registers that are written before they are read (M03, M18, M20, M22, M28, M29, M30). Each waiver gives its reason in the table. eqy proved every partition of `nh_ro_out` but the mutated register's own for M20 (536 of 537), and no whole-module proof is in the tree |
| Decoder slot turnaround is 24 cycles against the planned 20 | 102 cycles per floor codeword against 101 (`make test TESTS=dc_turnaround`, a listed failing test). The load command follows the stop decision by two cycles and row 0 of the 12-row code needs 14 of its 16 RAM words, so the last 4 cycles need the load to be admitted before the stop is known |
| Forced stops do not always keep ingest from overflowing | Two-codeword bursts of 987-bit codewords (`Z = 16`) at one codeword every 30 cycles abort bursts on overflow with the sink always ready (`test_high_water_no_overflow`, a listed failing test). The specification does not yet state the codeword rate up to which forced stops hold the line |
| Targets 1 and 2 are not measured at full size | The line-rate and isolation runs at `ZMAX=256` are not built. Target 2 is checked at `ZMAX=64` with the line scaled to the full-size codeword interval |
| The decoder is 2.7 times the planned size | 12.3 million cells at `ZMAX=256` against 4.5 million (`make syn-unit-nh_dc_col-256` and the other decoder parts). The column slice is 149,300 cells, of which the posterior flops and the per-entry subtract and add dominate |
| Three paths fail setup before placement | `nh_dc_msg` by -1,818 ps (a slot select fanning out to 47 macro address pins, -156 ps after resizing), `nh_ig` by -77 ps (an abort bit to 16 macro enables), and the decoder top by -5,645 ps (one tag bit to 1,024 macro data pins). All are unbuffered fanout into macros, which synthesis alone does not repair |
| `make synth` is not complete at `ZMAX=256` | `nh_dc_unload`'s timing report stalled and has no slack, `nh_top` over its unit models has not run, and the figures predate the last ingest, slot control and round-robin changes. `nh_ig` takes 55 minutes to synthesize |
| Ingest grew by three quarters | Four assembly engines, each with its own rotators, take `nh_ig` from 242,623 to 423,811 cells at `ZMAX=64` (+464 ps at WC, `make synth-units`). Sharing the rotators per cut segment is not built |
| The simulation models are large | The decoder at `ZMAX=64` verilates to about 170 MB of C++, so the `nh_top` and `nh_dc` builds take 7 to 8 minutes each on 8 cores, most of it the C++ compile, against a figure of 5 minutes for `nh_top`. Verilator 5.052 inlined hierarchical blocks of the column slice, so they do not share that code. A run on 2 cores has not been measured |
| Two decoder faults found by reading are fixed but not tested | Rows D1 and D2 of the design review (an unload mark cleared by an aborted entry, and an unload queue overflow after aborts in a row) were worked by hand; no test reproduces either sequence yet |
| The TLM rejects a late grant that follows another late grant | The specification accepts it, because a predecessor found late is not waiting. Tests keep a plain burst between late grants |
| Not checked by a test | Counter saturation (32-bit counters that any write clears), an abort in the same cycle as a record beat, a code-slot open in the acceptance cycle itself, the decoder's assertions against planted faults |
| Formal, coverage and layout | Not built or not run yet |
