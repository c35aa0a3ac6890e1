# ============================================================================
# split.mk : equivalence of split units with their unsplit form
# ============================================================================

# make eqsplit-UNIT-BUILD proves module dmsn_UNIT of build BUILD (layout,
# small or large), synthesized flat from the working sources, equal to the
# same module read from SPLIT_BASE, the last revision before the split. The
# reference is the word-level design of the old sources, so the new
# hierarchy is flattened on the netlist side only.
SPLIT_BASE      ?= 7cc6ed54b64b32ca4b47b9c77d3c1221dbd31a51
SPLIT_UNITS     ?= cache ingress regs
SPLIT_BUILDS    ?= layout small large
SPLIT_DIR       := $(BUILD_DIR)/eqsplit
SPLIT_BUDGET_S  ?= 3600

# Instances of the new submodules, whose prefix is taken off the names of
# the netlist's cells so that its registers carry their unsplit names
SPLIT_PREFIXES_cache   := u_arbiter u_misses u_answer
SPLIT_PREFIXES_ingress := u_capture u_hold u_output
SPLIT_PREFIXES_regs    := u_config u_interrupts u_keys

.PHONY: eqsplit
eqsplit:
	@status=0; \
	for unit in $(SPLIT_UNITS); do \
	  for build in $(SPLIT_BUILDS); do \
	    $(MAKE) --no-print-directory eqsplit-$$unit-$$build || status=1; \
	  done; \
	done; \
	exit $$status

# Unit and build are the words around the last dash
eqsplit-%: split_unit = $(patsubst %-$(lastword $(subst -, ,$*)),%,$*)
eqsplit-%: split_build = $(lastword $(subst -, ,$*))
eqsplit-%:
	@rm -rf $(SPLIT_DIR)/$*
	@mkdir -p $(SPLIT_DIR)/$*/base $(SPLIT_DIR)/$*/eq/in
	git archive $(SPLIT_BASE) rtl syn | tar -x -C $(SPLIT_DIR)/$*/base
	gatesyn ref --top dmsn_$(split_unit) --empty-blackboxes -D DMSN_MACROS \
	  -o $(SPLIT_DIR)/$*/eq/in/ref.v -F $(SPLIT_DIR)/$*/base/rtl/dmsn_$(split_build).f \
	  $(SPLIT_DIR)/$*/base/syn/asap7_macros.sv \
	  > $(SPLIT_DIR)/$*/ref.log 2>&1 || { tail -n 20 $(SPLIT_DIR)/$*/ref.log; exit 1; }
	SYNTH_THREADS=$(SYNTH_THREADS) gatesyn $(SYNTH_SCRIPT) dmsn_$(split_unit) rtl/dmsn_$(split_build).f \
	  $(SYNTH_SDC) $(SPLIT_DIR)/$*/synth > $(SPLIT_DIR)/$*/synth.log 2>&1 \
	  || { tail -n 30 $(SPLIT_DIR)/$*/synth.log; exit 1; }
	python3 tools/split_names.py $(SPLIT_DIR)/$*/synth/dmsn_$(split_unit).v \
	  $(SPLIT_DIR)/$*/eq/in/net.v $(SPLIT_PREFIXES_$(split_unit))
	@{ echo "input_paths:"; \
	   echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
	   echo "  - ['in/net.v', 'in/ref.v.boxes']"; \
	   echo "verilog_design1_top: 'dmsn_$(split_unit)'"; \
	   echo "verilog_design2_top: 'dmsn_$(split_unit)'"; \
	   echo "liberty_files: [$(EQ_LIB_LIST)]"; \
	   echo "mode: replace"; \
	   echo "golden_x: free"; \
	   echo "coarse_cells: true"; \
	   echo "clock: ['clk']"; \
	   echo "budget_wall_s: $(SPLIT_BUDGET_S)"; \
	   echo "threads: $(SYNTH_THREADS)"; \
	   echo "report_json: report.json"; \
	 } > $(SPLIT_DIR)/$*/eq/job.yaml
	@start=$$(date +%s); \
	  cd $(SPLIT_DIR)/$*/eq && eqcheck --config job.yaml > eqcheck.log 2>&1; \
	  status=$$?; echo "exit $$status, $$(( $$(date +%s) - start )) s" > exit.txt; \
	  tail -n 2 eqcheck.log; cat exit.txt; exit $$status
