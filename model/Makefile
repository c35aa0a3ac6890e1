# ============================================================================
# Makefile : Murphi models of updates, cache, keys and reassembly
# ============================================================================
# The models run outside CI. Each switch target flips one design decision
# and must end in a counterexample.

BUILD   := ../build/model
RUMUR   := rumur
CC      := cc
CFLAGS  := -O2 -mcx16
LDLIBS  := -lpthread
TIMEOUT := 300

MODELS   := update_protocol cache_pipeline cache_pipeline_ways2 cache_parity \
            cache_channels cache_channels_live cache_channels_pair cache_channels_stall \
            key_rotation reassembly reassembly_withhold3 reassembly_entries2
SWITCHES := no_invalidate install_stale no_merge_forward stale_at_s0 \
            no_stale_at_start free_at_install allocate_past_parked shared_compare \
            no_flush no_claim single_family family_while_holds take_at_flush \
            clear_empty no_joins no_refuse_join no_reserve no_decision_wait \
            backward_context reader_not_quiet withhold_one retry_early retry_uncounted \
            tag_unchecked scrub_busy no_stale_mark

.PHONY: all switches clean
all: $(addprefix $(BUILD)/,$(addsuffix .log,$(MODELS)))
switches: $(addprefix $(BUILD)/switch_,$(addsuffix .log,$(SWITCHES)))

# ----------------------------------------------------------------------------
# Model variants
# ----------------------------------------------------------------------------
$(BUILD)/update_protocol.m: update_protocol.m
	@mkdir -p $(BUILD)
	cp $< $@

$(BUILD)/cache_pipeline.m: cache_pipeline.m
	@mkdir -p $(BUILD)
	cp $< $@

$(BUILD)/cache_pipeline_ways2.m: cache_pipeline.m
	@mkdir -p $(BUILD)
	sed 's/^  WAYS     : 1;/  WAYS     : 2;/' $< > $@

# Runs whose liveness proof does not end within the time limit drop it
NO_LIVENESS := -e 's/^liveness "every lookup/-- &/' \
               -e 's/^  !invalidate_valid & c.repair_count = 0/--/' \
               -e 's/^  & forall i : id_t do !requests\[i\].valid endforall;/--/'

# One failing word at a time, lane 0 only and two lookup identities
PARITY := -e 's/^  FAULTS   : 0;/  FAULTS   : 1;/' -e 's/^  REQUESTS : 3;/  REQUESTS : 2;/' \
          -e 's/^  LANES    : 2;/  LANES    : 1;/' $(NO_LIVENESS)

# Two channels: records 0 and 2 on channel 0, record 1 on channel 1
CHANNELS2 := -e 's/^  RECORDS  : 2;/  RECORDS  : 3;/' -e 's/^  CHANNELS : 1;/  CHANNELS : 2;/'
UPDATED1  := -e 's/^  UPDATED  : 2;/  UPDATED  : 1;/'
CHANNEL_SWITCH := $(CHANNELS2) $(UPDATED1) $(NO_LIVENESS)

$(BUILD)/cache_parity.m: cache_pipeline.m
	@mkdir -p $(BUILD)
	sed $(PARITY) $< > $@

$(BUILD)/cache_channels.m: cache_pipeline.m
	@mkdir -p $(BUILD)
	sed $(CHANNELS2) $(NO_LIVENESS) $< > $@

$(BUILD)/cache_channels_live.m: cache_pipeline.m
	@mkdir -p $(BUILD)
	sed $(CHANNELS2) $(UPDATED1) $< > $@

# One record on each channel, both written. With three records and a
# written record on each channel the liveness check passes the time limit.
$(BUILD)/cache_channels_pair.m: cache_pipeline.m
	@mkdir -p $(BUILD)
	sed 's/^  CHANNELS : 1;/  CHANNELS : 2;/' $< > $@

$(BUILD)/cache_channels_stall.m: cache_pipeline.m
	@mkdir -p $(BUILD)
	sed $(CHANNELS2) $(UPDATED1) $(NO_LIVENESS) -e 's/^  STALL         : false;/  STALL         : true;/' $< > $@

$(BUILD)/key_rotation.m: key_rotation.m
	@mkdir -p $(BUILD)
	cp $< $@

$(BUILD)/switch_no_invalidate.m: update_protocol.m
	@mkdir -p $(BUILD)
	sed 's/^  INVALIDATE    : true;/  INVALIDATE    : false;/' $< > $@

