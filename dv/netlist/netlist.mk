# =============================================================================
# netlist.mk : unit netlists in simulation
# =============================================================================
# netlist-reset: the netlist of each unit in NETLIST_UNITS, started from X in
# every flop under Icarus with the ASAP7 cell models, must leave reset with
# every control output known. netlist-test: the same netlist replaces the
# unit's RTL inside pmt_top and runs top_pulses against the model, with cell
# models that Yosys writes from the Liberty functions (Verilator does not run
# the primitives of the ASAP7 models). The testbench is built with
# PMT_TB_NETLIST, which leaves out its RAM error injection and the cover
# points that it samples inside units, because they name RTL hierarchy.
#
# NETLIST_FROM picks the netlist: pnr reads the final netlist of make pnr,
# synth the buffered netlist of make synth-unit at the reduced size, and auto
# (the default) the first of the two that exists. RAM wrappers that synthesis
# leaves as black boxes are simulated as their RTL.

NETLIST_UNITS ?= pmt_ing pmt_rob pmt_nrm pmt_mem pmt_sb1 pmt_sb2 pmt_box pmt_cnd pmt_coi pmt_dma pmt_csr
NETLIST_FROM  ?= auto
NETLIST_DIR    = $(BUILD)/netlist/$(1)
NETLIST_FINAL  = $(BUILD)/pnr/results/asap7/$(1)/base/6_final.v
NETLIST_SYNTH  = $(BUILD)/synth/$(1)_reduced/netlist.v
NETLIST_SOURCE = $(strip $(if $(filter pnr,$(NETLIST_FROM)),$(NETLIST_FINAL), \
                   $(if $(filter synth,$(NETLIST_FROM)),$(NETLIST_SYNTH), \
                     $(or $(wildcard $(NETLIST_FINAL)),$(NETLIST_SYNTH)))))

PLATFORM_HOME  := $(FLOW_HOME)/platforms/asap7
CELL_MODELS    := $(wildcard $(PLATFORM_HOME)/verilog/stdcell/asap7sc7p5t_*_RVT_TT_*.v)
CELL_LIBERTY   := $(foreach group,AO INVBUF OA SIMPLE,$(wildcard $(PLATFORM_HOME)/lib/NLDM/asap7sc7p5t_$(group)_RVT_TT_nldm_*.lib.gz)) \
                  $(wildcard $(PLATFORM_HOME)/lib/NLDM/asap7sc7p5t_SEQ_RVT_TT_nldm_*.lib)
CELL_LIB_TEXT  := $(addprefix $(BUILD)/netlist/,$(notdir $(CELL_LIBERTY:.gz=)))
RAM_RTL        := rtl/common/pmt_ram_1r1w.sv rtl/common/pmt_ram_sp.sv
MACRO_RTL      := $(shell grep -v '^#' rtl/common/macros/pmt_macros.f)

# Known issues of the netlist runs, each with its reason
# netlist_reset_pmt_ing: the handshake phases of the asynchronous FIFO have
# no direct reset, so after an X start s_axis_mac_tready stays unknown
KNOWN_ISSUES += netlist_reset_pmt_ing

.PHONY: netlist-reset netlist-test
.PRECIOUS: $(BUILD)/netlist/%/netlist.v $(BUILD)/netlist/%/rams.v $(BUILD)/netlist/cells.v $(BUILD)/netlist/%/files.f \
  $(BUILD)/netlist/%/driven.txt
netlist-reset: $(addprefix netlist-reset-,$(NETLIST_UNITS))
netlist-test: $(addprefix test-netlist_,$(NETLIST_UNITS))
	@dv/summarize.sh "$(addprefix netlist_,$(NETLIST_UNITS))" ""

# -----------------------------------------------------------------------------
# Netlist and file lists
# -----------------------------------------------------------------------------
# The netlist module is renamed so that the unit's own name can stay on the
# wrapper, which gives pmt_top the RTL ports. The unit's bound checker looks
# inside the RTL and is left out. A netlist is copied again when the source
# changes or NETLIST_FROM picks another one.
$(BUILD)/netlist/%/netlist.v: FORCE
	@source=$(call NETLIST_SOURCE,$*); \
	  test -f $$source || { echo "no netlist of $* at $$source: run make synth-unit UNIT=$* or make pnr PNR_UNITS=$* first"; exit 1; }; \
	  mkdir -p $(@D); \
	  if [ -f $@ ] && [ "$$(cat $(@D)/source.txt 2>/dev/null)" = "$$source" ] && [ $@ -nt $$source ]; then exit 0; fi; \
	  echo "netlist of $*: $$source"; echo $$source > $(@D)/source.txt; \
	  sed -E 's/^module $*[ ]*\(/module $*_netlist (/' $$source > $@

FORCE:

