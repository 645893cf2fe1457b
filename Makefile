# Goatsbeard-TTC build and test entry points

include tools/flow.mk
include tools/formal.mk
include tools/coverage.mk
include tools/pnr.mk

BUILDS := large small
TESTS_ONLY ?=
OUT := build/make
TEST_TIMEOUT ?= 900

# python checks run with the tests
PY_CHECKS := dv/model/fft_check.py dv/regmap_check.py

.PHONY: all lint elab test test-verilator coverage mutants mutant-proofs srch-mults synth formal formal-deep clean

all: lint elab test

lint:
	@status=0; \
	for build in $(BUILDS); do \
	  list=rtl/gb_ttc_$$build.f; top=gb_ttc_$$build; \
	  echo "lint $$top (Verilator)"; $(LINT_VERILATOR) || status=1; \
	  echo "lint $$top (slang)"; $(LINT_SLANG) || status=1; \
	done; \
	exit $$status

elab:
	@mkdir -p $(OUT); status=0; \
	for build in $(BUILDS); do \
	  list=rtl/gb_ttc_$$build.f; top=gb_ttc_$$build; \
	  echo "elab $$top"; \
	  if $(SYNTH_LINT) > $(OUT)/elab_$$build.log 2>&1; then echo "  clean"; \
	  else status=1; grep -i "error\|warning" $(OUT)/elab_$$build.log | head -40; fi; \
	done; \
	exit $$status

# JOBS tests run at once; a test named as failing in dv/known_issues.txt is
# reported but does not fail the target.
JOBS ?= $(shell nproc)

test:
	@python3 dv/run_tests.py --sim-cmd "$(SIM_TEST_CMD)" --random-start "$(SIM_RANDOM_START)" --jobs $(JOBS) \
	  --timeout $(TEST_TIMEOUT) $(addprefix --check ,$(PY_CHECKS)) $(TESTS_ONLY)

# Tests that must also pass in the second simulator, each built in its own
# folder. TESTS_ONLY replaces the list.
VL_TESTS := dma_model

test-verilator:
	@status=0; \
	for name in $(or $(TESTS_ONLY),$(VL_TESTS)); do \
	  list=dv/tests/$$name/test.f; top=tb_$$name; obj=$(OUT)/verilator/$$name; \
	  seed=$$(cat dv/tests/$$name/seed 2>/dev/null || echo 1); mkdir -p $$obj; \
	  if ! $(VL_TEST_BUILD) > $$obj/build.log 2>&1; then \
	    echo "$$name: build FAILED, see $$obj/build.log"; status=1; \
	  elif $(VL_TEST_RUN) > $$obj/run.log 2>&1 && grep -q "^TEST PASSED" $$obj/run.log; then \
	    echo "$$name: PASS"; \
	  else echo "$$name: FAILED, see $$obj/run.log"; status=1; fi; \
	done; \
	exit $$status

# Line, branch and cover point figures of both builds in the second
# simulator, over the runs listed in dv/coverage/tests.txt. Builds (two
# threads each) and runs share JOBS cores, the longest build and run first
# by the times of the last run or else those of make test, and a test's runs
# start as soon as its build is done. The run of COV_LONG sets the length of
# the step, so it is built first, on half the jobs, and optimized for run
# time, and the runs of COV_SHORT take seconds, so their builds are made fast
# (tools/coverage.mk). COV_RUN_JOBS, if set, caps the runs at once.
COV_OUT ?= build/coverage
COV_RUN_JOBS ?= 0
COV_LONG ?= top_tc_dual_large
COV_SHORT ?= regs chan_seq trk_srst frame_sync meas_smoke tx_smoke

coverage:
	@python3 dv/coverage/run_coverage.py --jobs $(JOBS) --run-jobs $(COV_RUN_JOBS) --out $(COV_OUT) --build-cmd "$(VL_COV_BUILD)" \
	  --run-cmd "$(VL_COV_RUN)" --merge-cmd "$(VL_COV_MERGE)" --options "$(VL_COV_OPTIONS)" \
	  --long $(COV_LONG) --long-options "$(VL_COV_LONG)" --short $(COV_SHORT) --short-options "$(VL_COV_SHORT)"; \
	  status=$$?; \
	python3 dv/coverage/cov_report.py $(COV_OUT)/merged.dat --covers dv/coverage/covers.txt \
	  --missed $(COV_OUT)/missed.txt || status=1; \
	exit $$status

# Deliberate test bugs from dv/mutants/mutants.tsv, each on a copy of the RTL.
# MUTANT_UNITS limits the run to the listed units; empty runs every row.
MUTANT_UNITS ?=

mutants:
	@python3 dv/mutants/mutate.py run --jobs $(JOBS) --build-cmd "$(MUTANT_BUILD)" \
	  --sim-cmd "$(MUTANT_SIM)" $(MUTANT_UNITS)

