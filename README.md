# Goatsbeard-TTC

Goatsbeard-TTC is a spread-spectrum TT&C transponder baseband in synthesizable
Verilog-2005 for IHP SG13G2. It receives BPSK signals spread with 1,023-chip
Gold codes at 3.069 Mcps from a 140 MHz IF sampled at 81.92 MHz, acquires them
over ±800 kHz of Doppler, tracks code and carrier, decodes the CCSDS rate-1/2
K=7 code, checks AOS frames and writes them to memory over AXI4, or decodes
telecommand CLTUs with BCH codeblocks on a channel set to telecommand. It transmits a
spread return link slaved to a receive channel for turnaround ranging, on a
carrier that can follow a receive channel's carrier by a programmable
turnaround ratio for two-way Doppler, latches code and carrier phase
measurements, and carries its own protection against single-event upsets. The
large build adds a weak-signal PMF-FFT search.

```
 adc ─► DDC ─┬─ chip dumps (E, P, L) ─► AGC ─► 4-bit chips ─┬─► correlators ─► symbol sync ─► soft symbols
             │      ▲ code NCO (per channel)                └─► N-segment search (shared)
             │
             │                                              └─► weak-signal PMF search (shared, large) ─┐
             └─ CIC/8 ─ half-band/2 ─► frequency acquisition (shared) ─► FFT engine (shared) ◄──────────┘

 soft symbols ─► Viterbi (shared) ─► frame sync + AOS check (shared) ─► frame buffer ─► DMA ─► AXI4
 symbols of a channel in telecommand mode ─► CLTU decoder (shared) ─┘
 APB4 ─► registers, interrupts            loop processor (shared) ─► Doppler and code-rate words
 APB4 ─► TX frame FIFO ─► ASM, encoder, Gold spreading ─► carrier ─► DAC
          (code epoch slaved to a channel, carrier coherent with a channel's Doppler word by M/N)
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
- Tracking before symbol lock: while symbol sync has not found the data
  edges, the correlators also close the early and late sums at mid-symbol,
  and a dump gives the larger of its prompt and the prompt with its second
  half's sign flipped. Data that change sign in every symbol, such as the
  acquisition sequence ahead of a CLTU, then neither walk the code off the
  correlation peak nor cancel the carrier's prompt.
- Weak-signal search in the large build, at SF 2,046 and up: a bank of 32
  partial matched filters at half-chip spacing, 32 zero-padded 128-point
  transforms per data bit on the shared FFT engine with a double-buffered
  memory, non-coherent accumulation with a Doppler-dependent address shift,
  and a threshold from the cells' mean and mean absolute deviation. With the
  settings for weak signals of the tracking specification (682-chip dumps,
  and an FLL term held while the carrier detector is locked) a channel that
  the search hands over pulls in to TRACK at −40 dB chip SNR from half a
  chip and half a bin.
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
- Coherent transponder mode: the return-link carrier runs at
  C + σ·M·D/N, with D the Doppler word of a chosen receive channel, M/N a
  turnaround ratio of 12-bit integers (every CCSDS ratio fits) and C a
  constant word with a fraction over N. A serial engine divides once per
  change of D, one quotient bit a cycle, and carries the remainder in a
  residue, so the ratio holds exactly without drift and without a divide in
  the sample path. The carrier follows its channel while that channel is in
  TRACK with carrier lock and holds its last frequency otherwise, and a
  commit applies ratio, constant, channel and coherence together in one
  cycle without moving the phase. Measurement records carry the carrier
  phase, residue and followed word, so the ratio can be checked from
  records alone.
- Telecommand decoder, shared by the channels: a channel set to telecommand
  mode by its link words (applied by the channel commit) sends its symbols as
  uncoded bits to a bit-serial CLTU decoder instead of the Viterbi decoder. It
  searches for the start sequence or its complement with 0 or 1 bit error,
  checks BCH (63,56) codeblocks in error detection or single-error
  correction (the position from a 128-entry constant table), derandomizes
  them, and writes each CLTU through the channel's frame slots and ring as
  records of at most 146 codeblocks with a status word, a last-piece flag and
  the end cause (tail, rejected codeblock, loss of symbol lock or TRACK,
  abort, commit or upset). A piece that finds its ring full waits for room
  without holding up the other rings, and a CLTU that finds no free slot is
  abandoned and counted. Per-channel counters give CLTUs started, codeblocks
  accepted, corrected and rejected, CLTUs abandoned and CLTUs without a
  codeblock.
- Measurement latch: periodic, external and register triggers latch the
  sample count and every channel's code phase to 1/256 chip, Doppler phase,
  Doppler word and lock state, and the return link's code and carrier phase,
  in one cycle,
  into a two-deep queue for the DMA and APB snapshot registers.
- Upset protection: parity on every writable register word (the channel words
  checked by a scrub that shares the register read path), voted copies of the
  DMA pointers and counts, the time and epoch counters, the Doppler cycles and
  the measurement latch's sequence number, drop count and queue pointers, all
  in one voted-register module whose copies load one next value, the voted
  held word of the return-link carrier and the telecommand derandomizer,
  legal-value checks on every state machine, FIFO count and telecommand
  context with recovery through the channel's abort path, a draining DMA
  recovery, a second syndrome of each telecommand codeblock while its octets
  are made, and a CRC check of each frame slot and telecommand piece on the
  DMA's one read of it.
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
make target-weak-track  # weak-search handoffs to TRACK and frames at -40 and -35 dB, and pull-ins from half a chip and half a bin
make tx-long        # the return link's long steer and a whole frame at SF 30,690
make seu-seeds      # the upset tests at more injection seeds
make seu-quiet      # both channels, measurements and the return link without upsets
make target-chain-low-snr  # reset to frames in memory at SF 12 and -18 dB chip SNR, several stimulus seeds
make target-symsync # symbol sync lock time, edge error and recovery time at SF 12, 2,046 and 30,690
make symsync-passes # wrong locks and lock time of the model's edge search for each CH_SF.SYM_PASSES
make srch-theta     # the search's noise-alone R^ and threshold at each N, on the model
make formal-deep    # the DMA's ring and record proofs at depth 25, and the other carrier proofs
```

