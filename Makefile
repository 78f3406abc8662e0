include tools/tools.mk

SHELL := bash
.SHELLFLAGS := -eu -o pipefail -c
.DELETE_ON_ERROR:

PYTHON ?= python3
BUILD ?= build
JOBS ?= $(shell nproc)
SEED ?= 1
TEST_TIMEOUT ?= 600
COVERAGE_GOAL ?= 90

SHIPPED_LISTS ?= rtl/vx_tpc.f rtl/vx_engine.f
TESTS ?= dv/tests.txt
KNOWN_FAILURES ?= dv/known_failures.txt
RUN_TESTS = $(PYTHON) tools/run_tests.py --tests $(TESTS) --known $(KNOWN_FAILURES) \
	--out $(BUILD)/$@ --jobs $(JOBS) --timeout $(TEST_TIMEOUT) --seed $(SEED)

VERILATOR_TEST_COMMAND = verilator --binary --timing --assert -Wno-fatal \
	--coverage-line --coverage-user --x-assign unique --x-initial unique \
	-j 1 --Mdir {work}/obj -f {list} --top-module {top} >{work}/build.log \
	&& {work}/obj/V{top} +verilator+rand+reset+2 +verilator+seed+{seed} \
	+verilator+coverage+file+{work}/coverage.dat {plusargs}

.PHONY: ci lint test test-one elab coverage synth formal mutants pnr versions clean vectors

# generated test inputs, rebuilt on fixed seeds before every test run
CASES = $(BUILD)/cases
VECTORS = $(CASES)/encoder_blocks.hex

vectors: $(VECTORS)

$(CASES)/encoder_blocks.hex: dv/encoder/encoder_vectors.py
	mkdir -p $(CASES)
	$(PYTHON) $< --seed 1 --out $@

ci: lint test elab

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
	$(RUN_TESTS) --command '$(SIM_TEST_COMMAND)'

test-one: vectors
	@if [[ -z "$(T)" ]]; then echo "test-one: give the test as T=<name>" >&2; exit 1; fi
	$(RUN_TESTS) --only $(T) --command '$(SIM_TEST_COMMAND)'

elab:
	@if [[ ! -f $(ELAB_LIST) ]]; then echo "elab: $(ELAB_LIST) does not exist" >&2; exit 1; fi
	mkdir -p $(BUILD)/elab
	$(ELAB_COMMAND) 2>&1 | tee $(BUILD)/elab/elab.log

coverage: vectors
	rm -rf $(BUILD)/coverage
	$(RUN_TESTS) --command '$(VERILATOR_TEST_COMMAND)'
	verilator_coverage --write $(BUILD)/coverage/merged.dat $(BUILD)/coverage/*/coverage.dat
	$(PYTHON) dv/coverage_summary.py --goal $(COVERAGE_GOAL) \
	  --exclusions dv/coverage_exclusions.txt $(BUILD)/coverage/merged.dat

synth:
	@if [[ ! -f $(SYNTH_LIST) ]]; then echo "synth: $(SYNTH_LIST) does not exist" >&2; exit 1; fi
	@if [[ -z "$(SYNTH_CELL_LIBS)" ]]; then echo "synth: no cell library found, is FLOW_HOME set?" >&2; exit 1; fi
	mkdir -p $(BUILD)/synth
	$(SYNTH_COMMAND) 2>&1 | tee $(SYNTH_LOG)
	@$(SYNTH_TIMING_CHECK) || { echo "synth: the clock is not met" >&2; exit 1; }

formal mutants pnr:
	@echo "$@: not set up yet" >&2; exit 1

versions:
	@$(TOOL_VERSIONS); verilator --version; slang --version; yosys -V; sby --version

clean:
	rm -rf $(addprefix $(BUILD)/,test test-one coverage elab synth)