$(BUILD)/switch_install_stale.m: update_protocol.m
	@mkdir -p $(BUILD)
	sed 's/^  INSTALL_STALE : false;/  INSTALL_STALE : true;/' $< > $@

$(BUILD)/switch_no_merge_forward.m: cache_pipeline.m
	@mkdir -p $(BUILD)
	sed $(CHANNEL_SWITCH) -e 's/^  NO_MERGE_FORWARD     : false;/  NO_MERGE_FORWARD     : true;/' $< > $@

$(BUILD)/switch_no_stale_at_start.m: cache_pipeline.m
	@mkdir -p $(BUILD)
	sed $(CHANNEL_SWITCH) -e 's/^  NO_STALE_AT_START    : false;/  NO_STALE_AT_START    : true;/' $< > $@

$(BUILD)/switch_free_at_install.m: cache_pipeline.m
	@mkdir -p $(BUILD)
	sed $(CHANNEL_SWITCH) -e 's/^  FREE_AT_INSTALL      : false;/  FREE_AT_INSTALL      : true;/' $< > $@

$(BUILD)/switch_allocate_past_parked.m: cache_pipeline.m
	@mkdir -p $(BUILD)
	sed $(CHANNEL_SWITCH) -e 's/^  ALLOCATE_PAST_PARKED : false;/  ALLOCATE_PAST_PARKED : true;/' $< > $@

$(BUILD)/switch_shared_compare.m: cache_pipeline.m
	@mkdir -p $(BUILD)
	sed $(CHANNEL_SWITCH) -e 's/^  SHARED_COMPARE       : false;/  SHARED_COMPARE       : true;/' $< > $@

# Since release 1.5 no two installable fills of a record exist at once, so
# this switch finds no error. It is kept out of SWITCHES.
$(BUILD)/switch_skip_present.m: cache_pipeline.m
	@mkdir -p $(BUILD)
	sed 's/^  SKIP_PRESENT         : false;/  SKIP_PRESENT         : true;/; s/^  WAYS     : 1;/  WAYS     : 2;/' $< > $@

$(BUILD)/switch_stale_at_s0.m: cache_pipeline.m
	@mkdir -p $(BUILD)
	sed 's/^  STALE_AT_S0          : false;/  STALE_AT_S0          : true;/' $< > $@

$(BUILD)/switch_retry_early.m: cache_pipeline.m
	@mkdir -p $(BUILD)
	sed $(PARITY) -e 's/^  RETRY_EARLY          : false;/  RETRY_EARLY          : true;/' $< > $@

$(BUILD)/switch_retry_uncounted.m: cache_pipeline.m
	@mkdir -p $(BUILD)
	sed $(PARITY) -e 's/^  RETRY_UNCOUNTED      : false;/  RETRY_UNCOUNTED      : true;/; s/^  REQUESTS : 2;/  REQUESTS : 3;/' $< > $@

$(BUILD)/switch_tag_unchecked.m: cache_pipeline.m
	@mkdir -p $(BUILD)
	sed $(PARITY) -e 's/^  TAG_UNCHECKED        : false;/  TAG_UNCHECKED        : true;/' $< > $@

$(BUILD)/switch_scrub_busy.m: cache_pipeline.m
	@mkdir -p $(BUILD)
	sed $(PARITY) -e 's/^  SCRUB_BUSY           : false;/  SCRUB_BUSY           : true;/; s/^  WAYS     : 1;/  WAYS     : 2;/' $< > $@

$(BUILD)/switch_no_stale_mark.m: cache_pipeline.m
	@mkdir -p $(BUILD)
	sed $(PARITY) -e 's/^  NO_STALE_MARK        : false;/  NO_STALE_MARK        : true;/' $< > $@

$(BUILD)/switch_no_flush.m: key_rotation.m
	@mkdir -p $(BUILD)
	sed 's/^  NO_FLUSH           : false;/  NO_FLUSH           : true;/' $< > $@

$(BUILD)/switch_no_claim.m: key_rotation.m
	@mkdir -p $(BUILD)
	sed 's/^  NO_CLAIM           : false;/  NO_CLAIM           : true;/' $< > $@

$(BUILD)/switch_single_family.m: key_rotation.m
	@mkdir -p $(BUILD)
	sed 's/^  SINGLE_FAMILY      : false;/  SINGLE_FAMILY      : true;/' $< > $@