`make test` prints one line per test and a summary. A test listed as
`failing` in `dv/known_issues.txt` is run and reported but does not fail the
target. That file also lists the known weaknesses of the design and the
limits of its tests and figures.

## Results

This tree is release 1.2: release 1.1 with the telecommand decoder, the chip
strobe hold-off of the tracking channel with symbol sync's fix at a level's
end, the half dumps and the flipped prompt of the tracking channel before
symbol lock, the removal of the modulator's unused DAC pair, new tests of the
carrier's commit rules, and faster CI runs. The version register reads 1.2.
Every row was measured on this tree by the make target named beside it, with
one exception: the detection, false-alarm, frequency-lock, symbol sync and
weak-signal tracking targets ran on the commit before the half dumps and the
flipped prompt (f8332c6). Those change nothing but the dumps of a channel
before symbol lock with dumps longer than half a symbol, which none of these
targets' units use (the weak-signal settings dump every 682 chips), and the
reduced `target_pd`, `target_fll` and `symsync_snr` runs of `make test` give
the same logs on both commits. The targets are the requirements' own figures.
Run times come from a machine shared with other jobs and vary two-fold from
run to run.

| Requirement | Target | Measured | Make target |
|---|---|---|---|
| Detection | Pd ≥ 85 % over 400 seeded trials at SF 12, N = 32, −18 dB chip SNR, any Doppler within ±800 kHz after frequency lock | Pd 400/400 = 1.000 | `make target-pd` |
| False alarm | ≤ 2.5 × 10⁻⁵ per tested cell at θ = 0.3 | 1 in 408,400 cells = 2.45 × 10⁻⁶ | `make target-pd` |
| Detection margin | reported only, −19 dB | Pd 397/400 = 0.9925, false alarm 2.45 × 10⁻⁶ (the noise seeds of the −18 dB run) | `make target-pd` |
| Frequency lock | inside ±156 Hz within 40 FLL updates from any Doppler within ±800 kHz at −10 dB chip SNR | 96 of 96 trials (±800 kHz, half-bin offsets near the extremes and at random, uniform draws) inside ±156 Hz, the latest by update 7 | `make target-fll` |
| Area ratio | large standard-cell area < 1.6 × small | 2,816,019 µm² / 1,875,883 µm² = 1.501, with the weak-signal search in the large build and the return-link carrier and the telecommand decoder in both; the target fails if the ratio reaches 1.6 | `make synth` |
| Search multipliers | ≤ 80 at N = 32 | 10 multipliers and 32 sign multipliers, 42 in all, the same at every N | `make srch-mults` |
| Correlator aggregate | equal to the direct N-segment sum bit for bit | proved at every N at L = 256: segment sums by k-induction at N = 1 to 32 and bounded (one run) at N = 64, quarter squares, and the chain recursion by k-induction at every N; the `srch` test compares R_N with the model at every N | `make formal`, `make test` |
| FFT accuracy | within a stated bound of double precision | every transform of the NumPy check inside the bound of the FFT specification (97 cases), and the engine bit for bit against the model | `make test` |
| Phase continuity | code and carrier phase without gaps across rate switches and reacquisition | `top_rate_switch_small`, `top_meas_rate_small`, `top_los_reacq_small` and `top_los_relock_small` pass; the return-link carrier keeps its phase across commits and the move from holding to following (`top_coh_xband_large`) | `make test` |
| Turnaround ratio | the return-link carrier follows the chosen channel's carrier by M/N (coherent mode) | `N·P + r + σ·M·S − σ·M·ΣD_src − (N·C + K)·t` constant in every one of 11.7 million cycles of `tx_carrier` against the model, over every CCSDS ratio, N = 0 and 1, M = 0, M = N = 4,095, both signs and Doppler steps to ±2^31; 180 pairs of measurement records at 880/749 and 240/221 satisfy the ratio exactly (`top_coh_xband_large`); the engine's quotient, remainder and error-sum invariants and the 108-cycle bounds proved at reduced widths (the relation itself is not proved, see the known issues) | `make test`, `make formal` |
| Coherence against the uplink | DAC carrier phase minus σ·M/N times the uplink phase within the bound that the return-link specification derives from the receive loop's jitter, no cycle slip | X band at 880/749, +790 kHz with 1 kHz/s: largest 1,024-sample block 0.0026 cycle against 0.0053; after reacquisition at −640 kHz 0.0018 against 0.0053; after a switch to channel 0 at 240/221 0.0023 against 0.0049; S band in the small build 0.0019 against 0.0049; no slip | `make test` (`top_coh_xband_large`, `top_coh_small`) |
| Weak-signal tracking | a channel handed over by the weak search reaches TRACK at −40 dB chip SNR at SF 2,046 and 30,690 and pulls in at −35 dB from half a chip and half a bin | the whole target on stimulus seeds 61 to 68, every register unknown at the start: at −40 dB 32 of 32 top-level runs reached TRACK (SF 2,046: 100 to 766 ms after PULL_IN; SF 30,690: 53 to 420 ms), at −35 dB 32 of 32 (34 to 249 ms), and 128 of 128 pull-ins from ±0.5 chip and ±0.5 bin at −35 dB held TRACK within 8 Hz (SF 2,046: 123 to 494 ms; SF 30,690: 39 to 128 ms); no lock loss and no unknown register word; frames waited for at SF 2,046 only, 2 in each run but one (seed 65 at −40 dB, spacing 13, none); two runs (seed 63 at −35 dB) were handed over 0.530 chip off, beyond the test's half chip, and reached TRACK; bench of one channel and the loop, on release 1.1: 82 of 82 pull-ins from ±750 Hz and ±0.5 chip | `make target-weak-track WEAK_TRACK_FRAME_SEEDS_30690=0`, `trk_weak_lock` bench |
| Frame delivery | every frame that passes its CRC reaches memory once and in order | frame sync slot ownership and order proved by k-induction, DMA record order and accounting bounded at depth 20, the AXI rules and the drain bound after an upset by k-induction; `fsy_model`, `dma_model` and the chain tests check every frame against the model | `make formal`, `make test` |
| Telecommand delivery | every accepted codeblock reaches memory at most once and in order, exactly once unless a counter says so | the decoder's slot and piece accounting proved by k-induction at depth 4 (`tc_dec`) and frame sync's slot order with the decoder beside frames at depth 8 (`frame_sync`); the delivery checker compares every record, counter and codeblock in memory with the model in the six telecommand top-level tests, and `tc_dec` compares the unit with the model in every cycle | `make formal`, `make test` |
| Corner cases | the five of the requirements | a transition every 12 chips (`symsync`, `srch`, `top_chain_small`, and in every symbol, at each of its 12 places and from handoffs up to half a chip either side, `trk_alt_pull_in_sf12_neg`, `_mid` and `_pos`, with `trk_alt_pull_in_sf60` and `top_tc_alt_sf12_small`), Doppler on a half bin and at ±800 kHz (`freq_acq`, `top_doppler_sign_small`, `target_fll`), code Doppler slipping a sample in a dwell (`srch`, `srch_smoke`), both FFT requests with a measurement epoch (`top_meas_fft_large`), loss of signal mid-frame and reacquisition at another rate (`top_los_reacq_small`) | `make test` |
| Clock, slow corner | 81.92 MHz after layout, both builds | setup slack 1.072 ns (large) and 1.234 ns (small), hold slack 0.368 ns and 0.398 ns | `make pnr` |
| Clock, fast corner | 81.92 MHz after layout, both builds | setup slack 1.728 ns (large) and 1.878 ns (small), hold slack 0.075 ns and 0.102 ns | `make pnr` |
| Routing | every net routed, no router DRC violation | both builds: every net routed (231,431 and 152,837 nets), 0 router DRC violations, no power rail without vias | `make pnr-check` |
| Equivalence | each routed netlist equal to its RTL | both builds equivalent, RTL to synthesized netlist (326 s and 125 s) and synthesized to routed netlist (18 s and 11 s); every voted copy present in the routed netlists (30 of 30 and 27 of 27) | `make pnr-equiv` |
| Gate-level test | the synthesized netlist passes a top-level test and leaves reset from X with every control output known | both builds pass the chain test, and every control output is known in all 5,204,795 (large) and 3,041,432 (small) cycles after reset, started from unknown values | `make pnr-gates` |
| Lint and elaboration | Verilator -Wall and slang clean, every waiver with a reason; no latch, loop, undriven or multiply driven net | both builds clean | `make lint`, `make elab` |
| Tests | every test passes | 116 test folders, all pass, none listed as failing; the NumPy check of the model's FFT and the check of the register header against the register map pass | `make test` |
| Coverage | 90 % of RTL lines and branches, every cover point of the test plan | lines 3,802 of 3,854 (98.65 %), branches 1,809 of 1,860 (97.26 %) over both builds, 4 unreachable lines excluded with their reasons in `dv/coverage/exclusions.txt`; 189 of 189 cover bins in 65 cover points hit | `make coverage` |
| Formal proofs | ordering, ownership, nothing lost or duplicated, progress within a bound | 37 proofs and 1 cover run pass, 30 unbounded (k-induction or PDR) and 7 bounded with their depths, the longest 293 s of its 420 s limit on a loaded machine; listed below, and `doc/spec/formal.rst` gives each size and environment | `make formal` |
| Mutants | 30 drawn one-line faults, at most two waived | 60 drawn faults, 8 of them in the telecommand decoder: 55 killed by their tests, 3 proved equivalent (`make mutant-proofs`, on release 1.1) and 2 waived with their reasons in `dv/mutants/waivers.txt` | `make mutants` |
| CI | about half an hour | 49 minutes (2,944 s) on a clean clone with an empty HOME, on 8 cores that also ran two layouts, a synthesis and up to ten simulations of other jobs (load average 14 to 24): lint 13 s, elab 2 s, test 830 s, formal 693 s side by side with mutants 562 s and test-verilator 49 s, coverage 1,395 s. No run on a quiet machine was made; the estimate for 8 quiet cores is 32 to 34 minutes, so the aim is missed (known issues) | `.ci/run` |

