# Gascoyne-FH

Gascoyne-FH is a radio-unit fronthaul block in SystemVerilog. It connects one 25GbE MAC to the lower
PHY of an 8T8R radio for two 100 MHz NR carriers at 30 kHz (273 PRBs, 4 layers and 8 antennas each).
The downlink receives control and user-plane messages, decompresses block floating point, buffers each
layer by symbol, beamforms 4 layers onto 8 antennas and plays each symbol to the radio on time. The
uplink combines 8 antennas into 4 layers, compresses, and sends packets in deadline order through a
token-bucket shaper.

```
                 MAC domain 390.625 MHz  |  core domain 614.4 MHz
                                         |
 MAC RX ──► crossing FIFO ───────────────┼──► frame store 16 KB ──► parser, checks, sequence
                                         |          │ C-plane              │ DL U-plane
                                         |          ▼                      ▼
                                         |    section tables        BFP decompressor
                                         |     DL      UL                  │
                                         |     │        │                  ▼
                                         |     │        │          jitter buffer 6 symbols × 8
                                         |     ▼        │                  │
 APB4 ──► CSR, counters, IRQ ──► weights DL ──► play-out ◄─────────────────┘
                                         |     │   beamformer 4 × 4 cells ──► radio TX
                                         |     │
 radio RX ──► UL combiner 4 × 4 cells ◄── weights UL
                  │
                  ▼
        compressor, capture buffer 2 symbols ──► transmit scheduler, EDF, shaper
                                         |                    │
 MAC TX ◄── sequence stamping ◄── crossing FIFO ◄── frame store 16 KB, release check
                                         |
 PPS, ToD ──► time base (symbol strobe to the lower PHY)
```

## Features

- Ingress with a never-stalled crossing FIFO, a store-and-forward frame store, whole-frame checks,
  per-stream sequence tracking and every drop counted.
- Section tables with 8 parallel stream writers, two tagged slot buffers, overlap and 64-section
  checks, and per-layer-symbol counts.
- BFP decompression and compression at widths 8 to 16, 4 REs per clock.
- DL jitter buffer of 6 symbols per layer stream with per-PRB valid bitmaps and early, late,
  duplicate and missing accounting.
- Shadow-banked beam weights per direction with commit at a slot boundary and a committed bit.
- DL beamformer and UL combiner, each four identical chains of one systolic complex-MAC cell with
  two-stage multipliers and one rounding.
- Play-out scheduler with credit-based read-ahead, underrun counting and time-step rebase.
- UL capture, earliest-deadline-first transmit scheduler, MTU split, token-bucket shaper and a window
  check at grant and at release.
- Egress with header builder, realigner, frame store and sequence stamping on the MAC side.
- APB4 registers with configuration validation, 128 saturating counters and interrupts.

The specification is `doc/interface.rst` with the register map in `doc/registers.rst`. Unit notes are in
`doc/design/`, the test plan in `doc/test_plan.rst` and the review table in `doc/design_review.rst`. The C
register header is `include/gfh_regs.h`.

## Building and testing

Test command: `make ci`

| Target | What it runs |
|---|---|
| `make ci` | the six CI targets below side by side (`lint`, `elab`, `test`, `coverage`, `formal`, `mutants`), each to its end, with a `PASS` or `FAIL` line for each at the end |
| `make lint` | Verilator `-Wall` and slang on the whole design, at full size and at the reduced layout sizes, waivers in `rtl/lint.vlt` |
| `make elab` | Yosys reads the design and checks for latches, loops, undriven and multiply driven nets |
| `make test` | unit testbenches, the top-level tests of `dv/tb/tests.list`, the register header check, the C model self-check and the numerical target |
| `make coverage` | line, branch and cover-point coverage of every unit and top-level test except the 40-slot run, in an instrumented build of its own, exclusions in `dv/coverage_waivers.txt` |
| `make formal` | SymbiYosys proofs of `formal/` at small sizes: jitter buffer bitmap, shaper bound, egress sequence IDs |
| `make mutants` | the 30 deliberate test bugs of `dv/mutants/mutants.tsv`, each on a copy of the RTL |
| `make numerics` | the numerical-accuracy target alone |
| `make full-load` | the 40-slot run of both carriers and directions alone, which `make test` also runs |
| `make synth` | ASAP7 synthesis and timing of the 15 unit instances with the OpenROAD flow, outside CI, results in `doc/synthesis.rst` |
| `make sta-top` | timing of the paths between units, on the unit netlists linked under the top level, outside CI |
| `make pnr` | layout of every unit with the OpenROAD flow, two at a time, outside CI, results in `doc/layout.rst` |
| `make gate` | one top-level test and the X check from reset on the netlists of `make synth`, outside CI, results in `doc/gate_level.rst` |

