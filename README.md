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

The documents in `doc/` are the interface specification ("Gascoyne-FH interface specification"),
the register map ("Gascoyne-FH registers"), one design note per unit, the top-level test plan, the
design review, and the notes "Synthesis and timing", "Layout" and "Gate-level simulation". The C
register header is `include/gfh_regs.h`.

## Building and testing

Test command: `make ci`

| Target | What it runs |
|---|---|
| `make ci` | the six CI targets below side by side (`lint`, `elab`, `test`, `coverage`, `formal`, `mutants`), each to its end, with a `PASS` or `FAIL` line for each at the end |
| `make lint` | Verilator `-Wall` and slang on the whole design, at full size and at the reduced layout sizes, waivers in `rtl/lint.vlt` |
| `make elab` | Yosys reads the design and checks for latches, loops, undriven and multiply driven nets |
| `make test` | unit testbenches, the top-level tests of `dv/tb/tests.list`, the top-level tests of `dv/tb/tests_reduced.list` on a build at the reduced layout sizes, the register header check at both sizes, the C model self-check and the numerical target |
| `make coverage` | line, branch and cover-point coverage of every unit and top-level test except the 40-slot run, in an instrumented build of its own, exclusions in `dv/coverage_waivers.txt` |
| `make formal` | SymbiYosys proofs of `formal/` at small sizes: jitter buffer bitmap, shaper bound, egress sequence IDs |
| `make mutants` | the 31 deliberate test bugs of `dv/mutants/mutants.tsv` (30 drawn, one added), each on a copy of the RTL |
| `make numerics` | the numerical-accuracy target alone |
| `make full-load` | the 40-slot run of both carriers and directions alone, which `make test` also runs |
| `make synth` | ASAP7 synthesis and timing of the 15 unit instances with the OpenROAD flow, outside CI |
| `make sta-top` | timing of the paths between units, on the unit netlists linked under the top level, outside CI |
| `make pnr` | layout of every unit with the OpenROAD flow, two at a time, outside CI |
| `make gate` | one top-level test and the X check from reset on the netlists of `make synth`, outside CI |

`make ci` starts test, lint, elab and formal at once, and runs coverage and the mutants beside them
at the lowest priority. `JOBS`, by default the number of cores, sets the parallel runs and build jobs of
each target. The run times of CI are in the test plan ("CI run time").

The tools are Verilator 5.052, slang, Yosys with read_slang, SymbiYosys with Bitwuzla, eqy, ccache,
Python 3 with NumPy, the OpenROAD flow scripts with ASAP7 and Icarus Verilog 13. `.ci/run` installs
the Debian packages it needs and runs the test command.

## Measured results

The `full_load`, `csr_access_bound`, numerical, coverage and mutant figures below are from the run
of `.ci/run` on a clean clone of commit 932933f, in which all six CI targets passed. The commit of
each synthesis figure is in "Synthesis and timing".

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
| Jitter buffer ring and valid bitmap, 2 PRBs per symbol | proof at small sizes | proved by k-induction (k = 4 and 8) | `make formal` |
| Shaper bound, rate and bucket fixed | proof at small sizes | proved by k-induction (k = 8) | `make formal` |
| Shaper grant rule with the bucket and rate written at run time | proof at small sizes | proved by k-induction (k = 8) | `make formal` |
| Egress sequence IDs through cuts and resets | proof at small sizes | proved by k-induction (k = 12) | `make formal` |
| Line and branch coverage over `rtl/` | 90% of lines and branches, every cover point of the test plan | 99.8% of lines (3,770 of 3,777) and 99.5% of branches (1,457 of 1,465) after 33 listed exclusions, on commit 932933f, every cover point hit but 1 excluded with its reason | `make coverage` |
| Mutants | 30 faults, each caught or proved equivalent, at most 2 waived | 31 rows, the 30 drawn and one added: 28 killed, 1 proved equivalent with eqy, 2 waived with their reasons, on commit 932933f | `make mutants` |
| Setup and hold at both corners (WC, BC) at the 1,627.604 ps core period with the crossing bounds, 15 unit instances (1,021,870 cells, 13 runs on commit b40d560 and the ingress and egress on commit c9394fa) before placement | no negative slack | fails. Every unit meets setup at both corners, the closest the CSR block with 334.5 ps at WC. Hold fails at BC by 6.6 ps in the ingress (62 endpoints) and the play-out (274 endpoints), at input ports that write a register file directly. Every crossing group meets its bounds, the reset flags and echoes of both FIFOs included, the worst by 652.7 ps of maximum delay (WC) and 36.7 ps of minimum delay (BC), with no open endpoint | `make synth` |
| Paths between units at the 1,627.604 ps core period, setup and hold at both corners, with the crossing groups, on the unit netlists of `make synth` (13 of commit b40d560, ingress and egress of commit c9394fa) | no negative setup or hold slack at either corner, every crossing bounded | passes. All 76 pairs of units and ports meet setup and hold at both corners with no failing endpoint, the closest 548.9 ps of setup (CSR into the transmit scheduler, WC) and 9.8 ps of hold (beamformer into the play-out FIFO, BC). All 16 crossing groups meet their bounds with no open endpoint. Whole design: 422.3 ps of setup and 9.4 ps of hold at the worst corner | `make sta-top` |
| Top-level tests on the netlists of `make synth` (13 units of commit b40d560, ingress and egress of commit c9394fa) in six builds (the nine default units; jitter buffer; both weight stores; CSR; transmit scheduler with UL capture; both section tables), the other units as RTL of commit 7c9d6f2 | one top-level test passes | `dl_basic` and `ul_basic` pass in every build, and every unit netlist ran in one of them | `make gate` (`gate-test`, with `GATE_UNITS` but for the default build) |
| X check of the whole netlist in Icarus, the same unit netlists and the glue of commit b40d560 | every control output known after a reset from X | every control output known | `make gate` (`gate-xcheck`) |

