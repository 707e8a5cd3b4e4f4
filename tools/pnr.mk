# Layout of each unit under the stock OpenROAD flow with laypnr, and the sign-off steps after it

LAYPNR   ?= $(shell command -v laypnr 2>/dev/null)
EQCHECK  ?= eqcheck
POPPY    ?= poppy

# Mostly small units first, so a full run reports the most units early
PNR_UNITS ?= dm_regs dm_cmd dm_tile_sched dm_binner dm_mem_switch dm_scoreboard dm_list_writer \
             dm_tile_buffer dm_pa dm_setup dm_interp dm_blend dm_tile_fetch dm_raster dm_depth dm_resolve
PNR_TOP   ?=
PNR_CORES ?= 4
PNR_FLOW_ARGS ?=
PNR_ROOT  := $(BUILD)/pnr
PNR_DIR    = $(PNR_ROOT)/$(PNR_TOP)

# Units laid out at reduced size, by parameters of their own top module
PNR_PARAMS_dm_blend  ?= Lanes=4
PNR_PARAMS_dm_interp ?= Pixels=4
PNR_PARAMS_dm_tile_buffer ?= Banks=1
PNR_PARAMS_dm_list_writer ?= TableWords=128
PNR_PARAMS = $(PNR_PARAMS_$(PNR_TOP))

# Flow settings of single units. The tile buffer at reduced size keeps the ports of every bank,
# which need pins on every track of its smaller die
PNR_FLOW_ARGS_dm_tile_buffer ?= PLACE_PINS_ARGS="-min_distance 1 -min_distance_in_tracks"

.PHONY: pnr pnr-unit pnr-synth pnr-synth-current pnr-flow pnr-report pnr-eq

# make pnr alone is the release's layout sign-off: every unit laid out and proved equal to its
# RTL, then make synth's netlist of the whole design through reset from X and the triangle scene
PNR_GATE_NETLIST := $(SYNTH_DIR)/dm_tbr.v

ifeq ($(PNR_TOP),)
pnr:
	@failed=""; \
	for unit in $(PNR_UNITS); do \
	  $(MAKE) pnr-unit PNR_TOP=$$unit BUILD=$(BUILD) || failed="$$failed $$unit"; \
	done; \
	if $(MAKE) pnr-synth-current BUILD=$(BUILD); then \
	  $(MAKE) gate-reset BUILD=$(BUILD) GATE_NETLIST=$(PNR_GATE_NETLIST) || failed="$$failed gate-reset"; \
	  $(MAKE) gate-triangle BUILD=$(BUILD) GATE_NETLIST=$(PNR_GATE_NETLIST) || failed="$$failed gate-triangle"; \
	else \
	  failed="$$failed synth gate-reset gate-triangle"; \
	fi; \
	$(PYTHON) tools/pnr_report.py $(addprefix $(PNR_ROOT)/,$(PNR_UNITS)) || true; \
	if [ -n "$$failed" ]; then echo "pnr: failed in$$failed"; false; fi
else
pnr: pnr-unit
endif

# The whole design's netlist must come from a passing make synth of the RTL and settings here
pnr-synth-current:
	@test -f $(PNR_GATE_NETLIST) || \
	  { echo "pnr: $(PNR_GATE_NETLIST) is missing, so the gate-level checks cannot run (run make synth)"; false; }
	@test "$$(cat $(SYNTH_DIR)/dm_tbr.commit 2>/dev/null)" = "$$($(RTL_COMMIT))" || \
	  { echo "pnr: $(PNR_GATE_NETLIST) is not of the current RTL and settings (run make synth)"; false; }
	@$(PYTHON) tools/synth_result.py $(SYNTH_DIR)/dm_tbr

