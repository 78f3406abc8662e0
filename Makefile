include tools/tools.mk

SHELL := bash
.SHELLFLAGS := -eu -o pipefail -c
.DELETE_ON_ERROR:

PYTHON ?= python3
BUILD ?= build
JOBS ?= $(shell nproc)
SEED ?= 1
# A test's wall-clock limit only guards against a stuck simulator, because
# every testbench ends a hung run by its own cycle watchdog. top_power takes
# about 200 s alone and over 1,000 s while the other CI steps share the
# cores. The coverage build simulates several times slower, and top_3d_rate
# ran past 1,800 s there under the load of CI.
TEST_TIMEOUT ?= 1800
COVERAGE_TEST_TIMEOUT ?= 5400
COVERAGE_GOAL ?= 90

SHIPPED_LISTS ?= rtl/vx_tpc.f rtl/vx_engine.f
TESTS ?= dv/tests.txt
KNOWN_FAILURES ?= dv/known_failures.txt
RUN_TESTS = $(PYTHON) tools/run_tests.py --tests $(TESTS) --known $(KNOWN_FAILURES) \
	--out $(BUILD)/$(TEST_FOLDER) --jobs $(JOBS) --timeout $(TEST_TIMEOUT) --seed $(SEED)
TEST_FOLDER = $@
# the longest tests start first, top_power by its time in the simulator and the
# others by their processor time in the coverage build
SLOW_TESTS = top_power top_3d_rate top_random_8 top_random_9 top_short_rate top_3d_shapes top_random_1 top_random_4 \
	top_random_5 top_random_2 top_random_7 top_power_reduction top_3d_maps top_3d_loop top_random_3 \
	top_3d_mixed top_3d_framing top_3d_return_depth top_3d_erasures top_throughput_heavy top_throughput top_3d_return top_return_throughput \
	top_3d_reset top_hint_throughput top_3d_hint top_short_encoder top_3d_refused top_short_r10 \
	top_return_backpressure top_short_codes top_row_mixed top_row_maps top_3d_framing_edges top_3d_corners top_3d_encoder_mixed \
	top_3d_encoder_reset

# one coverage build per testbench, shared by its tests
# The builds run before the tests, so that the time limit of a test counts
# its simulation alone. Every C++ file is compiled on its own, because the
# grouped files of the top-level testbench were uneven and the largest held
# up its build for minutes. The model's hot code is compiled at -O1 instead
# of the default -Os, which takes a third less compile time and simulates
# at the same speed.
# The testbenches whose tests run for a few seconds are compiled without
# optimization, runtime library included. That takes half the processor
# time of their builds at -O1, and every test gives the same coverage
# counts.
VERILATOR_OBJ = $(abspath $(BUILD))/coverage-build/obj_{top}
VERILATOR_BUILD = verilator --binary --timing --assert -Wno-fatal \
	--coverage-line --coverage-user --x-assign unique --x-initial unique \
	-j $(JOBS) --output-groups 0
VERILATOR_OPTIMIZE = -MAKEFLAGS OPT_FAST=-O1
VERILATOR_NO_OPTIMIZE = -MAKEFLAGS OPT_FAST=-O0 -MAKEFLAGS OPT_GLOBAL=-O0
COVERAGE_UNOPTIMIZED = tb_engine tb_scheduler tb_apb_regs tb_control_cube tb_control_formal
VERILATOR_TEST_COMMAND = test -x $(VERILATOR_OBJ)/V{top} \
	&& $(VERILATOR_OBJ)/V{top} +verilator+rand+reset+2 +verilator+seed+{seed} \
	+verilator+coverage+file+{work}/coverage.dat {plusargs}

.PHONY: model-test model-gap model-power model-figures
.PHONY: ci lint test test-one elab coverage coverage-build coverage-tests synth formal formal-tasks mutants pnr versions
.PHONY: clean vectors regression
.PHONY: netlist-test netlist-x netlist-files