`make test` starts the full-load run first and runs the other tests beside it, and prints one line per
target with its figure and verdict. The MAC model spaces frames as a 25GbE line does, with 24 bytes of
preamble, FCS and gap per frame, in both directions. The burst bound counts frame bytes at the MAC TX
port, as the shaper does. Per-unit coverage, the cover points and every mutant row's outcome are in
the test plan, and the gate-level runs are described in "Gate-level simulation".

## Layout

`make pnr` lays out each unit on its own, from one flow configuration and one SDC. The top level is
not laid out. Units of up to 40,000 cells are laid out whole at full size. The CSR, jitter buffer
and both weight stores are laid out at the reduced sizes of `GFH_LAYOUT_REDUCED` (2 layers, 24 PRBs,
512 beams, 12-bit counters). The beamformer, combiner, both section tables and the UL capture are
laid out in parts at full size, with one run for the identical parts of a unit and a glue run of
the rest of the unit around the parts' abstract views. Every run is checked for routing, router
violations, timing at both corners, port delays, slew, capacitance and supply connectivity. The
commit and figures of each run are in "Layout", section "Results".

| Unit | Size | Runs | At 1,627.604 ps, both corners | Earlier run at 1,628 ps |
|---|---|---|---|---|
| `gfh_time_base` | full | whole | passes | passes |
| `gfh_bfp_decomp` | full | whole | passes | passes |
| `gfh_playout` | full | whole | passes | passes |
| `gfh_ingress` | full | whole | passes, with the new crossing FIFO | passes |
| `gfh_tx_sched` | full | whole | passes | passes |
| `gfh_egress` | full | whole | passes | passes |
| `gfh_csr` | reduced | whole | passes | passes, on RTL that has changed since |
| `gfh_dl_jb` | reduced | whole | stopped in detailed routing (first attempt) | no layout |
| `gfh_weight_store` | reduced | whole | stopped in detailed routing for lack of memory (first attempt) | no layout |
| `gfh_weight_store_ul` | reduced | whole | not run | no layout |
| `gfh_dl_beamformer` | full | 4 × `gfh_bf_chain`, glue | passes | passes |
| `gfh_ul_combiner` | full | 4 × `gfh_comb_chain`, glue | passes | passes |
| `gfh_sect_table_dl` | full | 8 × `gfh_sect_lane_dl`, glue | lane passes, glue misses setup by 421.2 ps after global routing (first attempt at this RTL) | lane passed on RTL that has gained a UL-only output since, glue misses setup by 510.8 ps at the lane list inputs (first attempt) |
| `gfh_sect_table` (UL) | full | 8 × `gfh_sect_lane_ul`, glue | lane passes, glue not run on its new registers | lane passed on RTL that has changed since, glue misses setup by about 650 ps at `o_list_sect` (first attempt) |
| `gfh_ul_capture` | full | 4 × `gfh_bfp_comp`, glue | part passes, glue misses setup by 448.5 ps after clock-tree synthesis (first attempt at this RTL) | part passes, glue misses setup by 356.9 ps at the capture buffer read (second attempt), on RTL that has changed since |

## Release status

Release 1.0 is not declared. Every run of the table above without a pass at 1,627.604 ps holds it
back, and the top level is not laid out. `make sta-top` and `make gate` pass at this period, and
`make synth` reports a hold miss at two unit input ports that `make sta-top` shows met by their
drivers ("Known issues").