`dv/known_issues.txt` lists what remains: the limits of tests and figures,
each with its reason. No test is listed as failing.

### Layout

Both builds of this tree were laid out whole, as a new layout (no ECO or
metal change was made, and no ECO script is kept). They are laid out by the
stock OpenROAD flow from
`syn/pnr/config_large.mk` and `config_small.mk` and the one SDC file
`syn/gb_ttc.sdc`, with the SRAM macros placed by the flow's macro placer
inside 20 µm halos. `syn/pnr/README.rst` describes the floorplan, the power
grid over the macros and the checks, and `tools/README.rst` which tool runs
each step. Cell area and utilization count every cell but fill and decap
cells, and utilization is that area over the core area that the macros leave.
The two builds ran side by side, each with `PNR_BUILDS` set to one build, on
a machine shared with other jobs, so the run times are long.

| Figure | Large build | Small build | Make target |
|---|---|---|---|
| Die | 2,800 × 2,800 µm (7.84 mm²) | 2,400 × 2,400 µm (5.76 mm²) | `make pnr-layout` |
| Core | 7.60 mm² | 5.56 mm² | `make pnr-layout` |
| SRAM macros | 10, 2.695 mm² | 9, 2.320 mm² | `make pnr-layout` |
| Cells, without fill | 230,871, 3.396 mm² | 152,268, 2.238 mm² | `make pnr-layout` |
| Utilization | 69.2 % | 69.1 % | `make pnr-layout` |
| Setup slack, slow corner | 1.072 ns | 1.234 ns | `make pnr-check` |
| Setup slack, fast corner | 1.728 ns | 1.878 ns | `make pnr-check` |
| Hold slack, slow corner | 0.368 ns | 0.398 ns | `make pnr-check` |
| Hold slack, fast corner | 0.075 ns | 0.102 ns | `make pnr-check` |
| Router DRC violations | 0 | 0 | `make pnr-check` |
| Nets without wires | 0 of 231,431 | 0 of 152,837 | `make pnr-check` |
| Power rails without vias (PDN-0257) | 0 | 0 | `make pnr-check` |
| Synthesis run time | 930 s | 897 s | `make pnr-synth` |
| Layout run time, GDS merge included | 780 s | 601 s | `make pnr-layout` |
| Equivalence, RTL to synthesized netlist | equivalent, 326 s | equivalent, 125 s | `make pnr-equiv` |
| Equivalence, synthesized to routed netlist | equivalent, 18 s | equivalent, 11 s | `make pnr-equiv` |
| Voted copies in the routed netlist | 30 of 30 | 27 of 27 | `make pnr-equiv` |
| Gate-level chain test from unknown values | passed, control outputs known in all 5,204,795 cycles after reset, 2,701 s | passed, control outputs known in all 3,041,432 cycles after reset, 1,229 s | `make pnr-gates` |

