# simulator: one test from a random start state, assertions on
SIM_TEST_COMMAND = poppy sim -f {list} --top {top} --seed {seed} \
	--two-state=random:{seed} --two-state-module {top} \
	--threads 1 --build-threads 1 {plusargs}

# structural check of the full design
ELAB_LIST ?= rtl/vx_tpc.f
ELAB_TOP ?= $(basename $(notdir $(ELAB_LIST)))
MACRO_MODELS = $(shell cat rtl/macros.f)
ELAB_COMMAND = gatesyn lint --top $(ELAB_TOP) --rules chip --no-latches \
	--blackbox vx_clock_gate $(addprefix --ours ,$(MACRO_MODELS)) -f $(ELAB_LIST)

TOOL_VERSIONS = poppy --version; gatesyn --version; laypnr --version; eqcheck --version

# synthesis at the slow corner, macros last so that the cells set the units
ASAP7_LIB_DIR = $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYNTH_LIST ?= rtl/vx_tpc.f
SYNTH_TOP ?= $(basename $(notdir $(SYNTH_LIST)))
SYNTH_THREADS ?= 2
SYNTH_CELL_LIBS = $(foreach group,AO INVBUF OA SEQ SIMPLE,\
	$(wildcard $(ASAP7_LIB_DIR)/asap7sc7p5t_$(group)_RVT_SS_nldm_*.lib*))
SYNTH_MACRO_LIBS = $(patsubst rtl/common/macros/%.sv,$(ASAP7_LIB_DIR)/%.lib,\
	$(filter rtl/common/macros/fake%,$(MACRO_MODELS)))
SYNTH_COMMAND = gatesyn --top $(SYNTH_TOP) \
	$(addprefix --lib ,$(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS)) \
	--dont-use '*x1p*_ASAP7*' --dont-use '*xp*_ASAP7*' --dont-use 'SDF*' \
	--sdc syn/vx_tpc.sdc --same-polarity --threads $(SYNTH_THREADS) \
	-o $(BUILD)/synth/$(SYNTH_TOP).v -f $(SYNTH_LIST)
SYNTH_LOG = $(BUILD)/synth/synth.log
SYNTH_TIMING_CHECK = grep -q 'FLOW-040.*is met' $(SYNTH_LOG)
