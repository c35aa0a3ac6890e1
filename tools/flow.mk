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
