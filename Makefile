# =============================================================================
# Makefile : lint, test, elaboration and model runs
# =============================================================================

BUILD     ?= build
JOBS      ?= $(shell nproc)
TESTS     ?= $(TOP_TESTS) $(LONG_UNIT_TESTS) $(filter-out $(LONG_UNIT_TESTS),$(UNIT_TESTS))

# Unit tests with the longest builds start right after the top-level ones
LONG_UNIT_TESTS = $(foreach pattern,perf_throughput sb1_% csr_% mem_%,$(filter $(pattern),$(UNIT_TESTS)))

# Compiler cache of the Verilator builds, shared with the mutant copies of the tree
export CCACHE_DIR ?= $(abspath $(BUILD))/ccache

# Every target given on one command line shares one pool of JOBS jobs, and
# the sub-makes below join it
ifeq ($(MAKELEVEL),0)
MAKEFLAGS += -j$(JOBS)
endif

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

# The longest proofs of a run that also does make formal start ahead of the
# builds, so that they never run alone at the end
EARLY_PROOFS := $(if $(filter formal,$(MAKECMDGOALS)),formal-async_fifo.unbounded formal-mem_read_port)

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
	@$(MAKE) --no-print-directory $(addprefix lint-verilator-,$(BUILDS)) $(addprefix lint-slang-,$(BUILDS)) \
	  lint-format

lint-verilator-%:
	verilator --lint-only -Wall -Wno-MULTITOP rtl/lint/lint_waivers.vlt \
	  -f $(DESIGN_F) -f $(CHECKERS_F) --top-module $(TOP) $(PARAMS_$*)

lint-slang-%:
	slang --quiet -Wextra -Werror $(SLANG_WAIVERS) -f $(DESIGN_F) -f $(CHECKERS_F) --top $(TOP) \
	  $(subst -G,-G ,$(PARAMS_$*))

# Every RTL and testbench file must be as verible-verilog-format leaves it with
# default flags, except the package, which keeps its aligned columns
FORMAT_FLAGS  :=
FORMAT_EXEMPT := rtl/pkg/pmt_pkg.sv
FORMAT_FILES   = $(filter-out $(FORMAT_EXEMPT),$(sort $(shell find rtl dv -name '*.sv' -o -name '*.svh')))

lint-format:
	@verible-verilog-format --version > /dev/null
	@unformatted=0; for file in $(FORMAT_FILES); do \
	  verible-verilog-format $(FORMAT_FLAGS) --verify $$file > /dev/null 2>&1 || \
	    { echo "not formatted: $$file"; unformatted=$$((unformatted + 1)); }; \
	done; echo "format: $(words $(FORMAT_FILES)) files checked, $$unformatted not formatted"; \
	[ $$unformatted -eq 0 ]

# slang waivers, each with its reason
# useless-cast: width casts keep expressions right at every build size, so at
# one size some of them cast a value to its own type
SLANG_WAIVERS := -Wno-useless-cast

# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
# test-NAME builds and runs one test; test runs them all and prints a summary.
# A test named in KNOWN_ISSUES is run and reported but does not fail the target.
RUN_ID := $(or $(RUN_ID),$(shell date +%s%N))
export RUN_ID

# Tests with the same top, size, file lists and parameters share one binary,
# built once per run by build-KEY ahead of them. Top-level tests come first
# because theirs are the longest builds and runs.
test_size   = $(SIZE_$(or $($(1)_SIZE),reduced))
test_rtl    = $(or $($(1)_RTL),rtl/pmt_common.f rtl/pmt_common_checkers.f)
test_opt    = $(or $($(1)_OPT),$(if $(filter $(OPTIMIZED_TOPS),$($(1)_TOP)),-O1,-O0))
test_cover  = $(if $(filter $(1),$(UNCOVERED_TESTS)),0,$(COVERAGE))
test_inputs = "$($(1)_TOP)" "$(call test_size,$(1))" "$(call test_rtl,$(1))" "$($(1)_FILES)" "$($(1)_PARAMS)" \
              "$(call test_opt,$(1))" "$(call test_cover,$(1))"

# NAME_OPT sets the optimization of the fast-path C++ of a test, and
# Verilator leaves the slow path at -O0. Unit testbenches compile at -O0, which
# takes about 40 % less CPU than -O1, while each of their runs stays under a
# minute. The testbenches below compile at -O1 because their runs would not:
# pmt_top and the throughput testbench run for minutes, a pmt_sb1 run takes
# thirty times as long at -O0, and the chain testbench of pmt_cnd and pmt_coi
# four times. At -Os the pmt_top build takes 40 % more CPU than at -O1, and its
# runs are no shorter.
OPTIMIZED_TOPS := tb_pmt_top tb_throughput tb_sb1 tb_coi_chain

