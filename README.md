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
- DL beamformer and UL combiner from one systolic complex-MAC cell with two-stage multipliers and
  one rounding.
- Play-out scheduler with credit-based read-ahead, underrun counting and time-step rebase.
- UL capture, earliest-deadline-first transmit scheduler, MTU split, token-bucket shaper and a window
  check at grant and at release.
- Egress with header builder, realigner, frame store and sequence stamping on the MAC side.
- APB4 registers with configuration validation, 128 saturating counters and interrupts.

The specification is `doc/interface.rst` with the register map in `doc/registers.rst`. Unit notes are in
`doc/design/`, the test plan in `doc/test_plan.rst` and the review table in `doc/design_review.rst`. The C
register header is `include/gfh_regs.h`.

## Building and testing

Test command: `make lint elab test coverage formal mutants`

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the whole design, waivers in `rtl/lint.vlt` |
| `make elab` | Yosys reads the design and checks for latches, loops, undriven and multiply driven nets |
| `make test` | unit testbenches, the top-level tests of `dv/tb/tests.list`, the register header check, the C model self-check and the numerical target |
| `make numerics` | the numerical-accuracy target alone |
| `make formal` | SymbiYosys proofs of `formal/` at small sizes: jitter buffer bitmap, shaper bound, egress sequence IDs |
| `make coverage` | line, branch and cover-point coverage of every unit and top-level test, outside CI for now |
| `make mutants` | the 30 deliberate test bugs of `dv/mutants/mutants.tsv`, each on a copy of the RTL, outside CI for now |
| `make full-load` | the 40-slot run of both carriers and directions alone, which `make test` also runs |
| `make synth` | ASAP7 synthesis and timing of the 15 unit instances with the OpenROAD flow, outside CI, results in `doc/synthesis.rst` |
| `make sta-top` | timing of the paths between units, on the unit netlists linked under the top level, outside CI |

The tools are Verilator 5.052, slang, Yosys with read_slang, SymbiYosys with Bitwuzla, eqy, ccache
and Python 3 with NumPy. `.ci/run`
installs the Debian packages it needs and runs the test command.

## Measured results

| Target | Requirement | Measured | Make target |
|---|---|---|---|
| DL sustained load, both carriers at 273 PRBs, 4 layers, 9-bit BFP, line-rate bursts in random order | zero ingress drops and zero radio-port underruns over 40 slots | 0 drops and 0 underruns over 40 slots, every carrier-symbol bit-exact to the C model | `make test` (`full_load`) |
| UL completion at full allocation, shaper at 20 Gb/s | every symbol's packets leave within 30 us of its last RE | worst symbol 2.50 us over 560 symbols | `make test` (`full_load`) |
| UL burst bound over any 2 us | at most rate × interval + bucket (23,000 bytes) | peak 6,232 bytes | `make test` (`full_load`) |
| C model DL error against NumPy, 256-QAM at −12 dBFS | below −65 dB | −86.0 dB at every width 8 to 16 | `make numerics` |
| C model error against the uncompressed source, width 16 | below −65 dB | −86.0 dB | `make numerics` |
| Compression and beamforming bit-exact to the C model | bit-exact | bit-exact in every unit and top-level test | `make test` |
| Full-size simulation rate | at least 40,000 core cycles per second | about 21,000 core cycles per second of processor time, so the 40 slots take about 10 minutes of one core | `make test` (`full_load`) |
| DL at the section limit, 64 sections of 4 or 5 PRBs per stream, one U-plane frame each | zero drops and underruns, bit-exact | 0 drops, 0 underruns, bit-exact over 14 symbols | `make test` (`dl_small_frames`) |
| UL at the section limit, shaper at 20 Gb/s | within 30 us | worst 14.46 us, burst peak 6,152 of 23,000 bytes | `make test` (`ul_small_frames`) |
| Longest APB access | stated in the register map | 30 cycles, asserted in every test | `make test` (`csr_access_bound`) |

`make test` starts the full-load run first and runs the other tests beside it, and prints one line per
target with its figure and verdict.

### Proofs, coverage and mutants

| Check | Result | Make target |
|---|---|---|
| Jitter buffer ring and valid bitmap, 2 PRBs per symbol | proved by k-induction (k = 4 and 8) | `make formal` |
| Shaper bound, rate and bucket fixed | proved by k-induction (k = 8) | `make formal` |
| Shaper with the bucket written at run time | bounded, no failure to depth 24 | `make formal` |
| Egress sequence IDs through cuts and resets | proved by k-induction (k = 12) | `make formal` |
| Line and branch coverage over `rtl/` | 99.8% of lines and 99.6% of branches after 26 listed exclusions, every cover point hit except the full transmit queue and the range rejects, excluded with their reasons | `make coverage` |
| Mutants | 26 killed, 1 proved equivalent with eqy, 2 waived with their reasons, and M14 caught by `ul_step_discard` only in a run with assertions non-fatal, before the slack assertion was fixed | `make mutants` |

The coverage and mutant figures come from runs of those targets on this machine before the last
changes to the transmit scheduler's assertions. Neither target is in the test command yet, because
together they need about 76 minutes of CPU time.

## Known issues

- The full-size simulation rate is short of the 40,000 cycles per second that the 40-slot run was
  budgeted at, so `make test` takes about 10 minutes more than its other tests need.
- `make coverage` and `make mutants` run outside CI, and layout is not built yet.
- `make synth` times all 13 units before placement. The beamformer and combiner fail setup at the
  slow corner by 49.3 ps (2 endpoints) and 24.4 ps (4 endpoints), inside the 16 × 8 partial multiply
  of `gfh_cmac`, after two attempts. The earlier structure measured −31.7 ps and −15.4 ps in one run
  and −82.9 ps and −30.8 ps in another. Figures are in `doc/synthesis.rst`.
- `make sta-top` finds no failing path between units before placement, with ideal clocks. The
  tightest are 133.9 ps of setup (UL section table into the transmit scheduler) and 9.8 ps of hold
  (beamformer into the play-out FIFO), so hold repair in layout is still expected.
- The two RAM wrappers repeat the same macro-shape selection under `GFH_ASAP7_MACROS`, which could
  move into one shared function.
- At a MAC-domain reset, a frame whose last beat is still waiting at the MAC TX port, or left a few
  core cycles before the reset was seen, is counted in `TX_FRAMES` although the MAC may not have
  received it whole. Only the counter is affected.
- Back-to-back uplink frames of 13 beats (104 bytes) or fewer cannot fill the port, because a frame is
  released only after the MAC has taken the first beat of the frame in front. 60-byte frames reach
  about 76% of the port. Frames of 4 PRBs or more at 9 bits fill it.
- The MAC model takes TX frames at 25 Gb/s of frame bytes, without the 24 bytes of preamble, FCS and
  gap of each frame, so measured uplink completions are shorter than on a real port.
- `DL_REJ_RANGE` and `UL_REJ_RANGE` count only a section whose carrier configuration changes between
  the receive checks and the section table, and no test reaches that case.