# generated test inputs, rebuilt on fixed seeds before every test run
CASES = $(BUILD)/cases
ENGINE_CASES = random_n64_p3 random_n64_p4 random_n64_p5 random_n128_p3 random_n128_p4 \
	random_n128_p5 random_n256_p3 random_n256_p4 random_n256_p5 same_correction \
	equal_reliabilities skip_mix reduced_p mixed_codes first_half reset_intake reset reset_output
VECTORS = $(CASES)/encoder_blocks.hex $(BUILD)/vectors/top/.done $(BUILD)/vectors/random/.done \
	$(patsubst %,$(CASES)/engine/%.hex,$(ENGINE_CASES))

vectors: $(VECTORS)

$(CASES)/encoder_blocks.hex: dv/encoder/encoder_vectors.py dv/model/vx_model.py
	mkdir -p $(CASES)
	$(PYTHON) $< --seed 1 --out $@

$(CASES)/engine/%.hex: dv/engine/write_engine_vectors.py dv/model/vx_model.py
	mkdir -p $(@D)
	$(PYTHON) $< --case $* --out $@ >/dev/null

# the top-level tests name this folder in their plusargs
$(BUILD)/vectors/top/.done: dv/tb/write_vectors.py dv/model/vx_model.py dv/model/figures.py dv/model/chase_float.py
	rm -rf $(@D)
	$(PYTHON) $< $(@D) --jobs $(JOBS)
	touch $@

# the registered random seeds and the encoder stall test
$(BUILD)/vectors/random/.done: dv/tb/write_random.py dv/tb/write_vectors.py dv/model/vx_model.py
	rm -rf $(@D)
	$(PYTHON) $< $(@D) --jobs $(JOBS)
	touch $@

# random regression on SEEDS seeds from FIRST_SEED, each seed a test of its own, T=random_<seed> runs one
SEEDS ?= 8
FIRST_SEED ?= 1
REGRESSION_VECTORS = $(BUILD)/vectors/regression

regression: TESTS = $(REGRESSION_VECTORS)/tests.txt
regression:
	rm -rf $(REGRESSION_VECTORS) $(BUILD)/$@
	mkdir -p $(REGRESSION_VECTORS)
	$(PYTHON) dv/tb/write_random.py $(REGRESSION_VECTORS) --seeds $(SEEDS) --first-seed $(FIRST_SEED) --tests $(TESTS) --jobs $(JOBS)
	$(RUN_TESTS) $(if $(T),--only $(T)) --command '$(SIM_TEST_COMMAND)'

# CI starts the checks that need no test inputs at once, and the tests,
# the coverage tests and the mutants once the vectors are written. Each step
# runs with its own share of JOBS, in eighths, and its output is printed
# whole when it ends. The shares add up to more than JOBS, so that no core
# stands idle while a step still has work queued.
# The coverage builds and their tests, and the proofs, are the longest
# steps, so the tests and the quick checks run at a lower priority
# (CI_NICE) and take the cores that those leave idle. A step at low priority
# loses no work, it only waits. The mutants keep the normal priority,
# because their equivalence proofs have a limit in wall-clock time. The
# tests and the mutants get three eighths each, since larger shares of
# both were seen to slow the proofs and the coverage builds more than they
# sped up their own steps.
CI_STEPS = model-test lint elab vectors coverage-build formal test coverage-tests mutants
CI_DIR = $(BUILD)/ci
CI_EIGHTHS_vectors = 4
CI_EIGHTHS_coverage-build = 6
CI_EIGHTHS_coverage-tests = 8
CI_EIGHTHS_formal = 6
CI_EIGHTHS_test = 3
CI_EIGHTHS_mutants = 3
CI_NICE = 10
CI_NICE_model-test = $(CI_NICE)
CI_NICE_lint = $(CI_NICE)
CI_NICE_elab = $(CI_NICE)
CI_NICE_test = $(CI_NICE)
ci_jobs = $(shell echo $$(( $(JOBS) * $(or $(CI_EIGHTHS_$(1)),1) / 8 > 0 ? $(JOBS) * $(or $(CI_EIGHTHS_$(1)),1) / 8 : 1 )))