### Area by unit

Synthesis keeps every module, so each cell of the netlist carries the path of
its instance and `make synth` splits the area by unit. Standard-cell areas
are in µm² at the slow corner, with the SRAM macros apart. "Core" is the
logic of `gb_ttc_core` itself and "other" the buffers that synthesis placed at
the top level. Channel 1's units exist in the large build only. Synthesis
aims at 80 % of the clock period, so that paths meet the clock before the
layout sizes their cells. Against release 1.1 (1,804,223 µm² small and
2,690,068 µm² large) the growth is the telecommand decoder (22,454 µm² and
35,292 µm²), its six counters per channel in the registers, the slot sharing
of frame sync, the core's routing of symbols, events and aborts, and the
half dumps and flipped prompt sum of each tracking channel (about
18,500 µm² a channel, against 104,628 µm² before them in the small build).

| Unit | Instance | Small | Large | Macros, small | Macros, large |
|---|---|---:|---:|---:|---:|
| DDC, each channel | `g_ch[c].u_rx.u_ddc` | 133,725 | 134,240 and 134,457 | | |
| AGC, each channel | `g_ch[c].u_rx.u_agc` | 27,705 | 28,142 and 28,037 | | |
| Tracking channel, each | `g_ch[c].u_rx.u_trk` | 123,177 | 122,843 and 123,593 | | |
| Symbol sync, each channel | `g_ch[c].u_rx.u_symsync` | 48,630 | 49,555 and 49,322 | | |
| Channel sequencer, each | `g_ch[c].u_rx.u_seq` | 14,626 | 15,359 and 15,238 | | |
| Receive channel glue | `g_ch[c].u_rx` | 2,520 | 1,578 and 1,468 | | |
| Loop | `u_loop` | 192,893 | 249,675 |  |  |
| FFT engine | `u_fft` | 173,774 | 177,400 | 1,966,534 | 1,966,534 |
| Frequency acquisition | `u_freq_acq` | 104,361 | 105,119 |  |  |
| Code search | `u_code_search` | 305,458 | 307,104 | 100,978 | 100,978 |
| Weak search | `g_weak.u_weak_search` |  | 229,549 |  | 257,608 |
| Viterbi decoder | `u_viterbi` | 105,035 | 157,650 | 93,180 | 150,102 |
| Frame sync | `u_frame_sync` | 29,354 | 55,539 | 79,720 | 140,183 |
| Telecommand decoder | `u_tc_dec` | 22,454 | 35,292 |  |  |
| DMA | `u_dma` | 174,458 | 200,689 |  |  |
| Registers | `u_regs` | 188,887 | 331,711 |  |  |
| Interrupts | `u_irq` | 1,188 | 1,773 |  |  |
| Measurement latch | `u_meas` | 73,859 | 94,557 |  |  |
| Return link | `u_tx_mod` | 48,168 | 49,301 | 79,720 | 79,720 |
| Return-link carrier | `u_tx_carrier` | 81,415 | 81,997 |  |  |
| Synchronizers | `u_rst_sync`, `u_meas_sync` | 196 | 196 | | |
| Core | `u_core` | 20,823 | 31,333 | | |
| Other | top level | 3,177 | 3,302 | | |
| Total | | 1,875,883 | 2,816,019 | 2,320,133 | 2,695,126 |

