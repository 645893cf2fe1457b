# Coverage flow commands. The Makefile uses only the variables below.

# build of one test with line, branch and user coverage and the assertions on,
# {list}, {top}, {obj} and {threads} filled in by dv/coverage/run_coverage.py
VERILATOR_COVERAGE ?= verilator_coverage
VL_COV_BUILD = $(VERILATOR) --binary --timing --assert --coverage-line --coverage-user -Wno-fatal \
  -j {threads} -F {list} -F dv/coverage/cover.f --top-module {top} -Mdir {obj} -o sim

# run of a build on its seed, writing its coverage data to {data}
VL_COV_RUN = {obj}/sim +verilator+seed+{seed} +verilator+coverage+file+{data} {plusargs}

# merge of the data of every run into {out}
VL_COV_MERGE = $(VERILATOR_COVERAGE) --write {out} {inputs}
