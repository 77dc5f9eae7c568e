# Curitiba-FTL build and test

SHELL := /bin/bash
.SHELLFLAGS := -o pipefail -ec
.DEFAULT_GOAL := ci

BUILD ?= build
PYTHON ?= python3
TOP := cfl_top
FILELIST := rtl/cfl.f

# Simulation models of the memory macros, one module a file
MACRO_LIST := rtl/cfl_macros.f
MACRO_FILES := $(if $(wildcard $(MACRO_LIST)),$(shell cat $(MACRO_LIST)))
MACROS := $(basename $(notdir $(MACRO_FILES)))
SOURCES := -f $(FILELIST) $(if $(MACRO_FILES),-f $(MACRO_LIST))

include rtl/configs.mk
include tools/tools.mk

.PHONY: ci lint test formal test-top test-map test-map4 test-sha test-hmap test-nohm test-groups summary run-dirs model mutants mutants-ci clean

# Units whose mutants run in CI
MUTANT_UNITS ?= cfl_cmd cfl_map cfl_alloc cfl_fsch cfl_csr cfl_hmap cfl_gc

# Build the Verilator models first, then start the mutants and the test runs,
# longest first, ahead of the short targets. make -j starts prerequisites in
# the order they are listed but fills a slot that a build frees with the next
# run in that order, so a Verilator run that waited for its model would start
# only once the long runs of the first simulator had ended.
.PHONY: ci-checks
ci:
	@status=0; \
	$(MAKE) --no-print-directory $(VERILATOR_BUILDS) || status=1; \
	$(MAKE) --no-print-directory VERILATOR_BUILT=1 ci-checks || status=1; \
	exit $$status

ci-checks: $(if $(strip $(MUTANT_UNITS)),mutants-ci) test coverage formal lint elab

clean:
	rm -rf $(BUILD)

# Lint every shipped configuration

# Waivers for slang go here, each with its reason
SLANG_WAIVERS :=

LINT_VERILATOR := $(CONFIGS:%=lint-verilator-%)
LINT_SLANG := $(CONFIGS:%=lint-slang-%)
.PHONY: $(LINT_VERILATOR) $(LINT_SLANG)

lint: $(LINT_VERILATOR) $(LINT_SLANG)

$(LINT_VERILATOR): lint-verilator-%:
	@echo "== lint $* (Verilator)"
	verilator --lint-only -Wall --quiet --top-module $(TOP) rtl/lint.vlt \
	  $(SOURCES) $(addprefix -G,$(PARAMS_$*))

$(LINT_SLANG): lint-slang-%:
	@echo "== lint $* (slang)"
	slang -q --top $(TOP) -Wextra -Werror $(SLANG_WAIVERS) \
	  $(SOURCES) $(addprefix -G,$(PARAMS_$*))

# Testbenches

BENCHES := top map map4 sha hmap nohm groups

