# Simulator and elaboration commands

SIM := poppy

# Compile and run under cocotb: $(1) sources and options, $(2) toplevel,
# $(3) seed, $(4) module started from a random state
sim_command = poppy sim $(1) --top $(2) --timescale 1ns/1ps \
  -vpi $(shell $(PYTHON) -m cocotb_tools.config --lib-name-path vpi icarus) \
  --seed $(3) --two-state=random:$(3) --two-state-module $(4)

# Run a netlist under cocotb in four states from X, with the ASAP7 cell models
# and no specify blocks: $(1) sources and options, $(2) toplevel, $(3) seed
gate_cell_models = $(sort $(wildcard $(ASAP7_DIR)/verilog/stdcell/*RVT*.v)) \
  $(ASAP7_DIR)/verilog/stdcell/empty.v
gate_sim_command = poppy sim $(1) --top $(2) --timescale 1ns/1ps -nospecify \
  -vpi $(shell $(PYTHON) -m cocotb_tools.config --lib-name-path vpi icarus) --seed $(3)

# Refuse latches, loops and undriven or multiply driven nets, with the
# memory macros kept as black boxes
ELAB_CONFIGS ?= $(CONFIGS)
ELAB_BLACKBOXES ?= $(MACROS)
ELAB := $(ELAB_CONFIGS:%=elab-%)
.PHONY: elab $(ELAB)

elab: $(ELAB)

$(ELAB): elab-%:
	@echo "== elaborate $* (gatesyn)"
	gatesyn lint --top $(TOP) --rules chip --no-latches \
	  $(addprefix --blackbox ,$(ELAB_BLACKBOXES)) \
	  $(SOURCES) $(addprefix -G,$(PARAMS_$*))

# Synthesis at the slow corner

# Take the slow-corner cells and the macros from the ASAP7 platform
ASAP7_DIR ?= $(FLOW_HOME)/platforms/asap7
ASAP7_LIB_DIR := $(ASAP7_DIR)/lib/NLDM
SYNTH_CELL_LIBS := $(addprefix $(ASAP7_LIB_DIR)/asap7sc7p5t_,AO_RVT_SS_nldm_211120.lib.gz \
  INVBUF_RVT_SS_nldm_220122.lib.gz OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib \
  SIMPLE_RVT_SS_nldm_211120.lib.gz)
SYNTH_MACRO_LIBS := $(MACROS:%=$(ASAP7_LIB_DIR)/%.lib)
SYNTH_LEFS := $(ASAP7_DIR)/lef/asap7_tech_1x_201209.lef $(ASAP7_DIR)/lef/asap7sc7p5t_28_R_1x_220121a.lef \
  $(MACROS:%=$(ASAP7_DIR)/lef/%.lef)

# Leave out the cells that the platform bars
SYNTH_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

# Constraints, by default those of the top level, which also fit a unit alone
SYNTH_SDC ?= syn/$(TOP).sdc

SYNTH_THREADS ?= $(shell nproc)
SYNTH_EFFORT ?= medium

# Share of the clock period that synthesis builds for
SYNTH_AIM ?= 0.95

# List the macro Liberty files last, because the first library sets the units
# $(1) top module, $(2) constraints
synth_args = -top $(1) -filelist $(FILELIST) -sdc $(2) -reset i_rst_n \
  -define CFL_ASAP7_MACROS -threads $(SYNTH_THREADS) -effort $(SYNTH_EFFORT) -aim $(SYNTH_AIM) \
  -rc $(ASAP7_DIR)/setRC.tcl $(foreach cell,$(SYNTH_DONT_USE),-dont_use '$(cell)') \
  $(addprefix -lib ,$(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS)) \
  $(addprefix -lef ,$(SYNTH_LEFS))
SYNTH_ARGS = $(call synth_args,$(TOP),$(SYNTH_SDC))

SYNTH := $(CONFIGS:%=synth-%)
.PHONY: synth $(SYNTH)

synth: synth-full

# Configurations whose netlist must meet the clock; the test geometry is not
# a timing target
SYNTH_TIMED := full

# Fail on negative setup slack or a failing endpoint in the summary $(1), and
# on a summary without both figures as numbers
check_synth_slack = awk '$$1 == "worst_setup_slack_ps" { slack = $$2; seen++ } \
  $$1 == "failing_endpoints" { failing = $$2; seen++ } \
  END { if (seen != 2 || slack !~ /^-?[0-9]+(\.[0-9]+)?$$/ || failing !~ /^[0-9]+$$/) { \
      print "no slack figures in $(1)"; exit 1 } \
    if (slack + 0 < 0 || failing + 0 > 0) { \
      print "netlist misses the clock: worst setup slack " slack " ps, " failing " failing endpoints"; exit 1 } \
    print "netlist meets the clock: worst setup slack " slack " ps" }' $(1)

# Synthesize one configuration, then show the layout estimate and the summary,
# and check the slack of a timed configuration
$(SYNTH): synth-%:
	@echo "== synthesize $* (gatesyn, slow corner)"
	@test -d "$(ASAP7_LIB_DIR)" || { echo "no ASAP7 platform at '$(ASAP7_DIR)': set FLOW_HOME or ASAP7_DIR"; exit 1; }
	@rm -rf $(BUILD)/synth/$* && mkdir -p $(BUILD)/synth/$*
	gatesyn tools/synth.tcl $(SYNTH_ARGS) -out $(BUILD)/synth/$* \
	  $(addprefix -param ,$(PARAMS_$*)) 2>&1 | tee $(BUILD)/synth/$*/synth.log
	@grep -q "\[FLOW-040\]" $(BUILD)/synth/$*/synth.log || { echo "no FLOW-040 result in the log"; exit 1; }
	@grep -hE "\[FLOW-04[02]\]" $(BUILD)/synth/$*/synth.log
	@cat $(BUILD)/synth/$*/summary.txt
	@$(if $(filter $*,$(SYNTH_TIMED)),$(call check_synth_slack,$(BUILD)/synth/$*/summary.txt))

include tools/layout.mk
