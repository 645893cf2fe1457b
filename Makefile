# Goatsbeard-TTC build and test entry points

include tools/flow.mk

BUILDS := large small
TESTS_ONLY ?=
OUT := build/make
TEST_TIMEOUT ?= 900

# python checks run with the tests
PY_CHECKS := dv/model/fft_check.py

.PHONY: all lint elab test mutants mutant-proofs srch-mults synth clean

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

# Synthesis of both builds at the slow corner, the check that every register
# copy and legal-value check of the upset protection is in the netlists, and
# the areas by unit and protection class. PDK_ROOT must point at
# the PDK installation.
AREA_RATIO_LIMIT := 1.6
SEU_KEEP := syn/seu_keep.txt
KIT = $(PDK_ROOT)/ihp-sg13g2/libs.ref
AREA_LIBS = $(KIT)/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib \
  $(wildcard $(KIT)/sg13g2_sram/lib/RM_IHPSG13_1P_*_bm_bist_slow_1p08V_125C.lib)

synth:
	@test -n "$(PDK_ROOT)" || { echo "PDK_ROOT is not set"; exit 1; }
	@for build in $(BUILDS); do \
	  echo "synthesis of gb_ttc_$$build"; \
	  SEU_KEEP_LIST=$(SEU_KEEP) $(SYNTH_RUN) $$build build/synth_$$build > build/synth_$$build.log 2>&1 || { tail -20 build/synth_$$build.log; exit 1; }; \
	done
	@status=0; \
	for build in $(BUILDS); do \
	  python3 syn/seu_check.py --list $(SEU_KEEP) --build $$build $(addprefix --lib ,$(AREA_LIBS)) \
	    build/synth_$$build/gb_ttc_$$build.v || status=1; \
	done; \
	exit $$status
	@python3 syn/area_report.py --limit $(AREA_RATIO_LIMIT) --keep-list $(SEU_KEEP) \
	  $(addprefix --lib ,$(AREA_LIBS)) build/synth_small/gb_ttc_small.v build/synth_large/gb_ttc_large.v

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
