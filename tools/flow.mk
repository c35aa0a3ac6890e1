# ============================================================================
# flow.mk : commands of the simulator, synthesis and layout tools
# ============================================================================

SIM_COCOTB := tools/run_cocotb.sh
