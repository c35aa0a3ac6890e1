# ============================================================================
# Makefile : SymbiYosys runs of the tracker and release properties
# ============================================================================

BUILD_DIR ?= ../build/formal
JOBS      ?= $(shell nproc)

TRACKER_TASKS := safety progress reach
RELEASE_TASKS := slots report_order report_slot capture_order report_packet beat_order progress \
                 reach

RUNS := $(addprefix tracker_,$(TRACKER_TASKS)) $(addprefix release_,$(RELEASE_TASKS))

.PHONY: all tracker release summary
all:
	@mkdir -p $(BUILD_DIR)
	@$(MAKE) --no-print-directory -k tracker release || true
	@$(MAKE) --no-print-directory summary

tracker release:
	sby -f -j $(JOBS) --prefix $(BUILD_DIR)/$@ dmsn_$@.sby > $(BUILD_DIR)/$@.log 2>&1

# ----------------------------------------------------------------------------
# Results: every run must end in PASS
# ----------------------------------------------------------------------------
# A run that timed out, errored or left no status counts as a failure. The
# time is the run's wall-clock time.
summary:
	@fail=0; \
	for run in $(RUNS); do \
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
