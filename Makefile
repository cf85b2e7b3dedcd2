SHELL := bash
.SHELLFLAGS := -eu -o pipefail -c
.DEFAULT_GOAL := all

BUILDS := small large
PYTHON ?= $(if $(wildcard .venv/bin/python),.venv/bin/python,python3)
JOBS ?= $(shell nproc)
PYTEST_ARGS ?= -n $(JOBS) -m "not slow"
SLOW_ARGS ?= -n $(JOBS) -m slow
ICARUS_ARGS ?= -n 2
TEST_DIRS ?= dv/tests
COVERAGE ?= 0
# a command-line COVERAGE would otherwise reach the simulators' environment, where cocotb reads it
unexport COVERAGE
COVERAGE_WAIVERS ?= 0
FORMAL_ARGS ?=
BUILD_DIR ?= build
export ICU_BUILD_DIR ?= $(abspath $(BUILD_DIR))
export TMPDIR ?= /tmp
export ICU_INIT_SEED ?= 1

# pytest's exit code 5 means that nothing matched the selection, which fails like any other
no_test = { status=$$?; [ $$status -ne 5 ] || echo "test: FAIL (pytest collected no test)" >&2; exit $$status; }

# sources and -G parameters of one build, taken from its file list and from BUILD_PARAMS of the simulation runner
sources = $(addprefix rtl/,$(filter %.v,$(shell cat rtl/icu_$(1).f)))
params = $(shell $(PYTHON) -c 'import ast, sys; \
  tree = ast.parse(open("dv/tests/icu_sim.py").read()); \
  table = next(ast.literal_eval(n.value) for n in tree.body if isinstance(n, ast.Assign) and \
    getattr(n.targets[0], "id", "") == "BUILD_PARAMS"); \
  print(" ".join(f"-G{k}={v}" for k, v in table[sys.argv[1]].items()))' $(1))

