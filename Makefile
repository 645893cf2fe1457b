# Goatsbeard-TTC build and test entry points

include tools/flow.mk

BUILDS := large small
TESTS := $(sort $(patsubst dv/tests/%/,%,$(wildcard dv/tests/*/)))
KNOWN := dv/known_issues.txt
OUT := build/make
TEST_TIMEOUT ?= 300

# python checks run with the tests
PY_CHECKS := dv/model/fft_check.py

.PHONY: all lint elab test clean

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

test:
	@mkdir -p $(OUT); status=0; rows=""; \
	for name in $(TESTS); do \
	  list=dv/tests/$$name/test.f; top=tb_$$name; seed=1; \
	  [ -f dv/tests/$$name/seed ] && seed=$$(cat dv/tests/$$name/seed); \
	  log=$(OUT)/test_$$name.log; start=$$(date +%s); \
	  if [ ! -f $$list ]; then echo "missing $$list" > $$log; result=FAIL; \
	  elif timeout $(TEST_TIMEOUT) $(SIM_TEST) > $$log 2>&1 && grep -qx "TEST PASSED" $$log; then result=PASS; \
	  else result=FAIL; fi; \
	  secs=$$(( $$(date +%s) - start )); \
	  if grep -q "^$$name " $(KNOWN) 2>/dev/null; then result="$$result(known)"; \
	  elif [ $$result = FAIL ]; then status=1; fi; \
	  printf "%-28s %-12s %5ss\n" $$name $$result $$secs; \
	  rows="$$rows$$name $$result $$secs\n"; \
	done; \
	for check in $(PY_CHECKS); do \
	  name=$$(basename $$check .py); log=$(OUT)/py_$$name.log; \
	  if [ ! -f $$check ]; then result=FAIL; echo "missing $$check" > $$log; \
	  elif python3 $$check > $$log 2>&1; then result=PASS; else result=FAIL; fi; \
	  [ $$result = FAIL ] && status=1; \
	  printf "%-28s %-12s\n" $$name $$result; \
	  rows="$$rows$$name $$result -\n"; \
	done; \
	echo; echo "summary"; printf "$$rows" | awk '{ n[$$2]++ } END { for (r in n) printf "  %-12s %d\n", r, n[r] }'; \
	exit $$status

clean:
	rm -rf build
