# Gate-level runs of the whole design's synthesized netlist in Poppy

GATE_DIR     := $(BUILD)/gate
GATE_NETLIST ?= $(GATE_DIR)/synth/dm_tbr.v
ASAP7_CELLS  ?= $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_CELLS    = $(sort $(wildcard $(ASAP7_CELLS)/asap7sc7p5t_*_RVT_TT_*.v))
GATE_SOURCES  = rtl/common/dm_tbr_pkg.sv $(GATE_NETLIST) $(GATE_CELLS) -f $(SIM_MACROS)

.PHONY: gate-synth gate-check-inputs gate-cells gate-reset gate-triangle gate

gate: gate-cells gate-reset gate-triangle

# Timing is left to the layout of each unit, so a missed clock does not stop the netlist
gate-synth:
	@test -f $(TOP_LIST) || { echo "gate: $(TOP_LIST) is missing"; false; }
	@mkdir -p $(GATE_DIR)/synth
	@$(PYTHON) $(SCRIPTS)/filelist.py sources $(TOP_LIST) > $(GATE_DIR)/synth/sources.txt
	@$(PYTHON) $(SCRIPTS)/filelist.py incdirs $(TOP_LIST) > $(GATE_DIR)/synth/incdirs.txt
	@echo "gate: synthesis of dm_tbr (log: $(GATE_DIR)/synth/dm_tbr.log)"
	@$(GATESYN) --run-record $(GATE_DIR)/synth/dm_tbr.run.json tools/synth.tcl \
	  $(GATE_DIR)/synth dm_tbr syn/constraints.sdc $(GATE_DIR)/synth/sources.txt $(GATE_DIR)/synth/incdirs.txt \
	  $(SYNTH_LIBS) > $(GATE_DIR)/synth/dm_tbr.log 2>&1 || \
	  { grep -E "^(ERROR|Warning)" $(GATE_DIR)/synth/dm_tbr.log | head -40; false; }
	@$(PYTHON) tools/synth_result.py $(GATE_DIR)/synth/dm_tbr || \
	  echo "gate: the netlist misses 3.125 ns in synthesis; it is still simulated"

$(GATE_DIR)/synth/dm_tbr.v:
	@$(MAKE) gate-synth BUILD=$(BUILD)

gate-check-inputs:
	@test -d $(ASAP7_CELLS) || { echo "gate: no ASAP7 cell models in $(ASAP7_CELLS)"; false; }
	@test -n "$(GATE_CELLS)" || { echo "gate: no RVT cell models in $(ASAP7_CELLS)"; false; }
	@test -f $(GATE_NETLIST) || { echo "gate: $(GATE_NETLIST) is missing"; false; }

# Four-state run from unknown register and RAM contents, without cell timing
gate-reset: $(GATE_NETLIST) gate-check-inputs
	@mkdir -p $(GATE_DIR)/reset
	@echo "gate: reset from X on $(GATE_NETLIST) (log: $(GATE_DIR)/reset/sim.log)"
	@$(POPPY) sim -nospecify --top tb_gate_reset --seed 1 $(GATE_SOURCES) dv/gate/tb_gate_reset.sv \
	  > $(GATE_DIR)/reset/sim.log 2>&1 || { grep -m 20 -E "ERROR|error" $(GATE_DIR)/reset/sim.log; \
	  echo "gate: reset check failed"; false; }
	@grep -q "gate reset check done" $(GATE_DIR)/reset/sim.log || \
	  { echo "gate: reset check did not finish"; false; }
	@echo "gate: every control output known in and after reset"

# Plain cell models for the C++ build, one assign or always block a cell, from the Liberty files
# that synthesis read. The kit's models with their primitives and path delays took over 14 GB.
GATE_LIBERTY = $(filter $(ASAP7_LIB)/asap7sc7p5t_%,$(SYNTH_LIBS))
GATE_MODELS := $(GATE_DIR)/models/asap7_plain.v

$(GATE_MODELS): dv/gate/cell_models.py
	@mkdir -p $(dir $@)
	@for library in $(GATE_LIBERTY); do \
	  test -f $$library || { echo "gate: library $$library is missing"; exit 1; }; \
	done
	@$(PYTHON) dv/gate/cell_models.py $(addprefix --liberty ,$(GATE_LIBERTY)) --out $@

