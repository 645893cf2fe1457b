# Goatsbeard-TTC

Goatsbeard-TTC is a spread-spectrum TT&C transponder baseband in synthesizable
Verilog-2005 for IHP SG13G2. It receives BPSK signals spread with 1,023-chip
Gold codes at 3.069 Mcps from a 140 MHz IF sampled at 81.92 MHz, acquires them
over ±800 kHz of Doppler, tracks code and carrier, decodes the CCSDS rate-1/2
K=7 code, checks AOS frames and writes them to memory over AXI4. The return
link, the measurement latch and the weak-signal search of the architecture are
not built yet (see the known issues below).

```
 adc ─► DDC ─┬─ chip dumps (E, P, L) ─► AGC ─► 4-bit chips ─┬─► correlators ─► symbol sync ─► soft symbols
             │      ▲ code NCO (per channel)                └─► N-segment search (shared)
             │
             └─ CIC/8 ─ half-band/2 ─► frequency acquisition (shared) ─► FFT engine (shared)

 soft symbols ─► Viterbi (shared) ─► frame sync + AOS check (shared) ─► frame buffer ─► DMA ─► AXI4
 APB4 ─► registers, interrupts            loop processor (shared) ─► Doppler and code-rate words
```

## Features

- Two builds from one core: `gb_ttc_large` (two receive channels) and
  `gb_ttc_small` (one channel). One clock, the 81.92 MHz sample clock.
- Per-channel DDC with a 32-bit carrier NCO, early, prompt and late chip
  dumps, AGC to 4-bit chips, code NCO with a programmable Gold code generator.
- Frequency acquisition by squaring a 5.12 Msps stream and a 16,384-point FFT
  with peak interpolation and a weighted FLL update, applied only when the peak
  stands out of the mean bin power. Acquisition attempts start from a
  programmed Doppler centre word. The FFT engine is shared and runs 128 to
  16,384 points over four single-port SRAM banks.
- N-segment code search with L = 256, N from 1 to 64 at run time, a
  time-shared correlator, normalized threshold and verification on recurrence.
- Shared loop processor: early-minus-late DLL with carrier aiding,
  FLL-assisted Costas PLL and lock detectors. A channel sequencer acquires,
  tracks and reacquires without software, with a limit on every waiting state.
- Symbol sync by transition histogram refined to one chip, 3-bit soft symbols,
  a shared 64-state Viterbi decoder with node sync, and shared frame sync with
  ASM polarity, AOS header and CRC-16 checks.
- APB4 registers with shadowed rate registers and per-channel commit,
  interrupts, per-channel soft reset, and an AXI4 write master with one frame
  ring per channel and one ring for measurement records.
- RAMs over 4,096 bits map to IHP SG13G2 single-port SRAM macros.

## Repository

| Folder | Contents |
|---|---|
| `rtl/` | RTL, shared headers in `rtl/include/`, file lists `gb_ttc_large.f` and `gb_ttc_small.f` |
| `dv/` | Testbench parts (`tb/`), bound checkers, the C reference model (`model/`), tests (`tests/`), mutants, known issues |
| `doc/` | `interface.rst` (ports, registers, resets and every unit's arithmetic), `design_review.rst` |
| `sw/` | Register header `gb_ttc_regs.h` |
| `syn/` | Timing constraints and the area report |
| `tools/` | Everything that names a particular tool: commands, synthesis script, versions (see `tools/README.rst`) |

## Build and test

```
make lint           # lint of both builds
make elab           # synthesis elaboration check of both builds
make test           # every test in dv/tests/ on its fixed seed, JOBS at once
make mutants        # the deliberate faults of dv/mutants/mutants.tsv
.ci/run             # lint, elab, test and mutants, as CI runs them
```

Longer runs, outside CI:

```
make target-fll     # FLL target over 96 trials
make target-pd      # detection and false-alarm target over 400 trials
make srch-mults     # multipliers of the search unit
make synth          # synthesis of both builds and the area ratio (needs PDK_ROOT)
make mutant-proofs  # equivalence proofs of the faults listed as equivalent
```

`make test` prints one line per test and a summary. A test listed as
`failing` in `dv/known_issues.txt` is run and reported but does not fail the
target. That file also lists the known weaknesses and the features not built.

## Results

Figures measured on this tree. Targets are the requirements' figures.

| Target | Requirement | Measured | Make target |
|---|---|---|---|
| Frequency lock | within ±156 Hz in at most 40 FLL updates from any Doppler within ±800 kHz at −10 dB chip SNR | 96 of 96 trials (±800 kHz, half-bin offsets near the extremes and at random, uniform draws) inside ±156 Hz by update 7 | `make target-fll` |
| Detection | Pd ≥ 85 % over 400 trials at SF 12, N = 32, −18 dB chip SNR after frequency lock | Pd 400/400 = 1.000 | `make target-pd` |
| False alarm | ≤ 2.5 × 10⁻⁵ per tested cell at θ = 0.3 | 1 in 408,400 cells = 2.45 × 10⁻⁶ | `make target-pd` |
| Detection margin | reported only, −19 dB | Pd 397/400 = 0.9925 (same noise seeds as the −18 dB run) | `make target-pd` |
| Search multipliers | ≤ 80 at N = 32 | 11 multipliers and 32 sign multipliers, 43 in all, the same at every N | `make srch-mults` |
| Area ratio | large standard-cell area < 1.6 × small | 2,042,356 µm² / 1,497,599 µm² = 1.364, without the weak-signal search, which is not built | `make synth` |
| Clock | 81.92 MHz at the slow and fast corners | slow corner only: met with 0.21 ns (small) and 0.17 ns (large) to spare by the synthesis estimate of the layout; no layout run, no fast corner | `make synth` |

In CI, `make test` runs every test (44 tests and the NumPy check of the
model's FFT, none of them listed as failing), and `make mutants` runs the 30 faults of the mutant table: 28 are
killed by their tests, one is proved equivalent (`make mutant-proofs`) and one
is waived with its reason in `dv/mutants/waivers.txt`. `target_fll` and
`target_pd` are reduced forms of the target runs with three trials each. Every
test is also built and run in Verilator 5.052 outside CI, where all pass
except `dma_model`, which is listed as a known weakness.
