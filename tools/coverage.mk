# Coverage flow commands. The Makefile uses only the variables below.

# Verilator cuts a model function only past 20,000 statements by default, and
# gcc takes superlinear time on such a function (17 minutes for one compile
# unit of top_meas_trig_large). Functions are cut at 1,000 statements instead,
# and the files are grouped into four compile units.
VL_COV_SPLIT = --output-split 5000 --output-split-cfuncs 1000 --output-groups 4

# -O1 builds about a fifth faster than the default -Os, and its runs are
# about 7 % slower, which suits most coverage runs. The build of COV_LONG is
# compiled at -O2, and those of COV_SHORT, whose runs take seconds, at -O0 (see
# README.rst).
VL_COV_OPTIONS = -MAKEFLAGS OPT_FAST=-O1
VL_COV_LONG = -MAKEFLAGS OPT_FAST=-O2
VL_COV_SHORT = -MAKEFLAGS OPT_FAST=-O0

# compiler cache for the run-time library, which every build compiles alike
CCACHE ?= $(shell command -v ccache 2> /dev/null)
CCACHE_DIR ?= $(abspath build/ccache)
VL_CACHE = $(if $(CCACHE),-MAKEFLAGS OBJCACHE=$(CCACHE))
VL_CACHE_ENV = $(if $(CCACHE),CCACHE_DIR=$(CCACHE_DIR))

# build of one test with line, branch and user coverage and the assertions on,
# {list}, {top}, {obj}, {threads} and {options} (one of the three above)
# filled in by dv/coverage/run_coverage.py
VERILATOR_COVERAGE ?= verilator_coverage
VL_COV_BUILD = $(VL_CACHE_ENV) $(VERILATOR) --binary --timing --assert --coverage-line --coverage-user -Wno-fatal \
  $(VL_COV_SPLIT) {options} $(VL_CACHE) -j {threads} -F {list} -F dv/coverage/cover.f --top-module {top} -Mdir {obj} -o sim

# run of a build on its seed, writing its coverage data to {data}
VL_COV_RUN = {obj}/sim +verilator+seed+{seed} +verilator+coverage+file+{data} {plusargs}

# merge of the data of every run into {out}
VL_COV_MERGE = $(VERILATOR_COVERAGE) --write {out} {inputs}