`make ci` starts test, lint, elab and formal at once. Coverage and the mutants run beside them and
beside each other at the lowest priority (`nice -n 19`), so they take the cores that the 40-slot run
and the other tests leave idle without slowing them down. On two cores they mostly wait until
`make test` ends. `JOBS`, by default the number of cores, sets the parallel runs and build jobs of
each target. The time limits of the tests and mutants count processor time, which a run that waits
for a core does not use. Every Verilator build compiles through one ccache in `build/ccache`, so the
simulator runtime is compiled once per run and the mutant builds reuse every file that their fault
leaves unchanged.

The tools are Verilator 5.052, slang, Yosys with read_slang, SymbiYosys with Bitwuzla, eqy, ccache,
Python 3 with NumPy, the OpenROAD flow scripts with ASAP7 and Icarus Verilog 13. `.ci/run` installs
the Debian packages it needs and runs the test command.

## Measured results

| Target | Requirement | Measured | Make target |
|---|---|---|---|
| DL sustained load, both carriers at 273 PRBs, 4 layers, 9-bit BFP, line-rate bursts in random order | zero ingress drops and zero radio-port underruns over 40 slots | 0 drops and 0 underruns over 40 slots, every carrier-symbol bit-exact to the C model | `make test` (`full_load`) |
| UL completion at full allocation, shaper at 20 Gb/s | every symbol's packets leave within 30 us of its last RE | worst symbol 2.54 us over 560 symbols | `make test` (`full_load`) |
| UL burst bound over any 2 us | at most rate × interval + bucket (23,000 bytes) | peak 6,160 bytes | `make test` (`full_load`) |
| C model DL error against NumPy, 256-QAM at −12 dBFS | below −65 dB | −86.0 dB at every width 8 to 16 | `make numerics` |
| C model error against the uncompressed source, width 16 | below −65 dB | −86.0 dB | `make numerics` |
| Compression and beamforming bit-exact to the C model | bit-exact | bit-exact in every unit and top-level test | `make test` |
| Full-size simulation rate (a budget of the test plan, not a requirement) | at least 40,000 core cycles per second | 10,100 to 16,700 core cycles per second of processor time (1,229 to 743 s for the 40 slots) on the shared machine, depending on its load | `make test` (`full_load`) |
| DL at the section limit, 64 sections of 4 or 5 PRBs per stream, one U-plane frame each | zero drops and underruns, bit-exact | 0 drops, 0 underruns, bit-exact over 14 symbols | `make test` (`dl_small_frames`) |
| UL at the section limit, shaper at 20 Gb/s | within 30 us | worst 17.88 us, burst peak 5,422 of 23,000 bytes | `make test` (`ul_small_frames`) |
| Longest APB access | stated in the register map | 30 cycles, asserted in every test | `make test` (`csr_access_bound`) |

`make test` starts the full-load run first and runs the other tests beside it, and prints one line per
target with its figure and verdict. The MAC model spaces frames as a 25GbE line does, with 24 bytes of
preamble, FCS and gap per frame, in both directions. The burst bound counts frame bytes at the MAC TX
port, as the shaper does.

### Proofs, coverage and mutants

| Check | Result | Make target |
|---|---|---|
| Jitter buffer ring and valid bitmap, 2 PRBs per symbol | proved by k-induction (k = 4 and 8) | `make formal` |
| Shaper bound, rate and bucket fixed | proved by k-induction (k = 8) | `make formal` |
| Shaper grant rule with the bucket and rate written at run time | proved by k-induction (k = 8) | `make formal` |
| Egress sequence IDs through cuts and resets | proved by k-induction (k = 12) | `make formal` |
| Line and branch coverage over `rtl/` | 99.8% of lines (3,645 of 3,652) and 99.4% of branches (1,418 of 1,426) after 33 listed exclusions, every cover point hit but 1 excluded with its reason | `make coverage` |
| Mutants | 27 killed, 1 proved equivalent with eqy, 2 waived with their reasons | `make mutants` |

Per-unit coverage, the cover points and every mutant row's outcome are in `doc/test_plan.rst`.

### CI time

