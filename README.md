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
  programmed Doppler centre word. The capture products and the fraction search
  run on two time-shared multipliers. The FFT engine is shared and runs 128 to
  16,384 points over four single-port SRAM banks, and a waiting FLL request is
  granted within a stated bound whatever the weak search asks.
- N-segment code search with L = 256, N from 1 to 64 at run time, a
  time-shared correlator, normalized threshold, the largest crossing of each
  scan as candidate, and verification on recurrence.
- Shared loop processor: early-minus-late DLL with carrier aiding, Costas
  PLL with an FLL term scaled by the dump length, errors normalized by an
  averaged prompt power, and lock detectors that count the balance of passing
  and failing intervals. A channel sequencer acquires, tracks and reacquires
  without software, with a limit on every waiting state, and leaves TRACK
  when the code phase stands still.
- Weak-signal search in the large build, at SF 2,046 and up: a bank of 32
  partial matched filters at half-chip spacing, 32 zero-padded 128-point
  transforms per data bit on the shared FFT engine with a double-buffered
  memory, non-coherent accumulation with a Doppler-dependent address shift,
  and a threshold from the cells' mean and mean absolute deviation.
- Symbol sync by transition histogram refined to one chip, with a pass count
  of the one-chip level programmable per channel (64 to 1,024), 3-bit soft symbols,
  a shared 64-state Viterbi decoder with node sync over a programmable window,
  and shared frame sync with ASM polarity, AOS header and CRC-16 checks. A
  channel in TRACK that holds symbol lock without frame lock for a
  programmable number of frame periods drops its symbol edge and searches
  again, so a wrong edge is left without software.
- APB4 registers with shadowed rate registers and per-channel commit (a
  commit of unchanged words restarts nothing, so software can rewrite the
  whole configuration at any time), interrupts, per-channel soft reset, one
  register that starts or stops several channels in the same cycle, a version
  register, and an AXI4 write master with one frame ring per channel and one
  ring for measurement records.
- Return-link modulator: TX frame FIFO written over APB, idle frames, ASM,
  the CCSDS convolutional encoder, Gold spreading with its own code NCO and
  BPSK samples on the DAC bus. Its code epoch follows a chosen receive channel
  in TRACK with a fixed turnaround delay, freewheels otherwise and steers back
  with a bounded rate offset.
- Measurement latch: periodic, external and register triggers latch the
  sample count and every channel's code phase to 1/256 chip, Doppler phase,
  Doppler word and lock state, and the return link's phase, in one cycle,
  into a two-deep queue for the DMA and APB snapshot registers.
- Upset protection: parity on every writable register word (the channel words
  checked by a scrub that shares the register read path), voted copies of the
  DMA pointers and counts, the time and epoch counters, the Doppler cycles and
  the measurement latch's sequence number, drop count and queue pointers, all
  in one voted-register module whose copies load one next value, legal-value
  checks on every state machine and FIFO count with recovery
  through the channel's abort path, a draining DMA recovery, and a CRC check
  of each frame slot on the DMA's one read of it.
- RAMs over 4,096 bits map to IHP SG13G2 single-port SRAM macros.

## Repository

