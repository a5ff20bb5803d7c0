# Konya-LBIST build and test targets

SHELL := /bin/bash
export TMPDIR := /tmp

BUILD := build
# Run a command in one of the CPU slots that the CI targets share
SLOT := python3 scripts/job_slots.py --
RTL_F := rtl/kl_rtl.f
MODELS_F := dv/models.f
ASAP7_VERILOG := $(FLOW_HOME)/platforms/asap7/verilog
VERILATOR_LINT := verilator --lint-only -Wall -Irtl --top-module kl_top rtl/kl_lint.vlt
MBIST_RTL_F := rtl/kl_mbist_rtl.f
MBIST_MODELS_F := dv/mbist/lint_models.f
MBIST_MACROS := syn/fakeram7_shells.sv $(ASAP7_VERILOG)/fakeram7_64x256.sv
MBIST_LINT := verilator --lint-only -Wall -Irtl --top-module kl_mbist_top rtl/kl_lint.vlt
SSN_RTL_F := rtl/kl_ssn_rtl.f
SSN_LINT := verilator --lint-only -Wall -Irtl --top-module kl_ssn_top rtl/kl_lint.vlt

.PHONY: all ci lint test coverage elab formal synth synth-lbist synth-mbist synth-ssn pnr pnr-lbist \
  pnr-mbist pnr-ssn gls gls-mbist gls-ssn grade model mutants mutants-ci tables format format-check \
  clean

all: lint test elab

# Per-landing CI
# The five targets start together and share one CPU slot per usable core
# (scripts/job_slots.py), so a job waits for a free core instead of
# stretching the wall-clock limits of the others. Coverage then reads the
# data that the regression left. Every target runs even when an earlier one
# fails, so one CI run reports on all of them.
CI_PARALLEL := lint elab formal mutants-ci test

ci:
	@echo "ci: $(CI_PARALLEL) side by side on $$(nproc) cores"
	@status=0; \
	$(MAKE) --no-print-directory -k -j $(words $(CI_PARALLEL)) $(addprefix timed-,$(CI_PARALLEL)) || status=1; \
	$(MAKE) --no-print-directory timed-coverage || status=1; \
	if [ $$status -eq 0 ]; then echo "ci: passed"; else echo "ci: FAILED"; fi; \
	exit $$status

# Run one target and print its wall time
timed-%:
	@start=$$(date +%s); status=0; $(MAKE) --no-print-directory $* || status=$$?; \
	echo "ci: $* $$( [ $$status -eq 0 ] && echo passed || echo FAILED ) in $$(( $$(date +%s) - start )) s"; \
	exit $$status

# Regenerate the constant tables
tables:
	python3 scripts/gen_tables.py

# Lint the simulation build and the ASAP7 build
lint:
	@echo "lint: verilator -Wall, simulation build"
	$(SLOT) $(VERILATOR_LINT) -f $(RTL_F) -f $(MODELS_F)
	@echo "lint: verilator -Wall, ASAP7 build"
	$(SLOT) $(VERILATOR_LINT) -DKL_ASAP7 -f $(RTL_F) syn/lint_cells.sv $(ASAP7_VERILOG)/fakeram7_128x64.sv $(ASAP7_VERILOG)/fakeram7_64x256.sv
	@echo "lint: slang, simulation build"
	$(SLOT) slang -Irtl --top kl_top -f $(RTL_F) -f $(MODELS_F)
	@echo "lint: slang, ASAP7 build"
	$(SLOT) slang -Irtl --top kl_top -DKL_ASAP7 -f $(RTL_F) syn/lint_cells.sv $(ASAP7_VERILOG)/fakeram7_128x64.sv $(ASAP7_VERILOG)/fakeram7_64x256.sv
	@echo "lint: verilator -Wall, memory BIST simulation build"
	$(SLOT) $(MBIST_LINT) -f $(MBIST_RTL_F) -f $(MBIST_MODELS_F)
	@echo "lint: verilator -Wall, memory BIST ASAP7 build"
	$(SLOT) $(MBIST_LINT) -DKL_ASAP7 -f $(MBIST_RTL_F) syn/lint_cells.sv $(MBIST_MACROS)
	@echo "lint: slang, memory BIST simulation build"
	$(SLOT) slang -Irtl --top kl_mbist_top -f $(MBIST_RTL_F) -f $(MBIST_MODELS_F)
	@echo "lint: slang, memory BIST ASAP7 build"
	$(SLOT) slang -Irtl --top kl_mbist_top -DKL_ASAP7 -f $(MBIST_RTL_F) syn/lint_cells.sv $(MBIST_MACROS)
	@echo "lint: verilator -Wall, streaming-scan network"
	$(SLOT) $(SSN_LINT) -f $(SSN_RTL_F)
	@echo "lint: slang, streaming-scan network"
	$(SLOT) slang -Irtl --top kl_ssn_top -f $(SSN_RTL_F)
	@echo "lint: passed"