# COVERAGE=1 builds every test with line, branch and covergroup coverage. The
# coverage target sets it, so that one instrumented run of the list gives both
# the verdicts and the coverage.
COVERAGE ?= 0
ifneq ($(filter coverage,$(MAKECMDGOALS)),)
COVERAGE := 1
endif

# Tests named in a test row of the coverage exclusions always build without
# coverage and give no coverage file
COVERAGE_EXCLUSIONS := dv/coverage/exclusions.tsv
UNCOVERED_TESTS     := $(shell awk -F'\t' '$$1 == "test" {print $$2}' $(COVERAGE_EXCLUSIONS))

define test_build
ifeq ($(filter python:%,$($(1)_TOP)),)
$(1)_KEY := $(shell printf '%s|' $(call test_inputs,$(1)) | md5sum | cut -c1-16)
test-$(1): build-$$($(1)_KEY)
build-$$($(1)_KEY): BUILD_TEST := $(1)
endif
endef
$(foreach test,$(TOP_TESTS) $(UNIT_TESTS),$(eval $(call test_build,$(test))))

# Netlist runs of laid-out units (outside CI)
-include dv/netlist/netlist.mk

build-%:
	@SIM_OPT=$(call test_opt,$(BUILD_TEST)) COVERAGE=$(call test_cover,$(BUILD_TEST)) \
	  dv/run_test.sh --build $(BUILD_TEST) $* "$($(BUILD_TEST)_TOP)" "$(call test_size,$(BUILD_TEST))" \
	  "$(call test_rtl,$(BUILD_TEST))" "$($(BUILD_TEST)_FILES)" "" "" "$($(BUILD_TEST)_PARAMS)"

test-%:
	@BUILD=$(BUILD)/test/$*; export BUILD; \
	  SIM_OPT=$(call test_opt,$*) COVERAGE=$(call test_cover,$*) \
	  dv/run_test.sh $* "$($*_KEY)" "$($*_TOP)" "$(call test_size,$*)" \
	  "$(call test_rtl,$*)" "$($*_FILES)" "$($*_PRE)" "$($*_ARGS)" "$($*_PARAMS)"

# The runner always exits 0 and leaves its verdict in the result file, so the
# summary can depend on every test directly, in the same job pool as the builds
test: $(addprefix test-,$(TESTS))
	@dv/summarize.sh "$(TESTS)" "$(KNOWN_ISSUES)"

# CPU time of the last run by kind and the largest items, outside CI
.PHONY: cpu-report
cpu-report:
	@python3 dv/cpu_report.py --build $(BUILD)

# -----------------------------------------------------------------------------
# Coverage
# -----------------------------------------------------------------------------
# The instrumented run of the test list gives the verdicts, and the coverage
# files of the passing tests are merged and held to 90 % of lines and branches
# per unit and to every cover point, less the listed exclusions.
SIM_TESTS = $(foreach test,$(TESTS),$(if $(filter python:%,$($(test)_TOP)),,$(test)))

.PHONY: coverage
coverage: $(EARLY_PROOFS) $(addprefix test-,$(TESTS))
	@dv/summarize.sh "$(TESTS)" "$(KNOWN_ISSUES)"; tests=$$?; \
	python3 dv/coverage/report.py --exclusions $(COVERAGE_EXCLUSIONS) $(SIM_TESTS); covered=$$?; \
	[ $$tests -eq 0 ] && [ $$covered -eq 0 ]

# -----------------------------------------------------------------------------
# Mutants
# -----------------------------------------------------------------------------
# Each row of the table is planted in its own copy of the tree and run against
# its test; anything but a kill or a written waiver fails the target.
MUTANT_TABLE := dv/mutants/mutants.tsv
MUTANT_ROWS  := $(shell awk -F'\t' '$$1 ~ /^M[0-9]+$$/ {print $$1 "=" $$2 "=" $$9}' $(MUTANT_TABLE))
mutant_field  = $(word $(2),$(subst =, ,$(1)))

# Units with the longest testbench builds go first
MUTANT_FIRST := sb1 csr mem
MUTANTS := $(strip \
  $(foreach unit,$(MUTANT_FIRST),$(foreach row,$(MUTANT_ROWS),$(if $(filter $(unit),$(call mutant_field,$(row),2)),$(call mutant_field,$(row),1)))) \
  $(foreach row,$(MUTANT_ROWS),$(if $(filter $(MUTANT_FIRST),$(call mutant_field,$(row),2)),,$(call mutant_field,$(row),1))))


