# Dormouse-TBR build and verification targets, run from the repository root

SHELL := /bin/bash
.SHELLFLAGS := -eu -o pipefail -c
.DEFAULT_GOAL := all
.SUFFIXES:
MAKEFLAGS += --no-builtin-rules --no-print-directory

PYTHON    ?= python3
VERILATOR ?= verilator
SLANG     ?= slang
NPROC     := $(shell nproc 2>/dev/null || echo 2)

BUILD     ?= build
FILELISTS := rtl/filelists
SCRIPTS   := dv/scripts

# Unit names of the block, used only to say which units have no file list yet
UNITS := cmd pa setup binner list_writer tile_sched tile_fetch raster depth \
         interp scoreboard tile_buffer blend resolve mem_switch regs

.PHONY: all lint lint-skipped lint-waivers lint-common lint-tbr test elab mutants coverage formal clean help

all: lint test elab

help:
	@echo "Targets: lint test elab mutants synth pnr clean"
	@echo "  make test TESTS='name ...'   runs a subset of the declared tests"
	@echo "Declared tests: $(sort $(UNIT_TESTS))"

# Lint

TOP_LIST    := $(FILELISTS)/dm_tbr.f
COMMON_LIST := $(FILELISTS)/dm_common.f
SIM_MACROS  := $(wildcard $(FILELISTS)/dm_sim_macros.f)
WAIVER_FILE := $(wildcard rtl/lint_waivers.vlt)
UNIT_LISTS  := $(filter-out $(TOP_LIST) $(COMMON_LIST) $(SIM_MACROS), \
                 $(sort $(wildcard $(FILELISTS)/dm_*.f)))

# Each shipped build is named by its top module
LINT_BUILDS := $(if $(wildcard $(COMMON_LIST)),common) \
               $(patsubst $(FILELISTS)/dm_%.f,%,$(UNIT_LISTS)) \
               $(if $(wildcard $(TOP_LIST) rtl/dm_tbr.sv),tbr)

VERILATOR_LINT := $(VERILATOR) --lint-only --quiet -Wall $(WAIVER_FILE)
SLANG_LINT     := $(SLANG) -q -Werror
MACRO_ARGS     := $(addprefix -f ,$(SIM_MACROS))

lint: lint-skipped $(addprefix lint-,$(LINT_BUILDS)) lint-waivers
	@echo "lint: $(words $(LINT_BUILDS)) file lists clean"

lint-skipped:
	@$(if $(strip $(LINT_BUILDS)),true,echo "lint: no file list in $(FILELISTS)/"; false)
	@for unit in $(UNITS); do \
	  if [ ! -f $(FILELISTS)/dm_$$unit.f ]; then \
	    echo "lint: skipped dm_$$unit (no $(FILELISTS)/dm_$$unit.f)"; fi; \
	done
	@$(if $(filter tbr,$(LINT_BUILDS)),,echo "lint: skipped dm_tbr (rtl/dm_tbr.sv is not written yet)")

lint-waivers:
	@$(if $(WAIVER_FILE),$(PYTHON) $(SCRIPTS)/filelist.py check-waivers $(WAIVER_FILE),true)

# The common list has no top, so every module in it is linted as one
lint-common:
	@modules=$$($(PYTHON) $(SCRIPTS)/filelist.py modules $(COMMON_LIST)); \
	failed=""; \
	for module in $$modules; do \
	  echo "lint: $$module ($(COMMON_LIST))"; \
	  $(VERILATOR_LINT) --top-module $$module -f $(COMMON_LIST) $(MACRO_ARGS) || failed="$$failed $$module"; \
	  $(SLANG_LINT) --top $$module -f $(COMMON_LIST) $(MACRO_ARGS) || failed="$$failed $$module"; \
	done; \
	if [ -n "$$failed" ]; then echo "lint: failed in$$failed"; false; fi

# The whole design's list is composed from the unit lists by `make filelists`; lint refuses a stale one
COMPOSE_LIST = $(PYTHON) $(SCRIPTS)/filelist.py compose --common $(COMMON_LIST) --top rtl/dm_tbr.sv \
                 $(addprefix $(FILELISTS)/dm_,$(addsuffix .f,$(UNITS)))

.PHONY: filelists
filelists:
	@$(COMPOSE_LIST) > $(TOP_LIST)