# A row names the last commit that changed the RTL or the layout settings, so a commit to the
# tools alone leaves it as it was
pnr-unit:
	@test -n "$(PNR_TOP)" || { echo "pnr: PNR_TOP is not set"; false; }
	@test -f $(FILELISTS)/$(PNR_TOP).f || { echo "pnr: $(FILELISTS)/$(PNR_TOP).f is missing"; false; }
	@test -n "$(LAYPNR)" || { echo "pnr: laypnr is not on PATH"; false; }
	@test -d "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME does not name the OpenROAD flow"; false; }
	@rm -rf $(PNR_DIR)
	@mkdir -p $(PNR_DIR)/synth
	@$(RTL_COMMIT) > $(PNR_DIR)/commit
	@echo "$(or $(PNR_PARAMS),full size)" > $(PNR_DIR)/size
	@$(MAKE) pnr-synth BUILD=$(BUILD) PNR_TOP=$(PNR_TOP)
	@$(MAKE) pnr-flow BUILD=$(BUILD) PNR_TOP=$(PNR_TOP)
	@$(MAKE) pnr-eq BUILD=$(BUILD) PNR_TOP=$(PNR_TOP) || true
	@$(PYTHON) tools/pnr_report.py $(PNR_DIR)

pnr-synth:
	@$(PYTHON) $(SCRIPTS)/filelist.py sources $(FILELISTS)/$(PNR_TOP).f > $(PNR_DIR)/synth/sources.txt
	@$(PYTHON) $(SCRIPTS)/filelist.py incdirs $(FILELISTS)/$(PNR_TOP).f > $(PNR_DIR)/synth/incdirs.txt
	@echo "pnr: synthesis of $(PNR_TOP) (log: $(PNR_DIR)/synth/$(PNR_TOP).log)"
	@$(GATESYN) --run-record $(PNR_DIR)/synth/$(PNR_TOP).run.json tools/pnr_synth.tcl \
	  $(PNR_DIR)/synth $(PNR_TOP) syn/constraints.sdc $(PNR_DIR)/synth/sources.txt \
	  $(PNR_DIR)/synth/incdirs.txt "$(PNR_PARAMS)" $(SYNTH_LIBS) > $(PNR_DIR)/synth/$(PNR_TOP).log 2>&1 || \
	  { grep -E "^(ERROR|Warning)" $(PNR_DIR)/synth/$(PNR_TOP).log | head -40; false; }
	@test -s $(PNR_DIR)/synth/$(PNR_TOP).v || { echo "pnr: synthesis wrote no netlist"; false; }
	@$(PYTHON) tools/synth_result.py $(PNR_DIR)/synth/$(PNR_TOP) || \
	  echo "pnr: synthesis misses 3.125 ns by ideal clocks; the layout repairs timing and reports it"

# The flow's own make runs without this Makefile's flags and jobs
pnr-flow:
	@echo "pnr: layout of $(PNR_TOP) on $(PNR_CORES) cores (log: $(PNR_DIR)/flow.log)"
	@env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL $(MAKE) -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(CURDIR)/syn/config.mk PNR_TOP=$(PNR_TOP) \
	  WORK_HOME=$(abspath $(PNR_DIR)/flow) OPENROAD_EXE=$(LAYPNR) NUM_CORES=$(PNR_CORES) \
	  SYNTH_NETLIST_FILES=$(abspath $(PNR_DIR)/synth/$(PNR_TOP).v) $(PNR_FLOW_ARGS_$(PNR_TOP)) $(PNR_FLOW_ARGS) \
	  > $(PNR_DIR)/flow.log 2>&1 || { tail -30 $(PNR_DIR)/flow.log; echo "pnr: the flow failed for $(PNR_TOP)"; false; }

pnr-report:
	@$(PYTHON) tools/pnr_report.py $(if $(PNR_TOP),$(PNR_DIR),$(addprefix $(PNR_ROOT)/,$(PNR_UNITS)))

# Equivalence of the routed netlist with the RTL, against the slow corner's cells
PNR_EQ_BUDGET ?= 3600

ifeq ($(PNR_TOP),)
pnr-eq:
	@failed=""; \
	for unit in $(PNR_UNITS); do \
	  $(MAKE) pnr-eq PNR_TOP=$$unit BUILD=$(BUILD) || failed="$$failed $$unit"; \
	done; \
	if [ -n "$$failed" ]; then echo "pnr-eq: failed in$$failed"; false; fi
else
pnr-eq:
	@EQCHECK=$(EQCHECK) $(PYTHON) tools/pnr_eq.py --unit-dir $(PNR_DIR) --top $(PNR_TOP) \
	  --parameters "$(PNR_PARAMS)" --budget $(PNR_EQ_BUDGET) --threads $(PNR_CORES) $(SYNTH_LIBS)
endif
