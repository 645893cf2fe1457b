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
  time-shared correlator, normalized threshold, the largest crossing of each
  scan as candidate, and verification on recurrence.
- Shared loop processor: early-minus-late DLL with carrier aiding, Costas
  PLL with an FLL term scaled by the dump length, errors normalized by an
  averaged prompt power, and lock detectors that count the balance of passing
  and failing intervals. A channel sequencer acquires, tracks and reacquires
  without software, with a limit on every waiting state.
- Weak-signal search in the large build, at SF 2,046 and up: a bank of 32
  partial matched filters at half-chip spacing, 32 zero-padded 128-point
  transforms per data bit on the shared FFT engine with a double-buffered
  memory, non-coherent accumulation with a Doppler-dependent address shift,
  and a threshold from the cells' mean and mean absolute deviation.
- Symbol sync by transition histogram refined to one chip, 3-bit soft symbols,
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
  the measurement latch's sequence number, drop count and queue pointers,
  legal-value checks on every state machine and FIFO count with recovery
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
target. That file also lists the known weaknesses and the features not built.

## Results

Targets are the requirements' figures. Each figure names the make target that
measured it. Figures marked † were measured on the tree before the pipeline
stages, the register scrub and the receive-chain fixes of this version, and
were not run again on it.

| Target | Requirement | Measured | Make target |
|---|---|---|---|
| Frequency lock | within ±156 Hz in at most 40 FLL updates from any Doppler within ±800 kHz at −10 dB chip SNR | 96 of 96 trials (±800 kHz, half-bin offsets near the extremes and at random, uniform draws) inside ±156 Hz by update 7 | `make target-fll` |
| Detection | Pd ≥ 85 % over 400 trials at SF 12, N = 32, −18 dB chip SNR after frequency lock | Pd 400/400 = 1.000 | `make target-pd` |
| False alarm | ≤ 2.5 × 10⁻⁵ per tested cell at θ = 0.3 | 1 in 408,400 cells = 2.45 × 10⁻⁶ | `make target-pd` |
| Detection margin | reported only, −19 dB | Pd 397/400 = 0.9925 (same noise seeds as the −18 dB run) | `make target-pd` |
| Search multipliers | ≤ 80 at N = 32 | 10 multipliers and 32 sign multipliers, 42 in all, the same at every N | `make srch-mults` |
| Area ratio | large standard-cell area < 1.6 × small | 2,666,790 µm² / 1,738,229 µm² = 1.534, with the weak-signal search in the large build | `make synth` |
| Clock, slow corner | 81.92 MHz | met after layout: setup slack 0.537 ns (large) and 0.648 ns (small), hold slack 0.378 ns and 0.447 ns | `make pnr` |
| Clock, fast corner | 81.92 MHz | met after layout: setup slack 1.862 ns (large) and 1.957 ns (small), hold slack 0.119 ns and 0.102 ns | `make pnr` |

### Layout

Both builds are laid out whole by the stock OpenROAD flow from
`syn/pnr/config_large.mk` and `config_small.mk` and the one SDC file
`syn/gb_ttc.sdc`, with the SRAM macros placed by the flow's macro placer
inside 20 µm halos. `syn/pnr/README.rst` describes the floorplan, the power
grid over the macros and the checks, and `tools/README.rst` which tool runs
each step. Both builds were laid out whole with `make pnr` on the tree
before every voted register became a `gb_vote_reg` instance and before the
measurement queue took voted pointers, and the layout was not run again after
those changes; run times are from a machine shared with other jobs and vary
two-fold from run to run. Cell area and utilization count every cell but fill and decap
cells, and utilization is that area over the core area that the macros leave.

| Figure | Large build | Small build | Make target |
|---|---|---|---|
| Die | 2,800 × 2,800 µm (7.84 mm²) | 2,400 × 2,400 µm (5.76 mm²) | `make pnr-layout` |
| Core | 7.60 mm² | 5.56 mm² | `make pnr-layout` |
| SRAM macros | 10, 2.695 mm² | 9, 2.320 mm² | `make pnr-layout` |
| Cells, without fill | 220,327, 3.199 mm² | 147,449, 2.103 mm² | `make pnr-layout` |
| Utilization | 65.2 % | 65.0 % | `make pnr-layout` |
| Setup slack, slow corner | 0.537 ns | 0.648 ns | `make pnr-check` |
| Setup slack, fast corner | 1.862 ns | 1.957 ns | `make pnr-check` |
| Hold slack, slow corner | 0.378 ns | 0.447 ns | `make pnr-check` |
| Hold slack, fast corner | 0.119 ns | 0.102 ns | `make pnr-check` |
| Router DRC violations | 0 | 0 | `make pnr-check` |
| Nets without wires | 0 of 220,917 | 0 of 148,010 | `make pnr-check` |
| Synthesis run time | 234 s | 170 s | `make pnr-synth` |
| Layout run time, GDS merge included | 237 s | 143 s | `make pnr-layout` |
| Equivalence, RTL to synthesized netlist | equivalent, 173 s | equivalent, 55 s | `make pnr-equiv` |
| Equivalence, synthesized to routed netlist | equivalent, 12 s | equivalent, 3 s | `make pnr-equiv` |
| Voted copies in the routed netlist | 27 of 27 | 25 of 25 | `make pnr-equiv` |
| Gate-level chain test from unknown values | passed, control outputs known in all 5,164,759 cycles after reset, 1,245 s | passed, control outputs known in all 2,941,387 cycles after reset, 532 s | `make pnr-gates` |