lint-tbr:
	@test -f $(TOP_LIST) || { echo "lint: rtl/dm_tbr.sv exists but $(TOP_LIST) is missing"; false; }
	@$(COMPOSE_LIST) | diff -q - $(TOP_LIST) > /dev/null || \
	  { echo "lint: $(TOP_LIST) is not the unit lists composed; run make filelists"; false; }
	@$(call lint_one,dm_tbr,$(TOP_LIST))

lint-%:
	@$(call lint_one,dm_$*,$(FILELISTS)/dm_$*.f)

# Both linters run, so one report shows every finding
lint_one = echo "lint: $(1) ($(2))"; status=0; \
	$(VERILATOR_LINT) --top-module $(1) -f $(2) $(MACRO_ARGS) || status=1; \
	$(SLANG_LINT) --top $(1) -f $(2) $(MACRO_ARGS) || status=1; \
	exit $$status

# Tests
#
# Every dv/units/<unit>/test.mk and dv/tb/test.mk declares its tests with
# UNIT_TESTS += NAME and, per test, NAME_TOP, NAME_FILES, NAME_CPP, NAME_ARGS,
# NAME_SEEDS, NAME_MAIN, NAME_VFLAGS and NAME_TIMEOUT (see dv/units/README).

UNIT_TESTS :=
TEST_FRAGMENTS := $(sort $(wildcard dv/units/*/test.mk)) $(wildcard dv/model/test.mk dv/tb/test.mk)
include $(TEST_FRAGMENTS)

TESTS        ?= $(UNIT_TESTS)
KNOWN_ISSUES ?= dv/known_issues.txt
TEST_TIMEOUT ?= 300
RUN_TIMEOUT  ?=
TEST_DIR     := $(BUILD)/test

# Without a parent jobserver the model's C++ is compiled on this many jobs
VERILATOR_MAKE_JOBS ?= $(NPROC)

# Every test compiles the same simulator runtime, so a compiler cache pays off
CCACHE := $(shell command -v ccache 2>/dev/null)
CCACHE_DIR ?= $(CURDIR)/$(BUILD)/ccache
export CCACHE_DIR
VERILATOR_MAKE_ARGS := $(if $(CCACHE),OBJCACHE=$(CCACHE))

# Random initial state in every test; each run gets its seed. The model's C++
# compiles in build/test/NAME/obj, so include folders are given from there.
empty :=
space := $(empty) $(empty)
TEST_TO_ROOT := $(subst $(space),/,$(patsubst %,..,$(subst /, ,$(TEST_DIR)/name/obj)))
VERILATOR_TEST_FLAGS := --timing --assert -Wall --x-assign unique --x-initial unique \
                        -CFLAGS -I$(TEST_TO_ROOT)

# With COVERAGE=yes the simulations are built with line, branch and cover-point counters and
# each seed writes its own data file, so one run gives both the results and make coverage-report
# its data. Tests of the model alone have no RTL and write none.
COVERAGE       ?= no
COVERAGE_DIR   ?= $(BUILD)/coverage
COVERAGE_FLAGS := --coverage-line --coverage-user
covered        = $(and $(filter yes,$(COVERAGE)),$(strip $($(1)_TOP)$($($(1)_SHARE)_TOP)))
coverage_file  = $(COVERAGE_DIR)/data/$(1)_$(2).dat
ifeq ($(COVERAGE),yes)
VERILATOR_TEST_FLAGS += $(COVERAGE_FLAGS)
endif
TEST_RUN_ARGS = +verilator+seed+$(1) +verilator+rand+reset+2 +seed=$(1)

test_seeds = $(or $(strip $($(1)_SEEDS)),1)

# build-test-NAME verilates and compiles, run-test-NAME-SEED runs one seed and
# check-test-NAME runs them all. A failed build or run never stops make; its
# result file tells the summary.
define test_rules
.PHONY: build-test-$(1) check-test-$(1) $(foreach seed,$(call test_seeds,$(1)),run-test-$(1)-$(seed))

ifneq ($(strip $($(1)_SHARE)),)
# A test with NAME_SHARE runs the binary of that other test with its own arguments
build-test-$(1): build-test-$($(1)_SHARE)
	@mkdir -p $(TEST_DIR)/$(1)/obj
	@rm -f $(TEST_DIR)/$(1)/seed_*
	@cp $(TEST_DIR)/$($(1)_SHARE)/build.status $(TEST_DIR)/$(1)/build.status
	@cp $(TEST_DIR)/$($(1)_SHARE)/build.log $(TEST_DIR)/$(1)/build.log
	@if [ -f $(TEST_DIR)/$($(1)_SHARE)/obj/$($(1)_SHARE) ]; then \
	  ln -sf ../../$($(1)_SHARE)/obj/$($(1)_SHARE) $(TEST_DIR)/$(1)/obj/$(1); fi
else
build-test-$(1):
	@rm -f $(TEST_DIR)/$(1)/build.status $(TEST_DIR)/$(1)/seed_*
	@mkdir -p $(TEST_DIR)/$(1)/obj
	+@if [ -z "$(strip $($(1)_TOP)$($(1)_FILES))" ] && [ -n "$(strip $($(1)_CPP))" ]; then \
	  if $(CXX) -std=c++17 -O2 -I. $(addprefix -I,$(sort $(patsubst %/,%,$(dir $($(1)_CPP))))) \
	      -o $(TEST_DIR)/$(1)/obj/$(1) $($(1)_CPP) > $(TEST_DIR)/$(1)/build.log 2>&1; then \
	    status=ok; else status=failed; fi; \
	elif [ -z "$(strip $($(1)_TOP))" ] || [ -z "$(strip $($(1)_FILES))" ]; then \
	  echo "$(1)_TOP and $(1)_FILES must both be set" > $(TEST_DIR)/$(1)/build.log; \
	  status=failed; \
	elif { $(VERILATOR) $(if $(filter yes,$($(1)_MAIN)),--cc,--main) --exe \
	    $(VERILATOR_TEST_FLAGS) $($(1)_VFLAGS) \
	    $(addprefix -CFLAGS -I$(TEST_TO_ROOT)/,$(sort $(patsubst %/,%,$(dir $($(1)_CPP))))) \
	    --top-module $($(1)_TOP) --Mdir $(TEST_DIR)/$(1)/obj -o $(1) \
	    $($(1)_FILES) $($(1)_CPP) && \
	  case "$$$${MAKEFLAGS:-}" in \
	    *jobserver*) $(MAKE) -C $(TEST_DIR)/$(1)/obj -f V$($(1)_TOP).mk $(VERILATOR_MAKE_ARGS) ;; \
	    *) $(MAKE) -C $(TEST_DIR)/$(1)/obj -f V$($(1)_TOP).mk $(VERILATOR_MAKE_ARGS) -j$(VERILATOR_MAKE_JOBS) ;; \
	  esac; } > $(TEST_DIR)/$(1)/build.log 2>&1; then \
	  status=ok; \
	else \
	  status=failed; \
	fi; \
	echo $$$$status > $(TEST_DIR)/$(1)/build.status; \
	if [ $$$$status != ok ]; then echo "BUILD FAILED $(1) (log: $(TEST_DIR)/$(1)/build.log)"; fi
endif

check-test-$(1): $(foreach seed,$(call test_seeds,$(1)),run-test-$(1)-$(seed))
endef

define seed_rule
run-test-$(1)-$(2): build-test-$(1)
	@$(if $(call covered,$(1)),mkdir -p $(COVERAGE_DIR)/data && rm -f $(call coverage_file,$(1),$(2))*,true)
	@$(PYTHON) $(SCRIPTS)/testrun.py run --dir $(TEST_DIR)/$(1) --name $(1) --seed $(2) \
	  --timeout $(or $(RUN_TIMEOUT),$($(1)_TIMEOUT),$(TEST_TIMEOUT)) -- \
	  $(TEST_DIR)/$(1)/obj/$(1) $(call TEST_RUN_ARGS,$(2)) $($(1)_ARGS) \
	  $(if $(call covered,$(1)),+verilator+coverage+file+$(call coverage_file,$(1),$(2)))
endef

$(foreach name,$(sort $(UNIT_TESTS)),$(eval $(call test_rules,$(name))) \
  $(foreach seed,$(call test_seeds,$(name)),$(eval $(call seed_rule,$(name),$(seed)))))

test: $(addprefix check-test-,$(sort $(TESTS)))
	@$(PYTHON) $(SCRIPTS)/testrun.py summary --dir $(TEST_DIR) --known $(KNOWN_ISSUES) \
	  --declared "$(UNIT_TESTS)" \
	  $(foreach name,$(sort $(TESTS)),--test $(name)=$(subst $() ,$(comma),$(call test_seeds,$(name))))

comma := ,

# Seeds of one test, for the mutant runner
test-seeds-%:
	@$(if $(filter $*,$(UNIT_TESTS)),echo $(call test_seeds,$*),echo "no test $*" >&2; false)

# Mutants

MUTANT_TABLE  ?= dv/mutants/mutants.tsv
MUTANT_ACTIVE ?= dv/mutants/active_units.txt
MUTANT_JOBS   ?= $(NPROC)
MUTANT_ROWS   ?=

mutants:
	@$(PYTHON) $(SCRIPTS)/mutants.py --table $(MUTANT_TABLE) --active $(MUTANT_ACTIVE) \
	  --jobs $(MUTANT_JOBS) --build $(BUILD)/mutants --known $(KNOWN_ISSUES) \
	  $(if $(strip $(MUTANT_ROWS)),--rows $(MUTANT_ROWS))

# Synthesis, elaboration and layout

include tools/tools.mk

elab: tool-elab

# Coverage
#
# make coverage builds and runs every declared simulation again in $(BUILD)/coverage with the
# counters on; CI instead runs make test COVERAGE=yes and then make coverage-report, which
# merges the data of the passing runs and checks the RTL against COVERAGE_MIN percent.

COVERAGE_MIN        ?= 90
COVERAGE_EXCLUSIONS := dv/coverage/exclusions.txt
TEST_PLAN           := doc/verification.rst
COVERAGE_TESTS      := $(foreach name,$(sort $(TESTS)),$(if $(strip $($(name)_TOP)$($($(name)_SHARE)_TOP)),$(name)))

.PHONY: coverage-report
coverage:
	+@$(MAKE) $(addprefix check-test-,$(COVERAGE_TESTS)) BUILD=$(BUILD)/coverage \
	  COVERAGE=yes COVERAGE_DIR=$(COVERAGE_DIR)
	+@$(MAKE) coverage-report BUILD=$(BUILD)/coverage COVERAGE_DIR=$(COVERAGE_DIR)

coverage-report:
	@$(PYTHON) $(SCRIPTS)/coverage.py --data $(COVERAGE_DIR)/data --results $(TEST_DIR) \
	  --out $(COVERAGE_DIR) --known $(KNOWN_ISSUES) --exclusions $(COVERAGE_EXCLUSIONS) \
	  --plan $(TEST_PLAN) --min $(COVERAGE_MIN) \
	  $(foreach name,$(COVERAGE_TESTS),--test $(name)=$(subst $() ,$(comma),$(call test_seeds,$(name))))

# Formal
#
# Every task of every dv/formal/*/*.sby must prove within FORMAL_TIMEOUT seconds. A sim.mk
# next to it declares, as a test.mk does, the simulations that run the same properties as
# concurrent assertions. Each of them runs in Verilator and again, as NAME_fourstate, in the
# four-state simulator set up in tools/formal.mk, which checks every sequence operator and
# unknown values.

FORMAL_DIR     := $(BUILD)/formal
FORMAL_PROOFS  := $(sort $(wildcard dv/formal/*/*.sby))
FORMAL_TIMEOUT ?= 1800
FORMAL_JOBS    ?= 3
FORMAL_SIMS    :=
include $(sort $(wildcard dv/formal/*/sim.mk))
include tools/formal.mk

$(foreach name,$(sort $(FORMAL_SIMS)),$(eval $(call test_rules,$(name))) \
  $(foreach seed,$(call test_seeds,$(name)),$(eval $(call seed_rule,$(name),$(seed)))))

FORMAL_RUNS := $(sort $(FORMAL_SIMS) $(FORMAL_FOURSTATE_SIMS))

formal: $(addprefix check-test-,$(sort $(FORMAL_SIMS))) $(addprefix check-fourstate-,$(sort $(FORMAL_SIMS)))
	@status=0; \
	$(PYTHON) $(SCRIPTS)/formal.py --out $(FORMAL_DIR) --timeout $(FORMAL_TIMEOUT) --jobs $(FORMAL_JOBS) \
	  $(FORMAL_PROOFS) || status=1; \
	$(PYTHON) $(SCRIPTS)/testrun.py summary --dir $(TEST_DIR) --known $(KNOWN_ISSUES) \
	  --declared "$(UNIT_TESTS) $(FORMAL_RUNS)" \
	  $(foreach name,$(FORMAL_RUNS),--test $(name)=$(subst $() ,$(comma),$(call test_seeds,$(name)))) \
	  || status=1; \
	exit $$status

clean:
	rm -rf $(BUILD)/test $(BUILD)/mutants $(BUILD)/ccache $(BUILD)/elab $(BUILD)/synth