### Formal proofs

One run of `make formal` in a CI run of this tree (four proofs at a time on
8 cores, beside `make mutants` and `make test-verilator`, on a machine also
running layouts and simulations of other jobs, 693 s in all). Each proof has
a limit of 420 s.

| Proof | Engine | Result | Time |
|---|---|---|---|
| `tx_carrier_engine` | smtbmc bitwuzla | unbounded, k-induction at depth 1 | 291 s |
| `srch_chain_n64` | smtbmc bitwuzla | unbounded, k-induction at depth 26 | 288 s |
| `tx_carrier_parts_m5n7` | smtbmc bitwuzla | unbounded, k-induction at depth 1 | 115 s |
| `tx_carrier_parts_m7n5_neg` | smtbmc bitwuzla | unbounded, k-induction at depth 1 | 113 s |
| `srch_n1` | smtbmc bitwuzla | unbounded, k-induction at depth 3 | 153 s |
| `dma_ring_place` | smtbmc bitwuzla | bounded, depth 20 | 293 s |
| `srch_n2` | smtbmc bitwuzla | unbounded, k-induction at depth 3 | 132 s |
| `dma_record` | smtbmc bitwuzla | bounded, depth 20 | 241 s |
| `srch_n4` | smtbmc bitwuzla | unbounded, k-induction at depth 3 | 111 s |
| `dma_ring_order` | smtbmc bitwuzla | bounded, depth 20 | 151 s |
| `tx_carrier_parts_m3n1` | smtbmc bitwuzla | unbounded, k-induction at depth 1 | 90 s |
| `meas` | smtbmc yices | bounded, depth 30 | 74 s |
| `srch_n8` | smtbmc bitwuzla | unbounded, k-induction at depth 3 | 59 s |
| `srch_chain_n32` | smtbmc bitwuzla | unbounded, k-induction at depth 20 | 77 s |
| `fft_arb_bound` | abc pdr | unbounded, PDR | 35 s |
| `srch_chain_n16` | smtbmc bitwuzla | unbounded, k-induction at depth 20 | 37 s |
| `srch_n64` | smtbmc bitwuzla | bounded, depth 32 | 73 s |
| `srch_chain_n2` | smtbmc bitwuzla | unbounded, k-induction at depth 20 | 43 s |
| `tx_fifo` | smtbmc bitwuzla | bounded, depth 40 | 33 s |
| `dma_drain` | smtbmc bitwuzla | unbounded, k-induction at depth 1 | 35 s |
| `srch_chain_n4` | smtbmc bitwuzla | unbounded, k-induction at depth 20 | 37 s |
| `srch_n32` | smtbmc bitwuzla | unbounded, k-induction at depth 3 | 39 s |
| `dma_axi` | smtbmc bitwuzla | unbounded, k-induction at depth 1 | 17 s |
| `tx_carrier_bounds` | abc pdr | unbounded, PDR | 24 s |
| `dma_drain_cover` | smtbmc bitwuzla | cover, 3 reached by depth 20 | 14 s |
| `tx_carrier_parts_m0n3_neg` | smtbmc bitwuzla | unbounded, k-induction at depth 1 | 25 s |
| `srch_n16` | smtbmc bitwuzla | unbounded, k-induction at depth 3 | 23 s |
| `srch_chain_n8` | smtbmc bitwuzla | unbounded, k-induction at depth 20 | 21 s |
| `srch_chain_n1` | smtbmc bitwuzla | unbounded, k-induction at depth 20 | 9 s |
| `vote_meas` | smtbmc yices | unbounded, k-induction at depth 2 | 1 s |
| `srch_square` | smtbmc bitwuzla | bounded, depth 2 | 3 s |
| `frame_sync` | smtbmc yices | unbounded, k-induction at depth 8 | 3 s |
| `fft_arb_safety` | abc pdr | unbounded, PDR | 1 s |
| `vote_tx_code` | smtbmc yices | unbounded, k-induction at depth 2 | 1 s |
| `vote_trk_code` | smtbmc yices | unbounded, k-induction at depth 2 | 1 s |
| `vote_ddc` | smtbmc yices | unbounded, k-induction at depth 2 | 1 s |
| `vote_vote_reg` | abc pdr | unbounded, PDR | 0 s |
| `tc_dec` | smtbmc yices | unbounded, k-induction at depth 4 | 2 s |