### Area by unit

Synthesis keeps every module, so each cell of the netlist carries the path of
its instance and `make synth` splits the area by unit. Standard-cell areas
are in µm² at the slow corner, with the SRAM macros apart. "Core" is the
logic of `gb_ttc_core` itself and "other" the buffers that synthesis placed at
the top level. Channel 1's units exist in the large build only and are about
the size of channel 0's. Synthesis aims at 80 % of the clock period, so that
paths meet the clock before the layout sizes their cells. With that aim, the
pipeline stages and the fixes of this version, the standard cells grew by
4.9 % in the large build and 4.3 % in the small one against the previous
table (2,580,813 µm² and 1,742,503 µm²). Symbol sync grew the most, from
about 55,000 µm² to about 94,000 µm² a channel, because its one-cycle edge
decision and mean update missed the aim and were built for speed. Both have
since been pipelined, and `make synth` then gives about 49,000 µm² a channel
for symbol sync; the table is from before that change.

| Unit | Instance | Small | Large | Macros, small | Macros, large |
|---|---|---:|---:|---:|---:|
| DDC, each channel | `g_ch[c].u_rx.u_ddc` | 135,517 | 133,092 and 133,044 | | |
| AGC, each channel | `g_ch[c].u_rx.u_agc` | 27,509 | 27,972 and 28,199 | | |
| Tracking channel, each | `g_ch[c].u_rx.u_trk` | 103,016 | 103,164 and 103,985 | | |
| Symbol sync, each channel | `g_ch[c].u_rx.u_symsync` | 78,453 | 93,316 and 81,164 | | |
| Channel sequencer, each | `g_ch[c].u_rx.u_seq` | 12,037 | 12,808 and 12,671 | | |
| Receive channel glue | `g_ch[c].u_rx` | 2,460 | 1,401 and 1,312 | | |
| Loop | `u_loop` | 191,696 | 251,004 | | |
| FFT engine | `u_fft` | 167,337 | 173,084 | 1,966,535 | 1,966,535 |
| Frequency acquisition | `u_freq_acq` | 131,787 | 134,802 | | |
| Code search | `u_code_search` | 306,332 | 308,827 | 100,978 | 100,978 |
| Weak search | `g_weak.u_weak_search` | | 226,959 | | 257,609 |
| Decoder | `u_viterbi` | 105,112 | 158,128 | 93,181 | 150,102 |
| Frame sync | `u_frame_sync` | 25,234 | 47,201 | 79,720 | 140,183 |
| DMA | `u_dma` | 171,673 | 196,246 | | |
| Registers | `u_regs` | 153,371 | 281,360 | | |
| Interrupts | `u_irq` | 1,169 | 1,758 | | |
| Measurement latch | `u_meas` | 63,357 | 83,430 | | |
| Return link | `u_tx_mod` | 48,718 | 50,157 | 79,720 | 79,720 |
| Synchronizers | `u_rst_sync`, `u_meas_sync` | 196 | 196 | | |
| Core | `u_core` | 10,003 | 18,201 | | |
| Other | top level | 3,255 | 3,309 | | |
| Total | | 1,738,229 | 2,666,790 | 2,320,133 | 2,695,126 |

The register block checks the channel words by a scrub that borrows the
register read path, and the loop scales every dump with one shifter and no
spare dump word. In a synthesis of those changes alone, against the same
units before them, the registers saved about 1,800 µm² in the small build and
9,400 µm² in the large one, and the loop about 10,800 µm² and 27,800 µm²; the
scrub's registered sample, added later for timing, takes back about 3,000 µm²
and 7,000 µm². The savings looked at and not made are
listed, with their estimates, in `dv/known_issues.txt`.

### Verification

