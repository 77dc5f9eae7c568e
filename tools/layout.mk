# Layout of every unit under OpenROAD-flow-scripts, with laypnr as its OpenROAD

# The full-size design is laid out unit by unit, each unit synthesized alone
# at full size and laid out from one layout configuration and the block's
# constraints.
LAYOUT_UNITS ?= cfl_cmd cfl_map cfl_alloc cfl_fsch cfl_gc cfl_hmap cfl_csr
LAYOUT_CONFIG := syn/layout.mk
LAYOUT_SDC := syn/$(TOP).sdc
LAYOUT_JOBS ?= 3
LAYOUT_CORES ?= $(shell nproc)
LAYOUT_PNR := $(shell command -v laypnr)
LAYOUT := $(LAYOUT_UNITS:%=layout-%)
.PHONY: pnr layout-summary $(LAYOUT) $(LAYOUT_UNITS:%=layout-synth-%) $(LAYOUT_UNITS:%=layout-flow-%)

# Lay out every unit and list the results, then run the synthesized netlist
# of the test configuration through its top-level test and reset check
GATES_JOBS ?= 2
pnr:
	@status=0; \
	$(MAKE) --no-print-directory -k -j $(LAYOUT_JOBS) -O $(LAYOUT) || status=1; \
	$(MAKE) --no-print-directory layout-summary || status=1; \
	$(MAKE) --no-print-directory -k -j $(GATES_JOBS) -O gates || status=1; \
	exit $$status

layout-summary:
	@status=0; \
	for unit in $(LAYOUT_UNITS); do \
	  file=$(BUILD)/layout/$$unit/check.txt; \
	  if [[ ! -f $$file ]]; then echo "== $$unit: no layout check"; status=1; continue; fi; \
	  echo "== $$unit"; cat $$file; \
	  grep -qx "misses 0" $$file || status=1; \
	done; \
	exit $$status

$(LAYOUT): layout-%: layout-flow-%

# Synthesize one unit at full size
$(LAYOUT_UNITS:%=layout-synth-%): layout-synth-%:
	@echo "== synthesize $* for layout (gatesyn, slow corner)"
	@test -d "$(ASAP7_LIB_DIR)" || { echo "no ASAP7 platform at '$(ASAP7_DIR)': set FLOW_HOME or ASAP7_DIR"; exit 1; }
	@rm -rf $(BUILD)/layout/$*/synth && mkdir -p $(BUILD)/layout/$*/synth
	gatesyn tools/synth.tcl $(call synth_args,$*,$(LAYOUT_SDC)) -out $(BUILD)/layout/$*/synth \
	  > $(BUILD)/layout/$*/synth/synth.log 2>&1 || { tail -20 $(BUILD)/layout/$*/synth/synth.log; exit 1; }
	@grep -hE "\[FLOW-04[02]\]" $(BUILD)/layout/$*/synth/synth.log

# Place and route one unit from its netlist, ending with the layout check
$(LAYOUT_UNITS:%=layout-flow-%): layout-flow-%: layout-synth-%
	@echo "== lay out $* (laypnr under OpenROAD-flow-scripts)"
	@test -n "$(LAYOUT_PNR)" || { echo "laypnr is not on PATH"; exit 1; }
	@test -f "$(FLOW_HOME)/Makefile" || { echo "no OpenROAD-flow-scripts at '$(FLOW_HOME)': set FLOW_HOME"; exit 1; }
	@rm -rf $(BUILD)/layout/$*/flow $(BUILD)/layout/$*/check.txt
	@status=0; \
	env -u MAKEFLAGS -u MFLAGS $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(abspath $(LAYOUT_CONFIG)) LAYOUT_UNIT=$* \
	  LAYOUT_NETLIST=$(abspath $(BUILD)/layout/$*/synth/$*.v) WORK_HOME=$(abspath $(BUILD)/layout/$*/flow) \
	  OPENROAD_EXE=$(LAYOUT_PNR) NUM_CORES=$(LAYOUT_CORES) > $(BUILD)/layout/$*/flow.log 2>&1 || status=1; \
	check=$(BUILD)/layout/$*/flow/reports/asap7/$*/base/layout_check.txt; \
	if [[ -f $$check ]]; then cp $$check $(BUILD)/layout/$*/check.txt; cat $$check; fi; \
	if [[ $$status -ne 0 ]]; then tail -20 $(BUILD)/layout/$*/flow.log; echo "layout of $* failed"; fi; \
	exit $$status