# Black-box RAM wrappers of a synthesized netlist, from its elaborated design
$(BUILD)/netlist/%/rams.v: $(BUILD)/netlist/%/netlist.v
	@source=$$(cat $(@D)/source.txt); design=$$(dirname $$source)/design.il; \
	  if [ "$$source" = "$(call NETLIST_SYNTH,$*)" ]; then python3 dv/netlist/ram_models.py $$design $< > $@; \
	  elif grep -q 'pmt_ram_' $<; then echo "RAM wrappers in $$source have no model"; exit 1; \
	  else : > $@; fi

$(BUILD)/netlist/cells.v:
	@mkdir -p $(@D)
	@for lib in $(CELL_LIBERTY); do zcat -f $$lib > $(@D)/$$(basename $${lib%.gz}); done
	yosys -q -p "read_liberty -ignore_miss_func $(CELL_LIB_TEXT); write_verilog -noattr $@"

# Every net that a cell reads must have a driver. Neither run shows an
# undriven net that its own stimulus does not reach.
$(BUILD)/netlist/%/driven.txt: $(BUILD)/netlist/%/netlist.v $(BUILD)/netlist/%/rams.v $(BUILD)/netlist/cells.v
	yosys -q -l $(@D)/check.log -p "read_liberty -lib $(CELL_LIB_TEXT); read_verilog -sv -lib $(@D)/rams.v $(MACRO_RTL); \
	  read_verilog -sv $<; hierarchy -check -top $*_netlist; check -assert" > /dev/null || \
	  { grep -m 10 'no driver' $(@D)/check.log; echo "undriven nets in the netlist of $*, see $(@D)/check.log"; exit 1; }
	touch $@

$(BUILD)/netlist/%/files.f: $(BUILD)/netlist/%/driven.txt
	syn/flatten_filelist.sh rtl/pmt_design.f | grep -v '^rtl/$(subst pmt_,,$*)/$*\.sv$$' > $@
	echo dv/netlist/$*_netlist.sv $(BUILD)/netlist/$*/netlist.v $(BUILD)/netlist/$*/rams.v $(BUILD)/netlist/cells.v \
	  rtl/common/macros/pmt_macros.f | tr ' ' '\n' | sed 's|^rtl/common/macros/pmt_macros.f$$|-f &|' >> $@
	grep -v '/$*_checkers\.f' rtl/pmt_checkers.f > $(@D)/checkers.f

# -----------------------------------------------------------------------------
# Reset from X in Icarus
# -----------------------------------------------------------------------------
netlist-reset-%: $(BUILD)/netlist/%/driven.txt
	iverilog -g2012 -I dv/netlist -o $(call NETLIST_DIR,$*)/reset.vvp -s tb_$*_reset $(CELL_MODELS) $(RAM_RTL) $(MACRO_RTL) \
	  $(call NETLIST_DIR,$*)/netlist.v $(call NETLIST_DIR,$*)/rams.v dv/netlist/tb_$*_reset.sv \
	  2> $(call NETLIST_DIR,$*)/iverilog.log || { tail -20 $(call NETLIST_DIR,$*)/iverilog.log; exit 1; }
	vvp -n $(call NETLIST_DIR,$*)/reset.vvp | tee $(call NETLIST_DIR,$*)/reset.log
	@grep -q "NETLIST RESET PASSED" $(call NETLIST_DIR,$*)/reset.log || \
	  { $(if $(filter netlist_reset_$*,$(KNOWN_ISSUES)),echo "known issue: netlist_reset_$* still fails",exit 1); }

# -----------------------------------------------------------------------------
# top_pulses with one unit as its netlist
# -----------------------------------------------------------------------------
# Gates run far slower than the RTL, so the wall-clock limit is raised
NETLIST_TIMEOUT ?= 7200

define netlist_test
NETLIST_TESTS       += netlist_$(1)
netlist_$(1)_TOP    := $$(top_pulses_TOP)
netlist_$(1)_FILES  := $$(top_pulses_FILES)
netlist_$(1)_RTL    := $(BUILD)/netlist/$(1)/files.f $(BUILD)/netlist/$(1)/checkers.f
netlist_$(1)_SIZE   := reduced
netlist_$(1)_PARAMS := $$(top_pulses_PARAMS) +define+PMT_TB_NETLIST
netlist_$(1)_PRE    := $$(subst $$(call TB_DIR,top_pulses),$$(call TB_DIR,netlist_$(1)),$$(top_pulses_PRE))
netlist_$(1)_ARGS   := $$(subst $$(call TB_DIR,top_pulses),$$(call TB_DIR,netlist_$(1)),$$(top_pulses_ARGS))
$$(eval $$(call test_build,netlist_$(1)))
test-netlist_$(1): export TEST_TIMEOUT := $(NETLIST_TIMEOUT)
build-$$(netlist_$(1)_KEY): $(BUILD)/netlist/$(1)/files.f
endef
$(foreach unit,$(NETLIST_UNITS),$(eval $(call netlist_test,$(unit))))
