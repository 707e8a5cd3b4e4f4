# Gate-level runs of the whole design's synthesized netlist in Poppy

GATE_DIR     := $(BUILD)/gate
GATE_NETLIST ?= $(GATE_DIR)/synth/dm_tbr.v
ASAP7_CELLS  ?= $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_CELLS    = $(sort $(wildcard $(ASAP7_CELLS)/asap7sc7p5t_*_RVT_TT_*.v))
GATE_SOURCES  = rtl/common/dm_tbr_pkg.sv $(GATE_NETLIST) $(GATE_CELLS) -f $(SIM_MACROS)

.PHONY: gate-synth gate-check-inputs gate-cells gate-split-check gate-reset gate-triangle gate

gate: gate-cells gate-split-check gate-reset gate-triangle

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

# The top-level C++ harness around the netlist, as in make test. One build of the whole netlist
# ran out of memory under a 10 GB cap even with the plain models, so the netlist is split into
# parts by unit, each part is built on its own, and a generated model joins them under the
# harness. Parts are built GATE_BUILDS at a time.
GATE_TRIANGLE_DIR := $(GATE_DIR)/top_triangle
GATE_SPLIT_DIR    := $(GATE_TRIANGLE_DIR)/split
GATE_CPP = $(sort $(wildcard dv/tb/*.cpp)) $(sort $(wildcard dv/model/*.cpp))
GATE_VERILATE_FLAGS := --cc -Wno-fatal -Wno-lint -Wno-style --x-assign unique --x-initial unique

GATE_TIMEOUT ?= 7200
GATE_PARTS   ?= 4
GATE_BUILDS  ?= 2
GATE_PART_LIST = $(shell seq 0 $$(($(GATE_PARTS) - 1)))
GATE_PART_LIBS = $(foreach part,$(GATE_PART_LIST),$(GATE_TRIANGLE_DIR)/part$(part)/libVdm_tbr_part$(part).a)
GATE_CXXFLAGS ?= -std=c++17 -O2

.PHONY: gate-triangle-build gate-triangle-split

gate-triangle-split:
	@rm -rf $(GATE_SPLIT_DIR) && mkdir -p $(GATE_SPLIT_DIR)
	$(PYTHON) dv/gate/split_netlist.py $(addprefix --liberty ,$(GATE_LIBERTY)) --parts $(GATE_PARTS) \
	  --out $(GATE_SPLIT_DIR) $(GATE_NETLIST)

gate-triangle-part%: gate-triangle-split
	@rm -rf $(GATE_TRIANGLE_DIR)/part$*
	$(POPPY) verilate $(GATE_VERILATE_FLAGS) --prefix Vdm_tbr_part$* --top-module dm_tbr_part$* \
	  --Mdir $(GATE_TRIANGLE_DIR)/part$* rtl/common/dm_tbr_pkg.sv $(GATE_SPLIT_DIR)/dm_tbr_part$*.v \
	  $(GATE_MODELS) -f $(SIM_MACROS)
	$(MAKE) -C $(GATE_TRIANGLE_DIR)/part$* -f Vdm_tbr_part$*.mk $(VERILATOR_MAKE_ARGS)

gate-triangle-build: $(addprefix gate-triangle-part,$(GATE_PART_LIST))
	@mkdir -p $(GATE_TRIANGLE_DIR)/obj
	$(CXX) $(GATE_CXXFLAGS) -I$(GATE_SPLIT_DIR) -I$(GATE_TRIANGLE_DIR)/part0/pvroot/include \
	  -I$(GATE_TRIANGLE_DIR)/part0/pvroot/include/vltstd $(addprefix -I$(GATE_TRIANGLE_DIR)/part,$(GATE_PART_LIST)) \
	  -I. -Idv/tb -Idv/model $(GATE_CPP) $(GATE_SPLIT_DIR)/Vdm_tbr.cpp $(GATE_PART_LIBS) \
	  $(GATE_TRIANGLE_DIR)/part0/libverilated.a -lpthread -o $(GATE_TRIANGLE_DIR)/obj/top_triangle

gate-triangle: $(GATE_NETLIST) $(GATE_MODELS) gate-check-inputs
	@rm -f $(GATE_TRIANGLE_DIR)/build.status $(GATE_TRIANGLE_DIR)/seed_* $(GATE_TRIANGLE_DIR)/obj/top_triangle
	@mkdir -p $(GATE_TRIANGLE_DIR)
	@echo "gate: top_triangle on $(GATE_NETLIST) in $(GATE_PARTS) parts (log: $(GATE_TRIANGLE_DIR)/build.log)"
	@if $(MAKE) gate-triangle-build -j$(GATE_BUILDS) BUILD=$(BUILD) GATE_NETLIST=$(GATE_NETLIST) \
	    > $(GATE_TRIANGLE_DIR)/build.log 2>&1; then \
	  echo ok > $(GATE_TRIANGLE_DIR)/build.status; \
	else \
	  echo failed > $(GATE_TRIANGLE_DIR)/build.status; tail -20 $(GATE_TRIANGLE_DIR)/build.log; \
	fi
	@$(PYTHON) $(SCRIPTS)/testrun.py run --dir $(GATE_TRIANGLE_DIR) --name top_triangle --seed 1 \
	  --timeout $(GATE_TIMEOUT) -- $(GATE_TRIANGLE_DIR)/obj/top_triangle $(call TEST_RUN_ARGS,1) +test=triangle
	@$(PYTHON) $(SCRIPTS)/testrun.py summary --dir $(GATE_DIR) --known $(KNOWN_ISSUES) \
	  --declared "$(UNIT_TESTS)" --test top_triangle=1

# The split and the joining model against one build of a whole unit netlist, from zero state on
# random inputs, so every output must agree in every cycle
GATE_CHECK_TOP     ?= dm_binner
GATE_CHECK_NETLIST ?= $(SYNTH_DIR)/$(GATE_CHECK_TOP).v
GATE_CHECK_DIR     := $(GATE_DIR)/split_check

$(SYNTH_DIR)/$(GATE_CHECK_TOP).v:
	@$(MAKE) synth SYNTH_TOP=$(GATE_CHECK_TOP) BUILD=$(BUILD)

gate-split-check: $(GATE_CHECK_NETLIST) $(GATE_MODELS)
	@rm -rf $(GATE_CHECK_DIR) && mkdir -p $(GATE_CHECK_DIR)/split
	@$(PYTHON) dv/gate/split_netlist.py $(addprefix --liberty ,$(GATE_LIBERTY)) --parts 2 \
	  --prefix $(GATE_CHECK_TOP)_part --out $(GATE_CHECK_DIR)/split --compare $(GATE_CHECK_DIR)/split/check.cpp \
	  $(GATE_CHECK_NETLIST)
	@for model in whole:$(GATE_CHECK_TOP):$(GATE_CHECK_NETLIST) \
	    $(GATE_CHECK_TOP)_part0:$(GATE_CHECK_TOP)_part0:$(GATE_CHECK_DIR)/split/$(GATE_CHECK_TOP)_part0.v \
	    $(GATE_CHECK_TOP)_part1:$(GATE_CHECK_TOP)_part1:$(GATE_CHECK_DIR)/split/$(GATE_CHECK_TOP)_part1.v; do \
	  name=$${model%%:*}; rest=$${model#*:}; top=$${rest%%:*}; file=$${rest#*:}; \
	  $(POPPY) verilate $(GATE_VERILATE_FLAGS) --prefix V$$name --top-module $$top --Mdir $(GATE_CHECK_DIR)/$$name \
	    rtl/common/dm_tbr_pkg.sv $$file $(GATE_MODELS) -f $(SIM_MACROS) >> $(GATE_CHECK_DIR)/build.log 2>&1 && \
	  $(MAKE) -C $(GATE_CHECK_DIR)/$$name -f V$$name.mk >> $(GATE_CHECK_DIR)/build.log 2>&1 || \
	    { echo "gate: build of $$name failed (log: $(GATE_CHECK_DIR)/build.log)"; exit 1; }; \
	done
	@$(CXX) $(GATE_CXXFLAGS) -I$(GATE_CHECK_DIR)/split -I$(GATE_CHECK_DIR)/whole/pvroot/include \
	  -I$(GATE_CHECK_DIR)/whole -I$(GATE_CHECK_DIR)/$(GATE_CHECK_TOP)_part0 -I$(GATE_CHECK_DIR)/$(GATE_CHECK_TOP)_part1 \
	  $(GATE_CHECK_DIR)/split/check.cpp $(GATE_CHECK_DIR)/split/V$(GATE_CHECK_TOP).cpp \
	  $(GATE_CHECK_DIR)/$(GATE_CHECK_TOP)_part0/libV$(GATE_CHECK_TOP)_part0.a \
	  $(GATE_CHECK_DIR)/$(GATE_CHECK_TOP)_part1/libV$(GATE_CHECK_TOP)_part1.a \
	  $(GATE_CHECK_DIR)/whole/libVwhole.a $(GATE_CHECK_DIR)/whole/libverilated.a -lpthread -o $(GATE_CHECK_DIR)/check
	@$(GATE_CHECK_DIR)/check +verilator+rand+reset+0 | tee $(GATE_CHECK_DIR)/check.log | tail -4
	@grep -q "split check: PASS" $(GATE_CHECK_DIR)/check.log