# Equivalence proofs of the faults listed in dv/mutants/equivalent.txt.
mutant-proofs:
	@python3 dv/mutants/mutate.py prove --prove-cmd "$(MUTANT_PROVE)" \
	  $$(grep -v '^#' dv/mutants/equivalent.txt | awk 'NF { print $$1 }')

# Multipliers of the search unit after elaboration: multiply operators plus
# the sign multipliers, which elaborate as conditional negations.
SRCH_FILES := rtl/gb_ram_sp.v rtl/gb_srch_corr.v rtl/gb_srch_chain.v rtl/gb_code_search.v
SRCH_MULT_LIMIT := 80

srch-mults:
	@mkdir -p $(OUT); files="$(SRCH_FILES)"; top=gb_code_search; \
	$(OP_STATS) > $(OUT)/srch_ops.txt 2>&1 || { cat $(OUT)/srch_ops.txt; exit 1; }; \
	mul=$$(awk '$$2 == "$$mul" { n += $$1 } END { print n + 0 }' $(OUT)/srch_ops.txt); \
	neg=$$(awk '$$2 == "$$neg" { n += $$1 } END { print n + 0 }' $(OUT)/srch_ops.txt); \
	grep -qE "^ +[0-9]+ cells$$" $(OUT)/srch_ops.txt || { echo "no statistics in $(OUT)/srch_ops.txt"; exit 1; }; \
	total=$$((mul + neg)); \
	echo "search unit: $$mul multipliers and $$neg sign multipliers, $$total in all (limit $(SRCH_MULT_LIMIT))"; \
	[ $$total -le $(SRCH_MULT_LIMIT) ]

# Synthesis of both builds at the slow corner, at the same time, then the
# check that every register copy and legal-value check of the upset protection
# is in the netlists, and the areas by unit and protection class. The target
# fails if a keep pattern names nothing, if a copy or check is missing or its
# copies do not share one next value, and if the area ratio reaches the
# limit. PDK_ROOT must point at the PDK installation. SYNTH_RTL and SYNTH_OUT
# move the sources and the results, e.g. to synthesize a copy of the tree.
AREA_RATIO_LIMIT := 1.6
SEU_KEEP := syn/seu_keep.txt
SYNTH_RTL ?= rtl
SYNTH_OUT ?= build
KIT = $(PDK_ROOT)/ihp-sg13g2/libs.ref
AREA_LIBS = $(KIT)/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib \
  $(wildcard $(KIT)/sg13g2_sram/lib/RM_IHPSG13_1P_*_bm_bist_slow_1p08V_125C.lib)

synth:
	@test -n "$(PDK_ROOT)" || { echo "PDK_ROOT is not set"; exit 1; }
	@mkdir -p $(SYNTH_OUT); \
	for build in $(BUILDS); do \
	  echo "synthesis of gb_ttc_$$build"; \
	  SEU_KEEP_LIST=$(SEU_KEEP) $(SYNTH_RUN) $$build $(SYNTH_OUT)/synth_$$build $(SYNTH_RTL)/gb_ttc_$$build.f \
	    > $(SYNTH_OUT)/synth_$$build.log 2>&1 & pids="$$pids $$!"; \
	done; \
	status=0; \
	for pid in $$pids; do wait $$pid || status=1; done; \
	for build in $(BUILDS); do tail -1 $(SYNTH_OUT)/synth_$$build.log; done; \
	if [ $$status -ne 0 ]; then \
	  for build in $(BUILDS); do tail -20 $(SYNTH_OUT)/synth_$$build.log; done; exit 1; \
	fi
	@status=0; \
	for build in $(BUILDS); do \
	  python3 syn/seu_check.py --list $(SEU_KEEP) --build $$build $(addprefix --lib ,$(AREA_LIBS)) \
	    $(SYNTH_OUT)/synth_$$build/gb_ttc_$$build.v || status=1; \
	done; \
	exit $$status
	@python3 syn/area_report.py --limit $(AREA_RATIO_LIMIT) --keep-list $(SEU_KEEP) \
	  $(addprefix --lib ,$(AREA_LIBS)) $(SYNTH_OUT)/synth_small/gb_ttc_small.v \
	  $(SYNTH_OUT)/synth_large/gb_ttc_large.v

