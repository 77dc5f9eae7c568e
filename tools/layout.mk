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

# Bound the skew of the clock tree
# The tree builder otherwise spends up to 400 ps of skew on register paths.
# Registers clocked late then need that much more hold delay behind the
# inputs, which are timed from the clock port, and the hold buffers made
# the input paths of cfl_map miss setup at the slow corner.
LAYOUT_CTS_ARGS ?= -sink_clustering_enable -repair_clock_nets -max_skew 150
LAYOUT := $(LAYOUT_UNITS:%=layout-%)
.PHONY: pnr layout-summary $(LAYOUT) $(LAYOUT_UNITS:%=layout-synth-%) $(LAYOUT_UNITS:%=layout-flow-%) \
  $(LAYOUT_UNITS:%=layout-eqcheck-%)

# Equivalence check of the routed netlists, against the slow-corner cells and
# the macros, which stay boxes compared at their pins
EQCHECK_LIBS := $(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS)
EQCHECK_THREADS ?= $(LAYOUT_CORES)
EQCHECK_WALL_S ?= 7200
comma := ,
eqcheck_library_list = $(subst ' ','$(comma) ',$(patsubst %,'%',$(EQCHECK_LIBS)))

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
	  proof=$(BUILD)/layout/$$unit/eqcheck.txt; \
	  if [[ ! -f $$proof ]]; then echo "no equivalence check"; status=1; continue; fi; \
	  cat $$proof; \
	  grep -qx "eqcheck_exit 0" $$proof || status=1; \
	done; \
	exit $$status

$(LAYOUT): layout-%: layout-eqcheck-%

# Synthesize one unit at full size
$(LAYOUT_UNITS:%=layout-synth-%): layout-synth-%:
	@echo "== synthesize $* for layout (gatesyn, slow corner)"
	@test -d "$(ASAP7_LIB_DIR)" || { echo "no ASAP7 platform at '$(ASAP7_DIR)': set FLOW_HOME or ASAP7_DIR"; exit 1; }
	@rm -rf $(BUILD)/layout/$*/synth && mkdir -p $(BUILD)/layout/$*/synth
	@gatesyn tools/synth.tcl $(call synth_args,$*,$(LAYOUT_SDC)) -out $(BUILD)/layout/$*/synth \
	  -stages $(BUILD)/layout/$*/synth/stages \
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
	  DESIGN_CONFIG=$(abspath $(LAYOUT_CONFIG)) LAYOUT_UNIT=$* LAYOUT_MACROS='$(MACROS)' \
	  LAYOUT_NETLIST=$(abspath $(BUILD)/layout/$*/synth/$*.v) WORK_HOME=$(abspath $(BUILD)/layout/$*/flow) \
	  OPENROAD_EXE=$(LAYOUT_PNR) NUM_CORES=$(LAYOUT_CORES) CTS_ARGS='$(LAYOUT_CTS_ARGS)' > $(BUILD)/layout/$*/flow.log 2>&1 || status=1; \
	check=$(BUILD)/layout/$*/flow/reports/asap7/$*/base/layout_check.txt; \
	if [[ -f $$check ]]; then cp $$check $(BUILD)/layout/$*/check.txt; cat $$check; fi; \
	if [[ $$status -ne 0 ]]; then tail -20 $(BUILD)/layout/$*/flow.log; echo "layout of $* failed"; fi; \
	exit $$status

# Prove one routed netlist equal to the unit's RTL
# eqcheck refuses paths through symbolic links and inputs in its working
# folder, so it runs in the real layout folder of the unit, with the
# reference, the stages and the routed netlist in folders below it.
$(LAYOUT_UNITS:%=layout-eqcheck-%): layout-eqcheck-%: layout-flow-%
	@echo "== prove the routed netlist of $* equal to its RTL (eqcheck)"
	@rm -rf $(BUILD)/layout/$*/eqcheck $(BUILD)/layout/$*/eqcheck.txt && mkdir -p $(BUILD)/layout/$*/eqcheck/ref
	@test -f $(BUILD)/layout/$*/flow/results/asap7/$*/base/6_final.v || { echo "no routed netlist of $*"; exit 1; }
	@test -d $(BUILD)/layout/$*/synth/stages || { echo "no synthesis stages of $*"; exit 1; }
	gatesyn ref --top $* -D CFL_ASAP7_MACROS $(addprefix --lib ,$(SYNTH_MACRO_LIBS)) -f $(FILELIST) \
	  -o $(BUILD)/layout/$*/eqcheck/ref/$*.v --findings $(BUILD)/layout/$*/eqcheck/ref/findings.txt \
	  > $(BUILD)/layout/$*/eqcheck/ref/ref.log 2>&1 || { cat $(BUILD)/layout/$*/eqcheck/ref/ref.log; exit 1; }
	@awk '$$1 !~ /^(wire|file|module|memory|box)$$/ { print "reference finding: " $$0 }' \
	  $(BUILD)/layout/$*/eqcheck/ref/findings.txt
	@sed -e "s|@UNIT@|$*|g" -e "s|@LIBRARIES@|$(eqcheck_library_list)|" -e "s|@THREADS@|$(EQCHECK_THREADS)|" \
	  -e "s|@WALL_S@|$(EQCHECK_WALL_S)|" tools/eqcheck.yaml > $(BUILD)/layout/$*/eqcheck/job.yaml
	@status=0; start=$$(date +%s); \
	( cd $(BUILD)/layout/$* && cd "$$(pwd -P)" && eqcheck --config eqcheck/job.yaml > eqcheck/eqcheck.out 2>&1 ) || status=$$?; \
	wall=$$(( $$(date +%s) - start )); \
	verdict=$$(grep -ho "Verdict: .*" $(BUILD)/layout/$*/eqcheck/eqcheck.out | tail -1 || true); \
	printf "eqcheck_exit %s\neqcheck_wall_s %s\n%s\n" $$status $$wall "$${verdict:-no verdict}" \
	  > $(BUILD)/layout/$*/eqcheck.txt; \
	cat $(BUILD)/layout/$*/eqcheck.txt; \
	if [[ $$status -ne 0 ]]; then tail -20 $(BUILD)/layout/$*/eqcheck/eqcheck.out; echo "equivalence check of $* failed"; fi; \
	exit $$status