| Figure | Measured | Make target |
|---|---|---|
| Tests | 87 test folders, the NumPy check of the model's FFT and the check of the register header against the register map all pass; none is listed as failing in `dv/known_issues.txt` | `make test` |
| Second simulator | `dma_model` passes in Verilator 5.052, and so do the 28 tests of the coverage set | `make test-verilator`, `make coverage` |
| Line coverage | 3,254 of 3,306 RTL lines (98.43 %) over both builds, 4 unreachable lines excluded with their reasons in `dv/coverage/exclusions.txt`; required 90 % | `make coverage` |
| Branch coverage | 1,515 of 1,562 branches (96.99 %) over both builds; required 90 % | `make coverage` |
| Cover points | 147 of 147 cover bins in 41 cover points hit | `make coverage` |
| Mutants | 47 deliberate faults of the mutant table. Of the 42 drawn rows, 38 were killed by their tests, 3 proved equivalent (`make mutant-proofs`) and 1 waived with its reason in `dv/mutants/waivers.txt`, in the run before the last five rows were added. Those five, on the FFT arbiter's yield and hold limits, the engine's run check, the core's FFT fault mask and the sequencer's stall check, were run with the other rows of their units alone (`MUTANT_UNITS="gb_fft_arb gb_fft gb_ttc_core"` and `MUTANT_UNITS=gb_chan_seq`), and all seven of those runs were killed | `make mutants` |
| Formal proofs | 16 proofs and 1 cover run pass: 10 unbounded (PDR or k-induction) on the DMA's AXI rules and drain bound, the FFT arbiter, the frame sync's slot ownership and order, and the voted copies of the DMA, measurement latch, return link, tracking channel and DDC; 6 bounded, the DMA's ring placement, record order and record accounting at depth 20, the measurement queue at 30, the correlator's segment sums at N = 64 at 32 and the return-link FIFO at 40. Each run is listed below, and `doc/spec/formal.rst` gives each size and environment. The correlator's chain is not proved | `make formal` |

### Formal proofs

One run of `make formal` with `FORMAL_JOBS=1`, on a machine shared with
other jobs while `make formal-deep` ran beside it. Each proof has a limit of
420 s.

| Proof | Engine | Result | Time |
|---|---|---|---|
| `dma_ring_place` | smtbmc bitwuzla | bounded, depth 20 | 102 s |
| `dma_record` | smtbmc bitwuzla | bounded, depth 20 | 109 s |
| `srch_n64` | smtbmc bitwuzla | bounded, depth 32 | 49 s |
| `dma_ring_order` | smtbmc bitwuzla | bounded, depth 20 | 64 s |
| `tx_fifo` | smtbmc bitwuzla | bounded, depth 40 | 22 s |
| `meas` | smtbmc yices | bounded, depth 30 | 26 s |
| `dma_axi` | smtbmc bitwuzla | unbounded, k-induction at depth 1 | 8 s |
| `dma_drain` | smtbmc bitwuzla | unbounded, k-induction at depth 1 | 10 s |
| `dma_drain_cover` | smtbmc bitwuzla | cover, 3 of 3 reached by depth 20 | 8 s |
| `vote_dma_tmr` | abc pdr | unbounded, PDR | 0 s |
| `vote_meas` | smtbmc yices | unbounded, k-induction at depth 2 | 0 s |
| `vote_tx_code` | smtbmc yices | unbounded, k-induction at depth 2 | 0 s |
| `vote_trk_code` | smtbmc yices | unbounded, k-induction at depth 2 | 0 s |
| `vote_ddc` | smtbmc yices | unbounded, k-induction at depth 2 | 0 s |
| `fft_arb_safety` | abc pdr | unbounded, PDR | 0 s |
| `fft_arb_bound` | abc pdr | unbounded, PDR | 11 s |
| `frame_sync` | smtbmc yices | unbounded, k-induction at depth 4 | 1 s |

The DMA's ring and record properties were one proof at depth 20 until it
took 388 s of its 420 s in a CI run, so they are now three. The deeper runs
of `make formal-deep`, outside CI, passed beside the run above:
`dma_ring_deep` (ring placement and record order, depth 25) in 550 s and
`dma_record_deep` (depth 25) in 221 s, each with a limit of 3,600 s.

### Other figures

The requirements set no target for these.