.PHONY: mutants
mutants: $(addprefix mutant-,$(MUTANTS))
	@dv/mutants/summarize.sh $(MUTANT_TABLE) "$(KNOWN_ISSUES)"

# Mutants are built at -O0 without coverage, which only the test list measures
mutant-%:
	@dv/mutants/run_mutant.sh $*

# -----------------------------------------------------------------------------
# Elaboration
# -----------------------------------------------------------------------------
elab:
	@$(MAKE) --no-print-directory $(addprefix elab-,$(BUILDS))

# Checker modules are simulation-only, so the list is flattened without them
elab-%:
	@mkdir -p $(BUILD)/elab
	syn/flatten_filelist.sh $(DESIGN_F) > $(BUILD)/elab/$*.f
	yosys -q -l $(BUILD)/elab/$*.log -p $(ELAB_SCRIPT)

ELAB_SCRIPT = 'read_slang -f $(BUILD)/elab/$*.f --top $(TOP) $(subst -G,-G ,$(PARAMS_$*)); $(ELAB_CHECKS)'
ELAB_CHECKS = hierarchy -check -top $(TOP); proc; flatten; opt_clean; \
  select -assert-none t:$$dlatch t:$$adlatch t:$$dlatchsr; check -assert

# -----------------------------------------------------------------------------
# Formal
# -----------------------------------------------------------------------------
# One SymbiYosys run per proof, named FILE or FILE.TASK after dv/formal/FILE.sby.
# Every proof prints one line, and anything but PASS fails the target unless
# the proof is named in KNOWN_ISSUES.
FORMAL_PROOFS :=
-include dv/formal/proofs.mk

.PHONY: formal
formal: $(addprefix formal-,$(FORMAL_PROOFS))
	@failed=0; for proof in $(FORMAL_PROOFS); do \
	  line=$$(cat $(BUILD)/formal/$$proof.verdict 2>/dev/null || echo "$$proof no verdict"); \
	  echo "$$line"; \
	  if ! echo "$$line" | grep -qw PASS; then \
	    case " $(KNOWN_ISSUES) " in \
	      *" $$proof "*) echo "known issue, still failing: $$proof" ;; \
	      *) failed=$$((failed + 1)) ;; \
	    esac; \
	  fi; \
	done; echo "formal: $(words $(FORMAL_PROOFS)) proofs, $$failed failed"; [ $$failed -eq 0 ]

formal-%:
	@dv/formal/run_proof.sh $* $(BUILD)/formal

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
# synth-unit: one unit on its own (UNIT=pmt_box SIZE=reduced), timed against
# the unit boundary budget of syn/unit.sdc. UNIT may also name a layout
# partition of syn/partitions.tsv (UNIT=pmt_box.core).
# pnr: the OpenROAD flow on the reduced size, RAM wrappers tiled onto macros.
SYNTH_SIZES := full reduced
UNITS       := pmt_sb1 pmt_sb2 pmt_box pmt_mem pmt_rob pmt_nrm pmt_cnd pmt_coi pmt_ing pmt_dma pmt_csr
PARTITIONS  := $(shell awk '!/^\#/ { print $$1 }' syn/partitions.tsv)
SIZE        ?= reduced

.PHONY: synth synth-unit pnr
# Every run goes on after another fails, so that the summary shows them all.
# The two pmt_top runs go one after the other, after the units, because the
# timing step of the full size alone peaks at about 5 GB.
synth:
	-@$(MAKE) --no-print-directory -k -j2 $(addprefix synth-unit-,$(UNITS))
	-@$(MAKE) --no-print-directory -k -j1 $(addprefix synth-,$(SYNTH_SIZES))
	@python3 syn/synth_summary.py $(BUILD)/synth $(UNITS) > $(BUILD)/synth/summary.txt; status=$$?; \
	  cat $(foreach size,$(SYNTH_SIZES),$(BUILD)/synth/$(size)/report.txt) $(BUILD)/synth/summary.txt \
	    > $(BUILD)/synth/report.txt; \
	  cat $(BUILD)/synth/summary.txt; exit $$status

