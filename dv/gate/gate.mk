# ============================================================================
# gate.mk : gate-level scan test and reset check of the layout build
# ============================================================================

GATE_DIR         := $(BUILD_DIR)/gate
GATE_CELL_MODELS  = $(sort $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*_RVT_*.v))
GATE_MACRO_MODEL := dv/gate/fakeregfile_64x64.sv

.PHONY: gate gate-files gate-scan gate-reset
gate: gate-files
	@status=0; \
	$(MAKE) --no-print-directory gate-scan || status=1; \
	$(MAKE) --no-print-directory gate-reset || status=1; \
	exit $$status

# ----------------------------------------------------------------------------
# File lists of the netlist, the cell models and the macro model
# ----------------------------------------------------------------------------
gate-files:
	@test -f $(LAYOUT_NETLIST) || { echo "gate: no netlist $(LAYOUT_NETLIST)"; exit 1; }
	@test -n "$(GATE_CELL_MODELS)" || { echo "gate: no cell models under FLOW_HOME"; exit 1; }
	@mkdir -p $(GATE_DIR)
	@printf '%s\n' $(abspath $(LAYOUT_NETLIST)) $(GATE_CELL_MODELS) \
	  $(abspath $(GATE_MACRO_MODEL)) > $(GATE_DIR)/netlist.f
	@printf '%s\n' +define+DMSN_BUILD_LAYOUT $(abspath rtl/dmsn_pkg.sv) -F netlist.f \
	  $(abspath dv/gate/dmsn_gate_reset_tb.sv) > $(GATE_DIR)/reset.f

# ----------------------------------------------------------------------------
# Directed scan with reports checked against the reference model
# ----------------------------------------------------------------------------
gate-scan:
	@rm -rf $(GATE_DIR)/scan
	@SEED=1 START=unknown $(SIM_COCOTB) $(GATE_DIR)/scan dmsn_top_layout dv/gate test_gate_scan \
	  $(GATE_DIR)/netlist.f $(SIM_GATE_OPTIONS) > $(GATE_DIR)/scan.log 2>&1 || true
	python3 scripts/check_results.py dv/known_failing.txt $(GATE_DIR)/scan/results.xml

# ----------------------------------------------------------------------------
# Control outputs after reset, every register starting unknown
# ----------------------------------------------------------------------------
gate-reset:
	@$(SIM_PLAIN) -F $(GATE_DIR)/reset.f --top dmsn_gate_reset_tb $(SIM_GATE_OPTIONS) \
	  > $(GATE_DIR)/reset.log 2>&1; status=$$?; tail -n 12 $(GATE_DIR)/reset.log; \
	  test $$status -eq 0 && grep -q '^PASS: every control output known' $(GATE_DIR)/reset.log
