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
SEEDS_LIST   ?= dv/seeds.list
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
.PHONY: all check lint test test-seeds vtest elab synth pnr coverage mutants mutant-draw mutant-prune
.PHONY: clean tools-check

all: lint test elab

# ----------------------------------------------------------------------------
# CI checks
# ----------------------------------------------------------------------------
# After lint and elaboration the two simulators, the mutants and the proofs
# start at once. Every simulation, proof and C++ compile among them takes one
# of JOBS slots (scripts/jobslots.py), so together they never run more jobs
# than there are cores. The Verilator build goes ahead of the others, because
# it and its rows are the longest path.
SLOT_DIR     = $(abspath $(BUILD))/slots
PART_LOG    ?= $(abspath $(BUILD))/parts.log
PART         = scripts/part.sh
MUTANT_JOBS ?= $(JOBS)
FORMAL_JOBS ?= $(JOBS)
export PART_LOG

# Wall-clock limits of CI, which only stop a run that hangs. A limit counts
# from the moment a job holds its slot, not from when it was queued. On two
# cores under a load of 15 to 33 the longest proof took 209 s (115 s of CPU),
# so a proof gets 900 s.
CHECK_LIMITS = FORMAL_TIMEOUT=900 MUTANT_TIMEOUT=900 MUTANT_PROOF_TIMEOUT=1800

CHECK_PARTS  = vtest regress mutants formal

check:
	@mkdir -p $(BUILD)
	$(PART) lint $(MAKE) --no-print-directory lint
	$(PART) elab $(MAKE) --no-print-directory elab
	$(PYTHON) scripts/jobslots.py --create $(SLOT_DIR) $(JOBS)
	JOB_SLOTS=$(SLOT_DIR) $(MAKE) --no-print-directory -j$(words $(CHECK_PARTS)) -Otarget \
	  $(addprefix check-,$(CHECK_PARTS)) $(CHECK_LIMITS)

.PHONY: $(addprefix check-,$(CHECK_PARTS))
$(addprefix check-,$(CHECK_PARTS)): check-%:
	$(PART) $* $(MAKE) --no-print-directory $*

lint: lint-verilator lint-slang

test:
	$(MAKE) --no-print-directory -j2 -Otarget regress vtest

# Climber targets at other LFSR seeds (not part of CI)
test-seeds:
	$(MAKE) --no-print-directory regress REGRESS_LIST="$(SEEDS_LIST)" TEST_DIR=$(BUILD)/seeds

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