# The summary is printed even when the unit misses its budget or timing
synth-unit:
	@$(if $(filter $(UNIT),$(UNITS) $(PARTITIONS)),,$(error UNIT must be one of: $(UNITS) $(PARTITIONS)))
	@$(if $(filter $(SIZE),$(SYNTH_SIZES)),,$(error SIZE must be full or reduced))
	@JOBS=$(JOBS) PMT_PARTITION=$(filter $(UNIT),$(PARTITIONS)) \
	  syn/synth.sh $(SIZE) $(BUILD)/synth/$(UNIT)_$(SIZE) $(firstword $(subst ., ,$(UNIT))); status=$$?; \
	  sed -n '/^10\. Cells after buffering/,$$p' $(BUILD)/synth/$(UNIT)_$(SIZE)/report.txt; \
	  echo "report: $(BUILD)/synth/$(UNIT)_$(SIZE)/report.txt"; exit $$status

synth-unit-%:
	@mkdir -p $(BUILD)/synth; $(MAKE) --no-print-directory synth-unit UNIT=$* SIZE=reduced > $(BUILD)/synth/$*.log 2>&1 || \
	  { tail -5 $(BUILD)/synth/$*.log; exit 1; }

synth-%:
	syn/synth.sh $* $(BUILD)/synth/$*

# pnr lays out every block of PNR_UNITS in its own run of the flow: the units
# within the cell budget whole, and those over it as the layout partitions of
# syn/partitions.tsv. PNR_JOBS runs go side by side, each with its share of
# the cores, and each writes its log to $(BUILD)/pnr/<block>.log. PNR_TARGETS
# picks the flow stages (synth floorplan for a quick check). A run that fails
# does not stop the others, and the report check at the end fails on any
# block that did not finish or missed a rule. The flow's own makefile runs
# with -j1, because under a job pool it asks for the floorplan SDC before the
# stage that writes it.
PNR_OVER    := pmt_mem pmt_sb1 pmt_box
PNR_UNITS   ?= pmt_ing pmt_dma pmt_coi pmt_nrm pmt_csr pmt_cnd pmt_rob pmt_sb2 \
               $(foreach unit,$(PNR_OVER),$(filter $(unit).%,$(PARTITIONS)))
PNR_TARGETS ?= finish
PNR_JOBS    ?= 1
PNR_CORES   ?= $(shell echo $$(( $$(nproc) / $(PNR_JOBS) > 0 ? $$(nproc) / $(PNR_JOBS) : 1 )))

pnr:
	@mkdir -p $(BUILD)/pnr
	@printf '%s\n' $(PNR_UNITS) | xargs -P $(PNR_JOBS) -I @ sh -c \
	  '$(MAKE) -j1 -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk PMT_UNIT=@ \
	    NUM_CORES=$(PNR_CORES) WORK_HOME=$(CURDIR)/$(BUILD)/pnr $(PNR_TARGETS) > $(BUILD)/pnr/@.log 2>&1 \
	    && echo "@: flow finished" || echo "@: flow failed, see $(BUILD)/pnr/@.log"'
	@syn/pnr_check.sh $(BUILD)/pnr $(PNR_UNITS)

# -----------------------------------------------------------------------------
# Search targets on the reference model (outside CI)
# -----------------------------------------------------------------------------
# The model is bit-exact to the specification, and the top-level tests hold
# the RTL to the model at the reduced size.
TARGET_SETTINGS := '{"mean_shift": 10, "variance_shift": 10, "baseline_shift": 8, "hold_limit": 2, "initial_variance": 9437184}'

# latency: the trigger latency on pmt_top at the throughput size and full-load
# input pace, with the part for the full chip's other beams computed
.PHONY: latency
latency:
	@$(MAKE) --no-print-directory test-latency
	@grep -h "^LATENCY" $(BUILD)/test/latency/run.log
	@grep -q PASS $(BUILD)/test/latency/result

.PHONY: sensitivity robustness
# Each job draws its own pulses, so the number of jobs is fixed to keep the
# pulse set, and the figure, the same on every machine. Pulses lie at least
# SENSITIVITY_GUARD samples apart. At 448 the tail that one pulse leaves in
# the running channel mean and trial variance reaches the next pulse, so
# the figure depended on the job split; 3,072 is three times the memory of
# the channel mean.
SENSITIVITY_GUARD ?= 3072

sensitivity:
	python3 dv/model/pmt_sensitivity_full.py --pulses 200 --jobs 8 --processes $(JOBS) --warm-up 48 --check-every 25 \
	  --guard $(SENSITIVITY_GUARD) --config $(TARGET_SETTINGS)

# Records are kept from 5 sigma so that the untouched beams have records to
# compare; only those at 7 sigma or more count as extra candidates
robustness:
	python3 dv/model/pmt_robustness.py --seeds 20 --jobs $(JOBS) --blocks 40 --config '{"candidate_threshold": 640}'