| Run | Cores | Wall time | CPU time |
|---|---|---|---|
| `.ci/run` (`make ci`) on a clean clone of commit 09a1bac, empty `HOME`, 114 passing runs in `make test` and no known issue | 4 (`JOBS=4`), beside two layout runs (6 cores), gate-level and layout-check builds and other tests on 8 cores | 58.5 min | 204.7 min |
| `.ci/run` (`make ci`) on a clean clone of commit 5d12878, empty `HOME`, 111 passing runs in `make test` and no known issue | 4 (`JOBS=4`), beside two layout runs (6 cores), synthesis, gate-level builds and other tests on 8 cores | 55.8 min | 173.0 min |
| `.ci/run` (`make ci`) on a clean clone of commit 0685de5, empty `HOME`, 102 passing runs in `make test` and 1 listed known issue | 4 (`JOBS=4`), beside two layout runs (6 cores), synthesis and other tests, load 11 to 20 on 8 cores | 58.0 min | 176.4 min |
| `.ci/run` (`make ci`) on a clean clone of commit 2393c0b, empty `HOME`, 87 top-level tests | 8 (`JOBS=8`), layout runs stopped throughout, gate-level runs of 2 cores beside it for about 12 of its minutes | 30.5 min | 175.5 min |
| `.ci/run` on a clean clone of commit 83f0586, targets one after another | 6 of 8 (`JOBS=6`), load 7 to 15 | 53.7 min | 116.1 min |
| lint, elab, test and coverage, commit 66e1d53, pinned to 2 cores | 2 (`JOBS=2`) | 48.3 min | 90.0 min |
| formal and mutants, commit 1bdf9a8, pinned to 2 cores | 2 (`JOBS=2`) | 19.7 min | 37.2 min |

The first run is the latest of the whole command, and all six targets passed. The first three ran
on a busy machine, so their wall times say little about an idle one. The fourth is the latest run of
8 idle cores, before the changes below. The CPU times are those of `.ci/run` and everything it started.
The command has not been timed on 2 cores.

Nearly all of the 2393c0b run's processor time went to simulation and to C++ compiles:

| Part of the 2393c0b run | CPU time | Make target |
|---|---|---|
| 40-slot run | 17.1 min | `make test` |
| Other unit and top-level tests | 32.5 min | `make test` |
| The same tests in the instrumented build | 51.2 min | `make coverage` |
| Proofs | 1.9 min | `make formal` |
| Builds, mutants, lint, elaboration and reports | about 73 min | all |

We timed single pieces at `JOBS=2` on this machine with two layout runs (6 cores) and other work
busy beside them. The load was 12 to 15 on 8 cores, so a single run can vary by 30% in CPU time and
only runs side by side are compared.

| Piece | CPU time | Wall time | Make target |
|---|---|---|---|
| Top-level testbench build, C++ `-O2` | 408 s | 4.0 min | `make test` |
| The same at `-O1` (not adopted, its runs took about 7% longer side by side) | 204 s | 2.4 min | |
| Top-level coverage build at `-O1` | 252 s | 2.7 min | `make coverage` |
| The same at `-O2` (not adopted, its runs were no faster) | 510 s | 6.4 min | |
| Beamformer unit testbench build, `-O2` | 73 s | 1.2 min | `make test` |
| Simulator runtime (four files at `-O2`), compiled in every build before | 25 s | | all |
| Mutant baseline (top level and ingress unit) and rows M02, M04 and M14, empty cache | 592 s | 6.2 min | `make mutants` |
| Baseline and row M02 again, cache filled | 69 s | 1.1 min | `make mutants` |
| Baseline (top level, ingress and compressor units) and rows M02, M04 and M11, in the cache of a test build | 377 s | 3.8 min | `make mutants` |
| Lint at both sizes | 31 s | 0.5 min | `make lint` |
| Elaboration checks | 54 s | 0.9 min | `make elab` |
| `dl_beam_partial` in the test build and in the coverage build | 60 s and 97 s | | `make test`, `make coverage` |

A mutant row whose fault leaves the design's main header alone costs about 25 s of Verilator time
and a few recompiled files. A row that changes the header (M14, M18 and M23) misses the cache in
every file and takes as long as a baseline build.

A profile of the 40-slot run puts 78% of its time in the design's clocked logic and concurrent
assertions, which Verilator evaluates together, 9% in the sampling and assertion-control calls of
the assertions and under 4% in the testbench processes and the C model. The C++ optimization level
hardly changes it, so its rate is bound by the design and its assertions, not by the testbench.

These changes followed:

- Every build goes through one ccache, and the simulator runtime is always compiled at `-O2`, so it
  is compiled once per run for the plain builds and once for the instrumented ones.
- `make test` builds the unit testbenches and the register check beside the top level, so the
  40-slot run no longer waits for five unit builds and the register build one after another.
