# ============================================================================
# Makefile : lint, regression, elaboration, coverage, synthesis, layout and mutants
# ============================================================================

SHELL       := /bin/bash
.SHELLFLAGS := -eu -o pipefail -c
MAKEFLAGS   += --no-builtin-rules

export PYTHONDONTWRITEBYTECODE := 1

# ----------------------------------------------------------------------------
# Design and build settings
# ----------------------------------------------------------------------------
TOP          ?= lyr_pmc
ROOT         ?= .
BUILD        ?= build
JOBS         ?= $(shell nproc)

RTL_F        ?= rtl/lyr_pmc.f
SVA_F        ?= rtl/lyr_pmc_sva.f
MACRO_F      ?= rtl/macro_models/macro_models.f
MACRO_MODELS ?= rtl/macro_models/fakeram7_256x32.sv rtl/macro_models/fakeram7_128x64.sv
TB_F         ?= dv/tb.f
REGRESS_LIST ?= dv/regress.list $(sort $(wildcard dv/regress_*.list))
LINT_WAIVERS ?= rtl/lint/verilator.vlt
SDC          ?= syn/lyr_pmc.sdc

MUTANT_TABLE ?= dv/mutants/mutants.tsv
MUTANT_WAIVE ?= dv/mutants/waivers.tsv
MUTANT_UNITS ?= ram_1rw timebase regs telem limit arb dvfs droop therm proxy log climb
MUTANT_COUNT ?= 4
MUTANT_SEED  ?= 20261220

# Tool commands
include tools/flow.mk
include tools/pnr.mk

# ----------------------------------------------------------------------------
# Targets
# ----------------------------------------------------------------------------
.PHONY: all check lint test vtest elab synth pnr coverage mutants mutant-draw mutant-prune clean tools-check

all: lint test elab

# ----------------------------------------------------------------------------
# CI checks
# ----------------------------------------------------------------------------
# After lint and elaboration the two simulators, the mutants and the proofs
# all start at once and share the cores, so no stage waits for the tail of
# another. The mutants and proofs take at least two jobs each, because on two
# cores a stage with one job would keep the other core idle once the
# simulators end.
HALF_JOBS    = $(shell echo $$(( $(JOBS) / 2 > 2 ? $(JOBS) / 2 : 2 )))
MUTANT_JOBS ?= $(JOBS)
FORMAL_JOBS ?= $(JOBS)

# Wall-clock limits of CI, which only stop a run that hangs. On a loaded
# machine a voltage_first proof took 96 s of CPU and over six minutes of wall
# time, past the 420 s a proof gets outside CI. CI therefore gives each proof
# and each mutant proof 30 minutes and each mutant's test 15 minutes.
CHECK_LIMITS = FORMAL_TIMEOUT=1800 MUTANT_TIMEOUT=900 MUTANT_PROOF_TIMEOUT=1800

check:
	$(MAKE) --no-print-directory lint elab
	$(MAKE) --no-print-directory -j4 -Otarget regress vtest mutants formal \
	  MUTANT_JOBS=$(HALF_JOBS) FORMAL_JOBS=$(HALF_JOBS) $(CHECK_LIMITS)

lint: lint-verilator lint-slang

test:
	$(MAKE) --no-print-directory -j2 -Otarget regress vtest

vtest: vtest-run

elab: elab-run

synth: synth-run

# Layout, routed equivalence and gate-level rows (not part of CI)
pnr: pnr-run

coverage: coverage-run

# New rows that do not build leave the table again in the pruning run
# The drawn rows are committed before they run, so the draw runs nothing
mutant-draw:
	$(PYTHON) scripts/mutant_draw.py --table $(MUTANT_TABLE) --units "$(MUTANT_UNITS)" \
	  --count $(MUTANT_COUNT) --seed $(MUTANT_SEED) --filelist $(RTL_F)

mutant-prune:
	$(PYTHON) scripts/mutant_run.py --table $(MUTANT_TABLE) --waivers $(MUTANT_WAIVE) \
	  --units "$(MUTANT_UNITS)" --build $(BUILD)/mutants --jobs $(JOBS) --prune

MUTANT_TIMEOUT       ?= 600
MUTANT_PROOF_TIMEOUT ?= 1800

mutants:
	$(PYTHON) scripts/mutant_run.py --table $(MUTANT_TABLE) --waivers $(MUTANT_WAIVE) \
	  --units "$(MUTANT_UNITS)" --build $(BUILD)/mutants --jobs $(MUTANT_JOBS) \
	  --timeout $(MUTANT_TIMEOUT) --proof-timeout $(MUTANT_PROOF_TIMEOUT)

# Climber optimum table, regenerated after a change to a climb scenario
.PHONY: optimum
optimum:
	$(PYTHON) dv/tests/cases/climb_optimum.py

# Proofs, one SymbiYosys task per row of the proof list
FORMAL_LIST    ?= formal/properties.list
FORMAL_TIMEOUT ?= 420

.PHONY: formal
formal:
	$(PYTHON) scripts/formal.py --table $(FORMAL_LIST) --build $(BUILD)/formal --jobs $(FORMAL_JOBS) \
	  --timeout $(FORMAL_TIMEOUT)

clean:
	rm -rf $(BUILD)
