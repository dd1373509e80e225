# ============================================================================
# flow.mk : tool commands behind the make targets
# ============================================================================

# ----------------------------------------------------------------------------
# Tools
# ----------------------------------------------------------------------------
VERILATOR   ?= verilator
SLANG       ?= slang
POPPY       ?= poppy
GATESYN     ?= gatesyn
PYTHON      ?= python3

REQUIRE_TOOL = @command -v $(1) >/dev/null 2>&1 || { echo "error: $(1) not found on PATH" >&2; exit 1; }

# Tools the checks in CI call; laypnr and eqcheck serve no target yet
.PHONY: tools-check
tools-check:
	@status=0; \
	  for tool in $(VERILATOR) verilator_coverage $(SLANG) $(POPPY) $(GATESYN) $(PYTHON) yosys sby eqy; do \
	    if command -v $$tool >/dev/null 2>&1; then \
	      echo "found $$tool: $$($$tool --version 2>&1 | head -1)"; \
	    else \
	      echo "error: $$tool is not installed" >&2; status=1; \
	    fi; \
	  done; \
	  exit $$status

ASAP7_LIB_DIR ?= $(FLOW_HOME)/platforms/asap7/lib/NLDM
ASAP7_WC_LIBS  = $(ASAP7_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
                 $(ASAP7_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
                 $(ASAP7_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
                 $(ASAP7_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
                 $(ASAP7_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
# Macros last: the first Liberty file sets the time unit
ASAP7_MACRO_LIBS = $(ASAP7_LIB_DIR)/fakeram7_256x32.lib \
                   $(ASAP7_LIB_DIR)/fakeram7_128x64.lib
MACRO_NAMES      = fakeram7_256x32 fakeram7_128x64

# ----------------------------------------------------------------------------
# Lint: Verilator and slang, design alone and with the bound checkers
# ----------------------------------------------------------------------------
LINT_DIR = $(BUILD)/lint

.PHONY: lint-verilator lint-slang
lint-verilator:
	$(call REQUIRE_TOOL,$(VERILATOR))
	@mkdir -p $(LINT_DIR)
	$(VERILATOR) --lint-only -Wall $(LINT_WAIVERS) -f $(RTL_F) -f $(MACRO_F) --top-module $(TOP) \
	  2>&1 | tee $(LINT_DIR)/verilator.log
	$(VERILATOR) --lint-only -Wall $(LINT_WAIVERS) -f $(RTL_F) -f $(MACRO_F) -f $(SVA_F) --top-module $(TOP) \
	  2>&1 | tee $(LINT_DIR)/verilator_sva.log

lint-slang:
	$(call REQUIRE_TOOL,$(SLANG))
	@mkdir -p $(LINT_DIR)
	$(SLANG) -Wextra -Werror -f $(RTL_F) -f $(MACRO_F) --top $(TOP) \
	  2>&1 | tee $(LINT_DIR)/slang.log
	$(SLANG) -Wextra -Werror -f $(RTL_F) -f $(MACRO_F) -f $(SVA_F) --top $(TOP) \
	  2>&1 | tee $(LINT_DIR)/slang_sva.log

# ----------------------------------------------------------------------------
# Simulation: Poppy regression, Verilator rows
# ----------------------------------------------------------------------------
TEST_DIR      = $(BUILD)/test
TEST_TIMEOUT ?= 900

.PHONY: regress
regress:
	$(call REQUIRE_TOOL,$(POPPY))
	@mkdir -p $(TEST_DIR)
	$(PYTHON) tools/regress.py $(foreach l,$(REGRESS_LIST),--list $(l)) --root $(ROOT) --out $(TEST_DIR) \
	  --jobs $(JOBS) --timeout $(TEST_TIMEOUT) --results $(TEST_DIR)/results.tsv

VTEST_DIR      = $(BUILD)/vtest
VTEST_LIST    ?= dv/vtest.list
VTEST_TIMEOUT ?= 1800

# The rows of CI run on the coverage build, so the same run gives their
# verdicts and the coverage gate. Expression coverage is left out here,
# because it is not gated and holds more than half of the points, which every
# row then counts.
VTEST_FLAGS ?= $(filter-out --coverage-expr,$(COV_FLAGS))

.PHONY: vtest-run
vtest-run:
	$(call REQUIRE_TOOL,$(VERILATOR))
	$(call REQUIRE_TOOL,verilator_coverage)
	$(PYTHON) scripts/coverage.py $(foreach l,$(VTEST_LIST),--list $(l)) --build $(VTEST_DIR) \
	  --jobs $(JOBS) --timeout $(VTEST_TIMEOUT) --verilator $(VERILATOR) \
	  --coverage-tool verilator_coverage --build-flags "$(VTEST_FLAGS)" --cxx-opt="$(COV_CXX_OPT)" \
	  --cxx-opt-global="$(COV_CXX_GLOBAL)" --rtl-list $(RTL_F) --results $(VTEST_DIR)/results.tsv

# ----------------------------------------------------------------------------
# Elaboration checks: gatesyn lint under the chip rules
# ----------------------------------------------------------------------------
ELAB_DIR = $(BUILD)/elab

.PHONY: elab-run
elab-run:
	$(call REQUIRE_TOOL,$(GATESYN))
	@mkdir -p $(ELAB_DIR)
	status=0; \
	  $(GATESYN) lint --top $(TOP) --rules chip --no-latches \
	  $(foreach m,$(MACRO_MODELS),--ours $(m)) $(foreach m,$(MACRO_NAMES),--blackbox $(m)) \
	  --lists $(ELAB_DIR)/ -f $(RTL_F) > $(ELAB_DIR)/elab.log 2>&1 || status=$$?; \
	  cat $(ELAB_DIR)/elab.log; exit $$status

# ----------------------------------------------------------------------------
# Synthesis and slow-corner timing: gatesyn
# ----------------------------------------------------------------------------
SYNTH_DIR   = $(BUILD)/synth
SYNTH_SEED ?= 0

# Enable checkers whose flop totals must match the synthesized units
CENSUS_TOP   ?= lyr_census_top
CENSUS_TB    ?= dv/tb/lyr_census_top.sv
CENSUS_SVA   ?= rtl/sva/lyr_enable_census.sv rtl/sva/lyr_sva_past.sv rtl/sva/lyr_limit_sva.sv rtl/sva/lyr_proxy_sva.sv rtl/sva/lyr_climb_sva.sv
CENSUS_UNITS ?= u_limit u_proxy u_climb
CENSUS_TABLE ?= syn/flop_census.tsv

.PHONY: synth-run
synth-run:
	$(call REQUIRE_TOOL,$(GATESYN))
	$(call REQUIRE_TOOL,$(POPPY))
	@test -n "$(FLOW_HOME)" || { echo "error: FLOW_HOME is not set" >&2; exit 1; }
	@mkdir -p $(SYNTH_DIR)
	SYNTH_SEED=$(SYNTH_SEED) $(GATESYN) tools/synth.tcl $(TOP) $(RTL_F) $(SDC) $(SYNTH_DIR) $(JOBS) \
	  $(ASAP7_WC_LIBS) $(ASAP7_MACRO_LIBS) > $(SYNTH_DIR)/synth.log 2>&1 \
	  || { tail -40 $(SYNTH_DIR)/synth.log; exit 1; }
	$(PYTHON) tools/synth_report.py --log $(SYNTH_DIR)/synth.log \
	  --netlist $(SYNTH_DIR)/$(TOP).v --out $(SYNTH_DIR)/summary.rpt
	$(POPPY) sim -f $(RTL_F) -f $(MACRO_F) $(CENSUS_SVA) $(CENSUS_TB) --top $(CENSUS_TOP) \
	  > $(SYNTH_DIR)/census.log 2>&1 || { tail -20 $(SYNTH_DIR)/census.log; exit 1; }
	$(PYTHON) scripts/flop_census.py --census $(SYNTH_DIR)/census.log --summary $(SYNTH_DIR)/summary.rpt \
	  --table $(CENSUS_TABLE) --units $(CENSUS_UNITS) --out $(SYNTH_DIR)/census.rpt

# ----------------------------------------------------------------------------
# Coverage: Verilator line, branch and cover-point counts over the regression
# ----------------------------------------------------------------------------
COV_DIR      = $(BUILD)/cov
COV_TIMEOUT ?= 3600
COV_BUDGET  ?= 0

# Verilator itself runs at -O0, which changes no coverage point and saves a
# minute per build. The C++ compiler runs at -O1, which runs the rows about
# three times faster than -O0. The script keeps the files that hold only the
# testbench's test process at -O0, because they alone take over nine minutes
# at -O1. The Verilator runtime is compiled at -O2, because its assertion
# control lookup runs for every assertion on every cycle and is the rows'
# costliest function. Warnings stay visible but do not stop the build,
# because lint holds the design to -Wall.
COV_FLAGS      ?= --main --exe --timing --assert -Wno-fatal --coverage-line --coverage-expr \
                  --coverage-user -O0 --output-split 20000
COV_CXX_OPT    ?= -O1
COV_CXX_GLOBAL ?= -O2

.PHONY: coverage-run
coverage-run:
	$(call REQUIRE_TOOL,$(VERILATOR))
	$(call REQUIRE_TOOL,verilator_coverage)
	$(PYTHON) scripts/coverage.py $(foreach l,$(REGRESS_LIST) $(SEEDS_LIST),--list $(l)) --build $(COV_DIR) \
	  --jobs $(JOBS) --timeout $(COV_TIMEOUT) --resume --budget $(COV_BUDGET) \
	  --verilator $(VERILATOR) --coverage-tool verilator_coverage \
	  --build-flags "$(COV_FLAGS)" --cxx-opt="$(COV_CXX_OPT)" --cxx-opt-global="$(COV_CXX_GLOBAL)" \
	  --rtl-list $(RTL_F) \
	  --results $(COV_DIR)/results.tsv
