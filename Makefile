# ============================================================================
# Makefile : lint, test, elab and sign-off targets
# ============================================================================

BUILDS      := large small layout
BUILD_DIR   := build
JOBS        ?= $(shell nproc)

include tools/flow.mk
include tools/layout.mk
include tools/split.mk
include dv/tests.mk
include dv/gate/gate.mk

.PHONY: all ci lint test elab model synth pnr clean hash-tables
all: lint test elab

# Continuous integration: lint and elab of the three builds side by side, then
# mutants beside formal, then coverage, which is also the test run
ci:
	$(MAKE) -j6 lint elab
	$(MAKE) -j2 -O mutants formal JOBS=4
	$(MAKE) coverage

# ----------------------------------------------------------------------------
# Generated constant tables
# ----------------------------------------------------------------------------
hash-tables:
	python3 scripts/gen_hash_tables.py

# ----------------------------------------------------------------------------
# Lint: Verilator -Wall and slang on every build
# ----------------------------------------------------------------------------
# Waivers: the package holds all three build sets and each build reads one;
# the register file ignores the AXI protection attributes; a sink net gathers
# the fields a unit leaves unused so that lint sees them read; a width cast
# that one build needs is a cast to the same type in another.
SLANG_FLAGS := -Weverything -Werror -Wno-unused-package-parameter -Wno-unused-port \
  -Wno-unused-but-set-net -Wno-useless-cast

lint: $(addprefix lint-,$(BUILDS)) lint-format

lint-%:
	verilator --lint-only -Wall --timing -Irtl lint/verilator.vlt -F rtl/dmsn_$*.f \
	  -F rtl/checkers/dmsn_checkers.f --top-module dmsn_top_$*
	slang --top dmsn_top_$* -F rtl/dmsn_$*.f -F rtl/checkers/dmsn_checkers.f $(SLANG_FLAGS)

# Every SystemVerilog file must parse and be left unchanged by the formatter
# with the committed flags. The formatter's verify mode passes a file that
# does not parse, so the syntax check runs first.
FORMAT_FILES := $(sort $(wildcard rtl/*.sv rtl/*/*.sv formal/*.sv formal/*/*.sv syn/*.sv \
  dv/*/*.sv dv/*/*/*.sv))
FORMAT_FLAGS := --flagfile=lint/verible_format.flags

lint-format:
	@verible-verilog-syntax $(FORMAT_FILES)
	@status=0; for file in $(FORMAT_FILES); do \
	  verible-verilog-format $(FORMAT_FLAGS) --verify $$file > /dev/null 2>&1 \
	    || { echo "$$file: not formatted"; status=1; }; \
	done; \
	echo "$(words $(FORMAT_FILES)) files checked for format"; exit $$status

# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------
test:
	@rm -rf $(BUILD_DIR)/test
	@$(MAKE) --no-print-directory -k -j$(JOBS) $(addprefix test-,$(TESTS)) || true
	python3 scripts/check_results.py dv/known_failing.txt \
	  $(foreach t,$(TESTS),$(BUILD_DIR)/test/$(t)/results.xml)

test-%:
	@echo "== $*"
	@mkdir -p $(BUILD_DIR)
	@SEED=$(or $($*_SEED),1) START=$(or $($*_START),random) $(SIM_COCOTB) $(BUILD_DIR)/test/$* $($*_TOP) $($*_DIR) \
	  $($*_MODULE) $($*_FILES) > $(BUILD_DIR)/test-$*.log 2>&1 || true
	@python3 scripts/check_results.py dv/known_failing.txt $(BUILD_DIR)/test/$*/results.xml

# ----------------------------------------------------------------------------
# Protocol models (outside CI)
# ----------------------------------------------------------------------------
model:
	command -v rumur > /dev/null || { apt-get update && apt-get install -y rumur; }
	$(MAKE) -C model

clean:
	rm -rf $(BUILD_DIR)

