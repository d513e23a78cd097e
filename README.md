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
| `mutants` | Every row of the mutant table, each built once at `ZMAX=64` (see `dv/mutants/README.rst`) |
| `elab` | Yosys reads the whole design and fails on latches, loops, undriven and multiply driven nets |
| `delineation` | Target 4 on the correlator unit, 10,000 bursts and 10,000 noise-only windows |
| `accuracy` | Target 3 on the reference model |
| `synth-units` | Each unit and decoder sub-unit at `ZMAX=64` through synthesis and timing at the slow corner |

## Results

| Figure | Value | Make target |
| --- | --- | --- |
| Delimiter misses at sign-bit error rate 1e-2 (target 4: at most 10 in 10,000) | 0 in 10,000 bursts (64-bit delimiter, `max_err` 8, 4-word window) | `make delineation SEED=4` |
| False locks in noise-only windows (target 4: none in 10,000) | 0 in 10,000 | `make delineation SEED=4` |
| Tests in the CI list (TLM self-check, model self-tests, 11 top-level tests, correlator and decoder unit testbenches) | 15 passed, 0 failed at seed 1 | `make test` |
| Quiet codeword latency with 4 noisy ONUs of 32, `ZMAX=64` at a quarter of the line rate (target 2 is measured at full size) | at most 439 cycles from the last coded bit | `make test TESTS=test_noisy_onu` |
| Fixed point against floating normalized min-sum at FER 1e-2 (target 3: within 0.25 dB) | 0.117 dB (3.048 against 2.931 dB Eb/N0, rate-0.81 code at `Z = 256`, 20,000 codewords per point, 16 iterations) | `make accuracy` |
| Decoder unit testbench at `ZMAX=64` (5 tests, 213 codewords) | 5 passed | `make test TESTS=dc_unit` |
| Correlator mutants | 4 of 4 killed | `make mutants` |

Synthesis at `ZMAX=64` with the stock flow on ASAP7, before placement (ideal
clocks, no wire load), measured by `make synth-units`:

| Design | Cells | Flops | Macros | Worst setup slack at WC (ps) |
| --- | --- | --- | --- | --- |
| `nh_gs` | 64,612 | 10,720 | 1 | +480 |
| `nh_co` | 100,681 | 7,094 | 0 | +1,209 |
| `nh_ig` | 242,623 | 17,820 | 32 | +617 |
| `nh_ct` | 7,586 | 1,205 | 13 | +1,405 |
| `nh_sc` | 3,699 | 211 | 0 | +180 |
| `nh_ro` | 70,468 | 12,496 | 1 | +502 |
| `nh_rg` | 27,949 | 4,800 | 1 | +1,175 |
| `nh_dc_col` (one of 64) | 40,601 | 3,661 | 0 | +523 |
| `nh_dc_cng` (one of 8) | 71,980 | 1,128 | 0 | +448 |
| `nh_dc_msg` | 20,164 | 3,008 | 48 | +270 |

## Known issues

| Issue | Reason or figure |
| --- | --- |
| CI takes about 42 minutes against an aim of ten minutes | Measured by `bash .ci/run` on a clean clone with 8 cores: `make test` 37 minutes, of which the Verilator build of `nh_top` is 27 and the decoder unit build at `ZMAX=16` about 7, `make elab` 2.5, `make lint` 1, `make mutants` 1.5 |
| Targets 1 and 2 are not measured | The line-rate and isolation runs at `ZMAX=256` are not built yet |
| Decoder slot turnaround is 36 cycles against the planned 20 | Measured with the decoder's own scratch bench at 8 iterations on the 12-row code: 105 cycles per codeword against 101, so the floor capacity is about 4 % below the plan |
| The decoder is about three times the planned size | From the unit figures, about 3.2 million cells at `ZMAX=64` against 1.1 million planned |
| Building the simulation model of `nh_top` takes about 30 minutes | Verilator spends 25 minutes on the decoder, almost all of it in its DFG pass over the per-stage arrays of the rotator `nh_ct_rot`; a scratch rewrite of the rotator cut the decoder's share about tenfold but is not in the tree. The model is compiled at `-O1` file by file to keep the C++ compile to a few minutes |
| `make synth` at `ZMAX=256` has not been run | The slang front end keeps one module per instance, so each column slice is not mapped once and the flat decoder does not fit in memory |
| Ingest can report an overflow with free slots | For some geometries one input word completes more RAM words than the write queue holds (found for small `Z` with heavy shortening, never for the team's codes) |
| Pool, round robin and extra iterations past the floor are not exercised by a test | At a quarter of the line rate the high-water mark stops noisy codewords first |
| Per-ONU counters and the histogram are not checked after traffic | They are built, but only their reset values and access rules are tested |
| Code reload under traffic, aborts timed into every stage, the long sink stall, formal, coverage and layout | Not built or not run yet |
