# Poppy runs of the formal properties' simulations, included by the Makefile after dv/formal/*/sim.mk

POPPY ?= poppy

# Every declared simulation runs again in Poppy, in four states, as NAME_fourstate
FORMAL_FOURSTATE_SIMS := $(addsuffix _fourstate,$(FORMAL_SIMS))

# Verilator's warning waivers mean nothing to Poppy, so only the other options are passed on.
# Reports in Verilator's words put each failed assertion in front of the test runner's check.
fourstate_args = --messages verilator $(filter-out -W%,$($(1)_VFLAGS)) $($(1)_FILES) --top $($(1)_TOP)

# $(1) the declared simulation. The build step only elaborates, because poppy sim compiles
# again at every run.
define fourstate_rules
$(1)_fourstate_SEEDS := $(call test_seeds,$(1))

.PHONY: build-fourstate-$(1) check-fourstate-$(1) $(foreach seed,$(call test_seeds,$(1)),run-fourstate-$(1)-$(seed))

build-fourstate-$(1):
	@rm -rf $(TEST_DIR)/$(1)_fourstate
	@mkdir -p $(TEST_DIR)/$(1)_fourstate
	@if $(POPPY) sim --lint-only $(call fourstate_args,$(1)) > $(TEST_DIR)/$(1)_fourstate/build.log 2>&1; then \
	  echo ok > $(TEST_DIR)/$(1)_fourstate/build.status; \
	else \
	  echo failed > $(TEST_DIR)/$(1)_fourstate/build.status; \
	  echo "BUILD FAILED $(1)_fourstate (log: $(TEST_DIR)/$(1)_fourstate/build.log)"; \
	fi

check-fourstate-$(1): $(foreach seed,$(call test_seeds,$(1)),run-fourstate-$(1)-$(seed))
endef

define fourstate_seed_rule
run-fourstate-$(1)-$(2): build-fourstate-$(1)
	@$(PYTHON) $(SCRIPTS)/testrun.py run --dir $(TEST_DIR)/$(1)_fourstate --name $(1)_fourstate \
	  --seed $(2) --timeout $(or $(RUN_TIMEOUT),$($(1)_TIMEOUT),$(TEST_TIMEOUT)) -- \
	  $(POPPY) sim $(call fourstate_args,$(1)) --seed $(2) +seed=$(2)
endef

$(foreach name,$(sort $(FORMAL_SIMS)),$(eval $(call fourstate_rules,$(name))) \
  $(foreach seed,$(call test_seeds,$(name)),$(eval $(call fourstate_seed_rule,$(name),$(seed)))))
