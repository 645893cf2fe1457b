# Tool commands of the flow. The Makefile uses only the variables below.

# simulator: one test, shell variables list, top and seed set by the caller
SIM ?= poppy
SIM_TEST = $(SIM) sim -F $$list --top $$top --seed $$seed -initreg random:$$seed

# the same as a template for the test runner, which fills in {list}, {top} and
# {seed}. The runner keeps every core busy with tests, so each simulates on one
# thread, which saved 5 to 11 % of the CPU time of a run.
SIM_TEST_CMD = $(SIM) sim -F {list} --top {top} --seed {seed} --threads 1 {random}

# random start state of every register below {module}, for tests that name one
SIM_RANDOM_START = --two-state=random:{seed} --two-state-module {module}

# lint, run on each build with shell variables list and top set by the caller
VERILATOR ?= verilator
SLANG ?= slang
LINT_VERILATOR = $(VERILATOR) --lint-only -Wall -Irtl/include -F $$list --top-module $$top
LINT_SLANG = $(SLANG) -Irtl/include -F $$list --top $$top

# second simulator for the tests that must pass in both: build of one test
# into the folder obj and its run with seed, shell variables list, top, obj
# and seed set by the caller. --assert keeps the bound checkers on.
VL_TEST_BUILD = $(VERILATOR) --binary --timing --assert -Wno-fatal -j 4 -F $$list --top-module $$top -Mdir $$obj -o sim
VL_TEST_RUN = $$obj/sim +verilator+seed+$$seed

# elaboration check by synthesis: latches, loops, undriven and multiply driven nets
SYNTH ?= gatesyn
SYNTH_LINT = $(SYNTH) lint --rules chip --no-latches -F $$list --top $$top

# synthesis of one build, see tools/synth.sh
SYNTH_RUN = tools/synth.sh

# mutant runs: build check and run of one test, {dir} and {test} filled in by the script
MUTANT_BUILD = $(SIM) sim -F {dir}/test.f --top tb_{test} --lint-only
MUTANT_SIM = $(SIM) sim -F {dir}/test.f --top tb_{test} --seed 1 -initreg random:1 --threads 1

# elaborated operator statistics of one module (open synthesis), with shell
# variables files and top set by the caller
YOSYS ?= yosys
OP_STATS = $(YOSYS) -q -p "read_slang -I rtl/include $$files --top $$top; hierarchy -top $$top; proc; flatten; opt -fast; tee -o /dev/stdout stat"

# equivalence proof of one mutant against the RTL, {job} filled in by the script
EQY ?= eqy
MUTANT_PROVE = $(EQY) -j 4 -f {job}