# every RTL file of both builds and the headers, which Verible reads one at a time without parameters
lint_sources = $(sort $(foreach build,$(BUILDS),$(call sources,$(build))) $(wildcard rtl/*.vh))

.PHONY: all lint test test-slow test-icarus elab coverage coverage-report formal mutants synth gate pnr psnr clean \
  tools-lint tools-elab tools-test tools-icarus

all: lint test elab

tools-lint:
	@for tool in verilator slang verible-verilog-lint; do \
	  command -v $$tool >/dev/null || { echo "lint: $$tool not found" >&2; exit 1; }; \
	done

tools-elab:
	@command -v yosys >/dev/null || { echo "elab: yosys not found" >&2; exit 1; }

tools-test:
	@$(PYTHON) -c 'import cocotb, cocotbext.axi, cocotbext.apb, pytest, xdist, numpy' \
	  || { echo "test: the Python test packages are missing for $(PYTHON)" >&2; exit 1; }
	@command -v verilator >/dev/null || { echo "test: verilator not found" >&2; exit 1; }

lint: tools-lint
	@for build in $(BUILDS); do \
	  test -f rtl/icu_$$build.f || { echo "lint $$build: FAIL (rtl/icu_$$build.f missing)" >&2; exit 1; }; \
	  params="$$($(MAKE) -s --no-print-directory params-$$build)"; \
	  files="$$($(MAKE) -s --no-print-directory sources-$$build)"; \
	  echo "lint $$build: verilator -Wall $$params"; \
	  verilator --lint-only -Wall -Irtl --top-module icu_top $$params dv/lint/verilator.vlt $$files \
	    || { echo "lint $$build: FAIL (verilator)" >&2; exit 1; }; \
	  echo "lint $$build: slang"; \
	  slang -q -Werror -Irtl --top icu_top $$params $$files || { echo "lint $$build: FAIL (slang)" >&2; exit 1; }; \
	  echo "lint $$build: PASS"; \
	done
	@echo "lint rtl: verible-verilog-lint"; \
	status=0; report="$$(verible-verilog-lint --rules_config dv/lint/verible.rules $(lint_sources) 2>&1)" || status=$$?; \
	if [ $$status -ne 0 ] || [ -n "$$report" ]; then echo "$$report"; echo "lint rtl: FAIL (verible)" >&2; exit 1; fi; \
	echo "lint rtl: PASS"

# COVERAGE=1 builds every simulation with line, branch and cover-point coverage
test: tools-test
ifeq ($(COVERAGE),1)
	rm -rf $(ICU_BUILD_DIR)/coverage
endif
	@ICU_COVERAGE=$(COVERAGE) $(PYTHON) -m pytest $(PYTEST_ARGS) -rfExX $(TEST_DIRS) || $(no_test)

test-slow: tools-test
	@$(PYTHON) -m pytest $(SLOW_ARGS) -rfExX dv/tests || $(no_test)

tools-icarus:
	@$(PYTHON) -c 'import cocotb, cocotbext.axi, cocotbext.apb, pytest, xdist, numpy' \
	  || { echo "test-icarus: the Python test packages are missing for $(PYTHON)" >&2; exit 1; }
	@for tool in iverilog vvp; do command -v $$tool >/dev/null || { echo "test-icarus: $$tool not found" >&2; exit 1; }; done

# the top-level cases marked icarus, on Icarus Verilog without the bound checkers; CI does not run them
test-icarus: tools-icarus
	@$(PYTHON) -m pytest $(ICARUS_ARGS) --icarus -rfExX dv/tests/top || $(no_test)

elab: tools-elab
	@status=0; \
	for build in $(BUILDS); do \
	  if [ ! -f rtl/icu_$$build.f ]; then echo "elab $$build: FAIL (rtl/icu_$$build.f missing)"; status=1; continue; fi; \
	  log=$(ICU_BUILD_DIR)/elab_$$build.log; mkdir -p $(ICU_BUILD_DIR); \
	  if ICU_ELAB_PARAMS="$$($(MAKE) -s --no-print-directory params-$$build)" \
	     ICU_ELAB_FILES="$$($(MAKE) -s --no-print-directory sources-$$build)" \
	     yosys -q -l $$log -c syn/elab.tcl >/dev/null 2>&1; then \
	    echo "elab $$build: PASS"; \
	  else \
	    echo "elab $$build: FAIL (see $$log)"; grep -E "^(ERROR|Warning):" $$log | sed -E 's/ \[[0-9]+\]:?$$//' | sort | uniq -c | sort -rn | sed -n 1,20p; \
	    status=1; \
	  fi; \
	done; exit $$status

params-%:
	@echo $(call params,$*)

sources-%:
	@echo $(call sources,$*)

formal:
	$(PYTHON) dv/formal/run.py $(FORMAL_ARGS)

COVERAGE_REPORT = $(PYTHON) dv/coverage/report.py $(if $(filter 1,$(COVERAGE_WAIVERS)),--waivers)

# when test has run with COVERAGE=1 in the same make, coverage only merges and reports
coverage: tools-test
	@status=0; \
	if [ "$(COVERAGE)" != 1 ] || [ -z "$(filter test,$(MAKECMDGOALS))" ]; then \
	  $(MAKE) --no-print-directory test COVERAGE=1 || status=1; \
	fi; \
	verdict=0; $(COVERAGE_REPORT) || verdict=1; \
	if [ $$verdict -ne 0 ] && [ "$(COVERAGE_ADVISORY)" = 1 ]; then \
	  echo "coverage: FAIL, reported only because COVERAGE_ADVISORY=1"; \
	elif [ $$verdict -ne 0 ]; then status=1; fi; \
	exit $$status

# the data of a test run that had COVERAGE=1, merged and judged without running anything again
coverage-report: tools-test
	@$(COVERAGE_REPORT)

psnr:
	@status=0; for bits in 12 16; do $(PYTHON) dv/model/psnr_report.py --bits $$bits || status=1; done; exit $$status

# Units of the small build laid out whole, smallest first, then the RAM stores
PNR_UNITS ?= icu_regs icu_quality icu_sample_pack icu_job_queue icu_assembler icu_read_dma icu_scheduler \
  icu_tree_writer icu_write_dma icu_coef_store icu_recon_store

# The decoder front end, the encoder lane and both transforms are past 40,000 cells, so each is laid out as
# one sub-block or at fewer columns, with these parameters in place of the small build's own. About 60,000
# cells take 18 GB in layout, so the whole top is not laid out.
PNR_REDUCED ?= icu_inv_col icu_enc_lane icu_fwd_col icu_dec_summary_kind
PNR_PARAMS_icu_enc_lane := MAX_COLUMNS=128
PNR_PARAMS_icu_fwd_col := FIRST_LEVEL=1 LAST_LEVEL=1 NODE_BITS=25 COEF_BITS=18
PNR_PARAMS_icu_inv_col := NODE_BITS=27 FIRST_LEVEL=1 CONTEXTS=1 CONTEXT_BITS=1 KIND_BITS=11 BYPASS=0
PNR_PARAMS_icu_dec_summary_kind := CHUNKS=32 CHUNK_BITS=5 ROW_BITS=64 GROUPS=3 INIT=0 CLEARS=1 DEPTH=12 SPARE=10 \
  AHEAD=2

synth:
	@for tool in yosys openroad; do command -v $$tool >/dev/null || { echo "synth: $$tool not found" >&2; exit 1; }; done
	@test -n "$${FLOW_HOME:-}" || { echo "synth: FLOW_HOME is not set" >&2; exit 1; }
	@status=0; for build in $(BUILDS); do syn/run.sh design $$build || status=1; done; exit $$status

# the synthesized top of GATE_BUILD, from syn/run.sh design, on the ASAP7 cell models in Icarus: the forward
# transform's unit netlist alone, the reset check from X and one top-level job (GATE_SIMULATOR=verilator runs
# the job from a random state)
GATE_BUILD ?= small
GATE_NETLIST ?= $(ICU_BUILD_DIR)/syn/netlists/$(GATE_BUILD)/linked
GATE_SIMULATOR ?= icarus
# The forward transform check and the job start with every flip-flop at 0. From X, a counter bit of the forward
# engine stayed X through reset, because its mapped reset logic reads the bit both directly and inverted and the
# cell models then give X where the function is 0. The reset check still starts from X.
GATE_START ?= zero
GATE_ARGS ?= --watchdog 20000

gate: tools-test
	@for tool in iverilog vvp; do command -v $$tool >/dev/null || { echo "gate: $$tool not found" >&2; exit 1; }; done
	@test -n "$${FLOW_HOME:-}" || { echo "gate: FLOW_HOME is not set" >&2; exit 1; }
	@$(PYTHON) dv/gate/run.py --build $(GATE_BUILD) --netlist $(GATE_NETLIST) --simulator $(GATE_SIMULATOR) \
	  --start $(GATE_START) $(GATE_ARGS)

pnr:
	@for tool in yosys openroad; do command -v $$tool >/dev/null || { echo "pnr: $$tool not found" >&2; exit 1; }; done
	@test -n "$${FLOW_HOME:-}" || { echo "pnr: FLOW_HOME is not set" >&2; exit 1; }
	@status=0; for unit in $(PNR_UNITS); do syn/run.sh pnr $$unit small || status=1; done; \
	$(foreach unit,$(PNR_REDUCED),syn/run.sh pnr $(unit) small $(PNR_PARAMS_$(unit)) || status=1;) \
	python3 syn/report.py --layout $(foreach unit,$(PNR_UNITS),$(unit)=$(ICU_BUILD_DIR)/syn/reports/asap7/$(unit)/small/figures.json) \
	  $(foreach unit,$(PNR_REDUCED),$(unit)=$(ICU_BUILD_DIR)/syn/reports/asap7/$(unit)/small_reduced/figures.json) \
	  || status=1; exit $$status

MUTANT_ARGS ?=

mutants:
	$(PYTHON) dv/mutants/run.py $(MUTANT_ARGS)

clean:
	rm -rf $(BUILD_DIR)
