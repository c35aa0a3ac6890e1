# ============================================================================
# layout.mk : layout, equivalence and gate-level checks of the layout build
# ============================================================================

# The layout build is laid out unit by unit, because it synthesizes to over
# 250,000 cells. Units run one after another, the largest last.
LAYOUT_UNITS    ?= window axi_read axi_read1 hash collector reassembly regs command \
                   ingress compare release tracker cache bloom history
LAYOUT_CONFIG   := syn/layout/config.mk
LAYOUT_TOPS     := syn/layout/units.mk
LAYOUT_REPORT   := syn/layout/layout_report.py
LAYOUT_CORES    ?= 4
LAYOUT_EXE      := $(shell command -v laypnr)
PNR_DIR         := $(BUILD_DIR)/pnr

# Netlist of the whole build for the gate-level checks, and the rule that
# writes it; an empty LAYOUT_SYNTH takes the netlist as it is
LAYOUT_NETLIST  ?= $(BUILD_DIR)/synth/layout/dmsn_top_layout.v
LAYOUT_SYNTH    ?= synth-layout

FLOW_LIB_DIR    := $(FLOW_HOME)/platforms/asap7/lib/NLDM

# Gate-level simulation with the cell models' timing left out
SIM_PLAIN       := poppy sim --timescale 1ns/1ps
SIM_GATE_OPTIONS := -nospecify

# Top module and parameters of a unit
include $(LAYOUT_TOPS)
unit_top        = $(or $(LAYOUT_TOP_$(1)),dmsn_$(1))
unit_parameters = $(LAYOUT_PARAMETERS_$(1))

.PHONY: pnr pnr-report
pnr:
	@status=0; \
	$(if $(LAYOUT_SYNTH),$(MAKE) --no-print-directory $(LAYOUT_SYNTH) || exit 1;) \
	$(MAKE) --no-print-directory gate || status=1; \
	for unit in $(LAYOUT_UNITS); do \
	  $(MAKE) --no-print-directory pnr-$$unit || status=1; \
	done; \
	$(MAKE) --no-print-directory pnr-report || status=1; \
	exit $$status

pnr-report:
	python3 $(LAYOUT_REPORT) $(PNR_DIR) $(LAYOUT_UNITS)

# ----------------------------------------------------------------------------
# One unit: synthesis, layout, equivalence
# ----------------------------------------------------------------------------
# The flow is handed the netlist as its synthesis result, and make is told
# with -o that the result is current so that no stage is redone from RTL.
# A unit's rst_n carries the synchronized reset, which the constraints then
# time as a data input.
pnr-%: export DMSN_RESET_SYNCHRONIZED := 1
pnr-%:
	@rm -rf $(PNR_DIR)/$*
	@mkdir -p $(PNR_DIR)/$*/synth $(PNR_DIR)/$*/results/asap7/$*/base
	SYNTH_THREADS=$(SYNTH_THREADS) gatesyn $(SYNTH_SCRIPT) $(call unit_top,$*) rtl/dmsn_layout.f \
	  $(SYNTH_SDC) $(PNR_DIR)/$*/synth $(call unit_parameters,$*) > $(PNR_DIR)/$*/synth.log 2>&1 \
	  || { tail -n 30 $(PNR_DIR)/$*/synth.log; exit 1; }
	cp $(PNR_DIR)/$*/synth/$(call unit_top,$*).v $(PNR_DIR)/$*/results/asap7/$*/base/1_2_yosys.v
	cp $(SYNTH_SDC) $(PNR_DIR)/$*/results/asap7/$*/base/1_2_yosys.sdc
	$(MAKE) -C $(PNR_DIR)/$* -f $(FLOW_HOME)/Makefile \
	  -o $(abspath $(PNR_DIR)/$*/results/asap7/$*/base/1_2_yosys.v) \
	  -o $(abspath $(PNR_DIR)/$*/results/asap7/$*/base/1_2_yosys.sdc) \
	  WORK_HOME=$(abspath $(PNR_DIR)/$*) DESIGN_CONFIG=$(abspath $(LAYOUT_CONFIG)) \
	  OPENROAD_EXE=$(LAYOUT_EXE) \
	  NUM_CORES=$(LAYOUT_CORES) LAYOUT_UNIT=$* LAYOUT_TOP=$(call unit_top,$*) \
	  LAYOUT_NETLIST=$(abspath $(PNR_DIR)/$*/synth/$(call unit_top,$*).v) \
	  LAYOUT_SDC=$(abspath $(SYNTH_SDC)) finish > $(PNR_DIR)/$*/flow.log 2>&1 \
	  || { tail -n 40 $(PNR_DIR)/$*/flow.log; exit 1; }
	$(MAKE) --no-print-directory eqcheck-$*

# ----------------------------------------------------------------------------
# Equivalence of a routed unit with its RTL
# ----------------------------------------------------------------------------
# The checker refuses inputs in its working folder, so they sit one folder
# below it. Only exit 0 is a pass, because a fault can also end in exit 2.
EQ_BUDGET_S     ?= 1800
# The macro is known to both sides by the reference's box file alone, since
# the checker refuses a box that shadows a library cell
EQ_LIBS         := $(wildcard $(FLOW_LIB_DIR)/asap7sc7p5t_*_RVT_SS_nldm_2*.lib*)
comma           := ,
space           := $(subst ,, )
EQ_LIB_LIST     := $(subst $(space),$(comma)$(space),$(foreach lib,$(EQ_LIBS),'$(lib)'))

eqcheck-%:
	@rm -rf $(PNR_DIR)/$*/eq
	@mkdir -p $(PNR_DIR)/$*/eq/in
	gatesyn ref --top $(call unit_top,$*) $(addprefix -G ,$(call unit_parameters,$*)) \
	  --empty-blackboxes -D DMSN_MACROS \
	  -o $(PNR_DIR)/$*/eq/in/ref.v -F rtl/dmsn_layout.f syn/asap7_macros.sv \
	  > $(PNR_DIR)/$*/eq/ref.log 2>&1 || { tail -n 20 $(PNR_DIR)/$*/eq/ref.log; exit 1; }
	cp $(PNR_DIR)/$*/results/asap7/$*/base/6_final.v $(PNR_DIR)/$*/eq/in/net.v
	@{ echo "input_paths:"; \
	   echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
	   echo "  - ['in/net.v', 'in/ref.v.boxes']"; \
	   echo "verilog_design1_top: '$(call unit_top,$*)'"; \
	   echo "verilog_design2_top: '$(call unit_top,$*)'"; \
	   echo "liberty_files: [$(EQ_LIB_LIST)]"; \
	   echo "mode: replace"; \
	   echo "golden_x: free"; \
	   echo "coarse_cells: true"; \
	   echo "clock: ['clk']"; \
	   echo "budget_wall_s: $(EQ_BUDGET_S)"; \
	   echo "threads: $(SYNTH_THREADS)"; \
	   echo "report_json: report.json"; \
	 } > $(PNR_DIR)/$*/eq/job.yaml
	cd $(PNR_DIR)/$*/eq && eqcheck --config job.yaml > eqcheck.log 2>&1; \
	  status=$$?; echo "exit $$status" > exit.txt; tail -n 5 eqcheck.log; exit $$status
