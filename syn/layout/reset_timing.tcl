# ============================================================================
# reset_timing.tcl : time reset recovery and removal after placement
# ============================================================================

# The constraints leave the asynchronous clear pins untimed until the
# synchronized reset has been buffered. Placement has done that by now, so the
# exception is taken back for clock tree synthesis and every later repair.
unset_path_exceptions -to [all_registers -async_pins]