$(BUILD)/switch_family_while_holds.m: key_rotation.m
	@mkdir -p $(BUILD)
	sed 's/^  FAMILY_WHILE_HOLDS : false;/  FAMILY_WHILE_HOLDS : true;/' $< > $@

$(BUILD)/switch_take_at_flush.m: key_rotation.m
	@mkdir -p $(BUILD)
	sed 's/^  TAKE_AT_FLUSH      : false;/  TAKE_AT_FLUSH      : true;/' $< > $@

$(BUILD)/switch_clear_empty.m: key_rotation.m
	@mkdir -p $(BUILD)
	sed 's/^  CLEAR_EMPTY        : false;/  CLEAR_EMPTY        : true;/' $< > $@

$(BUILD)/reassembly.m: reassembly.m
	@mkdir -p $(BUILD)
	cp $< $@

$(BUILD)/reassembly_withhold3.m: reassembly.m
	@mkdir -p $(BUILD)
	sed 's/^  WITHHOLD         : 2;/  WITHHOLD         : 3;/' $< > $@

$(BUILD)/reassembly_entries2.m: reassembly.m
	@mkdir -p $(BUILD)
	sed 's/^  HOLE_ENTRIES     : 1;/  HOLE_ENTRIES     : 2;/' $< > $@

$(BUILD)/switch_no_joins.m: reassembly.m
	@mkdir -p $(BUILD)
	sed 's/^  NO_JOINS         : false;/  NO_JOINS         : true;/' $< > $@

$(BUILD)/switch_no_refuse_join.m: reassembly.m
	@mkdir -p $(BUILD)
	sed 's/^  NO_REFUSE_JOIN   : false;/  NO_REFUSE_JOIN   : true;/' $< > $@

$(BUILD)/switch_no_reserve.m: reassembly.m
	@mkdir -p $(BUILD)
	sed 's/^  RESERVE_SEGMENTS : 1;/  RESERVE_SEGMENTS : 0;/' $< > $@

$(BUILD)/switch_no_decision_wait.m: reassembly.m
	@mkdir -p $(BUILD)
	sed 's/^  NO_DECISION_WAIT : false;/  NO_DECISION_WAIT : true;/' $< > $@

$(BUILD)/switch_backward_context.m: reassembly.m
	@mkdir -p $(BUILD)
	sed 's/^  BACKWARD_CONTEXT : false;/  BACKWARD_CONTEXT : true;/' $< > $@

$(BUILD)/switch_reader_not_quiet.m: reassembly.m
	@mkdir -p $(BUILD)
	sed 's/^  READER_NOT_QUIET : false;/  READER_NOT_QUIET : true;/' $< > $@

$(BUILD)/switch_withhold_one.m: reassembly.m
	@mkdir -p $(BUILD)
	sed 's/^  WITHHOLD         : 2;/  WITHHOLD         : 1;/' $< > $@

# ----------------------------------------------------------------------------
# Generate, compile, run
# ----------------------------------------------------------------------------
# A stalled channel leaves states whose only cycle changes nothing
$(BUILD)/cache_channels_stall.c: RUMUR_FLAGS := --deadlock-detection stuck

$(BUILD)/%.c: $(BUILD)/%.m
	$(RUMUR) $(RUMUR_FLAGS) --output $@ $<

$(BUILD)/%.bin: $(BUILD)/%.c
	$(CC) $(CFLAGS) -o $@ $< $(LDLIBS)

# A model passes when it finds no error within the time limit
$(BUILD)/%.log: $(BUILD)/%.bin
	@echo "== $*"
	@start=$$(date +%s); \
	  timeout $(TIMEOUT) ./$< > $@.run 2>&1; status=$$?; \
	  grep -v "states explored\|liveness constraints proved" $@.run > $@; rm -f $@.run; \
	  echo "run time $$(( $$(date +%s) - start )) s" >> $@; \
	  grep "states, " $@; tail -n 1 $@; \
	  case "$*" in \
	    switch_*) grep -q "error(s) found\|violated" $@ \
	                || { echo "$*: no counterexample"; exit 1; } ;; \
	    *) [ $$status -eq 0 ] && grep -q "No error found" $@ \
	         || { echo "$*: failed, see $@"; exit 1; } ;; \
	  esac

clean:
	rm -rf $(BUILD)