## Known issues

- CI is not shown to meet its 30-minute aim on 8 cores. The latest whole run of `.ci/run`
  (`make ci`), on commit 932933f, took 33.4 minutes on 8 cores that nothing else used, and on 2
  cores the command needs well over an hour (test plan, "CI run time").
- The full-size simulation rate is short of the 40,000 cycles per second that the 40-slot run was
  budgeted at, so `make test` takes 12 to 20 minutes of one core more than its other tests need.
  The profile in the test plan ("CI run time") finds the time in the design and its assertions.
- The UL section table glue has not been laid out on its current RTL, which registers the lane
  inputs and the UL list entry beside each lane. Its last run missed setup on those paths ("Layout",
  "Misses").
- The DL section table glue misses setup at the core period by 421.2 ps after global routing, at
  the map lookup input of a lane, which feeds the row address of the lane's map RAM in the cycle
  after the glue's lookup register. The glue registers the lookup request once for all eight lanes,
  where the list request has a register per lane, and its clock tree reaches that register about
  830 ps later than the lanes' clock pins. Neither has been changed ("Layout", "Misses").
- The UL capture glue misses setup at the core period by 448.5 ps after clock-tree synthesis. Its
  capture buffer spreads 112 RAM macros over a core 525 µm square, and the compressor words, the
  address and each bank's row mux cross it in one cycle. The buffer needs register stages on these
  paths, which change its write and read latency and have not been made ("Layout", "Misses").
- `make synth` misses hold at the fast corner by 6.6 ps at two unit inputs that write a register
  file directly (`i_tb` of the ingress, `i_bf_y` of the play-out). With their real drivers
  `make sta-top` meets hold at both ("Synthesis and timing", "Results").
- The functional testbench clocks the core at 1,628 ps, because its time unit is 1 ps. The ratio of
  the two clocks is then 0.02% off, which the line-rate and deadline figures of the tests carry.
- The gate-level top-level tests run at most 9 of the 15 units as netlists in one build, because the
  whole netlist has not been built. Every Verilator run of the whole netlist reads all of it and
  needs about 9 GB ("Gate-level simulation").
- At the reduced layout sizes the top level runs only `dl_basic`, `ul_basic` and `dl_carrier1`, and
  the register check `regs_reduced` runs the CSR block. The other top-level tests and the unit
  testbenches are not run at those sizes.
- In the reduced build the per-stream counters of carrier 1 sit at the places of layers 2 and 3 of
  carrier 0, and the testbench and C model follow the build ("Layout", "Reduced sizes").
- `ul_late_long_section` writes its 14-symbol section whole before the step, so no
  test has a section whose writes are still running when a step passes its first symbol. The
  tests `ul_late_after_strobe`, `ul_late_step_past` and the first round of
  `ul_section_after_capture` send their target 6 cycles before N, and the counter cannot tell a
  rejection on arrival from one at T, so the T that they read from `o_irq` may not be the
  target's.
- The map lookup path of the section tables has no register between a lane's map RAM and the lookup
  result register, so it crosses the lane grid in one cycle. The worst path of the DL glue run is
  at the lookup input of a lane (above), and the slack of the result path was not read out.
- No test makes a UL section meet a capture whose configuration it does not fit, because the
  interface specification allows no sequence at the ports that does. The C model's drop of such a
  section (`TX_DROP_GRANT`) is checked by the model self-check alone, and the RTL rule by its
  assertions. `ul_unfit_drop` runs the nearest case that the ports allow.
- A DL section that enters the table fewer than 300 cycles before play-out starts its first symbol can
  still be written while that symbol is read, and the specification leaves each of its PRBs either
  played or zero-filled and counted in `MISSING` ("Play-out head against a queued DL section"). No
  test reaches it, because it happens only outside the 4,000-cycle entry bound.
- Two time steps within one hold of the UL section lists (up to 1,440 cycles) keep the first held
  copy, and a section writer that waits for a held buffer retags it up to the rest of the hold late.
  Both are described in the section table's design note and have no test.
- The burst bound is not checked over intervals that span a write of `SHAPER_BUCKET`, for which the
  interface specification states no bound. The testbench restarts its burst check at such a write.
- Back-to-back uplink frames of 13 beats (104 bytes) or fewer cannot fill the port when the MAC takes
  them with no gap, because a frame is released only after the MAC has taken the first beat of the
  frame in front. 60-byte frames fill less of the port, and frames of 4 PRBs or more at 9 bits fill
  it.
- Each of the four chains of the beamformer and combiner keeps its own copy of the sample skew
  registers, 768 flops per unit where one shared line would need 192, so that a chain is a part with
  no flop of the glue in front of it.
