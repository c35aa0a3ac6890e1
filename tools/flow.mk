# ============================================================================
# flow.mk : commands of the simulator, synthesis and layout tools
# ============================================================================

SIM_COCOTB := tools/run_cocotb.sh

# ----------------------------------------------------------------------------
# Elaboration check: latches, loops, undriven and multiply driven nets
# ----------------------------------------------------------------------------
# The RAM wrappers map to macros, declared as black boxes, so that the
# arrays are not built from flops. Checkers are left out because the chip
# rules refuse bind statements.
ELAB_CMD = gatesyn lint --rules chip --no-latches --check-all --empty-blackboxes \
  --ours syn/asap7_macros.sv -D DMSN_MACROS

elab: $(addprefix elab-,$(BUILDS))

elab-%:
	@mkdir -p $(BUILD_DIR)/elab
	$(ELAB_CMD) --top dmsn_top_$* -F rtl/dmsn_$*.f > $(BUILD_DIR)/elab/$*.log 2>&1 \
	  || { cat $(BUILD_DIR)/elab/$*.log; exit 1; }
	@tail -n 3 $(BUILD_DIR)/elab/$*.log

# ----------------------------------------------------------------------------
# Synthesis at the slow corner with the RAM macros
# ----------------------------------------------------------------------------
# One build at a time, so that a full run stays within four threads
SYNTH_SCRIPT  := tools/synth.tcl
SYNTH_SDC     := syn/dmsn.sdc
SYNTH_BUILDS  := large small
SYNTH_THREADS ?= 4

synth:
	@for build in $(SYNTH_BUILDS); do \
	  $(MAKE) --no-print-directory synth-$$build || exit 1; \
	done

synth-%:
	@rm -rf $(BUILD_DIR)/synth/$*
	@mkdir -p $(BUILD_DIR)/synth/$*
	SYNTH_THREADS=$(SYNTH_THREADS) gatesyn $(SYNTH_SCRIPT) dmsn_top_$* rtl/dmsn_$*.f \
	  $(SYNTH_SDC) $(BUILD_DIR)/synth/$* > $(BUILD_DIR)/synth/$*/synth.log 2>&1 \
	  || { tail -n 30 $(BUILD_DIR)/synth/$*/synth.log; exit 1; }
	python3 tools/synth_report.py $(BUILD_DIR)/synth/$*