The DMA's ring and record properties are three bounded proofs at depth 20.
`make formal-deep`, outside CI, runs ring placement and order and the record
accounting at depth 25 with a limit of 3,600 s each, and the other four
constant-ratio carrier proofs with the whole carrier relation bounded at
depth 20 at three ratios. The carrier proofs run at reduced widths and
constant ratios, and they prove the steps of the turnaround relation, not
the relation whole (`doc/spec/formal.rst`, known issues).

### Other figures

The requirements set no target for these. The symbol sync, pull-in and chain
rows were measured on this tree. The search threshold and weak-search rows
were measured on release 1.0: the search threshold comes from the model
alone, and the weak-search trials drive the weak search from a baseband model
of the chip codes, whose unit is unchanged since.

| Figure | Measured | Make target |
|---|---|---|
| Upset protection area | 95,116 µm² (3.38 % of the standard cells) in the large build and 77,407 µm² (4.13 %) in the small build, by class in the area table; every register copy and state check of `syn/seu_keep.txt` is present in both netlists, and the three copies of every voted bit load one net | `make synth` |
| Symbol sync at SF 12, −18 dB, reset settings (`SYM_PASSES` 1) | 201 restarts on the design: none locked more than one chip off, lock after 128 symbols; the model: 10 of 4,000 more than one chip off | `make target-symsync LOW_SNR_SHARDS=3` |
| Symbol sync recovery at SF 12, −18 dB, `SYM_PASSES` 0 | 201 restarts: 4 locked more than one chip off (worst 4 chips); each was dropped and searched again 131,584 symbols (514 ms) after the wrong lock, and all 4 ended within one chip; the new lock took 64 symbols | `make target-symsync LOW_SNR_SHARDS=3` |
| Symbol sync at SF 2,046 and 30,690, reset settings | SF 2,046: lock after 319 to 320 symbols, edge exact in 18 of 18 restarts at each of +3, −10, −15 and −18 dB; in the model 5 of 400 more than one chip off at −18 dB; SF 30,690 at −18 dB: lock after 383 symbols, edge exact in 6 of 6 restarts, and in the model 0 of 40 | `make target-symsync LOW_SNR_SHARDS=3` |
| Wrong locks against `SYM_PASSES` at SF 12, −18 dB | 20,000 restarts of the model for each value: 4.3 % more than one chip off at 0, 0.19 % at 1, none at 2 to 4 (table in the tracking specification) | `make symsync-passes` |
| Search threshold against N | noise-alone mean R^ within 1 % of N/256·4/π; θ for 2.5 × 10⁻⁵ per cell from 0.06 at N = 1 to 0.30 at N = 32 and 0.49 at N = 64, tabled in the search specification (a model run) | `make srch-theta` |
| Pull-in at SF 12, 0 dB, reset settings | from +156 Hz and −156 Hz at 300 Hz/s: within 20 Hz 2.84 ms and 3.88 ms after PULL_IN, TRACK after 3.27 ms and 3.67 ms | `make test TESTS_ONLY=trk_pull_in_sf12` |
| Pull-in at SF 2,046, −35 dB, the earlier set for 156 Hz handoffs | from +156 Hz and −156 Hz at 300 Hz/s: within 20 Hz 32.0 ms and 48.0 ms after PULL_IN, TRACK after 56.0 ms and 74.7 ms | `make test TESTS_ONLY=trk_pull_in_sf2046_weak` |
| Pull-in at SF 2,046, −40 dB, settings for weak signals | from −750 Hz and −0.5 chip at 300 Hz/s, spacing 13: TRACK 620.5 ms after PULL_IN with the Doppler word 3.1 Hz and the code 0.064 chip from the stimulus, held for the 8.7 million cycles run | `make test TESTS_ONLY=trk_weak_lock` |
| Chain at SF 12, −18 dB | from reset to 100 frames in memory on each of four stimulus seeds: TRACK after 2.4 to 3.0 million cycles, first frame 0.26 to 0.42 million cycles later, 400 frames with no CRC or header failure and none missing | `make target-chain-low-snr CHAIN_FRAMES=100` |
| Weak-search detection | one dwell at the right block and sub-band, 12 of 12 at −35 dB chip SNR with Q = 16, and 12 of 12 at −40 dB with Q = 32, from chip codes of a baseband model rather than the ADC path | `make target-weak WEAK_TRIALS=12 WEAK_NOISE_TRIALS=6` |
| Weak-search false alarm per noise cell, Q = 16 | α 3: 1.97 × 10⁻², α 4: 6.1 × 10⁻³, α 5 (reset): 1.83 × 10⁻³, α 6: 7.7 × 10⁻⁴, α 8 and 10: 0 of 24,576; every one of 6 noise-only dwells passes the threshold at α 5 | `make target-weak WEAK_TRIALS=12 WEAK_NOISE_TRIALS=6` |
| Weak search at the top level, settings of release 1.0 | measured on release 1.0: −35 dB chip SNR, spacing 3 handed over within ±1/2 chip; spacing 13 handed over 0.35 chip off and no TRACK within 20 million cycles of PULL_IN on stimulus seed 1 (seeds 53 to 55 reach TRACK); −40 dB at spacing 26 handed over without TRACK; the settings for weak signals of this release are measured by `make target-weak-track` (Results) | `make target-weak WEAK_TRIALS=12 WEAK_NOISE_TRIALS=6` |
| Weak-search area | 229,549 µm² of standard cells and its 257,608 µm² accumulator macro | `make synth` |
| Return-link carrier area and clock | 81,415 µm² (small) and 81,997 µm² (large) of standard cells, no macro; both builds with the carrier meet 81.92 MHz at the slow corner in synthesis, with 1.55 ns (large) and 1.84 ns (small) to spare | `make synth` |

`target_fll` and `target_pd` in `make test` are reduced forms of the target
runs with three trials each.