# Unit, model and top-level regression, leaving coverage data in build/coverage
test:
	python3 scripts/run_tests.py

# Line, branch and cover point report of each block over the data of the last full regression
# Every report runs even when an earlier one fails.
coverage:
	@[ -f $(BUILD)/coverage/runs.txt ] && [ -f $(BUILD)/coverage/runs_mbist.txt ] && \
	  [ -f $(BUILD)/coverage/runs_ssn.txt ] || $(MAKE) --no-print-directory test
	@status=0; \
	python3 scripts/coverage_report.py --block lbist || status=1; \
	python3 scripts/coverage_report.py --block mbist || status=1; \
	python3 scripts/coverage_report.py --block ssn || status=1; \
	exit $$status

# Structural checks on the elaborated design
elab:
	$(SLOT) bash scripts/elab.sh

# SymbiYosys proofs at small sizes, one per usable core
formal:
	python3 scripts/run_formal.py

# ASAP7 synthesis with the stock OpenROAD flow, each block on its own
synth: synth-lbist synth-mbist synth-ssn

synth-lbist:
	bash syn/run_synth.sh kl_top

synth-mbist:
	bash syn/run_synth.sh kl_mbist_top

synth-ssn:
	bash syn/run_synth.sh kl_ssn_top

# Layout of each whole block with the stock flow, outside CI
pnr: pnr-lbist pnr-mbist pnr-ssn

pnr-lbist:
	bash syn/run_pnr.sh kl_top

pnr-mbist:
	bash syn/run_pnr.sh kl_mbist_top

pnr-ssn:
	bash syn/run_pnr.sh kl_ssn_top

# Murphi models of the streaming-scan network's slot protocol, outside CI
model:
	bash scripts/run_model.sh

# Top-level test and reset from X on the flat netlist of each block, outside the ten-minute CI
# Every block runs even when an earlier one fails.
gls:
	@status=0; \
	bash dv/gls/run.sh || status=1; \
	bash dv/gls/run_mbist.sh || status=1; \
	bash dv/gls/run_ssn.sh || status=1; \
	exit $$status

gls-mbist:
	bash dv/gls/run_mbist.sh

gls-ssn:
	bash dv/gls/run_ssn.sh

# Fault grading of the sample circuit, outside the ten-minute CI
grade:
	bash dv/grade/run_grade.sh

# Mutation run over the committed mutant table
mutants:
	python3 scripts/mutants.py run

mutants-ci:
	python3 scripts/mutants.py run --ci

FORMAT_FILES := rtl/*.sv dv/tb/*.sv dv/bfm/*.sv dv/model/*.sv dv/xtb/*.sv dv/unit/*/*.sv \
  dv/gls/*.sv dv/formal/*.sv formal/*.sv formal/mutant_eq/*.sv dv/mbist/*/*.sv

format:
	verible-verilog-format --inplace $(FORMAT_FILES)

format-check:
	@status=0; for file in $(FORMAT_FILES); do \
	  verible-verilog-format --verify $$file > /dev/null 2>&1 || { echo "format: $$file"; status=1; }; \
	done; exit $$status

clean:
	rm -rf $(BUILD)
