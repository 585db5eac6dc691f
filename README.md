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

Test command: `make lint elab test`

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the whole design, waivers in `rtl/lint.vlt` |
| `make elab` | Yosys reads the design and checks for latches, loops, undriven and multiply driven nets |
| `make test` | unit testbenches, the top-level tests of `dv/tb/tests.list`, the register header check, the C model self-check and the numerical target |
| `make numerics` | the numerical-accuracy target alone |
| `make full-load` | the 40-slot run of both carriers and directions, outside CI |
| `make synth` | unit-by-unit ASAP7 synthesis and timing with the OpenROAD flow, outside CI, results in `doc/synthesis.rst` |

The tools are Verilator 5.052, slang, Yosys with read_slang and Python 3 with NumPy. `.ci/run`
installs the Debian packages it needs and runs the test command.

## Measured results

| Target | Requirement | Measured | Make target |
|---|---|---|---|
| DL sustained load, both carriers at 273 PRBs, 4 layers, 9-bit BFP, line-rate bursts in random order | zero ingress drops and zero radio-port underruns over 40 slots | 0 drops and 0 underruns over 40 slots, every carrier-symbol bit-exact to the C model | `make full-load` |
| UL completion at full allocation, shaper at 20 Gb/s | every symbol's packets leave within 30 us of its last RE | worst symbol 2.50 us over 560 symbols | `make full-load` |
| UL burst bound over any 2 us | at most rate × interval + bucket (23,000 bytes) | peak 6,232 bytes | `make full-load` |
| C model DL error against NumPy, 256-QAM at −12 dBFS | below −65 dB | −86.0 dB at every width 8 to 16 | `make numerics` |
| C model error against the uncompressed source, width 16 | below −65 dB | −86.0 dB | `make numerics` |
| Compression and beamforming bit-exact to the C model | bit-exact | bit-exact in every unit and top-level test | `make test` |
| Full-size simulation rate | at least 40,000 core cycles per second | 27,172 core cycles per second | `make full-load` |

The full-load run takes about 8 minutes of simulation after a 7-minute build, so CI runs the shorter tests of `make test` instead, among
them `dl_two_carriers` and `ul_two_carriers` at full size over 2 symbols.

## Known issues

- The full-size run simulates 27,172 core cycles per second against the 40,000 it needs to fit CI,
  so the 40-slot targets are measured by `make full-load` outside CI.
- Coverage, formal proofs, mutants and layout are not built yet.
- `make synth` times all 13 units before placement. The beamformer and combiner still fail setup at
  the slow corner by 31.7 ps and 15.4 ps on 3 endpoints each, from a skew register through the
  fan-out to 16 partial multipliers. Input-port hold fails by 6.6 ps in the ingress and play-out
  runs, before hold repair. Figures are in `doc/synthesis.rst`.
- The two RAM wrappers repeat the same macro-shape selection under `GFH_ASAP7_MACROS`, which could
  move into one shared function.
- At a MAC-domain reset, a frame whose last beat is still waiting at the MAC TX port, or left a few
  core cycles before the reset was seen, is counted in `TX_FRAMES` although the MAC may not have
  received it whole. Only the counter is affected.
- The jitter buffer's "ring slot held by another symbol" early case cannot occur, because ring tags
  follow the head. The check is kept as specified.
- `RSN_UL_LOAD` is never reported, because the uplink load equals the downlink load, which is checked
  first.
- Back-to-back minimum-size uplink frames cannot fill the port, because a frame is released only after
  the MAC has taken the first beat of the frame in front.
- The model has no configuration-check function, so `csr_reject` takes its expected reasons from the
  rules in `doc/registers.rst`, one broken rule per write.