# Every step gets a job slot of its own. With fewer slots than steps, steps
# at low priority that are slow to end would hold the coverage tests back.
ci:
	@rm -rf $(CI_DIR)
	@mkdir -p $(CI_DIR)
	@$(MAKE) --no-print-directory -k -j$(words $(CI_STEPS)) --output-sync=target $(addprefix ci-,$(CI_STEPS)) || true
	@passed=0; failed=0; \
	for step in $(CI_STEPS); do \
	  if [[ -f $(CI_DIR)/$$step ]]; then cat $(CI_DIR)/$$step; else echo "ci: $$step not run"; fi; \
	  if grep -qs ' passed in ' $(CI_DIR)/$$step; then passed=$$((passed + 1)); else failed=$$((failed + 1)); fi; \
	done; \
	echo "$$passed passed, $$failed failed"; \
	[[ $$failed -eq 0 ]]

ci-test ci-coverage-tests ci-mutants: ci-vectors
ci-coverage-tests: ci-coverage-build

# The second line of the times builtin holds the processor time of the step's
# processes. It is written to a file, because in a pipe it would run in a
# subshell of its own and count nothing.
ci-%:
	@echo "ci: $* started on $(call ci_jobs,$*) of $(JOBS) jobs$(if $(CI_NICE_$*), at niceness $(CI_NICE_$*))"
	@mkdir -p $(CI_DIR); start=$$(date +%s); status=passed; \
	nice -n $(or $(CI_NICE_$*),0) $(MAKE) --no-print-directory $* JOBS=$(call ci_jobs,$*) || status=FAILED; \
	times >$(CI_DIR)/$*.times; \
	cpu=$$(awk 'NR == 2 { for (i = 1; i <= 2; i++) { split($$i, part, /[ms]/); total += part[1] * 60 + part[2] } \
	  printf "%.0f", total }' $(CI_DIR)/$*.times); \
	echo "ci: $* $$status in $$(( $$(date +%s) - start )) s, $$cpu s of processor time" | tee $(CI_DIR)/$*; \
	[[ $$status == passed ]]

# model self-test and the model's figures, which run outside CI
model-test:
	$(PYTHON) dv/model/test_model.py

model-gap model-power: model-%:
	mkdir -p $(BUILD)/model-figures
	$(PYTHON) dv/model/figures.py $* --out $(BUILD)/model-figures 2>&1 | tee $(BUILD)/model-figures/$*.log

model-figures: model-gap model-power

lint:
	@failed=0; \
	for list in $(SHIPPED_LISTS); do \
	  top=$$(basename $$list .f); \
	  if [[ ! -f $$list ]]; then echo "lint: $$list does not exist" >&2; failed=1; continue; fi; \
	  echo "lint: $$top"; \
	  verilator --lint-only -Wall --quiet-stats --top-module $$top rtl/lint.vlt -f $$list -f rtl/macros.f || failed=1; \
	  slang -Werror --quiet --top $$top -f $$list -f rtl/macros.f || failed=1; \
	done; \
	exit $$failed

test: vectors
	$(RUN_TESTS) --first $(SLOW_TESTS) --command '$(SIM_TEST_COMMAND)'

test-one: vectors
	@if [[ -z "$(T)" ]]; then echo "test-one: give the test as T=<name>" >&2; exit 1; fi
	$(RUN_TESTS) --only $(T) --command '$(SIM_TEST_COMMAND)'

elab:
	@if [[ ! -f $(ELAB_LIST) ]]; then echo "elab: $(ELAB_LIST) does not exist" >&2; exit 1; fi
	mkdir -p $(BUILD)/elab
	$(ELAB_COMMAND) 2>&1 | tee $(BUILD)/elab/elab.log

# tests left out of the coverage run, each with its reason
COVERAGE_SKIPPED ?= dv/coverage_skipped_tests.txt

coverage: vectors coverage-build
	@$(MAKE) --no-print-directory coverage-tests