# Assertion checkers shared with the formal proofs, bound into the benches
# that hold the whole block
CHECKER_SOURCES := $(wildcard dv/checkers/*.sv)

# Collector cases that need superblocks of more than one summary group
groups_DIR := dv/tests
groups_MODULES := test_gc_mutants
groups_TOPLEVEL ?= cfl_top
groups_DUT ?= cfl_top
groups_SOURCES ?= $(top_SOURCES)
groups_PARAMS ?= $(PARAMS_groups)

top_DIR := dv/tests
top_MODULES := $(filter-out test_map4_% test_nohm_% $(groups_MODULES),$(sort $(basename $(notdir $(wildcard $(top_DIR)/test_*.py)))))
top_TOPLEVEL ?= cfl_top
top_DUT ?= cfl_top
top_SOURCES ?= $(SOURCES) $(CHECKER_SOURCES) $(wildcard dv/tb/*.sv)
top_PARAMS ?= $(PARAMS_test)

map_DIR := dv/map_tb
map_MODULES := $(sort $(basename $(notdir $(wildcard $(map_DIR)/test_map*.py))))
map_TOPLEVEL ?= cfl_map
map_DUT ?= cfl_map
map_SOURCES ?= $(SOURCES) $(wildcard $(map_DIR)/*.sv)
map_PARAMS ?= $(PARAMS_test)

# Eviction, flush and GC cases again on the configuration with 4-unit map pages
map4_DIR := dv/tests
map4_MODULES := $(sort $(basename $(notdir $(wildcard $(map4_DIR)/test_map4_*.py))))
map4_TOPLEVEL ?= cfl_top
map4_DUT ?= cfl_top
map4_SOURCES ?= $(top_SOURCES)
map4_PARAMS ?= $(PARAMS_map4)

sha_DIR := dv/sha_tb
sha_MODULES := $(sort $(basename $(notdir $(wildcard $(sha_DIR)/test_sha_*.py))))
sha_TOPLEVEL ?= cfl_hmap_mac
sha_DUT ?= cfl_hmap_mac
sha_SOURCES ?= $(SOURCES)
sha_PARAMS ?=

# The host-held map alone, with behavioral MAC pipes whose latency a test can
# shorten, or with the design's own pipes when HMAP_MAC is rtl
HMAP_MAC ?= model
hmap_DIR := dv/hmap_tb
hmap_MODULES := $(sort $(basename $(notdir $(wildcard $(hmap_DIR)/test_hmap*.py))))
hmap_TOPLEVEL ?= cfl_hmap
hmap_DUT ?= cfl_hmap
hmap_SOURCES ?= $(if $(filter rtl,$(HMAP_MAC)),$(SOURCES), \
  $(filter-out rtl/cfl_hmap_mac.sv rtl/cfl_hmap_sha.sv,$(shell cat $(FILELIST))) \
  $(MACRO_FILES) $(hmap_DIR)/cfl_hmap_mac.sv)
hmap_PARAMS ?=

# Host-mapped reads, exports and deactivates on the configuration without the host-held map
nohm_DIR := dv/tests
nohm_MODULES := $(sort $(basename $(notdir $(wildcard $(nohm_DIR)/test_nohm_*.py))))
nohm_TOPLEVEL ?= cfl_top
nohm_DUT ?= cfl_top
nohm_SOURCES ?= $(top_SOURCES)
nohm_PARAMS ?= $(PARAMS_no_host_map)

SIMS ?= $(SIM) verilator

# The long garbage-collection tests run on one simulator only, because
# Verilator runs them several times slower. So do the long host-held map tests,
# to keep CI near half an hour, while test_hmap_basic and test_hmap_fallback run
# on both. They run on the first simulator, except those of LAST_SIM_ONLY, which
# run on Verilator instead whenever it is the last of SIMS, so that coverage
# reaches the collector, the key rotation and a program failure in each stream.
FIRST_SIM_ONLY ?= test_gc_% test_map4_% test_write_target test_hmap_gc test_hmap_race \
  test_hmap_random test_hmap_reset test_hmap_rotate test_hmap_slots test_hmap_targets \
  test_hmap_unmap test_hmap_unit
LAST_SIM_ONLY ?= test_gc_steady test_gc_cold_fail test_gc_stream_fails test_hmap_rotate \
  test_hmap_unit
one_sim_of = $(or $(if $(filter $(LAST_SIM_ONLY),$(1)),$(filter verilator,$(lastword $(SIMS)))),$(firstword $(SIMS)))
sims_of = $(if $(filter $(FIRST_SIM_ONLY) $(LAST_SIM_ONLY),$(1)),$(call one_sim_of,$(1)),$(SIMS))
SEED ?= 1
TEST_TIMEOUT ?= 5400

# Run these modules once more from each extra seed, in run folders of their own
# named <module>-seed<N>, so that reset is tried from several random start states
EXTRA_SEED_MODULES ?= test_smoke test_reset
EXTRA_SEEDS ?= 2 3 4
SEED_RUNS := $(foreach module,$(EXTRA_SEED_MODULES),$(EXTRA_SEEDS:%=$(module)-seed%))
# The GC cases of the 4-unit bench take over an hour together, and the write
# target needs some 15 million cycles, so make test leaves them out. make
# test-map4 and make test_write_target run them.
OUTSIDE_TEST ?= test_map4_gc test_map4_failures test_write_target
TESTS ?= $(filter-out $(OUTSIDE_TEST),$(top_MODULES) $(map_MODULES) $(map4_MODULES) \
  $(sha_MODULES) $(hmap_MODULES) $(nohm_MODULES) $(groups_MODULES)) $(SEED_RUNS)

# A run is a module, which takes SEED_<module> if set, else SEED, or a seed run
module_of = $(firstword $(subst -seed, ,$(1)))
seed_of = $(if $(findstring -seed,$(1)),$(lastword $(subst -seed, ,$(1))),$(or $(SEED_$(1)),$(SEED)))
bench_of = $(firstword $(foreach bench,$(BENCHES),$(if $(filter $(call module_of,$(1)),$($(bench)_MODULES)),$(bench))))
run_dirs = $(foreach run,$(1),$(foreach sim,$(call sims_of,$(call module_of,$(run))),$(BUILD)/$(sim)/$(call bench_of,$(run))/$(run)))

# Query cocotb once, on first use
COCOTB_CONFIG := $(PYTHON) -m cocotb_tools.config
COCOTB_LIB_DIR = $(eval COCOTB_LIB_DIR := $$(shell $(COCOTB_CONFIG) --lib-dir))$(COCOTB_LIB_DIR)
COCOTB_SHARE = $(eval COCOTB_SHARE := $$(shell $(COCOTB_CONFIG) --share))$(COCOTB_SHARE)
GPI_USERS = $(eval GPI_USERS := $$(shell $(COCOTB_CONFIG) --libpython);$$(shell $(COCOTB_CONFIG) --pygpi-entry-point))$(GPI_USERS)
PYGPI_PYTHON_BIN = $(eval PYGPI_PYTHON_BIN := $$(shell $(COCOTB_CONFIG) --python-bin))$(PYGPI_PYTHON_BIN)

# Run one test module and check its results: $(1) bench, $(2) run,
# $(3) simulator, $(4) command, $(5) extra environment
define run_cocotb
@rm -rf $(BUILD)/$(3)/$(1)/$(2) && mkdir -p $(BUILD)/$(3)/$(1)/$(2)
@echo "== $(2) on $(3), seed $(call seed_of,$(2))"
@set +e; \
COCOTB_TEST_MODULES=$(call module_of,$(2)) COCOTB_TOPLEVEL=$($(1)_TOPLEVEL) TOPLEVEL_LANG=verilog \
COCOTB_RANDOM_SEED=$(call seed_of,$(2)) $(if $(TESTCASE),COCOTB_TEST_FILTER='$(TESTCASE)') \
CFL_PARAMS='$($(1)_PARAMS)' \
COCOTB_RESULTS_FILE=$(abspath $(BUILD)/$(3)/$(1)/$(2))/results.xml \
PYTHONPATH=$(abspath $($(1)_DIR)):$(abspath dv)$(if $(PYTHONPATH),:$(PYTHONPATH)) \
PYGPI_PYTHON_BIN=$(PYGPI_PYTHON_BIN) GPI_USERS='$(GPI_USERS)' $(5) \
timeout -k 10 $(TEST_TIMEOUT) $(4) 2>&1 | tee $(BUILD)/$(3)/$(1)/$(2)/sim.log; \
echo $${PIPESTATUS[0]} > $(BUILD)/$(3)/$(1)/$(2)/status
@$(PYTHON) dv/check_results.py $(BUILD)/$(3)/$(1)/$(2)
endef

# Targets of one run: $(1) bench, $(2) run
define module_rules
.PHONY: $(2) run-$(SIM)-$(2) run-verilator-$(2)
$(2): $(foreach sim,$(call sims_of,$(call module_of,$(2))),run-$(sim)-$(2))

run-$(SIM)-$(2):
	$$(call run_cocotb,$(1),$(2),$(SIM),$$(call sim_command,$$($(1)_SOURCES) $$(addprefix -G,$$($(1)_PARAMS)),$$($(1)_TOPLEVEL),$$(call seed_of,$(2)),$$($(1)_DUT)))

run-verilator-$(2): $(if $(VERILATOR_BUILT),,verilator-$(1))
	$$(call run_cocotb,$(1),$(2),verilator,$(BUILD)/verilator/$(1)/obj/Vtop +verilator+rand+reset+2 +verilator+seed+$$(call seed_of,$(2)) +verilator+coverage+file+$(abspath $(BUILD))/verilator/$(1)/$(2)/coverage.dat,COCOTB_TRUST_INERTIAL_WRITES=1)
endef
bench_runs = $($(1)_MODULES) $(filter $(addsuffix -seed%,$($(1)_MODULES)),$(SEED_RUNS))
$(foreach bench,$(BENCHES),$(foreach run,$(call bench_runs,$(bench)),$(eval $(call module_rules,$(bench),$(run)))))

# Refuse a bench without test modules unless TESTS picks the modules
EMPTY_BENCHES := $(strip $(if $(filter file,$(origin TESTS)),$(foreach bench,$(BENCHES),$(if $($(bench)_MODULES),,$(bench)))))

# Benches with a Verilator run among the selected ones
VERILATOR_BUILDS = $(sort $(foreach run,$(TESTS),$(if $(filter verilator,$(call sims_of,$(call module_of,$(run)))),verilator-$(call bench_of,$(run)))))

# Start the runs of one simulator first, Verilator's before the rest, because
# they are the long ones
LONG_RUNS = $(foreach module,$(LAST_SIM_ONLY),$(filter $(module),$(TESTS))) \
  $(filter $(FIRST_SIM_ONLY),$(filter-out $(LAST_SIM_ONLY),$(TESTS)))
TEST_ORDER = $(LONG_RUNS) test-model $(filter-out $(LONG_RUNS),$(TESTS))

test: $(TEST_ORDER)
	@$(if $(EMPTY_BENCHES),echo "no test modules in bench: $(EMPTY_BENCHES)"; exit 1)
	@$(PYTHON) dv/check_results.py --summary $(call run_dirs,$(TESTS))

# Unit tests of the reference model and the NAND model
.PHONY: test-model
test-model:
	@echo "== model unit tests"
	$(PYTHON) -m pytest -q -p no:cacheprovider dv/model

test-top: $(top_MODULES)
test-hmap: $(hmap_MODULES)
test-map: $(map_MODULES)
test-map4: $(map4_MODULES)
test-sha: $(sha_MODULES)
test-nohm: $(nohm_MODULES)
test-groups: $(groups_MODULES)
$(BENCHES:%=test-%):
	@$(PYTHON) dv/check_results.py --summary $(call run_dirs,$($(@:test-%=%)_MODULES))

# Print the totals or the run folders of the selected modules without running them
summary:
	@$(PYTHON) dv/check_results.py --summary $(call run_dirs,$(TESTS))

run-dirs:
	@echo $(call run_dirs,$(TESTS))

# Build one Verilator model a bench, with assertions on and unknown bits drawn at start.
# Block and branch points come from --coverage-line and the cover points of the
# testbench's bind file from --coverage-user. COVERAGE=0 builds without them.
COVERAGE ?= 1

# Compile with jobs of its own rather than the parent's job slots, because in
# CI the simulations hold every slot for many minutes and the longest run
# waits for this build
VERILATOR_BUILD_JOBS ?= $(shell nproc)
COVER_SOURCES := $(wildcard dv/cover/*.sv)
VERILATOR_COVERAGE_FLAGS := $(if $(filter 1,$(COVERAGE)),--coverage-line --coverage-user $(COVER_SOURCES))
VERILATOR_TEST_FLAGS := --assert --x-initial unique --x-assign unique -Wno-fatal --timescale 1ns/1ps \
  $(VERILATOR_COVERAGE_FLAGS)

.PHONY: $(BENCHES:%=verilator-%)
$(BENCHES:%=verilator-%): verilator-%:
	@echo "== build $* bench (Verilator)"
	@mkdir -p $(BUILD)/verilator/$*
	verilator -cc --exe -Mdir $(BUILD)/verilator/$*/obj --top-module $($*_TOPLEVEL) \
	  --vpi --public-flat-rw --prefix Vtop -o Vtop $(VERILATOR_TEST_FLAGS) \
	  -LDFLAGS "-Wl,-rpath,$(COCOTB_LIB_DIR) -L$(COCOTB_LIB_DIR) -lcocotbvpi_verilator" \
	  rtl/lint.vlt $($*_SOURCES) $(addprefix -G,$($*_PARAMS)) $(COCOTB_SHARE)/lib/verilator/verilator.cpp
	$(MAKE) -s --no-print-directory -j $(VERILATOR_BUILD_JOBS) \
	  -C $(BUILD)/verilator/$*/obj -f Vtop.mk > $(BUILD)/verilator/$*/build.log

# Synthesized netlist at the test geometry, run with the cell models and the
# macro models from unknown values. GATES_NETLIST names a netlist that is
# already built, and by default the test configuration is synthesized first.
GATES_CONFIG := test
GATES_NETLIST ?=
gates_netlist = $(or $(GATES_NETLIST),$(BUILD)/synth/$(GATES_CONFIG)/$(TOP).v)
GATES_SOURCES = $(gates_netlist) $(gate_cell_models) $(MACRO_FILES)

# The top-level test that runs on the netlist, from the top-level bench
GATES_TEST ?= test_smoke
netlist_DIR := dv/tests
netlist_TOPLEVEL := $(TOP)
netlist_PARAMS := $(PARAMS_$(GATES_CONFIG))

# Reset sampled at this many clock edges, one being the shortest reset that
# the specification allows
GATES_RESET_EDGES ?= 1
netreset_DIR := dv/netlist_tb
netreset_MODULES := test_netlist_reset
netreset_TOPLEVEL := $(TOP)
netreset_PARAMS := $(PARAMS_$(GATES_CONFIG))

.PHONY: gates gates-netlist gates-test gates-reset

gates: gates-test gates-reset

gates-netlist: $(if $(GATES_NETLIST),,synth-$(GATES_CONFIG))
	@test -s $(gates_netlist) || { echo "no netlist at $(gates_netlist)"; exit 1; }
	@echo "== netlist $(gates_netlist)"

gates-test: gates-netlist
	$(call run_cocotb,netlist,$(GATES_TEST),gates,$(call gate_sim_command,$(GATES_SOURCES),$(TOP),$(call seed_of,$(GATES_TEST))))

gates-reset: gates-netlist
	$(call run_cocotb,netreset,$(netreset_MODULES),gates,$(call gate_sim_command,$(GATES_SOURCES),$(TOP),$(SEED)),RESET_EDGES=$(GATES_RESET_EDGES))

# Formal proofs, one SymbiYosys file a unit, each run in its own folder.
# sby exits non-zero on a failed, undecided or timed-out task.

FORMAL_PROOFS := $(basename $(notdir $(wildcard formal/*.sby)))
.PHONY: $(FORMAL_PROOFS:%=formal-%)

formal: $(FORMAL_PROOFS:%=formal-%)
	@test -n "$(FORMAL_PROOFS)" || { echo "no proofs in formal"; exit 1; }

$(FORMAL_PROOFS:%=formal-%): formal-%:
	@echo "== formal $*"
	@mkdir -p $(BUILD)/formal
	cd formal && sby -f --prefix $(abspath $(BUILD))/formal/$* $*.sby

# Coverage of the Verilator runs of the selected modules

COVERAGE_DIR = $(BUILD)/coverage
verilator_runs = $(foreach run,$(1),$(if $(filter verilator,$(call sims_of,$(call module_of,$(run)))),$(run)))
COVERAGE_RUNS = $(call verilator_runs,$(TESTS))
COVERAGE_DIRS = $(foreach run,$(COVERAGE_RUNS),$(BUILD)/verilator/$(call bench_of,$(run))/$(run))

.PHONY: coverage
coverage: $(addprefix run-verilator-,$(COVERAGE_RUNS))
	@echo "== coverage of $(words $(COVERAGE_RUNS)) Verilator runs"
	@test -n "$(COVERAGE_RUNS)" || { echo "no Verilator run selected"; exit 1; }
	@rm -rf $(COVERAGE_DIR) && mkdir -p $(COVERAGE_DIR)
	@missing=0; for dir in $(COVERAGE_DIRS); do \
	  test -s $$dir/coverage.dat || { echo "no coverage data in $$dir"; missing=1; }; \
	done; exit $$missing
	verilator_coverage --write $(COVERAGE_DIR)/merged.dat $(addsuffix /coverage.dat,$(COVERAGE_DIRS))
	$(PYTHON) dv/coverage.py $(COVERAGE_DIR)/merged.dat --uncovered $(COVERAGE_DIR)/uncovered.txt \
	  | tee $(COVERAGE_DIR)/report.txt

# Protocol models, outside CI

MODELS := $(basename $(notdir $(wildcard dv/murphi/*.m)))
MODEL_TIMEOUT := 300
.PHONY: $(MODELS:%=model-%)

model: $(MODELS:%=model-%)
	@test -n "$(MODELS)" || { echo "no models in dv/murphi"; exit 1; }

$(MODELS:%=model-%): model-%:
	@mkdir -p $(BUILD)/murphi
	@echo "== model $*"
	rumur --pack-state off dv/murphi/$*.m -o $(BUILD)/murphi/$*.c
	cc -O2 -mcx16 -o $(BUILD)/murphi/$* $(BUILD)/murphi/$*.c -lpthread
	timeout $(MODEL_TIMEOUT) $(BUILD)/murphi/$* | tee $(BUILD)/murphi/$*.log

# Mutants

UNITS ?=

mutants:
	bash dv/mutants/run.sh $(UNITS)

# Within make ci the mutants share the machine with the test runs, which hold
# all but one of the job slots, so they take half the cores
CI_MUTANT_JOBS ?= $(shell echo $$(( ($$(nproc) + 1) / 2 )))
mutants-ci:
	MUTANT_JOBS=$(or $(MUTANT_JOBS),$(if $(filter ci ci-checks,$(or $(MAKECMDGOALS),ci)),$(CI_MUTANT_JOBS))) \
	  bash dv/mutants/run.sh $(MUTANT_UNITS)

# Write amplification and pool level of the drive model at a geometry with the
# product's map ratios, or at the test geometry on the write target's workload,
# outside CI
.PHONY: drive-model drive-model-test
DRIVE_MODEL_ARGS ?=
drive-model:
	@echo "== drive model at the ratio geometry"
	cd dv && $(PYTHON) -u -m model.drive_model --ratio $(DRIVE_MODEL_ARGS)

drive-model-test:
	@echo "== drive model at the test geometry"
	cd dv && $(PYTHON) -u -m model.drive_model $(DRIVE_MODEL_ARGS)
