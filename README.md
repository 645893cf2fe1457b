# Goatsbeard-TTC

Goatsbeard-TTC is a spread-spectrum TT&C transponder baseband in synthesizable
Verilog-2005 for IHP SG13G2. It receives BPSK signals with 1,023-chip Gold
codes at 3.069 Mcps from a 140 MHz IF sampled at 81.92 MHz, acquires them over
±800 kHz of Doppler, tracks code and carrier, decodes the CCSDS rate-1/2 K=7
code and delivers AOS frames to memory by DMA. It also sends a spread return
link and latches ranging and Doppler measurements.

```
 adc ─► DDC ─┬─ chip dumps (E, P, L) ─► AGC ─► 4-bit chips ─┬─► correlators ─► symbol sync ─► soft symbols
             │      ▲ code NCO (per channel)                ├─► N-segment search (shared)
             │                                              └─► weak-signal search (shared, large build)
             └─ CIC/8 ─ half-band/2 ─► frequency acquisition (shared) ─► FFT engine (shared)

 soft symbols ─► Viterbi (shared) ─► frame sync + AOS check (shared) ─► frame buffer ─► DMA ─► AXI4
 measurement latch ─► DMA            APB4 ─► registers, TX frame FIFO ─► return-link modulator ─► DAC
```

## Features

- Two builds from one core: `gb_ttc_large` (two channels, weak-signal search)
  and `gb_ttc_small` (one channel).
- One clock (81.92 MHz). Per-channel front ends run at the sample rate, and
  everything slower is shared in time between the channels.
- Frequency acquisition by squaring and a 16,384-point FFT, N-segment code
  search with L = 256 and N from 1 to 64, and a weak-signal search with partial
  matched filters, a 128-point FFT and CFAR detection.
- Early-late code loop with carrier aiding, FLL-assisted Costas loop, lock
  detectors and a channel sequencer that reacquires without software.
- Symbol sync by transition histogram, 3-bit soft symbols, 64-state Viterbi
  decoder, frame sync with polarity resolution, AOS header and CRC-16 checks.
- APB4 registers with shadowed rate registers, interrupts, and an AXI4 write
  master with three rings.
- RAMs over 4,096 bits map to IHP SG13G2 single-port SRAM macros.

## Layout of the repository

| Folder | Contents |
|---|---|
| `rtl/` | RTL, shared headers in `rtl/include/`, file lists `gb_ttc_large.f` and `gb_ttc_small.f` |
| `dv/` | Testbench parts, bound checkers, C reference model, tests, known issues |
| `doc/` | Interface specification, unit specifications and the design review |
| `sw/` | Register header `gb_ttc_regs.h` |
| `syn/` | Timing constraints |
| `tools/` | Everything that names a particular tool: commands, synthesis script, versions (see `tools/README.rst`) |

## Build and test

```
make lint    # lint of both builds
make elab    # synthesis elaboration check of both builds
make test    # every test in dv/tests/ on its fixed seed
.ci/run      # all three, as CI runs them
```

`make test` prints one line per test and a summary. A test listed in
`dv/known_issues.txt` is run and reported but does not fail the target.

## Results

No results have been measured yet. While unit bodies are still missing,
`make lint` and `make elab` fail on their undriven outputs.
