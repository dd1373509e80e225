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

# The checks of CI. The two simulators run side by side, and so do the
# mutants and the proofs, because the Verilator build, the longest mutant
# proof and the tail of each run would otherwise leave cores idle.
MUTANT_JOBS ?= $(JOBS)
HALF_JOBS    = $(shell echo $$(( $(JOBS) / 2 > 2 ? $(JOBS) / 2 : 2 )))

check:
	$(MAKE) --no-print-directory lint elab
	$(MAKE) --no-print-directory test
	$(MAKE) --no-print-directory -j2 -Otarget mutants formal MUTANT_JOBS=$(HALF_JOBS)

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

mutants:
	$(PYTHON) scripts/mutant_run.py --table $(MUTANT_TABLE) --waivers $(MUTANT_WAIVE) \
	  --units "$(MUTANT_UNITS)" --build $(BUILD)/mutants --jobs $(MUTANT_JOBS)

# Climber optimum table, regenerated after a change to a climb scenario
.PHONY: optimum
optimum:
	$(PYTHON) dv/tests/cases/climb_optimum.py

# Proofs, one SymbiYosys task per row of the proof list
FORMAL_LIST ?= formal/properties.list

.PHONY: formal
formal:
	$(PYTHON) scripts/formal.py --table $(FORMAL_LIST) --build $(BUILD)/formal --jobs $(JOBS)

clean:
	rm -rf $(BUILD)
