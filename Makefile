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
lint:
	@$(MAKE) --no-print-directory -j$(JOBS) $(addprefix lint-verilator-,$(BUILDS)) $(addprefix lint-slang-,$(BUILDS))

lint-verilator-%:
	verilator --lint-only -Wall -Wno-MULTITOP rtl/lint/lint_waivers.vlt \
	  -f $(DESIGN_F) -f $(CHECKERS_F) --top-module $(TOP) $(PARAMS_$*)

lint-slang-%:
	slang --quiet -Wextra -Werror $(SLANG_WAIVERS) -f $(DESIGN_F) -f $(CHECKERS_F) --top $(TOP) \
	  $(subst -G,-G ,$(PARAMS_$*))

# slang waivers, each with its reason
# useless-cast: width casts keep expressions right at every build size, so at
# one size some of them cast a value to its own type
SLANG_WAIVERS := -Wno-useless-cast

# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
# test-NAME builds and runs one test; test runs them all and prints a summary.
# A test named in KNOWN_ISSUES is run and reported but does not fail the target.
RUN_ID ?= $(shell date +%s%N)
export RUN_ID

test-%:
	@BUILD=$(BUILD)/test/$*; export BUILD; dv/run_test.sh $* "$($*_TOP)" "$(SIZE_$(or $($*_SIZE),reduced))" \
	  "$(or $($*_RTL),rtl/pmt_common.f rtl/pmt_common_checkers.f)" \
	  "$($*_FILES)" "$($*_PRE)" "$($*_ARGS)" "$($*_PARAMS)"

test:
	@$(MAKE) --no-print-directory -k -j$(JOBS) $(addprefix test-,$(TESTS))
	@dv/summarize.sh "$(TESTS)" "$(KNOWN_ISSUES)"

# -----------------------------------------------------------------------------
# Elaboration
# -----------------------------------------------------------------------------
elab:
	@$(MAKE) --no-print-directory -j$(JOBS) $(addprefix elab-,$(BUILDS))

# Checker modules are simulation-only, so the list is flattened without them
elab-%:
	@mkdir -p $(BUILD)/elab
	syn/flatten_filelist.sh $(DESIGN_F) > $(BUILD)/elab/$*.f
	yosys -q -l $(BUILD)/elab/$*.log -p $(ELAB_SCRIPT)

ELAB_SCRIPT = 'read_slang -f $(BUILD)/elab/$*.f --top $(TOP) $(subst -G,-G ,$(PARAMS_$*)); $(ELAB_CHECKS)'
ELAB_CHECKS = hierarchy -check -top $(TOP); proc; flatten; opt_clean; \
  select -assert-none t:$$dlatch t:$$adlatch t:$$dlatchsr; check -assert

# -----------------------------------------------------------------------------
# Models
# -----------------------------------------------------------------------------
model:
	$(MAKE) -C dv/murphi

clean:
	rm -rf $(BUILD)

# -----------------------------------------------------------------------------
# Synthesis and layout (outside CI)
# -----------------------------------------------------------------------------
# synth: pmt_top at full and reduced size with the RAM wrappers as black boxes.
# pnr: the OpenROAD flow on the reduced size, RAM wrappers tiled onto macros.
SYNTH_SIZES := full reduced

.PHONY: synth pnr
synth:
	@$(MAKE) --no-print-directory -j2 $(addprefix synth-,$(SYNTH_SIZES))
	cat $(foreach size,$(SYNTH_SIZES),$(BUILD)/synth/$(size)/report.txt) > $(BUILD)/synth/report.txt

synth-%:
	syn/synth.sh $* $(BUILD)/synth/$*

pnr:
	$(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(CURDIR)/$(BUILD)/pnr
	syn/pnr_check.sh $(BUILD)/pnr

# -----------------------------------------------------------------------------
# Search targets on the reference model (outside CI)
# -----------------------------------------------------------------------------
# The model is bit-exact to the specification, and the top-level tests hold
# the RTL to the model at the reduced size.
TARGET_SETTINGS := '{"mean_shift": 10, "variance_shift": 10, "baseline_shift": 8, "initial_variance": 9437184}'

# latency: the trigger latency on pmt_top at the throughput size and full-load
# input pace, with the part for the full chip's other beams computed
.PHONY: latency
latency:
	@$(MAKE) --no-print-directory test-latency
	@grep -h "^LATENCY" $(BUILD)/test/latency/run.log
	@grep -q PASS $(BUILD)/test/latency/result

.PHONY: sensitivity robustness
sensitivity:
	python3 dv/model/pmt_sensitivity_full.py --pulses 200 --jobs $(JOBS) --warm-up 48 --check-every 25 \
	  --config $(TARGET_SETTINGS)

robustness:
	python3 dv/model/pmt_robustness.py --seeds 20 --jobs $(JOBS) --blocks 40