| Folder | Contents |
|---|---|
| `rtl/` | RTL, shared headers in `rtl/include/`, file lists `gb_ttc_large.f` and `gb_ttc_small.f` |
| `dv/` | Testbench parts (`tb/`), bound checkers, the C reference model (`model/`), tests (`tests/`), mutants, known issues |
| `doc/` | `interface.rst` (ports, registers, resets and every unit's arithmetic), `design_review.rst`, `testplan.rst` |
| `sw/` | Register header `gb_ttc_regs.h` |
| `syn/` | Timing constraints, the area report and the layout settings (`syn/pnr/`) |
| `tools/` | Everything that names a particular tool: commands, synthesis script, versions (see `tools/README.rst`) |

## Build and test

```
make lint           # lint of both builds
make elab           # synthesis elaboration check of both builds
make test           # every test in dv/tests/ on its fixed seed, JOBS at once
make mutants        # the deliberate faults of dv/mutants/mutants.tsv
make test-verilator # the tests that must also pass in the second simulator
make formal         # the formal proofs of dv/formal
make coverage       # line, branch and cover-point coverage of both builds in the second simulator
.ci/run             # lint, elab, test, test-verilator, mutants, formal and coverage, as CI runs them
```

Longer runs, outside CI:

```
make target-fll     # FLL target over 96 trials
make target-pd      # detection and false-alarm target over 400 trials
make srch-mults     # multipliers of the search unit
make synth          # synthesis of both builds and the area ratio (needs PDK_ROOT)
make pnr            # layout, report check, equivalence and gate-level test of both builds (needs PDK_ROOT and FLOW_HOME)
make mutant-proofs  # equivalence proofs of the faults listed as equivalent
make target-weak    # weak-search detection and false alarms against alpha, and top-level runs
make tx-long        # the return link's long steer and a whole frame at SF 30,690
make seu-seeds      # the upset tests at more injection seeds
make seu-quiet      # both channels, measurements and the return link without upsets
make target-chain-low-snr  # reset to frames in memory at SF 12 and -18 dB chip SNR, several stimulus seeds
make target-symsync # symbol sync lock time, edge error and recovery time at SF 12, 2,046 and 30,690
make symsync-passes # wrong locks and lock time of the model's edge search for each CH_SF.SYM_PASSES
make srch-theta     # the search's noise-alone R^ and threshold at each N, on the model
make formal-deep    # the DMA's ring and record proofs at depth 25
```

`make test` prints one line per test and a summary. A test listed as
`failing` in `dv/known_issues.txt` is run and reported but does not fail the
target. That file also lists the known weaknesses of the design and the
limits of its tests and figures.

## Results

This is release 1.0. Every figure below was measured on this version of the
tree by the make target named beside it, and the targets are the
requirements' own figures. Run times come from a machine shared with other
jobs and vary two-fold from run to run.

| Requirement | Target | Measured | Make target |
|---|---|---|---|
| Detection | Pd ≥ 85 % over 400 seeded trials at SF 12, N = 32, −18 dB chip SNR, any Doppler within ±800 kHz after frequency lock | Pd 400/400 = 1.000 | `make target-pd` |
| False alarm | ≤ 2.5 × 10⁻⁵ per tested cell at θ = 0.3 | 1 in 408,400 cells = 2.45 × 10⁻⁶ | `make target-pd` |
| Detection margin | reported only, −19 dB | Pd 397/400 = 0.9925, false alarm 2.45 × 10⁻⁶ (the noise seeds of the −18 dB run) | `make target-pd` |
| Frequency lock | inside ±156 Hz within 40 FLL updates from any Doppler within ±800 kHz at −10 dB chip SNR | 96 of 96 trials (±800 kHz, half-bin offsets near the extremes and at random, uniform draws) inside ±156 Hz, the latest by update 7 | `make target-fll` |
| Area ratio | large standard-cell area < 1.6 × small | 2,572,464 µm² / 1,689,639 µm² = 1.522, with the weak-signal search in the large build; the target fails if the ratio reaches 1.6 | `make synth` |
| Search multipliers | ≤ 80 at N = 32 | 10 multipliers and 32 sign multipliers, 42 in all, the same at every N | `make srch-mults` |
| Correlator aggregate | equal to the direct N-segment sum bit for bit | proved at every N at L = 256: segment sums by k-induction at N = 1 to 32 and bounded (one run) at N = 64, quarter squares, and the chain recursion by k-induction at every N; the `srch` test compares R_N with the model at every N | `make formal`, `make test` |
| FFT accuracy | within a stated bound of double precision | every transform of the NumPy check inside the bound of the FFT specification (97 cases), and the engine bit for bit against the model | `make test` |
| Phase continuity | code and carrier phase without gaps across rate switches and reacquisition | `top_rate_switch_small`, `top_meas_rate_small`, `top_los_reacq_small` and `top_los_relock_small` pass | `make test` |
| Frame delivery | every frame that passes its CRC reaches memory once and in order | frame sync slot ownership and order proved by k-induction, DMA record order and accounting bounded at depth 20, the AXI rules and the drain bound after an upset by k-induction; `fsy_model`, `dma_model` and the chain tests check every frame against the model | `make formal`, `make test` |
| Corner cases | the five of the requirements | a transition every 12 chips (`symsync`, `srch`, `top_chain_small`), Doppler on a half bin and at ±800 kHz (`freq_acq`, `top_doppler_sign_small`, `target_fll`), code Doppler slipping a sample in a dwell (`srch`, `srch_smoke`), both FFT requests with a measurement epoch (`top_meas_fft_large`), loss of signal mid-frame and reacquisition at another rate (`top_los_reacq_small`) | `make test` |
| Clock, slow corner | 81.92 MHz after layout, both builds | setup slack 0.685 ns (large) and 0.448 ns (small), hold slack 0.478 ns and 0.450 ns | `make pnr` |
| Clock, fast corner | 81.92 MHz after layout, both builds | setup slack 1.806 ns (large) and 1.454 ns (small), hold slack 0.099 ns and 0.103 ns | `make pnr` |
| Routing | every net routed, no router DRC violation | both builds: every net routed (209,290 and 137,187 nets), 0 router DRC violations, no power rail without vias | `make pnr-check` |
| Equivalence | each routed netlist equal to its RTL | both builds equivalent, RTL to synthesized netlist (62 s and 72 s) and synthesized to routed netlist (6 s and 5 s); every voted copy present in the routed netlists (27 of 27 and 25 of 25) | `make pnr-equiv` |
| Gate-level test | the synthesized netlist passes a top-level test and leaves reset from X with every control output known | both builds pass the chain test, and every control output is known in all 5,204,795 (large) and 3,041,432 (small) cycles after reset, started from unknown values | `make pnr-gates` |
| Lint and elaboration | Verilator -Wall and slang clean, every waiver with a reason; no latch, loop, undriven or multiply driven net | both builds clean | `make lint`, `make elab` |
| Tests | every test passes | 91 test folders, the NumPy check of the model's FFT and the check of the register header against the register map all pass; none is listed as failing | `make test` |
| Coverage | 90 % of RTL lines and branches, every cover point of the test plan | lines 3,201 of 3,254 (98.37 %), branches 1,598 of 1,646 (97.08 %) over both builds, 4 unreachable lines excluded with their reasons in `dv/coverage/exclusions.txt`; 147 of 147 cover bins in 41 cover points hit | `make coverage` |
| Formal proofs | ordering, ownership, nothing lost or duplicated, progress within a bound | 30 proofs and 1 cover run pass, 23 unbounded (k-induction or PDR) and 7 bounded with their depths, the longest 81 s of its 420 s limit; listed below, and `doc/spec/formal.rst` gives each size and environment | `make formal` |
| Mutants | 30 drawn one-line faults, at most two waived | 46 drawn faults: 41 killed by their tests, 3 proved equivalent (`make mutant-proofs`) and 2 waived with their reasons in `dv/mutants/waivers.txt` | `make mutants` |
| CI | about half an hour | 22 minutes on a clean clone with an empty HOME (lint 5 s, elab 1 s, test 252 s, test-verilator 12 s, mutants 130 s, formal 315 s, coverage 586 s) | `.ci/run` |

`dv/known_issues.txt` lists what remains: the limits of tests and figures,
each with its reason. No test is listed as failing.

### Layout

Both builds are laid out whole by the stock OpenROAD flow from
`syn/pnr/config_large.mk` and `config_small.mk` and the one SDC file
`syn/gb_ttc.sdc`, with the SRAM macros placed by the flow's macro placer
inside 20 µm halos. `syn/pnr/README.rst` describes the floorplan, the power
grid over the macros and the checks, and `tools/README.rst` which tool runs
each step. Cell area and utilization count every cell but fill and decap
cells, and utilization is that area over the core area that the macros leave.

| Figure | Large build | Small build | Make target |
|---|---|---|---|
| Die | 2,800 × 2,800 µm (7.84 mm²) | 2,400 × 2,400 µm (5.76 mm²) | `make pnr-layout` |
| Core | 7.60 mm² | 5.56 mm² | `make pnr-layout` |
| SRAM macros | 10, 2.695 mm² | 9, 2.320 mm² | `make pnr-layout` |
| Cells, without fill | 208,718, 3.094 mm² | 136,623, 2.019 mm² | `make pnr-layout` |
| Utilization | 63.0 % | 62.4 % | `make pnr-layout` |
| Setup slack, slow corner | 0.685 ns | 0.448 ns | `make pnr-check` |
| Setup slack, fast corner | 1.806 ns | 1.454 ns | `make pnr-check` |
| Hold slack, slow corner | 0.478 ns | 0.450 ns | `make pnr-check` |
| Hold slack, fast corner | 0.099 ns | 0.103 ns | `make pnr-check` |
| Router DRC violations | 0 | 0 | `make pnr-check` |
| Nets without wires | 0 of 209,290 | 0 of 137,187 | `make pnr-check` |
| Power rails without vias (PDN-0257) | 0 | 0 | `make pnr-check` |
| Synthesis run time | 277 s | 296 s | `make pnr-synth` |
| Layout run time, GDS merge included | 331 s | 188 s | `make pnr-layout` |
| Equivalence, RTL to synthesized netlist | equivalent, 62 s | equivalent, 72 s | `make pnr-equiv` |
| Equivalence, synthesized to routed netlist | equivalent, 6 s | equivalent, 5 s | `make pnr-equiv` |
| Voted copies in the routed netlist | 27 of 27 | 25 of 25 | `make pnr-equiv` |
| Gate-level chain test from unknown values | passed, control outputs known in all 5,204,795 cycles after reset, 963 s | passed, control outputs known in all 3,041,432 cycles after reset, 470 s | `make pnr-gates` |

### Area by unit

Synthesis keeps every module, so each cell of the netlist carries the path of
its instance and `make synth` splits the area by unit. Standard-cell areas
are in µm² at the slow corner, with the SRAM macros apart. "Core" is the
logic of `gb_ttc_core` itself and "other" the buffers that synthesis placed at
the top level. Channel 1's units exist in the large build only. Synthesis
aims at 80 % of the clock period, so that paths meet the clock before the
layout sizes their cells. Against the table of the previous version
(2,706,188 µm² and 1,816,995 µm²) the largest changes are symbol sync, whose
edge decision now takes 20 cycles and which fell from about 95,000 µm² to
about 50,000 µm² a channel, frequency acquisition, whose slow-rate products
now share two multipliers (about 134,000 to 104,000 µm²), and the DMA, whose
voted copies now load one next value by construction.

| Unit | Instance | Small | Large | Macros, small | Macros, large |
|---|---|---:|---:|---:|---:|
| DDC, each channel | `g_ch[c].u_rx.u_ddc` | 131,228 | 132,941 and 133,040 | | |
| AGC, each channel | `g_ch[c].u_rx.u_agc` | 27,714 | 28,224 and 28,175 | | |
| Tracking channel, each | `g_ch[c].u_rx.u_trk` | 103,845 | 103,674 and 103,825 | | |
| Symbol sync, each channel | `g_ch[c].u_rx.u_symsync` | 48,949 | 50,292 and 50,294 | | |
| Channel sequencer, each | `g_ch[c].u_rx.u_seq` | 14,662 | 15,387 and 15,120 | | |
| Receive channel glue | `g_ch[c].u_rx` | 2,320 | 1,351 and 1,270 | | |
| Loop | `u_loop` | 192,048 | 249,598 |  |  |
| FFT engine | `u_fft` | 174,271 | 174,856 | 1,966,535 | 1,966,535 |
| Frequency acquisition | `u_freq_acq` | 104,595 | 104,637 |  |  |
| Code search | `u_code_search` | 307,021 | 306,949 | 100,978 | 100,978 |
| Weak search | `g_weak.u_weak_search` |  | 229,838 |  | 257,609 |
| Decoder | `u_viterbi` | 105,493 | 157,868 | 93,181 | 150,102 |
| Frame sync | `u_frame_sync` | 25,099 | 47,380 | 79,720 | 140,183 |
| DMA | `u_dma` | 171,988 | 199,855 |  |  |
| Registers | `u_regs` | 153,427 | 280,657 |  |  |
| Interrupts | `u_irq` | 1,147 | 1,729 |  |  |
| Measurement latch | `u_meas` | 63,306 | 83,609 |  |  |
| Return link | `u_tx_mod` | 48,829 | 50,245 | 79,720 | 79,720 |
| Synchronizers | `u_rst_sync`, `u_meas_sync` | 196 | 196 | | |
| Core | `u_core` | 10,248 | 17,902 | | |
| Other | top level | 3,255 | 3,552 | | |
| Total | | 1,689,639 | 2,572,464 | 2,320,133 | 2,695,126 |

### Formal proofs

One run of `make formal` in the CI run of this version (`FORMAL_JOBS=2`,
315 s in all). Each proof has a limit of 420 s.

| Proof | Engine | Result | Time |
|---|---|---|---|
| `srch_chain_n64` | smtbmc bitwuzla | unbounded, k-induction at depth 26 | 81 s |
| `dma_ring_place` | smtbmc bitwuzla | bounded, depth 20 | 62 s |
| `dma_record` | smtbmc bitwuzla | bounded, depth 20 | 57 s |
| `srch_n64` | smtbmc bitwuzla | bounded, depth 32 | 27 s |
| `dma_ring_order` | smtbmc bitwuzla | bounded, depth 20 | 53 s |
| `tx_fifo` | smtbmc bitwuzla | bounded, depth 40 | 15 s |
| `meas` | smtbmc yices | bounded, depth 30 | 17 s |
| `dma_axi` | smtbmc bitwuzla | unbounded, k-induction at depth 1 | 8 s |
| `dma_drain` | smtbmc bitwuzla | unbounded, k-induction at depth 1 | 10 s |
| `dma_drain_cover` | smtbmc bitwuzla | cover, 3 reached by depth 20 | 6 s |
| `vote_vote_reg` | abc pdr | unbounded, PDR | 0 s |
| `vote_meas` | smtbmc yices | unbounded, k-induction at depth 2 | 0 s |
| `vote_tx_code` | smtbmc yices | unbounded, k-induction at depth 2 | 0 s |
| `vote_trk_code` | smtbmc yices | unbounded, k-induction at depth 2 | 0 s |
| `vote_ddc` | smtbmc yices | unbounded, k-induction at depth 2 | 0 s |
| `fft_arb_safety` | abc pdr | unbounded, PDR | 0 s |
| `fft_arb_bound` | abc pdr | unbounded, PDR | 19 s |
| `frame_sync` | smtbmc yices | unbounded, k-induction at depth 4 | 0 s |
| `srch_n1` | smtbmc bitwuzla | unbounded, k-induction at depth 3 | 34 s |
| `srch_n2` | smtbmc bitwuzla | unbounded, k-induction at depth 3 | 30 s |
| `srch_n4` | smtbmc bitwuzla | unbounded, k-induction at depth 3 | 22 s |
| `srch_n8` | smtbmc bitwuzla | unbounded, k-induction at depth 3 | 16 s |
| `srch_n16` | smtbmc bitwuzla | unbounded, k-induction at depth 3 | 10 s |
| `srch_n32` | smtbmc bitwuzla | unbounded, k-induction at depth 3 | 17 s |
| `srch_square` | smtbmc bitwuzla | bounded, depth 2 | 1 s |
| `srch_chain_n1` | smtbmc bitwuzla | unbounded, k-induction at depth 20 | 3 s |
| `srch_chain_n2` | smtbmc bitwuzla | unbounded, k-induction at depth 20 | 19 s |
| `srch_chain_n4` | smtbmc bitwuzla | unbounded, k-induction at depth 20 | 16 s |
| `srch_chain_n8` | smtbmc bitwuzla | unbounded, k-induction at depth 20 | 10 s |
| `srch_chain_n16` | smtbmc bitwuzla | unbounded, k-induction at depth 20 | 15 s |
| `srch_chain_n32` | smtbmc bitwuzla | unbounded, k-induction at depth 20 | 30 s |

The DMA's ring and record properties are three bounded proofs at depth 20.
`make formal-deep`, outside CI, runs ring placement and order and the record
accounting at depth 25 with a limit of 3,600 s each.

### Other figures

The requirements set no target for these.

| Figure | Measured | Make target |
|---|---|---|
| Upset protection area | 89,586 µm² (3.48 % of the standard cells) in the large build and 72,811 µm² (4.31 %) in the small build, by class in the area table; every register copy and state check of `syn/seu_keep.txt` is present in both netlists, and the three copies of every voted bit load one net | `make synth` |
| Symbol sync at SF 12, −18 dB, reset settings (`SYM_PASSES` 1) | two runs of 200 restarts on the design: 0 and 1 locked more than one chip off, lock after 128 symbols, and the one wrong lock was dropped 131,584 symbols later and relocked within one chip 128 symbols after the pulse; the model: 10 of 4,000 more than one chip off | `make target-symsync` |
| Symbol sync recovery at SF 12, −18 dB, `SYM_PASSES` 0 | the same two runs, 200 restarts each: 14 and 9 locked more than one chip off; each was dropped and searched again 131,584 symbols (514 ms) after the wrong lock, and all ended within one chip; the new lock took 64 symbols | `make target-symsync` |
| Symbol sync at SF 2,046 and 30,690, reset settings | SF 2,046: lock after 319 to 320 symbols; edge exact in 16 of 16 restarts at each of +3, −10, −15 and −18 dB in the first run, and in the second 15 of 16 at −18 dB, the other 14 chips off; in the model 5 of 400 more than one chip off at −18 dB; SF 30,690 at −18 dB: lock after 383 symbols, edge exact in 4 of 4 restarts in each run, and in the model 0 of 40 | `make target-symsync` |
| Wrong locks against `SYM_PASSES` at SF 12, −18 dB | 20,000 restarts of the model for each value: 4.3 % more than one chip off at 0, 0.19 % at 1, none at 2 to 4 (table in the tracking specification) | `make symsync-passes` |
| Search threshold against N | noise-alone mean R^ within 1 % of N/256·4/π; θ for 2.5 × 10⁻⁵ per cell from 0.06 at N = 1 to 0.30 at N = 32 and 0.49 at N = 64, tabled in the search specification (a model run) | `make srch-theta` |
| Pull-in at SF 12, 0 dB, reset settings | from +156 Hz and −156 Hz at 300 Hz/s: within 20 Hz 2.84 ms and 3.72 ms after PULL_IN, TRACK after 3.27 ms and 3.85 ms | `make test TESTS_ONLY=trk_pull_in_sf12` |
| Pull-in at SF 2,046, −35 dB, settings for weak signals | from +156 Hz and −156 Hz at 300 Hz/s: within 20 Hz 32.0 ms and 55.0 ms after PULL_IN, TRACK after 45.3 ms and 61.3 ms | `make test TESTS_ONLY=trk_pull_in_sf2046_weak` |
| Chain at SF 12, −18 dB | from reset to 100 frames in memory on each of four stimulus seeds: TRACK after 2.5 to 4.3 million cycles, first frame 0.1 to 0.3 million cycles later, 400 frames with no CRC or header failure and none missing | `make target-chain-low-snr CHAIN_FRAMES=100` |
| Weak-search detection | one dwell at the right block and sub-band, 12 of 12 at −35 dB chip SNR with Q = 16, and 12 of 12 at −40 dB with Q = 32, from chip codes of a baseband model rather than the ADC path | `make target-weak WEAK_TRIALS=12 WEAK_NOISE_TRIALS=6` |
| Weak-search false alarm per noise cell, Q = 16 | α 3: 1.97 × 10⁻², α 4: 6.1 × 10⁻³, α 5 (reset): 1.83 × 10⁻³, α 6: 7.7 × 10⁻⁴, α 8 and 10: 0 of 24,576; every one of 6 noise-only dwells passes the threshold at α 5 | `make target-weak WEAK_TRIALS=12 WEAK_NOISE_TRIALS=6` |
| Weak search at the top level | −35 dB chip SNR: at an early-late spacing of 3 samples handed over within ±1/2 chip (the run ends there, because code lock cannot pass at that spacing); at a spacing of 13 samples handed over 0.35 chip off, and no TRACK within 20 million cycles of PULL_IN on stimulus seed 1 (a known issue; seeds 53 to 55 reach TRACK); −40 dB at spacing 26: handed over, but no TRACK within 20 million cycles of PULL_IN | `make target-weak WEAK_TRIALS=12 WEAK_NOISE_TRIALS=6` |
| Weak-search area | 229,838 µm² of standard cells and its 257,609 µm² accumulator macro | `make synth` |

`target_fll` and `target_pd` in `make test` are reduced forms of the target
runs with three trials each.