| Figure | Measured | Make target |
|---|---|---|
| Upset protection area | 86,276 µm² (3.24 % of the standard cells) in the large build and 72,120 µm² (4.15 %) in the small build, by class in the area table; every register copy and state check of `syn/seu_keep.txt` is present in both netlists, and the three copies of every voted bit load one net | `make synth` |
| Symbol sync at SF 12, −18 dB, reset settings (`SYM_PASSES` 1) | two runs of 200 restarts on the design (4 and 2 shards): 0 and 1 locked more than one chip off, lock after 128 symbols, and the one wrong lock was dropped 131,584 symbols later and relocked within one chip 128 symbols after the pulse; the model: 10 of 4,000 more than one chip off | `make target-symsync`, `LOW_SNR_SHARDS=2` for the second run |
| Symbol sync recovery at SF 12, −18 dB, `SYM_PASSES` 0 | the same two runs, 200 restarts each: 14 and 9 locked more than one chip off; each was dropped and searched again 131,584 symbols (514 ms) after the wrong lock, and all ended within one chip; the new lock took 64 symbols | `make target-symsync`, `LOW_SNR_SHARDS=2` for the second run |
| Symbol sync at SF 2,046 and 30,690, reset settings | SF 2,046: lock after 319 to 320 symbols; edge exact in 16 of 16 restarts at each of +3, −10, −15 and −18 dB in the first run, and in the second 15 of 16 at −18 dB, the other 14 chips off; in the model 5 of 400 more than one chip off at −18 dB; SF 30,690 at −18 dB: lock after 383 symbols, edge exact in 4 of 4 restarts in each run, and in the model 0 of 40 | `make target-symsync`, `LOW_SNR_SHARDS=2` for the second run |
| Wrong locks against `SYM_PASSES` at SF 12, −18 dB | 20,000 restarts of the model for each value: 4.3 % more than one chip off at 0, 0.19 % at 1, none at 2 to 4 (table in the tracking specification) | `make symsync-passes` |
| Search threshold against N | noise-alone mean R^ within 1 % of N/256·4/π; θ for 2.5 × 10⁻⁵ per cell from 0.06 at N = 1 to 0.30 at N = 32 and 0.49 at N = 64, tabled in the search specification (a model run) | `make srch-theta` |
| Pull-in at SF 12, 0 dB, reset settings † | from +156 Hz and −156 Hz at 300 Hz/s: within 20 Hz 2.84 ms and 3.72 ms after PULL_IN, TRACK after 3.27 ms and 3.85 ms | `make test TESTS_ONLY=trk_pull_in_sf12` |
| Pull-in at SF 2,046, −35 dB, settings for weak signals † | from +156 Hz and −156 Hz at 300 Hz/s: within 20 Hz 26.7 ms and 56.0 ms after PULL_IN, TRACK after 50.7 ms and 64.0 ms | `make test TESTS_ONLY=trk_pull_in_sf2046_weak` |
| Chain at SF 12, −18 dB † | from reset to 100 frames in memory on each of four stimulus seeds: TRACK after 2.5 to 4.3 million cycles, first frame 0.1 to 0.2 million cycles later, 400 frames with no CRC or header failure and none missing | `make target-chain-low-snr CHAIN_FRAMES=100` |
| Weak-search detection † | one dwell at the right block and sub-band, 12 of 12 at −35 dB chip SNR with Q = 16, and 12 of 12 at −40 dB with Q = 32, from chip codes of a baseband model rather than the ADC path | `make target-weak WEAK_TRIALS=12 WEAK_NOISE_TRIALS=6` |
| Weak-search false alarm per noise cell, Q = 16 † | α 3: 1.97 × 10⁻², α 4: 6.1 × 10⁻³, α 5 (reset): 1.83 × 10⁻³, α 6: 7.7 × 10⁻⁴, α 8 and 10: 0 of 24,576; every one of 6 noise-only dwells passes the threshold at α 5 | `make target-weak WEAK_TRIALS=12 WEAK_NOISE_TRIALS=6` |
| Weak search at the top level † | −35 dB chip SNR: at an early-late spacing of 13 sixteenths of a chip handed over 0.35 chip off, and no TRACK within 20 million cycles of PULL_IN (a known issue, not a regression); at spacing 3 handed over within ±1/2 chip (the run ends there, because code lock cannot pass at that spacing); −40 dB at spacing 26: handed over, but no TRACK within 20 million cycles of PULL_IN | `make target-weak WEAK_TRIALS=12 WEAK_NOISE_TRIALS=6` |
| Weak-search area | 226,959 µm² of standard cells and its 257,609 µm² accumulator macro | `make synth` |

In CI (`.ci/run`, on a clean clone with an empty HOME, on a machine shared
with the layout run): lint took 6 s, elab 1 s, test 328 s, test-verilator
14 s, mutants 123 s, formal 279 s and coverage 702 s. The coverage step of that run failed because the disk filled during it, and it was rerun alone on the same clone once space was freed, after a fix of the DMA cover point. `target_fll` and
`target_pd` in `make test` are reduced forms of the target runs with three
trials each. `dv/known_issues.txt` lists the known weaknesses, the proofs not
made and the figures not rerun.