# the top-level testbench is built first, and the others one at a time beside it
coverage-build:
	rm -rf $(BUILD)/coverage-build
	mkdir -p $(BUILD)/coverage-build
	awk 'NR == FNR { if ($$1 !~ /^#/ && NF > 1) skip[$$1] = 1; next } \
	  $$1 !~ /^#/ && NF >= 3 && !($$1 in skip) { print ($$3 == "tb_tpc" ? 0 : 1), $$2, $$3 }' \
	  $(COVERAGE_SKIPPED) dv/tests.txt | sort -u | cut -d' ' -f2- | xargs -P 2 -L 1 bash -c 'obj=$(abspath $(BUILD))/coverage-build/obj_$$1; \
	    options="$(VERILATOR_OPTIMIZE)"; \
	    [[ " $(COVERAGE_UNOPTIMIZED) " != *" $$1 "* ]] || options="$(VERILATOR_NO_OPTIMIZE)"; \
	    $(VERILATOR_BUILD) $$options --Mdir $$obj -f $$0 --top-module $$1 >$$obj.log 2>&1 \
	    || { echo "coverage: build of $$1 failed, see $$obj.log" >&2; exit 255; }'

coverage-tests: TESTS = $(BUILD)/coverage/tests.txt
coverage-tests: TEST_FOLDER = coverage
coverage-tests: TEST_TIMEOUT = $(COVERAGE_TEST_TIMEOUT)
coverage-tests:
	rm -rf $(BUILD)/coverage
	mkdir -p $(BUILD)/coverage
	awk 'NR == FNR { if ($$1 !~ /^#/ && NF > 1) skip[$$1] = 1; next } !($$1 in skip)' \
	  $(COVERAGE_SKIPPED) dv/tests.txt >$(TESTS)
	$(RUN_TESTS) --first $(SLOW_TESTS) --command '$(VERILATOR_TEST_COMMAND)'
	verilator_coverage --write $(BUILD)/coverage/merged.dat $(BUILD)/coverage/*/coverage.dat
	$(PYTHON) dv/coverage_summary.py --goal $(COVERAGE_GOAL) \
	  --exclusions dv/coverage_exclusions.txt $(BUILD)/coverage/merged.dat

SYNTH_DIR = $(BUILD)/syn/$(SYNTH_TOP)

synth:
	@if [[ ! -f $(SYNTH_LIST) ]]; then echo "synth: $(SYNTH_LIST) does not exist" >&2; exit 1; fi
	@if [[ -z "$(SYNTH_CELL_LIBS)" ]]; then echo "synth: no cell library found, is FLOW_HOME set?" >&2; exit 1; fi
	rm -rf $(SYNTH_DIR)
	mkdir -p $(SYNTH_DIR)
	@set +e; \
	$(call SYNTH_COMMAND,$(SYNTH_TOP),$(SYNTH_LIST),$(SYNTH_DIR),$(SYNTH_KEEP)) >$(SYNTH_DIR)/synth.log 2>&1; \
	status=$$?; \
	set -e; \
	$(call SYNTH_RESULT_LINES,$(SYNTH_DIR)/synth.log); \
	if [[ ! -f $(SYNTH_DIR)/summary.txt ]]; then echo "synth: no summary, see $(SYNTH_DIR)/synth.log" >&2; exit 1; fi; \
	cat $(SYNTH_DIR)/summary.txt; \
	if [[ $$status -ne 0 ]]; then echo "synth: failed, see $(SYNTH_DIR)" >&2; exit $$status; fi; \
	if ! $(call SYNTH_TIMING_CHECK,$(SYNTH_DIR)/synth.log); then \
	  echo "synth: negative setup slack by the layout estimate, the clock is not met" >&2; exit 1; \
	fi; \
	if [[ "$(SYNTH_KEEP)" != none ]]; then \
	  worst=$$(sed -n 's/^worst slack between units: \(-\{0,1\}[0-9.]*\) ps$$/\1/p' $(SYNTH_DIR)/summary.txt); \
	  if [[ -z "$$worst" ]]; then echo "synth: no paths across unit boundaries were found" >&2; exit 1; fi; \
	  allowance=$$(sed -n 's/^set wire_allowance \([0-9]*\)$$/\1/p' syn/vx_tpc.sdc); \
	  if [[ -z "$$allowance" ]]; then echo "synth: no wire allowance in syn/vx_tpc.sdc" >&2; exit 1; fi; \
	  if awk -v slack="$$worst" -v allowance="$$allowance" 'BEGIN { exit !(slack < allowance) }'; then \
	    echo "synth: a path between units keeps $$worst ps, less than the wire allowance of $$allowance ps" >&2; exit 1; \
	  fi; \
	fi

# simulation of the synthesized netlist, four-state from unknown values
NETLIST = $(BUILD)/syn/vx_tpc/vx_tpc.v
NETLIST_DIR = $(BUILD)/netlist
NETLIST_TESTS ?= dv/netlist/tests.txt
NETLIST_TIMEOUT ?= 7200
# the platform's own models cover the clock gate cell
NETLIST_MACRO_MODELS = $(filter-out %_ASAP7_75t_R.sv,$(MACRO_MODELS))

# The netlist's top is renamed, so that dv/netlist/vx_tpc.sv can stand in
# its place and give the testbench the engine ports that it watches.
netlist-files:
	@if [[ ! -f $(NETLIST) ]]; then echo "netlist: $(NETLIST) does not exist, run make synth" >&2; exit 1; fi
	@if [[ -z "$(strip $(NETLIST_CELL_MODELS))" ]]; then echo "netlist: no cell models found, is FLOW_HOME set?" >&2; exit 1; fi
	@newer=$$(find $$(grep -v '^-' rtl/vx_tpc.f) -newer $(NETLIST)); \
	if [[ -n "$$newer" ]]; then echo "netlist: older than $$newer, run make synth" >&2; exit 1; fi
	mkdir -p $(NETLIST_DIR)
	sed -E 's/^module vx_tpc *\(/module vx_tpc_gates (/' $(NETLIST) >$(NETLIST_DIR)/vx_tpc_gates.v
	@if [[ $$(grep -c '^module vx_tpc_gates ' $(NETLIST_DIR)/vx_tpc_gates.v) -ne 1 ]]; then \
	  echo "netlist: no single top module vx_tpc in $(NETLIST)" >&2; exit 1; \
	fi
	printf '%s\n' $(NETLIST_CELL_MODELS) $(abspath $(NETLIST_MACRO_MODELS) $(NETLIST_DIR)/vx_tpc_gates.v) \
	  >$(NETLIST_DIR)/gates.f

# the netlist runs one test of each path that the top-level tests reach
netlist-test: NETLIST_CASES = top_smoke top_hint_positions top_return_r9 top_return_short top_encoder_framing top_3d_clean
netlist-x: NETLIST_CASES = netlist_x
netlist-test: vectors

netlist-test netlist-x: netlist-files
	@rm -rf $(BUILD)/$@ $(BUILD)/$@.log
	@failed=0; \
	for case in $(NETLIST_CASES); do \
	  set +e; \
	  $(PYTHON) tools/run_tests.py --tests $(NETLIST_TESTS) --known $(KNOWN_FAILURES) --only $$case \
	    --out $(BUILD)/$@/$$case --jobs 1 --timeout $(NETLIST_TIMEOUT) --seed $(SEED) \
	    --command '$(NETLIST_SIM_COMMAND)' 2>&1 | tee -a $(BUILD)/$@.log; \
	  status=$${PIPESTATUS[0]}; \
	  set -e; \
	  if [[ $$status -eq 0 ]] && grep -q "^PASS  $$case " $(BUILD)/$@.log; then \
	    echo "$@: $$case passed on the synthesized netlist"; \
	  else \
	    grep -q "^KNOWN $$case:" $(BUILD)/$@.log && known=", listed in $(KNOWN_FAILURES)" || known=""; \
	    echo "$@: $$case FAILED on the synthesized netlist$$known, see $(BUILD)/$@/$$case" >&2; \
	    failed=1; \
	  fi; \
	done; \
	exit $$failed

# units taken through layout, each with its own file list rtl/<unit>.f, longest first
PNR_UNITS = vx_engine vx_soft_array vx_convergence_ctrl vx_input_formatter \
	vx_iteration_scheduler vx_product_encoder vx_output_unit vx_return_unit vx_apb_regs vx_job_queue
PNR_BLOCKS ?= $(PNR_UNITS)
PNR_DIR = $(abspath $(BUILD))/syn/pnr
# layouts run at once, and cores given to each
PNR_PARALLEL ?= 1
PNR_CORES ?= 2

pnr:
	@if [[ -z "$(SYNTH_CELL_LIBS)" ]]; then echo "pnr: no cell library found, is FLOW_HOME set?" >&2; exit 1; fi
	@if [[ -z "$(strip $(PNR_BLOCKS))" ]]; then echo "pnr: PNR_BLOCKS names no unit" >&2; exit 1; fi
	@$(MAKE) --no-print-directory -k -j$(PNR_PARALLEL) $(addprefix pnr-,$(PNR_BLOCKS)) || true
	@failed=0; \
	printf '%-24s %13s %9s %8s %6s %9s %8s %9s %8s %9s %5s %-11s %7s\n' unit "die um" cells flops macros \
	  "setup WC" "hold WC" "setup BC" "hold BC" unrouted drc equivalence minutes; \
	for block in $(PNR_BLOCKS); do \
	  result=$(PNR_DIR)/$$block/result.txt; \
	  if [[ ! -f $$result ]]; then echo "$$block: no result" >&2; failed=1; continue; fi; \
	  awk -v unit=$$block 'function get(key) { return (key in field) ? field[key] : "-" } \
	    { value = $$NF; $$NF = ""; sub(/ +$$/, ""); field[$$0] = value } \
	    END { printf "%-24s %13s %9s %8s %6s %9s %8s %9s %8s %9s %5s %-11s %7s\n", unit, get("die size"), get("cells"), \
	      get("flip-flops"), get("macros"), get("setup slack WC"), get("hold slack WC"), \
	      get("setup slack BC"), get("hold slack BC"), get("unrouted nets"), \
	      get("router drc violations"), get("equivalence"), get("minutes") }' $$result; \
	  grep -qx 'unit result: pass' $$result || failed=1; \
	done; \
	exit $$failed

pnr-%:
	@work=$(PNR_DIR)/$*; \
	list=rtl/$*.f; \
	rm -rf $$work; \
	mkdir -p $$work/synth $$work/equiv/inputs; \
	result=$$work/result.txt; \
	started=$$(date +%s); \
	finish() { \
	  echo "minutes $$(( ($$(date +%s) - started + 30) / 60 ))" >>$$result; \
	  echo "unit result: $$1" >>$$result; \
	  echo "pnr: $* $$1"; \
	  [[ $$1 == pass ]]; \
	}; \
	if [[ ! -f $$list ]]; then echo "pnr: $$list does not exist" >&2; finish fail; exit 1; fi; \
	echo "pnr: $* synthesis"; \
	if ! $(call SYNTH_COMMAND,$*,$$list,$$work/synth,none) >$$work/synth/synth.log 2>&1; then \
	  echo "pnr: $* synthesis failed, see $$work/synth/synth.log" >&2; finish fail; exit 1; \
	fi; \
	echo "pnr: $* layout"; \
	if ! ( cd $$work && MAKEFLAGS= $(PNR_COMMAND) DESIGN_NAME=$* NUM_CORES=$(PNR_CORES) \
	    SYNTH_NETLIST_FILES=$$work/synth/$*.v finish ) >$$work/layout.log 2>&1; then \
	  echo "pnr: $* layout failed, see $$work/layout.log" >&2; finish fail; exit 1; \
	fi; \
	checks=$$work/reports/asap7/$*/base/layout_checks.txt; \
	if [[ ! -f $$checks ]]; then echo "pnr: $* has no layout checks" >&2; finish fail; exit 1; fi; \
	cp $$checks $$result; \
	status=pass; \
	grep -qx 'result: pass' $$checks || status=fail; \
	echo "pnr: $* equivalence"; \
	cp $$work/results/asap7/$*/base/6_final.v $$work/equiv/inputs/routed.v; \
	cp -r $$work/synth/stages $$work/equiv/inputs/stages; \
	$(call EQUIV_JOB,$*) >$$work/equiv/job.yaml; \
	if $(call EQUIV_REF_COMMAND,$*,$$list,$$work/equiv/inputs) >$$work/equiv/reference.log 2>&1 \
	    && ( cd $$work/equiv && $(EQUIV_COMMAND) ) >$$work/equiv/equiv.log 2>&1; then \
	  echo "equivalence proved" >>$$result; \
	else \
	  echo "equivalence failed" >>$$result; \
	  echo "pnr: $* equivalence not proved, see $$work/equiv" >&2; \
	  status=fail; \
	fi; \
	finish $$status