# Formal proofs under dv/formal, each a proof file and task, FORMAL_JOBS at a
# time, the longest first. Each prints its result, engine, depth or induction
# and run time; a failure, an undecided proof, a time-out or a run that cannot
# start fails the target. A k-induction proof runs its base case and its
# induction step side by side, so half as many proofs as cores run at once.
FORMAL_PROOFS := tx_carrier/tx_carrier.sby:engine srch/srch_chain.sby:n64 tx_carrier/tx_carrier.sby:parts_m5n7 \
  tx_carrier/tx_carrier.sby:parts_m7n5_neg srch/srch.sby:n1 dma/dma.sby:ring_place srch/srch.sby:n2 \
  dma/dma.sby:record srch/srch.sby:n4 dma/dma.sby:ring_order tx_carrier/tx_carrier.sby:parts_m3n1 \
  meas/meas.sby: srch/srch.sby:n8 srch/srch_chain.sby:n32 fft_arb/fft_arb.sby:bound srch/srch_chain.sby:n16 \
  srch/srch.sby:n64 srch/srch_chain.sby:n2 tx_fifo/tx_fifo.sby: dma/dma.sby:drain srch/srch_chain.sby:n4 \
  srch/srch.sby:n32 dma/dma.sby:axi tx_carrier/tx_carrier.sby:bounds dma/dma.sby:drain_cover \
  tx_carrier/tx_carrier.sby:parts_m0n3_neg srch/srch.sby:n16 srch/srch_chain.sby:n8 srch/srch_chain.sby:n1 \
  vote/vote.sby:meas srch/srch.sby:square frame_sync/frame_sync.sby: fft_arb/fft_arb.sby:safety \
  vote/vote.sby:tx_code vote/vote.sby:trk_code vote/vote.sby:ddc vote/vote.sby:vote_reg \
  tc_dec/tc_dec.sby:
FORMAL_JOBS ?= $(shell echo $$(( $(JOBS) / 2 > 2 ? $(JOBS) / 2 : 2 )))
FORMAL_OUT := $(abspath build/formal)

