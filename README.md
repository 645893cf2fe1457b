# Goatsbeard-TTC

Goatsbeard-TTC is a spread-spectrum TT&C transponder baseband in synthesizable
Verilog-2005 for IHP SG13G2. It receives BPSK signals spread with 1,023-chip
Gold codes at 3.069 Mcps from a 140 MHz IF sampled at 81.92 MHz, acquires them
over ±800 kHz of Doppler, tracks code and carrier, decodes the CCSDS rate-1/2
K=7 code, checks AOS frames and writes them to memory over AXI4. It transmits a
spread return link slaved to a receive channel for turnaround ranging, latches
code and carrier phase measurements, and carries its own protection against
single-event upsets. The large build adds a weak-signal PMF-FFT search.

```
 adc ─► DDC ─┬─ chip dumps (E, P, L) ─► AGC ─► 4-bit chips ─┬─► correlators ─► symbol sync ─► soft symbols
             │      ▲ code NCO (per channel)                └─► N-segment search (shared)
             │
             │                                              └─► weak-signal PMF search (shared, large) ─┐
             └─ CIC/8 ─ half-band/2 ─► frequency acquisition (shared) ─► FFT engine (shared) ◄──────────┘

 soft symbols ─► Viterbi (shared) ─► frame sync + AOS check (shared) ─► frame buffer ─► DMA ─► AXI4
 APB4 ─► registers, interrupts            loop processor (shared) ─► Doppler and code-rate words
 APB4 ─► TX frame FIFO ─► ASM, encoder, Gold spreading ─► DAC      (code epoch slaved to a channel)
 code and carrier phases ─► measurement latch ─► DMA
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
- Weak-signal search in the large build, at SF 2,046 and up: a bank of 32
  partial matched filters at half-chip spacing, 32 zero-padded 128-point
  transforms per data bit on the shared FFT engine with a double-buffered
  memory, non-coherent accumulation with a Doppler-dependent address shift,
  and a threshold from the cells' mean and mean absolute deviation.
- Symbol sync by transition histogram refined to one chip, 3-bit soft symbols,
  a shared 64-state Viterbi decoder with node sync, and shared frame sync with
  ASM polarity, AOS header and CRC-16 checks.
- APB4 registers with shadowed rate registers and per-channel commit,
  interrupts, per-channel soft reset, and an AXI4 write master with one frame
  ring per channel and one ring for measurement records.
- Return-link modulator: TX frame FIFO written over APB, idle frames, ASM,
  the CCSDS convolutional encoder, Gold spreading with its own code NCO and
  BPSK samples on the DAC bus. Its code epoch follows a chosen receive channel
  in TRACK with a fixed turnaround delay, freewheels otherwise and steers back
  with a bounded rate offset.
- Measurement latch: periodic, external and register triggers latch the
  sample count and every channel's code phase to 1/256 chip, Doppler phase,
  Doppler word and lock state, and the return link's phase, in one cycle,
  into a two-deep queue for the DMA and APB snapshot registers.
- Upset protection: parity on every writable register word, voted copies of
  the DMA pointers and counts, the time and epoch counters and the Doppler
  cycles, legal-value checks on every state machine with recovery through
  the channel's abort path, a draining DMA recovery, and a CRC check of each
  frame slot as the DMA reads it.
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
make target-weak    # weak-search detection and false alarms against alpha, and top-level runs
make tx-long        # the return link's long steer and a whole frame at SF 30,690
make seu-seeds      # the upset tests at more injection seeds
make seu-quiet      # both channels, measurements and the return link without upsets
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
| Area ratio | large standard-cell area < 1.6 × small | 2,711,017 µm² / 1,842,283 µm² = 1.472, with the weak-signal search in the large build | `make synth` |
| Clock | 81.92 MHz at the slow and fast corners | slow corner only: met with 0.37 ns (small) and 0.18 ns (large) to spare by the synthesis estimate of the layout; no layout run, no fast corner | `make synth` |

Other figures, for which the requirements set no target:

| Figure | Measured | Make target |
|---|---|---|
| Weak-signal search area | 478,775 µm², its 4,096 × 16 accumulator macro included | `make synth` |
| Upset protection area | 115,370 µm² (2.13 %) in the large build and 92,848 µm² (2.23 %) in the small build, by class in the area table; every register copy and state check is present in both netlists | `make synth` |
| Weak-search detection | one dwell at the right block and sub-band, 12 of 12 at −35 dB chip SNR with Q = 16, and 12 of 12 at −40 dB with Q = 32, from chip codes of a baseband model rather than the ADC path | `make target-weak WEAK_TRIALS=12 WEAK_NOISE_TRIALS=6` |
| Weak-search false alarm per noise cell, Q = 16 | α 3: 1.97 × 10⁻², α 4: 6.1 × 10⁻³, α 5 (reset): 1.83 × 10⁻³, α 6: 7.7 × 10⁻⁴, α 8 and 10: 0 of 24,576 | `make target-weak WEAK_TRIALS=12 WEAK_NOISE_TRIALS=6` |

The small build's standard-cell area grew from 1,497,599 µm² with the return
link, the measurement latch and the upset protection, which both builds carry.
The weak-signal search is in the large build only. The top-level runs of the
weak search inside `make target-weak` at spacings of 13 and 26 sixteenths of a
chip did not reach TRACK within their limits, and the run at spacing 3 passed.

In CI, `make test` runs every test in `dv/tests` (73 tests and the NumPy check
of the model's FFT). Three tests fail and are listed as failing in
`dv/known_issues.txt`: `top_regs_large` (a verified sidelobe of the code
search at high chip SNR), `top_hard_reset_large` (carrier lock lost after the
hard reset, not traced) and `top_weak_large` (no frame of the weak channel
within the run). `make mutants` runs the 46 faults of the mutant table: 41 are
killed by their tests, three are proved equivalent (`make mutant-proofs`) and
two are waived with their reasons in `dv/mutants/waivers.txt`. `target_fll` and
`target_pd` are reduced forms of the target runs with three trials each. The
Verilator builds of the tests were not all rerun on this tree; the upset,
weak-search, measurement and return-link tests that were built in Verilator
5.052 passed there.
