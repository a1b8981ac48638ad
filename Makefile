# =============================================================================
# Makefile : lint, test, elaboration and model runs
# =============================================================================

BUILD     ?= build
JOBS      ?= $(shell nproc)
TESTS     ?= $(UNIT_TESTS) $(TOP_TESTS)

SIZE_reduced    := +define+PMT_SIZE_REDUCED
SIZE_full       :=
SIZE_throughput := +define+PMT_SIZE_THROUGHPUT

# Design file lists
DESIGN_F   := rtl/pmt_full.f
CHECKERS_F := rtl/pmt_checkers.f
TOP        := pmt_top

# Shipped builds: every feature, then each build option left out
BUILDS          := default no_coincidence no_zero_dm
PARAMS_default        :=
PARAMS_no_coincidence := -GENABLE_COINCIDENCE=0
PARAMS_no_zero_dm     := -GENABLE_ZERO_DM=0

# Tests register themselves here (see dv/unit/*/tests.mk)
UNIT_TESTS :=
TOP_TESTS  :=
KNOWN_ISSUES :=
-include $(sort $(wildcard dv/unit/*/tests.mk))
-include dv/tb/tests.mk

.PHONY: all lint test elab model clean
all: lint test elab

# -----------------------------------------------------------------------------
# Lint
# -----------------------------------------------------------------------------
lint: $(addprefix lint-verilator-,$(BUILDS)) $(addprefix lint-slang-,$(BUILDS))

lint-verilator-%:
	verilator --lint-only -Wall -Wno-MULTITOP rtl/lint/lint_waivers.vlt \
	  -f $(DESIGN_F) -f $(CHECKERS_F) --top-module $(TOP) $(PARAMS_$*)

lint-slang-%:
	slang --quiet -Weverything -f $(DESIGN_F) -f $(CHECKERS_F) --top $(TOP) \
	  $(subst -G,-G ,$(PARAMS_$*)) $(SLANG_WAIVERS)

# slang waivers, each with its reason
# unused-def: wrappers kept for units that instantiate them only in some builds
SLANG_WAIVERS := -Wno-unused-def

# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
# test-NAME builds and runs one test; test runs them all and prints a summary.
# A test named in KNOWN_ISSUES is run and reported but does not fail the target.
test-%:
	@BUILD=$(BUILD)/test/$*; export BUILD; dv/run_test.sh $* "$($*_TOP)" "$(SIZE_$(or $($*_SIZE),reduced))" \
	  "$(or $($*_RTL),rtl/pmt_common.f rtl/pmt_common_checkers.f)" \
	  "$($*_FILES)" "$($*_PRE)" "$($*_ARGS)"

test:
	@$(MAKE) --no-print-directory -k -j$(JOBS) $(addprefix test-,$(TESTS))
	@dv/summarize.sh "$(TESTS)" "$(KNOWN_ISSUES)"

# -----------------------------------------------------------------------------
# Elaboration
# -----------------------------------------------------------------------------
elab: $(addprefix elab-,$(BUILDS))

# Checker modules are simulation-only, so the list is flattened without them
elab-%:
	@mkdir -p $(BUILD)/elab
	syn/flatten_filelist.sh rtl/pmt_full.f > $(BUILD)/elab/design.f
	yosys -q -l $(BUILD)/elab/$*.log -p 'read_slang -f $(BUILD)/elab/design.f --top $(TOP) $(subst -G,-G ,$(PARAMS_$*)); \
	  hierarchy -check -top $(TOP); proc; flatten; opt_clean; \
	  select -assert-none t:$$dlatch t:$$adlatch t:$$dlatchsr; \
	  check -assert'

# -----------------------------------------------------------------------------
# Models
# -----------------------------------------------------------------------------
model:
	$(MAKE) -C dv/murphi

clean:
	rm -rf $(BUILD)