# Every plain model against the kit's model of its cell, in four states: all input patterns of a
# gate and random runs of a flip-flop or latch
gate-cells:
	@test -d $(ASAP7_CELLS) || { echo "gate: no ASAP7 cell models in $(ASAP7_CELLS)"; false; }
	@mkdir -p $(GATE_DIR)/cells
	@$(PYTHON) dv/gate/cell_models.py $(addprefix --liberty ,$(GATE_LIBERTY)) --suffix _plain \
	  --out $(GATE_DIR)/cells/models.v --compare $(GATE_DIR)/cells/tb_cell_models.sv
	@$(POPPY) sim -nospecify --top tb_cell_models --seed 1 $(GATE_CELLS) $(GATE_DIR)/cells/models.v \
	  $(GATE_DIR)/cells/tb_cell_models.sv > $(GATE_DIR)/cells/sim.log 2>&1 || \
	  { grep -m 20 -E "ERROR|error" $(GATE_DIR)/cells/sim.log; echo "gate: cell model check failed"; false; }
	@grep -q "cell models check done" $(GATE_DIR)/cells/sim.log || \
	  { echo "gate: cell model check did not finish"; false; }
	@grep "outputs compared" $(GATE_DIR)/cells/sim.log

# The top-level C++ harness around the netlist, as in make test
GATE_TRIANGLE_DIR := $(GATE_DIR)/top_triangle
GATE_TO_ROOT := $(subst $(space),/,$(patsubst %,..,$(subst /, ,$(GATE_TRIANGLE_DIR)/obj)))
GATE_CPP = $(sort $(wildcard dv/tb/*.cpp)) $(sort $(wildcard dv/model/*.cpp))
GATE_VERILATE_FLAGS := --cc --exe -Wno-fatal -Wno-lint -Wno-style --x-assign unique --x-initial unique \
                       -CFLAGS -I$(GATE_TO_ROOT) -CFLAGS -I$(GATE_TO_ROOT)/dv/tb -CFLAGS -I$(GATE_TO_ROOT)/dv/model
GATE_PLAIN_SOURCES = rtl/common/dm_tbr_pkg.sv $(GATE_NETLIST) $(GATE_MODELS) -f $(SIM_MACROS)

GATE_TIMEOUT ?= 7200
GATE_JOBS    ?= 3

gate-triangle: $(GATE_NETLIST) $(GATE_MODELS) gate-check-inputs
	@rm -f $(GATE_TRIANGLE_DIR)/build.status $(GATE_TRIANGLE_DIR)/seed_*
	@mkdir -p $(GATE_TRIANGLE_DIR)/obj
	@echo "gate: top_triangle on $(GATE_NETLIST) (log: $(GATE_TRIANGLE_DIR)/build.log)"
	@if $(POPPY) verilate $(GATE_VERILATE_FLAGS) --top-module dm_tbr --Mdir $(GATE_TRIANGLE_DIR)/obj \
	    -o top_triangle $(GATE_PLAIN_SOURCES) $(GATE_CPP) > $(GATE_TRIANGLE_DIR)/build.log 2>&1 && \
	  $(MAKE) -C $(GATE_TRIANGLE_DIR)/obj -f Vdm_tbr.mk $(VERILATOR_MAKE_ARGS) -j$(GATE_JOBS) \
	    >> $(GATE_TRIANGLE_DIR)/build.log 2>&1; then \
	  echo ok > $(GATE_TRIANGLE_DIR)/build.status; \
	else \
	  echo failed > $(GATE_TRIANGLE_DIR)/build.status; tail -20 $(GATE_TRIANGLE_DIR)/build.log; \
	fi
	@$(PYTHON) $(SCRIPTS)/testrun.py run --dir $(GATE_TRIANGLE_DIR) --name top_triangle --seed 1 \
	  --timeout $(GATE_TIMEOUT) -- $(GATE_TRIANGLE_DIR)/obj/top_triangle $(call TEST_RUN_ARGS,1) +test=triangle
	@$(PYTHON) $(SCRIPTS)/testrun.py summary --dir $(GATE_DIR) --known $(KNOWN_ISSUES) \
	  --declared "$(UNIT_TESTS)" --test top_triangle=1