formal:
	@mkdir -p $(FORMAL_OUT); \
	for proof in $(FORMAL_PROOFS); do echo $$proof; done | \
	  xargs -P $(FORMAL_JOBS) -I{} sh -c 'proof={}; sby=dv/formal/$${proof%%:*}; task=$${proof#*:}; \
	    dir=$(FORMAL_OUT)/$$(basename $${sby%.sby})$${task:+_$$task}; rm -rf $$dir; \
	    ( $(FORMAL_RUN) ) > $$dir.log 2>&1; true'; \
	status=0; \
	for proof in $(FORMAL_PROOFS); do \
	  sby=$${proof%%:*}; task=$${proof#*:}; name=$$(basename $${sby%.sby})$${task:+_$$task}; \
	  python3 dv/formal/summary.py $$name $(FORMAL_OUT)/$$name || status=1; \
	done; \
	exit $$status

# Deeper bounded proofs of the DMA, outside CI, with a longer time limit.
FORMAL_DEEP_PROOFS := dma/dma.sby:ring_deep dma/dma.sby:record_deep tx_carrier/tx_carrier.sby:parts_m7n5 \
  tx_carrier/tx_carrier.sby:parts_m5n7_neg tx_carrier/tx_carrier.sby:parts_m3n1_neg tx_carrier/tx_carrier.sby:parts_m0n3 \
  tx_carrier/tx_carrier.sby:relation_m5n7 tx_carrier/tx_carrier.sby:relation_m3n1_neg tx_carrier/tx_carrier.sby:relation_m0n3
FORMAL_DEEP_TIMEOUT ?= 3600

formal-deep:
	@$(MAKE) --no-print-directory formal FORMAL_PROOFS="$(FORMAL_DEEP_PROOFS)" FORMAL_TIMEOUT=$(FORMAL_DEEP_TIMEOUT)

clean:
	rm -rf build

# Acquisition target measurements. The trials are split into shards that run
# side by side, and the figures are gathered from every shard's TRIAL lines.
TARGET_OUT ?= build/target
TARGET_SHARDS ?= 6
FLL_TRIALS ?= 96
PD_TRIALS ?= 400

# shell variables name, top, tag, trials and extra set by the caller
define run_shards
mkdir -p $(TARGET_OUT); rm -f $(TARGET_OUT)/$${tag}_*.log; \
list=dv/tests/$$name/test.f; seed=1; \
per=$$(( (trials + $(TARGET_SHARDS) - 1) / $(TARGET_SHARDS) )); shard=0; first=0; \
while [ $$first -lt $$trials ]; do \
  count=$$per; [ $$((first + count)) -gt $$trials ] && count=$$((trials - first)); \
  ( $(SIM_TEST) +full=1 +first=$$first +trials=$$count $$extra > $(TARGET_OUT)/$${tag}_$$shard.log 2>&1 ) & \
  first=$$((first + count)); shard=$$((shard + 1)); \
done; wait
endef

.PHONY: target-fll target-pd

target-fll:
	@name=target_fll; top=tb_target_fll; tag=fll; trials=$(FLL_TRIALS); extra=""; \
	echo "frequency lock: $$trials trials at -10 dB chip SNR in $(TARGET_SHARDS) shards"; \
	$(run_shards); \
	cat $(TARGET_OUT)/fll_*.log | awk -v want=$$trials ' \
	  /^TRIAL fll/ { n++; for (i = 3; i < NF; i++) v[$$i] = $$(i + 1); \
	    if ($$NF == "PASS") { ok++; if (v["lock_update"] + 0 > worst) worst = v["lock_update"] + 0 } } \
	  /watchdog|Error|ERROR|FATAL|Fatal/ { bad++ } \
	  END { printf "FLL: %d of %d trials held inside +-156 Hz, latest entry at update %d (required: every trial within 40 updates)\n", ok, n, worst; \
	        if (n != want) printf "FLL: %d trials reported, %d expected\n", n, want; \
	        if (n != want || ok != n || bad > 0) { print "FLL target MISSED"; exit 1 } print "FLL target met" }'

target-pd:
	@name=target_pd; top=tb_target_pd; trials=$(PD_TRIALS); status=0; \
	for snr in -18 -19; do \
	  tag=pd$${snr#-}; extra="+snr=$$snr"; \
	  echo "detection: $$trials trials at $$snr dB chip SNR in $(TARGET_SHARDS) shards"; \
	  $(run_shards); \
	  cat $(TARGET_OUT)/$${tag}_*.log | awk -v want=$$trials -v snr=$$snr ' \
	    /^TRIAL pd/ { n++; if ($$NF == "DETECT") hit++ } \
	    /^SUMMARY pd/ { for (i = 3; i < NF; i++) v[$$i] = $$(i + 1); cells += v["cells"]; fa += v["false_hits"] } \
	    /watchdog|Error|ERROR|FATAL|Fatal/ { bad++ } \
	    END { pd = n ? hit / n : 0; pfa = cells ? fa / cells : 1; \
	          printf "%s dB: detection %d of %d = %.4f (required >= 0.85), false alarm %d of %d cells = %.2e (required <= 2.5e-5)\n", snr, hit, n, pd, fa, cells, pfa; \
	          if (n != want || bad > 0) { printf "%s dB: %d trials reported, %d expected, or a run failed\n", snr, n, want; exit 1 } \
	          if (snr == -18 && (pd < 0.85 || pfa > 2.5e-5)) { print "detection target MISSED"; exit 1 } \
	          if (snr == -18) print "detection target met"; else print "margin run, reported only" }' || status=1; \
	done; \
	exit $$status

# Long return-link runs outside the test list: the steer back from 511.5
# chips (2^25 cycles) and a whole frame at SF 30,690 at the nominal chip rate.
LONG_OUT ?= build/long

.PHONY: tx-long

tx-long:
	@mkdir -p $(LONG_OUT); status=0; seed=1; \
	for run in "tx_slave +long +watchdog=40000000" "tx_frames_sf30690 +full +watchdog=400000000"; do \
	  set -- $$run; name=$$1; shift; list=dv/tests/$$name/test.f; top=tb_$$name; \
	  echo "$$name $$*"; \
	  if $(SIM_TEST) $$* > $(LONG_OUT)/$$name.log 2>&1 && grep -qx "TEST PASSED" $(LONG_OUT)/$$name.log; then \
	    echo "  PASS"; \
	  else \
	    echo "  FAIL, see $(LONG_OUT)/$$name.log"; status=1; \
	  fi; \
	done; \
	exit $$status

# Weak-signal search figures. The top-level run of channel 1 is repeated at
# the other early-late spacings and at -40 dB chip SNR, and seeded detection
# dwells run at -35 and -40 dB and in noise alone. The requirements set no
# figure for this search, so the target reports the figures and judges only
# that every run finished.
WEAK_TRIALS ?= 48
WEAK_NOISE_TRIALS ?= 24
WEAK_OUT ?= $(TARGET_OUT)/weak

.PHONY: target-weak

target-weak:
	@mkdir -p $(WEAK_OUT); rm -f $(WEAK_OUT)/*.log; seed=1; \
	name=top_weak_large; top=tb_top_weak_large; list=dv/tests/$$name/test.f; \
	for run in "13 -35 16 2 1 120000000" "3 -35 16 0 0 20000000" "26 -40 32 2 1 200000000"; do \
	  set -- $$run; log=$(WEAK_OUT)/top_sp$$1_$${2#-}dB.log; \
	  ( $(SIM_TEST) +spacing=$$1 +snr=$$2 +bits=$$3 +frames=$$4 +track=$$5 +limit=$$6 +pullin_limit=40000000 \
	    +watchdog=$$(($$6 + 80000000)) > $$log 2>&1 ) & \
	done; \
	list=dv/tests/weak_search/trials.f; top=tb_weak_trials; wanted=; \
	for job in "-35 16 0 $(WEAK_TRIALS)" "-40 32 0 $(WEAK_TRIALS)" "-35 16 1 $(WEAK_NOISE_TRIALS)"; do \
	  set -- $$job; per=$$((($$4 + $(TARGET_SHARDS) - 1) / $(TARGET_SHARDS))); first=0; shard=0; \
	  while [ $$first -lt $$4 ]; do \
	    count=$$per; [ $$((first + count)) -gt $$4 ] && count=$$(($$4 - first)); \
	    log=$(WEAK_OUT)/trials_$${1#-}dB_q$$2_n$$3_$$shard.log; wanted="$$wanted $$log:$$count"; \
	    ( $(SIM_TEST) +snr=$$1 +bits=$$2 +noise=$$3 +first=$$first +trials=$$count > $$log 2>&1 ) & \
	    first=$$((first + count)); shard=$$((shard + 1)); \
	  done; \
	done; wait; status=0; \
	for log in $(WEAK_OUT)/top_*.log; do \
	  if grep -q "^TEST PASSED" $$log; then echo "$$log: passed"; \
	  else echo "$$log: FAILED"; grep -iE "error|fatal" $$log | head -5; status=1; fi; \
	done; \
	for item in $$wanted; do \
	  log=$${item%:*}; count=$${item##*:}; got=$$(cat $$log 2>/dev/null | grep -c "^TRIAL weak"); \
	  [ -f $$log ] || { echo "$$log: FAILED, no log"; status=1; }; \
	  if grep -qi "error" $$log; then echo "$$log: FAILED, error lines"; grep -i "error" $$log | head -5; status=1; fi; \
	  if [ "$$got" -ne "$$count" ]; then echo "$$log: FAILED, $$got of $$count trials reported"; status=1; fi; \
	  if ! grep -qE "^TEST PASSED|[0-9]+ errors, [0-9]+ from the monitor" $$log; then \
	    echo "$$log: FAILED, no summary line"; status=1; fi; \
	done; \
	cat $(WEAK_OUT)/trials_*.log | awk ' \
	  /^TRIAL weak snr/ { key = $$4 " dB, Q " $$8; n[key]++; if ($$NF == "DETECT") hit[key]++; if ($$(NF-1) == 1) pass[key]++ } \
	  /^TRIAL weak noise/ { nn++; if ($$NF == 1) npass++ } \
	  /^CELLS weak/ { over[$$6] += $$8; cells[$$6] += $$10 } \
	  tolower($$0) ~ /watchdog|error|fatal/ { bad++ } \
	  END { for (k in n) printf "weak search %s: detected %d of %d dwells = %.3f (passed the threshold %d)\n", k, hit[k], n[k], hit[k] / n[k], pass[k]; \
	        printf "noise alone: %d of %d dwells passed the threshold\n", npass, nn; \
	        for (a in cells) printf "alpha %.2f: %d of %d noise cells above the threshold = %.2e per cell\n", a / 256, over[a], cells[a], over[a] / cells[a]; \
	        if (bad > 0) { printf "%d error lines in the trial logs\n", bad; exit 1 } }' || status=1; \
	exit $$status

# Weak-signal tracking figures, outside CI. Channel 1 of the large build is
# acquired by the weak search and runs to TRACK and frames in memory at each
# SF, chip SNR and early-late spacing, one run per stimulus seed, and one
# channel with the loop processor pulls in at -35 dB from handoffs half a chip
# and half a bin off. At SF 30,690 only the first WEAK_TRACK_FRAME_SEEDS_30690
# seeds of each case wait for a frame, and the others hold TRACK for 60
# million cycles. Every run starts with its registers unknown rather than
# from the random start of make test. A run that does not finish, a missing
# log or a RESULT line that does not parse fails the target, and so does a run
# that misses TRACK, loses lock, delivers too few frames or reports an error.
# The runs take the settings for weak signals of the tracking specification,
# and WEAK_TRACK_SETTINGS replaces register words in hex (+trk=, +loop0=,
# +loop1=, +loop2=, +limits=), at one spacing only when written as
# 13:+loop0=...
WEAK_TRACK_SEEDS ?= 61 62 63 64 65 66 67 68
WEAK_TRACK_FRAME_SEEDS_30690 ?= 1
WEAK_TRACK_JOBS ?= $(JOBS)
WEAK_TRACK_SETTINGS ?=
WEAK_TRACK_OUT ?= $(TARGET_OUT)/weak_track

.PHONY: target-weak-track

target-weak-track:
	@python3 dv/tests/top_weak_track_large/weak_track.py --sim-cmd "$(SIM_TEST_CMD)" --jobs $(WEAK_TRACK_JOBS) \
	  --out $(WEAK_TRACK_OUT) --seeds $(WEAK_TRACK_SEEDS) --frame-seeds-30690 $(WEAK_TRACK_FRAME_SEEDS_30690) \
	  $(if $(strip $(WEAK_TRACK_SETTINGS)),--settings $(WEAK_TRACK_SETTINGS))

# Upset tests at more injection seeds, outside CI, one log folder per seed
SEU_TESTS = $(notdir $(wildcard dv/tests/top_seu_*))
SEU_SEEDS ?= 2 3 4 5 6
SEU_OUT ?= build/seu

.PHONY: seu-seeds

seu-seeds:
	@status=0; \
	for seed in $(SEU_SEEDS); do \
	  echo "upset tests, injection seed $$seed"; \
	  python3 dv/run_tests.py --sim-cmd "$(SIM_TEST_CMD) +seu_seed=$$seed" --random-start "$(SIM_RANDOM_START)" \
	    --jobs $(JOBS) --timeout $(TEST_TIMEOUT) --known /dev/null --out $(SEU_OUT)/seed_$$seed $(SEU_TESTS) || status=1; \
	done; \
	exit $$status

# A long run of both channels, measurements and the return link without any
# injection, outside CI
SEU_QUIET_CYCLES ?= 200000000

.PHONY: seu-quiet

seu-quiet:
	@mkdir -p $(SEU_OUT); seed=1; name=top_seu_quiet_large; top=tb_$$name; list=dv/tests/$$name/test.f; \
	log=$(SEU_OUT)/quiet.log; \
	$(SIM_TEST) +quiet_cycles=$(SEU_QUIET_CYCLES) > $$log 2>&1; \
	if grep -q "^TEST PASSED" $$log; then grep "without an upset event" $$log; \
	else echo "$$log: FAILED"; grep -E "Error|ERROR|FATAL|Fatal" $$log | head -5; exit 1; fi

# Low-SNR figures. The chain runs go from reset to frames in memory at SF 12,
# one run per stimulus seed, and the symbol sync trials are split into shards.
# A symbol sync trial at SF 12 that locks more than one chip off goes on in
# TRACK through the recovery, with the CH_FRAME length and RESYNC given here.
LOW_SNR_OUT ?= build/low_snr
LOW_SNR_SHARDS ?= 4
CHAIN_SNR ?= -18
CHAIN_SEEDS ?= 31 32 33 34
CHAIN_FRAMES ?= 300
SYMSYNC_TRIALS ?= 200
SYMSYNC_TRIALS_2046 ?= 16
SYMSYNC_TRIALS_30690 ?= 4
SYMSYNC_FRAME_LEN ?= 1024
SYMSYNC_RESYNC ?= 8
# CH_SF.SYM_PASSES of the runs, the reset value unless given
SYMSYNC_PASSES ?= $$(( $$(sed -n 's/.*REG_CH_SF_RST = 32.h\([0-9A-Fa-f_]*\);.*/\1/p' dv/tb/gb_regs_pkg.sv | tr -d _ | sed 's/^/0x/') >> 16 & 7 ))
# a second batch at SF 12 and -18 dB with this SYM_PASSES, where wrong locks
# are frequent enough to measure the recovery on the design (-1 for none)
SYMSYNC_RECOVERY_PASSES ?= 0
SYMSYNC_SCAN_TRIALS ?= 20000
SYMSYNC_SCAN_SF ?= 12
# seconds a chip at 3.069 Mcps, for the recovery times
SYMSYNC_CHIP_S := 0.000000325839
SRCH_THETA_CELLS ?= 4000000

.PHONY: target-chain-low-snr target-symsync symsync-passes srch-theta

target-chain-low-snr:
	@mkdir -p $(LOW_SNR_OUT); rm -f $(LOW_SNR_OUT)/chain_*.log; \
	name=top_chain_low_snr_small; top=tb_$$name; list=dv/tests/$$name/test.f; seed=1; \
	for stim in $(CHAIN_SEEDS); do \
	  ( $(SIM_TEST) +snr=$(CHAIN_SNR) +stim_seed=$$stim +frames=$(CHAIN_FRAMES) \
	    +frame_limit=$$(( $(CHAIN_FRAMES) * 110000 + 2000000 )) > $(LOW_SNR_OUT)/chain_$$stim.log 2>&1 ) & \
	done; wait; status=0; \
	for stim in $(CHAIN_SEEDS); do \
	  log=$(LOW_SNR_OUT)/chain_$$stim.log; \
	  if grep -q "^TEST PASSED" $$log; then echo "stimulus seed $$stim: passed"; \
	  else echo "stimulus seed $$stim: FAILED, see $$log"; status=1; fi; \
	  grep -E "^(chip SNR|records|CNT_)" $$log | sed 's/^/  /'; \
	done; \
	cat $(LOW_SNR_OUT)/chain_*.log | awk ' \
	  /^records/ { n += $$2; crc += $$7 + 0; hdr += $$10 + 0 } \
	  END { printf "all runs: %d records, %d with a failed CRC, %d with a failed header\n", n, crc, hdr }'; \
	exit $$status

target-symsync:
	@mkdir -p $(LOW_SNR_OUT); rm -f $(LOW_SNR_OUT)/symsync_*.log; \
	name=symsync_snr; top=tb_$$name; list=dv/tests/$$name/test.f; seed=1; \
	per=$$(( ($(SYMSYNC_TRIALS) + $(LOW_SNR_SHARDS) - 1) / $(LOW_SNR_SHARDS) )); \
	per2046=$$(( ($(SYMSYNC_TRIALS_2046) + $(LOW_SNR_SHARDS) - 1) / $(LOW_SNR_SHARDS) )); \
	per30690=$$(( ($(SYMSYNC_TRIALS_30690) + $(LOW_SNR_SHARDS) - 1) / $(LOW_SNR_SHARDS) )); \
	for shard in $$(seq 0 $$(( $(LOW_SNR_SHARDS) - 1 ))); do \
	  ( $(SIM_TEST) +first=$$(( shard * per )) +trials12=$$per +trials2046=$$per2046 +trials30690=$$per30690 \
	    +model_trials=$$(( 20 * $(SYMSYNC_TRIALS) )) +recovery=1 +frame_len=$(SYMSYNC_FRAME_LEN) \
	    +resync=$(SYMSYNC_RESYNC) +sym_passes=$(SYMSYNC_PASSES) +recovery_passes=$(SYMSYNC_RECOVERY_PASSES) \
	    > $(LOW_SNR_OUT)/symsync_$$shard.log 2>&1 ) & \
	done; wait; status=0; \
	for log in $(LOW_SNR_OUT)/symsync_*.log; do \
	  grep -q "^TEST PASSED" $$log || { echo "$$log: FAILED"; status=1; }; \
	done; \
	cat $(LOW_SNR_OUT)/symsync_*.log | awk ' \
	  /^TRIAL symsync/ { key = sprintf("SF %5d at %5.1f dB, SYM_PASSES %d", $$4, $$6, $$8); n[key]++; \
	    if ($$NF == "LOCK") { lock[key]++; sum[key] += $$12; if ($$12 > most[key]) most[key] = $$12; \
	      e = $$14 < 0 ? -$$14 : $$14; if (e == 0) exact[key]++; if (e <= 1) near[key]++; if (e > worst[key]) worst[key] = e } } \
	  /^MODEL symsync/ { model[sprintf("SF %5d at %5.1f dB, SYM_PASSES %d", $$4, $$6, $$8)] = $$0 } \
	  /^MODELREC symsync/ { model[sprintf("SF %5d at %5.1f dB, SYM_PASSES %d, recovery", $$4, $$6, $$8)] = $$0 } \
	  /^RECOVERY symsync/ { key = sprintf("SF %5d at %5.1f dB, SYM_PASSES %d", $$4, $$6, $$8); sf[key] = $$4; rec[key]++; \
	    if ($$12 == 0) wrong[key]++; else again[key]++; \
	    pulse[key] += $$16; relock[key] += $$18; if ($$18 > relock_max[key]) relock_max[key] = $$18; \
	    e = $$20 < 0 ? -$$20 : $$20; if ($$NF == "LOCK" && e <= 1) good[key]++ } \
	  /^FORCED symsync/ { forced[++nf] = $$0 } \
	  END { for (k in n) printf "%s: design %d trials, %d locked, lock after %.1f symbols (at most %d), edge exact %d, within 1 chip %d, more than 1 chip off %d, worst %d chips\n", \
	          k, n[k], lock[k], lock[k] ? sum[k] / lock[k] : 0, most[k], exact[k], near[k], lock[k] - near[k], worst[k]; \
	        for (k in rec) { ms = 1000 * $(SYMSYNC_CHIP_S) * sf[k]; \
	          printf "%s: recovery, %d locks more than 1 chip off, %d recoveries (%d after a second wrong edge), %d ended within 1 chip; lock to pulse %.1f symbols (%.1f ms), pulse to lock %.1f symbols (%.2f ms, at most %d symbols)\n", \
	          k, wrong[k], rec[k], again[k], good[k], pulse[k] / rec[k], pulse[k] / rec[k] * ms, relock[k] / rec[k], relock[k] / rec[k] * ms, relock_max[k] } \
	        for (k in model) print model[k]; for (f = 1; f <= nf; f++) print forced[f] }' | sort; \
	exit $$status

# The model's edge search alone at -18 dB for every SYM_PASSES, at SF 12 to
# choose the reset value of the field
symsync-passes:
	@mkdir -p $(LOW_SNR_OUT); \
	$(CC) -O2 -Idv/model -o $(LOW_SNR_OUT)/passes_scan dv/tests/symsync_snr/passes_scan.c \
	  dv/tests/symsync_snr/symsync_snr.c dv/model/gb_back_sym.c -lm && \
	$(LOW_SNR_OUT)/passes_scan $(SYMSYNC_SCAN_TRIALS) -18 $(SYMSYNC_SCAN_SF) 7

srch-theta:
	@mkdir -p $(LOW_SNR_OUT); \
	$(CC) -O2 -Idv/model -o $(LOW_SNR_OUT)/noise_floor dv/tests/top_srch_n64_small/noise_floor.c \
	  dv/model/gb_rx_srch.c dv/model/gb_rx_code.c -lm && \
	$(LOW_SNR_OUT)/noise_floor $(SRCH_THETA_CELLS)

# Sign-off of both builds outside CI. Each build is synthesized with the
# stages kept for the equivalence proof and laid out whole by the stock flow
# from syn/pnr/config_BUILD.mk. The reports of each layout are checked, each
# routed netlist is proved equal to the RTL and checked for every register
# copy of the keep list, and each synthesized netlist runs its chain test from
# unknown register values. The layouts run one after the other. FLOW_HOME
# must point at the flow's folder and PDK_ROOT at the PDK installation.
PNR_OUT ?= build/pnr
PNR_BUILDS ?= $(BUILDS)

.PHONY: pnr pnr-synth pnr-layout pnr-check pnr-equiv pnr-gates

pnr:
	@status=0; \
	for step in synth layout check equiv gates; do \
	  $(MAKE) --no-print-directory pnr-$$step || status=1; \
	done; \
	exit $$status

pnr-synth:
	@test -n "$(PDK_ROOT)" || { echo "PDK_ROOT is not set"; exit 1; }
	@status=0; \
	for build in $(PNR_BUILDS); do \
	  top=gb_ttc_$$build; out=$(PNR_OUT)/$$build; rm -rf $$out/synth $$out/equiv; mkdir -p $$out/equiv/in; \
	  echo "synthesis of $$top"; \
	  $(PNR_SYNTH) > $$out/synth.log 2>&1 || { tail -5 $$out/synth.log; status=1; }; \
	  tail -1 $$out/synth.log; \
	done; \
	exit $$status

pnr-layout:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	@status=0; \
	for build in $(PNR_BUILDS); do \
	  top=gb_ttc_$$build; out=$(PNR_OUT)/$$build; $(PNR_FLOW_DIRS); \
	  echo "layout of $$top"; start=$$(date +%s); \
	  ( $(PNR_LAYOUT) ) > $$out/layout.log 2>&1 || { tail -20 $$out/layout.log; status=1; }; \
	  echo "layout of $$top: $$(( $$(date +%s) - start )) s" | tee $$out/layout_time.txt; \
	done; \
	exit $$status

pnr-check:
	@status=0; \
	for build in $(PNR_BUILDS); do \
	  top=gb_ttc_$$build; out=$(PNR_OUT)/$$build; $(PNR_FLOW_DIRS); \
	  echo "layout reports of $$top"; \
	  python3 syn/pnr/check_reports.py --logs $$logs $$reports > $$out/check.txt 2>&1 || status=1; \
	  cat $$out/check.txt; \
	done; \
	exit $$status

pnr-equiv:
	@status=0; \
	for build in $(PNR_BUILDS); do \
	  top=gb_ttc_$$build; out=$(PNR_OUT)/$$build; $(PNR_FLOW_DIRS); \
	  echo "equivalence of $$top"; \
	  $(PNR_EQUIV) || status=1; \
	  echo "register copies in the routed netlist of $$top"; \
	  grep -E '^copy ' $(SEU_KEEP) > $$out/equiv/copies.txt; \
	  python3 syn/pnr/flat_names.py $$results/6_final.v $$out/equiv/routed_dots.v && \
	  python3 syn/seu_check.py --list $$out/equiv/copies.txt --build $$build $(addprefix --lib ,$(AREA_LIBS)) \
	    $$out/equiv/routed_dots.v || status=1; \
	done; \
	exit $$status

pnr-gates:
	@mkdir -p $(PNR_OUT); status=0; \
	for build in $(PNR_BUILDS); do \
	  top=gb_ttc_$$build; out=$(PNR_OUT)/$$build; log=$$out/gates.log; \
	  ( start=$$(date +%s); $(PNR_GATES); code=$$?; \
	    echo "simulator exit $$code after $$(( $$(date +%s) - start )) s" ) > $$log 2>&1 & pids="$$pids $$!"; \
	done; \
	for pid in $$pids; do wait $$pid; done; \
	for build in $(PNR_BUILDS); do \
	  log=$(PNR_OUT)/$$build/gates.log; \
	  if grep -q "^simulator exit 0 " $$log && grep -q "^TEST PASSED" $$log && grep -q "^xcheck passed" $$log && \
	     ! grep -qE "Error|ERROR|FATAL|Fatal" $$log; then \
	    echo "gate-level chain test of gb_ttc_$$build: PASS"; grep -E "^(xcheck passed|simulator exit)" $$log; \
	  else \
	    echo "gate-level chain test of gb_ttc_$$build: FAILED, see $$log"; \
	    grep -E "Error|ERROR|FATAL|Fatal|xcheck" $$log | head -5; status=1; \
	  fi; \
	done; \
	exit $$status
