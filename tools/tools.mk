# Commands of the team's simulator, synthesis, layout and equivalence tools.
# The Makefile includes this file; nothing outside tools/ names these tools.

POPPY ?= poppy
GATESYN ?= gatesyn
LAYPNR ?= laypnr
EQCHECK ?= eqcheck

# The team's simulator is the default; SIM=verilator selects the open one
SIM ?= poppy
TEAM_SIM_COMPILE = $(POPPY_COMPILE)
TEAM_SIM_RUN = $(POPPY_RUN)

# Tools that CI needs from this file
.PHONY: check-team-tools
check-team-tools:
	@for tool in $(POPPY) $(GATESYN); do \
	  command -v $$tool > /dev/null || { echo "missing tool: $$tool"; exit 1; }; \
	done

# Simulation: one compile per bench and build, kept in a cache, then one run per test
POPPY_COMPILE = $(POPPY) elab -F rtl/rbl_psm.f -F dv/tb/{bench}.f --top {bench} {params} \
	--timescale 1ps/1fs > /dev/null
POPPY_RUN = $(POPPY) sim -F rtl/rbl_psm.f -F dv/tb/{bench}.f $(TB_C_SOURCES) --top {bench} \
	{params} --timescale 1ps/1fs --seed {seed} --cache {work}/cache \
	+TEST={test} +SEED={seed}
TEAM_SIM_DBA_COMPILE = $(POPPY) elab -F rtl/rbl_dba.f -F dv/tb/{bench}.f --top {bench} {params} \
	--timescale 1ps/1fs > /dev/null
TEAM_SIM_DBA_RUN = $(POPPY) sim -F rtl/rbl_dba.f -F dv/tb/{bench}.f $(DBA_TB_C_SOURCES) --top {bench} \
	{params} --timescale 1ps/1fs --seed {seed} --cache {work}/cache \
	+TEST={test} +SEED={seed}

# Design check: no latch, no combinational loop, no undriven or multiply driven net
define ELAB_BUILD
	$(GATESYN) lint --top rbl_psm --rules chip --no-latches -F rtl/rbl_psm_$(1).f
endef

define ELAB_DBA_BUILD
	$(GATESYN) lint --top rbl_dba --rules chip --no-latches -F rtl/rbl_dba_$(1).f
endef

# Synthesis of the default build for ASAP7 at the slow corner
ASAP7_SLOW_LIBS = $(addprefix $(FLOW_HOME)/platforms/asap7,$(shell \
	$(MAKE) -s -f $(FLOW_HOME)/platforms/asap7/config.mk -f tools/print.mk \
	print-WC_NLDM_LIB_FILES 2>/dev/null))
SYNTH_CMD = $(GATESYN) tools/synth.tcl $(OUT)/synth $(ASAP7_SLOW_LIBS)

# Synthesis of the allocation engine's default build, with the kit's memory
# macros as cells from their Liberty files
ASAP7_MACRO_LIBS = $(wildcard $(FLOW_HOME)/platforms/asap7/lib/NLDM/fakeram7_*.lib \
	$(FLOW_HOME)/platforms/asap7/lib/NLDM/fakeregfile_*.lib)
SYNTH_THREADS ?= 4
SYNTH_DBA_CMD = $(GATESYN) tools/synth_dba.tcl $(OUT)/synth-dba rtl/rbl_dba_default.f \
	$(SYNTH_THREADS) $(ASAP7_SLOW_LIBS) --macros $(ASAP7_MACRO_LIBS)

# Layout of the default build: synthesis from the flow's variables, the stock
# flow on the router, then the sign-off table. The flow's own synthesis step is
# marked old (-o), so make takes our netlist as it is.
PNR_CORES ?= 4
PNR_WORK = $(abspath $(OUT)/pnr)
PNR_RESULTS = $(PNR_WORK)/results/asap7/rbl_psm/base
PNR_FLOW = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(abspath syn/config.mk) WORK_HOME=$(PNR_WORK) NUM_CORES=$(PNR_CORES) \
	OPENROAD_EXE=$(shell command -v $(LAYPNR)) PNR_TOOL=laypnr GATESYN=$(GATESYN) \
	SYNTH_GATESYN_TCL=$(abspath tools/pnr_synth.tcl) SYNTH_GATESYN_STAGES=$(PNR_WORK)/stages

