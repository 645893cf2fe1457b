# Tool commands of the sign-off run (make pnr). The Makefile uses only the
# variables below; shell variables build, top and out are set by the caller,
# out being the build's folder under PNR_OUT.

# synthesis of one build as make synth runs it, with the inner stages kept
# for the equivalence checker
PNR_SYNTH = SYNTH_STAGES=$$out/equiv/in/stages SEU_KEEP_LIST=$(SEU_KEEP) tools/synth.sh $$build $$out/synth

# layout: the stock OpenROAD flow in FLOW_HOME, run by laypnr, up to the GDS
# that KLayout merges. The netlist and the constraints are copied to the
# flow's synthesis results, and make is told with -o to keep them, so that
# every stage after synthesis runs once.
LAYPNR ?= laypnr
PNR_CORES ?= 6
PNR_FLOW_DIRS = flow=$$out/flow; results=$$flow/results/ihp-sg13g2/$$top/base; \
  reports=$$flow/reports/ihp-sg13g2/$$top/base; logs=$$flow/logs/ihp-sg13g2/$$top/base
PNR_LAYOUT = rm -rf $$flow && mkdir -p $$results && \
  cp $$out/synth/$$top.v $$results/1_2_yosys.v && cp syn/gb_ttc.sdc $$results/1_2_yosys.sdc && \
  $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/pnr/config_$$build.mk \
    WORK_HOME=$(CURDIR)/$$flow OPENROAD_EXE=$$(command -v $(LAYPNR)) NUM_CORES=$(PNR_CORES) \
    SYNTH_NETLIST_FILES=$(CURDIR)/$$out/synth/$$top.v \
    -o $(CURDIR)/$$results/1_2_yosys.v -o $(CURDIR)/$$results/1_2_yosys.sdc \
    $(CURDIR)/$$results/6_final.v $(CURDIR)/$$results/6_final.gds

# equivalence of the routed netlist with the RTL, in two proofs through the
# synthesized netlist, see pnr_equiv.sh
PNR_EQUIV = tools/pnr_equiv.sh $$build $$out $$results/6_final.v

# gate-level chain test of the synthesized netlist with the PDK's cell models,
# run in four states so that every register starts unknown. The SRAM models
# are taken in their functional form, and specify blocks are left out.
POPPY ?= poppy
PNR_KIT = $(PDK_ROOT)/ihp-sg13g2/libs.ref
PNR_GATES = macros=$$(grep -oE '^\s*RM_IHPSG13_[A-Za-z0-9_]+' $$out/synth/$$top.v | sort -u); \
  $(POPPY) sim -F dv/gls/top_chain_$$build.f $$out/synth/$$top.v \
    $(PNR_KIT)/sg13g2_stdcell/verilog/sg13g2_stdcell.v $(PNR_KIT)/sg13g2_stdcell/verilog/sg13g2_udp.v \
    $$(for macro in $$macros; do echo $(PNR_KIT)/sg13g2_sram/verilog/$$macro.v; done) \
    $(PNR_KIT)/sg13g2_sram/verilog/RM_IHPSG13_1P_core_behavioral_bm_bist.v \
    -D FUNCTIONAL -nospecify --top tb_top_chain_$$build --seed 1