- Coverage and the mutants run side by side rather than one after the other, so the mutants use
  the cores that the longest coverage runs leave idle.

Measured the same way, the builds of `make test` (top level, five units and the register check)
went from 786 s of CPU time and 7.9 minutes to 739 s and 5.8 minutes, and the builds of
`make coverage` from 623 s and 4.7 minutes to 562 s and 4.3 minutes. Coverage runs with the `-O2`
runtime took as long as before, within the noise of three runs side by side. On 8 cores the wall
time should fall further, because the mutants of the 2393c0b run started only when coverage ended
and took its last 8.3 minutes. On 2 cores `make ci` takes
at least half its processor time, and the older 2-core runs above already used 127 CPU minutes.

### Synthesis, layout and gate level

- `make synth` maps all 15 unit instances (1,010,907 cells) and times them before placement. Every
  unit meets setup at the slow corner, the beamformer and combiner with 510.1 ps and 608.3 ps to
  spare since their multiplies use Booth partial products and a carry-save tree. The commit of each
  figure is in `doc/synthesis.rst`.
- `make sta-top` links the 15 unit netlists under the top level and times the paths between units.
  On commit f0e1d72 every crossing meets setup at the slow corner and hold at the fast corner,
  the closest by 221.1 ps (uplink section table into the transmit scheduler) and 9.8 ps (beamformer
  into the play-out FIFO), so every unit also meets hold once it is linked. The beamformer,
  combiner, UL capture, transmit scheduler and egress have changed since, and `make sta-top` has
  not been run on their new netlists.