.PHONY: pnr pnr-layout pnr-report
pnr:
	rm -rf $(PNR_WORK)
	mkdir -p $(PNR_WORK)
	$(PNR_FLOW) -f $(abspath tools/pnr_synth.mk) rbl-synth
	$(MAKE) --no-print-directory pnr-layout
	$(MAKE) --no-print-directory pnr-report

pnr-layout:
	$(PNR_FLOW) -o $(PNR_RESULTS)/1_2_yosys.v -o $(PNR_RESULTS)/1_2_yosys.sdc finish

pnr-report:
	set -o pipefail; python3 syn/pnr_report.py $(PNR_WORK) | tee $(PNR_WORK)/signoff.txt

# Equivalence of the routed netlist with the RTL. The checker refuses inputs in
# its working folder, so they go one folder below it.
EQUIV_DIR = $(abspath $(OUT)/equiv)

.PHONY: equiv
equiv:
	rm -rf $(EQUIV_DIR)
	mkdir -p $(EQUIV_DIR)/in
	$(GATESYN) ref --top rbl_psm --ignore-assertions -o $(EQUIV_DIR)/in/ref.v \
	  --findings $(EQUIV_DIR)/in/ref.findings -F rtl/rbl_psm.f
	cp $(PNR_RESULTS)/6_final.v $(EQUIV_DIR)/in/net.v
	cp -r $(PNR_WORK)/stages $(EQUIV_DIR)/in/stages
	{ cat tools/equiv.yaml; echo "liberty_files: [$$(echo $(ASAP7_SLOW_LIBS) | sed 's/ /, /g')]"; } \
	  > $(EQUIV_DIR)/job.yaml
	cd $(EQUIV_DIR) && $(EQCHECK) --config job.yaml > run.log 2>&1; status=$$?; \
	  grep Verdict run.log; exit $$status

# Gate-level runs of the synthesized and the routed netlist with the kit's cell
# models, no delays and every register unknown at the start: the reset check
# and one top-level test of the default build
GATE_DIR = $(OUT)/gatesim
GATE_TEST ?= ctl_doze_cycle
GATE_SEED ?= 1
ASAP7_CELL_MODELS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
	$(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
GATE_SIM = $(POPPY) sim -nospecify --timescale 1ps/1fs rtl/rbl_psm_pkg.sv \
	$(addprefix -v ,$(ASAP7_CELL_MODELS)) $(GATE_DIR)/$(1)/rbl_psm_netlist.v \
	dv/gate/rbl_psm_netlist_shell.sv --cache $(GATE_DIR)/$(1)/cache

define GATE_RUNS
	mkdir -p $(GATE_DIR)/$(1)
	sed -E 's/^module rbl_psm ?\(/module rbl_psm_netlist (/' $(2) > $(GATE_DIR)/$(1)/rbl_psm_netlist.v
	$(call GATE_SIM,$(1)) dv/gate/rbl_psm_reset_x_tb.sv --top rbl_psm_reset_x_tb --seed 1 \
	  > $(GATE_DIR)/$(1)/reset_x.log 2>&1; \
	  status=$$?; grep '^RESULT' $(GATE_DIR)/$(1)/reset_x.log | sed 's/^/$(1): /'; \
	  [ $$status = 0 ] && grep -q '^RESULT PASS' $(GATE_DIR)/$(1)/reset_x.log
	$(call GATE_SIM,$(1)) -F dv/gate/rbl_psm_tb_gate.f $(TB_C_SOURCES) --top rbl_psm_tb \
	  -GGRANT_DEPTH=16 -GNUM_CLASSES=8 -GNUM_DOMAINS=6 -GFRAC_WIDTH=32 -GBUILD=1 \
	  --seed $(GATE_SEED) +TEST=$(GATE_TEST) +SEED=$(GATE_SEED) > $(GATE_DIR)/$(1)/$(GATE_TEST).log 2>&1; \
	  status=$$?; grep '^RESULT' $(GATE_DIR)/$(1)/$(GATE_TEST).log | sed 's/^/$(1): /'; \
	  [ $$status = 0 ] && grep -q '^RESULT PASS $(GATE_TEST)' $(GATE_DIR)/$(1)/$(GATE_TEST).log
endef

.PHONY: gatesim
gatesim:
	$(call GATE_RUNS,synth,$(PNR_RESULTS)/1_2_yosys.v)
	$(call GATE_RUNS,routed,$(PNR_RESULTS)/6_final.v)
