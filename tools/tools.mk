# Team tool steps, included by the Makefile

GATESYN ?= gatesyn
export GATESYN

.PHONY: tool-elab tools-present synth

tool-elab:
	@$(PYTHON) tools/elab.py --out $(BUILD)/elab --jobs $(NPROC)

# Synthesis at the slow corner with the RAM macros' own libraries
SYNTH_TOP  ?= dm_tbr
SYNTH_LIST ?= $(FILELISTS)/$(SYNTH_TOP).f
SYNTH_DIR  := $(BUILD)/synth
ASAP7_LIB  ?= $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYNTH_LIBS  = $(ASAP7_LIB)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
              $(ASAP7_LIB)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
              $(ASAP7_LIB)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
              $(ASAP7_LIB)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
              $(ASAP7_LIB)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
              $(sort $(wildcard $(ASAP7_LIB)/fakeram*.lib $(ASAP7_LIB)/fakeregfile*.lib))

# The last commit that changed the RTL or the settings, marked when the worktree differs from it.
# Synthesis and each unit layout record it beside their results.
RTL_COMMIT = { git log -1 --format=%h HEAD -- rtl syn; git diff --quiet HEAD -- rtl syn || echo +changes; } | tr -d '\n'

synth:
	@test -f $(SYNTH_LIST) || { echo "synth: $(SYNTH_LIST) is missing"; false; }
	@for library in $(SYNTH_LIBS); do \
	  test -f $$library || { echo "synth: library $$library is missing"; exit 1; }; \
	done
	@mkdir -p $(SYNTH_DIR)
	@rm -f $(SYNTH_DIR)/$(SYNTH_TOP).run.json $(SYNTH_DIR)/$(SYNTH_TOP).slack $(SYNTH_DIR)/$(SYNTH_TOP).commit
	@$(RTL_COMMIT) > $(SYNTH_DIR)/$(SYNTH_TOP).commit
	@$(PYTHON) $(SCRIPTS)/filelist.py sources $(SYNTH_LIST) > $(SYNTH_DIR)/sources.txt
	@$(PYTHON) $(SCRIPTS)/filelist.py incdirs $(SYNTH_LIST) > $(SYNTH_DIR)/incdirs.txt
	@echo "synth: $(SYNTH_TOP) at 3.125 ns (log: $(SYNTH_DIR)/$(SYNTH_TOP).log)"
	@$(GATESYN) --run-record $(SYNTH_DIR)/$(SYNTH_TOP).run.json tools/synth.tcl \
	  $(SYNTH_DIR) $(SYNTH_TOP) syn/constraints.sdc $(SYNTH_DIR)/sources.txt $(SYNTH_DIR)/incdirs.txt \
	  $(SYNTH_LIBS) > $(SYNTH_DIR)/$(SYNTH_TOP).log 2>&1 || \
	  { grep -E "^(ERROR|Warning)" $(SYNTH_DIR)/$(SYNTH_TOP).log | head -40; false; }
	@$(PYTHON) tools/synth_result.py $(SYNTH_DIR)/$(SYNTH_TOP)

include tools/pnr.mk
include tools/gate.mk

# The flow's own tools are provided by the machine, not installed by CI
tools-present:
	@for tool in $(GATESYN); do \
	  command -v $$tool >/dev/null || { echo "$$tool is not on PATH"; exit 1; }; \
	done
