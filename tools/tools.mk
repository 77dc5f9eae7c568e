# Simulator and elaboration commands

SIM := poppy

# Compile and run under cocotb: $(1) sources and options, $(2) toplevel,
# $(3) seed, $(4) module started from a random state
sim_command = poppy sim $(1) --top $(2) --timescale 1ns/1ps \
  -vpi $(shell $(PYTHON) -m cocotb_tools.config --lib-name-path vpi icarus) \
  --seed $(3) --two-state=random:$(3) --two-state-module $(4)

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