- `make pnr` lays out each unit on its own: the CSR, jitter buffer and both weight stores at the
  reduced sizes of `GFH_LAYOUT_REDUCED` (2 layers, 24 PRBs, 512 beams, 12-bit counters), the
  beamformer, combiner, both section tables and the UL capture in parts at full size (one part run
  for the identical parts of a unit, and a glue run of the rest of the unit around the parts'
  abstract views), and the other six units whole at full size. Every run is checked for routing,
  router violations, timing at both corners, port delays, slew, capacitance and supply
  connectivity. On their current RTL the time base, the decompressor, the play-out, the DL section
  lane and the compressor part of the UL capture pass every check (`doc/layout.rst`, "Results",
  which gives each run's commit and figures). The other runs have not passed on their current RTL
  (see the known issues).
- `make gate` runs `dl_basic` and `ul_basic` in Verilator with nine units as netlists (time base,
  CSR, ingress, decompressor, beamformer, combiner, play-out, transmit scheduler, egress), each
  verilated on its own as a hierarchical block, and both pass on the RTL of commit f0e1d72. The X
  check of the whole netlist of that RTL in Icarus passes: every control output is known after a
  reset from X. Earlier runs of both checks found two RTL faults, now fixed (`doc/gate_level.rst`).
  The other six units (both section tables, the jitter buffer, both weight stores and the UL capture)
  passed both tests as netlists in four further builds, one unit or pair per build, on commits
  156cc9e and e1efc61 (UL capture). The X check was not run on those commits.

## Known issues

- The 30-minute aim for CI on 8 cores is missed by half a minute: `.ci/run` took 30.5 minutes on
  8 cores with the layout runs stopped, while gate-level runs used 2 cores for about 12 of those
  minutes (see "CI time"). The command has changed since and was timed whole only on a busy
  machine (58.5 minutes at `JOBS=4` on commit 09a1bac beside two layout runs), not on idle cores. On 2 cores it needs
  well over an hour, because it takes at least half of its processor time.
- The full-size simulation rate is short of the 40,000 cycles per second that the 40-slot run was
  budgeted at, so `make test` takes 12 to 20 minutes of one core more than its other tests need.
  The profile in "CI time" finds the time in the design and its assertions, not in the testbench.
- Layout is not complete, so release 1.0 is not declared. The time base, the decompressor, the
  play-out, the DL section lane and the part `gfh_bfp_comp` pass. The egress passed on commit
  08daf62, but its frame builder has changed since (the tag bit of each packet), so it must be laid
  out again, as must the transmit scheduler. The chain parts and glue runs of the beamformer and
  combiner, the UL section lane, both section-table glue runs, the UL capture glue, the CSR, the
  jitter buffer and the weight stores have not passed on their current RTL, and the top level is
  not laid out.
- The beamformer and combiner are built of four identical chain modules each, so that the glue
  run has no flop between a port and a part. This replaces the partition into sixteen `gfh_cmac`
  parts, whose glue runs failed layout twice each (hold repair at the weight skew flops of the
  beamformer glue, −157.8 ps at best, and setup into one part of the combiner glue, −298.7 ps at
  best). The chain parts (29,040 and 30,183 cells in synthesis) and their glue runs have not been
  laid out.
- The DL section-table glue run stopped in macro placement on its first attempt (MPL-0045, no
  balanced partitioning of the clusters) with its eight lane parts in a die of 802 µm square. The
  glue runs now lock the lanes in a grid of two rows of four (`syn/lane_grid.tcl`). With it the DL
  glue passed macro and global placement, and a global route of the placed design, made outside the
  flow before clock-tree synthesis, had no overflow. The flow was not run past placement. Before
  clock-tree synthesis it misses setup by up to 519 ps on paths that the section table's RTL must
  fix: the lane hold input from the carrier settings through the carrier-change logic, the symbol
  input broadcast to all lanes, a lane's full flag through the admit logic back to its push in the
  same cycle, and the list outputs through a mux of the lanes. The UL glue run has not run, because
  its lane has no layout.
- The UL section lane routed with no violation on its first attempt and then failed the supply
  check (VSS open), because two macro columns left a column of cell rows 1.9 µm wide that no VSS
  stripe reached. Its rows now keep 3 µm from the macros, which has not yet been laid out.
- `gfh_ingress` missed hold at the fast corner in two layout runs, by 1.2 ps at best on 2
  write-enable pins of one register-file macro (commit 55fd50c, setup 107.1 ps), with 6 max-slew
  violations. Its clock tree hung the macros on long nets from near the root. The ingress now takes
  clock-tree settings of its own (`syn/config.mk`), with which every macro clock pin has a leaf
  buffer on a net of at most 67 µm and a slew of at most 95 ps after clock-tree synthesis. Its third
  layout with them had not finished when this was written (`doc/layout.rst`).
- Parts route their signals on M2 to M6 only, so that the glue run can reach their M6 supply pins
  from M7. This was shown on a small trial design. The glue runs of the block passed the power grid
  step with their parts placed but stopped before routing, so the supply check has not yet run on
  one.
- Before placement the glue run of the UL section table misses setup by 187 ps at the lanes' list
  inputs, on nets that fan out unbuffered to the eight lanes. Placement buffers such nets, but no
  layout has shown it yet.
- The reduced layout sizes are checked by lint and elaboration only, not by simulation.
- The gate-level top-level tests run at most 9 of the 15 units as netlists in one build. The whole
  netlist under the testbench did not build here: Verilator's hierarchical build reads the whole netlist of a million
  cells in every block run, and its first step alone passed 8.7 GB beside the layout runs, while a
  flat build had earlier stopped in module inlining at 9.9 GB (`doc/gate_level.rst`).
- The netlists of the beamformer, combiner, transmit scheduler and egress that passed the gate-level
  tests are of commit f0e1d72. Their RTL has changed since (the chain modules and the tag bit of each
  packet), and `make gate` has not been run on their new netlists.
- No test makes a UL section meet a capture whose configuration it does not fit, because the
  interface specification allows no sequence at the ports that does. A `CAR_CFG` write reaches
  slot y only from slot y − 2 or earlier, so only after a backward step that has already taken y
  out of the UL table, and every capture of y either took its configuration before the write, when
  all its sections fitted it, or finds none of them. The C model's drop of such a section
  (`TX_DROP_GRANT`) is checked by the model self-check alone, and the RTL rule by its assertions.
  `ul_unfit_drop` runs the nearest case that the ports allow.
- A DL section that enters the table fewer than 300 cycles before play-out starts its first symbol can
  still be written while that symbol is read, and the specification leaves each of its PRBs either
  played or zero-filled and counted in `MISSING` ("Play-out head against a queued DL section"). This
  happens only outside the 4,000-cycle entry bound, for example to a section of the new head released
  when the queues resume after a time step. No test reaches it.
- Two time steps within one hold of the UL section lists (up to 1,400 cycles) keep the first held
  copy, and a section writer that waits for a held buffer retags it up to the rest of the hold late.
  Both are described in the section table's design note and have no test.
- The burst bound is not checked over intervals that span a write of `SHAPER_BUCKET`, for which the
  interface specification states no bound. The testbench restarts its burst check at such a write.
- Back-to-back uplink frames of 13 beats (104 bytes) or fewer cannot fill the port when the MAC takes
  them with no gap, because a frame is released only after the MAC has taken the first beat of the
  frame in front. 60-byte frames reach about 76% of the port. Frames of 4 PRBs or more at 9 bits
  fill it.
