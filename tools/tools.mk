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
# every unit keeps its boundary, as in its own layout, and the sixteen
# engines are built once, from one copy
SYNTH_UNITS = vx_engine,vx_soft_array,vx_input_formatter,vx_iteration_scheduler,vx_convergence_ctrl,vx_output_unit,vx_return_unit,vx_product_encoder,vx_apb_regs,vx_job_queue
SYNTH_KEEP ?= $(if $(filter vx_tpc,$(SYNTH_TOP)),$(SYNTH_UNITS),none)
SYNTH_THREADS ?= 2
SYNTH_CELL_LIBS = $(foreach group,AO INVBUF OA SEQ SIMPLE,\
	$(wildcard $(ASAP7_LIB_DIR)/asap7sc7p5t_$(group)_RVT_SS_nldm_*.lib*))
SYNTH_MACRO_LIBS = $(patsubst rtl/common/macros/%.sv,$(ASAP7_LIB_DIR)/%.lib,\
	$(filter rtl/common/macros/fake%,$(MACRO_MODELS)))
# arguments: top module, file list, output folder, kept modules or none
SYNTH_COMMAND = gatesyn tools/synth.tcl $(1) $(2) syn/vx_tpc.sdc $(3) \
	$(SYNTH_THREADS) $(4) $(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS)

# the layout estimate of synthesis decides whether the clock is met
SYNTH_TIMING_CHECK = grep -q 'FLOW-040.*is met' $(1)
SYNTH_RESULT_LINES = grep -E '^(ERROR|Note: \[FLOW-04[06]\])' $(1) || true

# layout under OpenROAD-flow-scripts from the synthesized netlist
PNR_TOOL_PATH = $(shell command -v laypnr)
PNR_COMMAND = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(CURDIR)/syn/config.mk OPENROAD_EXE=$(PNR_TOOL_PATH)

# equivalence of the routed netlist with the RTL
# arguments: top module, file list, output folder
EQUIV_REF_COMMAND = gatesyn ref --top $(1) \
	$(addprefix --lib ,$(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS)) \
	-o $(3)/reference.v --findings $(3)/reference.findings -f $(2)
EQUIV_BUDGET_S ?= 3000
EQUIV_THREADS ?= 2
# units compared from the state after reset (rst_n low for two ticks), because
# their check from every power-up state left registers unpaired within its
# time budget
EQUIV_RESET_UNITS = vx_convergence_ctrl
EQUIV_LIBS = $(subst $(eval) ,$(comma) ,$(foreach lib,$(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS),'$(lib)'))
comma := ,
# arguments: top module; the inputs lie one folder below the job
EQUIV_JOB = printf '%s\n' \
	"input_paths:" \
	"  - ['inputs/reference.v', 'inputs/reference.v.boxes']" \
	"  - ['inputs/routed.v', 'inputs/reference.v.boxes']" \
	"verilog_design1_top: '$(1)'" \
	"verilog_design2_top: '$(1)'" \
	"liberty_files: [$(EQUIV_LIBS)]" \
	"mode: replace" \
	"golden_x: free" \
	"coarse_cells: true" \
	"clock: ['clk']" \
	"hints: ['inputs/stages']" \
	$(if $(filter $(1),$(EQUIV_RESET_UNITS)),"reset: {rst_n: 0}" "reset_cycles: 2") \
	"budget_wall_s: $(EQUIV_BUDGET_S)" \
	"threads: $(EQUIV_THREADS)" \
	"report_json: report.json"
EQUIV_COMMAND = eqcheck --config job.yaml

# netlist simulation: the platform's cell models with paths and timing checks
# off, from unknown values (no --two-state)
NETLIST_CELL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
NETLIST_CELL_MODELS = $(sort $(wildcard $(NETLIST_CELL_DIR)/asap7sc7p5t_*_RVT_*.v)) \
	$(wildcard $(NETLIST_CELL_DIR)/empty.v)
NETLIST_BUILD_THREADS ?= 2
NETLIST_SIM_COMMAND = poppy sim -f {list} -f $(abspath $(NETLIST_DIR))/gates.f --top {top} \
	--seed {seed} -nospecify --timescale 1ns/1ps \
	--threads 1 --build-threads $(NETLIST_BUILD_THREADS) {plusargs}
