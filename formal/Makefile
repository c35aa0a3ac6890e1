# ============================================================================
# Makefile : SymbiYosys runs of the tracker, release, reassembly, scrub, fill and policing properties
# ============================================================================

BUILD_DIR ?= ../build/formal
JOBS      ?= $(shell nproc)

TRACKER_TASKS    := ownership lookups matches progress progress_reach reach
RELEASE_TASKS    := slots reports beats report_slot capture_order progress progress_reach reach
REASSEMBLY_TASKS := ownership counts order reserve reach
BLOOM_TASKS      := scrub_visit scrub_visit_layout scrub_visit_array scrub_source scrub_reach scrub_reach_array
CACHE_TASKS      := fills_channel fills_reuse fills_reach
POLICE_TASKS     := level flag reach

# Longest runs first, so the job slots fill evenly
RUNS := bloom_scrub_reach reassembly_reach cache_fills_reach reassembly_ownership reassembly_reserve \
        cache_fills_channel tracker_lookups tracker_matches tracker_ownership release_report_slot \
        release_reach tracker_reach reassembly_order reassembly_counts release_beats \
        release_progress release_capture_order release_slots release_reports release_progress_reach \
        tracker_progress tracker_progress_reach bloom_scrub_reach_array bloom_scrub_visit \
        bloom_scrub_visit_array bloom_scrub_source bloom_scrub_visit_layout cache_fills_reuse \
        police_level police_flag police_reach

.PHONY: all runs summary
all:
	@mkdir -p $(BUILD_DIR)
	@$(MAKE) --no-print-directory -k -j$(JOBS) runs || true
	@$(MAKE) --no-print-directory summary

runs: $(RUNS)

# One task per job, each in its own work folder
tracker_%:
	@sby -f -d $(BUILD_DIR)/$@ dmsn_tracker.sby $* > $(BUILD_DIR)/$@.log 2>&1

release_%:
	@sby -f -d $(BUILD_DIR)/$@ dmsn_release.sby $* > $(BUILD_DIR)/$@.log 2>&1

reassembly_%:
	@sby -f -d $(BUILD_DIR)/$@ dmsn_reassembly.sby $* > $(BUILD_DIR)/$@.log 2>&1

bloom_scrub_%:
	@sby -f -d $(BUILD_DIR)/$@ dmsn_bloom_scrub.sby $* > $(BUILD_DIR)/$@.log 2>&1

cache_fills_%:
	@sby -f -d $(BUILD_DIR)/$@ dmsn_cache_fills.sby $* > $(BUILD_DIR)/$@.log 2>&1

police_%:
	@sby -f -d $(BUILD_DIR)/$@ dmsn_police.sby $* > $(BUILD_DIR)/$@.log 2>&1

# ----------------------------------------------------------------------------
# Results: every run must end in PASS
# ----------------------------------------------------------------------------
# A run that timed out, errored or left no status counts as a failure. The
# time is the run's wall-clock time.
summary:
	@fail=0; \
	for run in $(addprefix tracker_,$(TRACKER_TASKS)) $(addprefix release_,$(RELEASE_TASKS)) \
	           $(addprefix reassembly_,$(REASSEMBLY_TASKS)) $(addprefix bloom_,$(BLOOM_TASKS)) \
	           $(addprefix cache_,$(CACHE_TASKS)) $(addprefix police_,$(POLICE_TASKS)); do \
	  if [ -f $(BUILD_DIR)/$$run/status ]; then \
	    read result code cpu < $(BUILD_DIR)/$$run/status; \
	    seconds=$$(sed -n 's/.*Elapsed clock time.*(\([0-9]*\))$$/\1/p' $(BUILD_DIR)/$$run/logfile.txt); \
	  else \
	    result=MISSING; seconds=-; \
	  fi; \
	  printf '%-24s %-8s %6s s\n' $$run $$result $$seconds; \
	  [ "$$result" = PASS ] || fail=1; \
	done; \
	exit $$fail