# ----------------------------------------------------------------------------
# Line, branch and cover-point coverage of every registered test on Verilator
# ----------------------------------------------------------------------------
# The longest run takes about five minutes of CPU with coverage on, and about
# twice that on a busy machine. Each test may run for an hour before it is
# stopped and counted as failed.
COVERAGE_TIMEOUT ?= 3600

# Tests and parts by their measured CPU times, longest first, are started
# ahead of the others. A test's name stands for those of its parts that are
# not named before it.
COVERAGE_FIRST ?= top_reassembly_random_large.reordered_traffic top_reassembly_switch_large \
                  top_reassembly_switch_off_large \
                  top_attack_large.collision_attack \
                  top_reassembly_limits top_reassembly_figures_large top_pressure_large top_figures \
                  top_reassembly_random.reordered_traffic top_random_large \
                  top_channel_figures_large.fill_rate_one_channel \
                  top_police_figures.latency_seeds_6_to_10 \
                  top_channel_figures_large.fill_rate_both_channels \
                  top_police_figures.latency_seeds_11_to_15 top_channel_figures_large \
                  top_police_figures.latency_seeds_1_to_5 top_police_figures.latency_seeds_16_to_20 \
                  top_parity_random_large.random_flip_resets \
                  top_parity_figures_large.filter_scrub_full_load top_parity \
                  top_reassembly_random_large top_parity_figures.filter_scrub_full_load \
                  top_parity_random top_parity_figures_large.line_rate_scrub \
                  top_reassembly_figures.line_rate_reordered_5pct \
                  top_reassembly_figures_reordered_large \
                  top_reassembly_figures.line_rate_reordered_1pct top_channels_large \
                  top_figures_large top_rate_match_large top_rate_match_stream_large \
                  top_police_latency_stream_large top_police_latency_large top_parity_cache \
                  top_random top_rate_match_stream top_rate_match top_parity_figures_large top_keys \
                  top_parity_cache_large top_parity_figures top_reassembly top_police \
                  top_beats_large top_line_rate_keys_large top_police_line_rate_large \
                  top_line_rate_large top_line_rate_long_large top_police_figures_large \
                  top_police_replay_ids_large

# A test whose cases are long and independent names its parts in NAME_PARTS,
# each a case or cases joined by "+". Coverage runs every part, and then the
# cases that no part names, as runs of their own on the same model and seed.
COVERAGE_SPACE := $(subst x, ,x)

.PHONY: coverage
coverage:
	@BUILD_DIR=$(BUILD_DIR) python3 scripts/coverage.py --jobs $(JOBS) --timeout $(COVERAGE_TIMEOUT) \
	  --first "$(COVERAGE_FIRST)" \
	  $(if $(ONLY),--only "$(ONLY)") $(foreach t,$(TESTS),\
	  $(t):$($(t)_TOP):$($(t)_DIR):$($(t)_MODULE):$($(t)_FILES):$(or $($(t)_SEED),1):$(subst $(COVERAGE_SPACE),/,$(strip $($(t)_PARTS))))

# ----------------------------------------------------------------------------
# Mutants: deliberate one-line faults in copies of the RTL (dv/mutants.tsv)
# ----------------------------------------------------------------------------
# Waived rows and rows proved equivalent are listed with their reasons and
# proofs in doc/mutants.rst
MUTANT_WAIVED ?= 16 76
MUTANT_EQUIVALENT ?= 6 15 47 48 55 57 58 64 81 83 89 94 99 104 107

mutants:
	python3 scripts/mutants.py run --jobs $(JOBS) --waived $(MUTANT_WAIVED) \
	  --equivalent $(MUTANT_EQUIVALENT)

# ----------------------------------------------------------------------------
# Formal: tracker, release, reassembly, filter scrub, cache fill and policing properties on the layout build (doc/formal.rst)
# ----------------------------------------------------------------------------
.PHONY: formal
formal:
	$(MAKE) -C formal BUILD_DIR=$(abspath $(BUILD_DIR))/formal JOBS=$(JOBS)