# proofs: each line is <folder under dv/formal> <sby file> <task>, by the
# process time of the task in its folder's README, longest first
FORMAL_TASKS = $(foreach task,completion completion_run success cube_columns_40_48_32 cube_columns_32_32_32 \
	cube_columns_48_32_40 ring cube_rows_40_48_32 cube_depth_40_48_32 cube_rows_32_32_32 cube_depth_32_32_32 success_3d,\
	control control.sby $(task))
FORMAL_TASKS += $(foreach task,map_depth map map_column count_256_256 count_32_64_32 once_depth count_40_40_32 \
	count_40_32_32 count_128_256 count_32_40_32 count_256_128 count_136_248 once count_248_88 count_128_128 \
	count_256_64 once_column beat count_120_72 count_64_256 count_64_128 count_128_64 count_40_56 count_64_64,\
	array array.sby $(task))
FORMAL_TASKS += control control.sby enable

# every task of the sby files below dv/formal is listed above, and no other
formal-tasks:
	@listed=$$(printf '%s\n' $(FORMAL_TASKS) | paste -d' ' - - - | awk '{ print $$1 "/" $$2, $$3 }' | sort); \
	declared=$$(for sby in $(patsubst dv/formal/%,%,$(wildcard dv/formal/*/*.sby)); do \
	  awk -v sby=$$sby '/^\[/ { tasks = ($$0 == "[tasks]"); next } tasks && NF && $$1 !~ /^#/ { print sby, $$1 }' \
	    dv/formal/$$sby; \
	done | sort); \
	missing=$$(comm -13 <(echo "$$listed") <(echo "$$declared")); \
	unknown=$$(comm -23 <(echo "$$listed") <(echo "$$declared")); \
	[[ -z "$$missing" ]] || echo "$$missing" | sed 's/^/formal: not in FORMAL_TASKS: /' >&2; \
	[[ -z "$$unknown" ]] || echo "$$unknown" | sed 's/^/formal: no such task: /' >&2; \
	[[ -n "$$declared" && -z "$$missing$$unknown" ]]

formal: formal-tasks
	rm -rf $(BUILD)/formal
	mkdir -p $(BUILD)/formal
	@printf '%s\n' $(FORMAL_TASKS) | paste -d' ' - - - | \
	  xargs -P $(JOBS) -L 1 bash -c 'work=$(abspath $(BUILD))/formal/$$0_$$2; \
	    (cd dv/formal/$$0 && sby -f -d $$work $$1 $$2 >/dev/null 2>&1) || true; \
	    status=$$(cat $$work/status 2>/dev/null || true); status=$${status%% *}; \
	    echo "formal: $$0 $$2 $${status:-NO_RESULT}" | tee $$work.result'
	@total=$(words $(FORMAL_TASKS)); total=$$((total / 3)); \
	passed=$$(grep -ls ' PASS$$' $(BUILD)/formal/*.result | wc -l); \
	echo "$$passed passed, $$((total - passed)) failed"; \
	[[ $$total -gt 0 && $$passed -eq $$total ]]

mutants: vectors
	$(PYTHON) dv/mutants/mutants.py run --jobs $(JOBS) --first $(SLOW_TESTS)

versions:
	@$(TOOL_VERSIONS); verilator --version; slang --version; yosys -V; sby --version

clean:
	rm -rf $(addprefix $(BUILD)/,ci test test-one coverage coverage-build elab syn formal mutants regression \
	  vectors/regression)
