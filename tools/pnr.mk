# ============================================================================
# pnr.mk : gatesyn, laypnr, eqcheck and Poppy behind make pnr
# ============================================================================

PNR_DIR      = $(BUILD)/pnr
PNR_CONFIG  ?= pnr/config.mk
PNR_CORES   ?= 3
LAYPNR      ?= laypnr
EQCHECK     ?= eqcheck

PNR_FLOW_DIR = $(PNR_DIR)/flow
PNR_RESULTS  = $(PNR_FLOW_DIR)/results/asap7/$(TOP)/base
PNR_REPORTS  = $(PNR_FLOW_DIR)/reports/asap7/$(TOP)/base
PNR_LOGS     = $(PNR_FLOW_DIR)/logs/asap7/$(TOP)/base
PNR_NETLIST  = $(PNR_RESULTS)/6_final.v

comma := ,
empty :=
space := $(empty) $(empty)

.PHONY: pnr-run pnr-synth pnr-flow pnr-report pnr-eq pnr-gls
# Synthesis and the flow stop the run where they fail. The checks on the
# routed netlist all run, so that one summary gives every figure and verdict,
# and the run fails after it if any of them failed.
PNR_STEPS = $(PNR_DIR)/steps.txt

pnr-run:
	@mkdir -p $(PNR_DIR)
	@rm -f $(PNR_STEPS)
	@failed=0; \
	  for step in pnr-synth pnr-flow pnr-eq pnr-gls pnr-report; do \
	    start=$$(date +%s); status=0; \
	    $(MAKE) $$step || status=$$?; \
	    echo "$$step $$status $$(( $$(date +%s) - start ))" >> $(PNR_STEPS); \
	    if test $$status -ne 0; then \
	      failed=1; \
	      case $$step in pnr-synth|pnr-flow) break;; esac; \
	    fi; \
	  done; \
	  test $$failed -eq 0

# ----------------------------------------------------------------------------
# Synthesis with the stages that guide eqcheck
# ----------------------------------------------------------------------------
pnr-synth:
	$(call REQUIRE_TOOL,$(GATESYN))
	@test -n "$(FLOW_HOME)" || { echo "error: FLOW_HOME is not set" >&2; exit 1; }
	rm -rf $(PNR_DIR)/synth
	@mkdir -p $(PNR_DIR)/synth
	$(GATESYN) tools/synth.tcl $(TOP) $(RTL_F) $(SDC) $(PNR_DIR)/synth $(PNR_CORES) \
	  $(ASAP7_WC_LIBS) $(ASAP7_MACRO_LIBS) > $(PNR_DIR)/synth/synth.log 2>&1 \
	  || { tail -40 $(PNR_DIR)/synth/synth.log; exit 1; }

# ----------------------------------------------------------------------------
# Stock OpenROAD-flow-scripts flow on laypnr
# ----------------------------------------------------------------------------
# The flow runs in a clean make environment, so that the settings of this
# Makefile's command line do not reach it.
pnr-flow:
	$(call REQUIRE_TOOL,$(LAYPNR))
	rm -rf $(PNR_FLOW_DIR)
	@mkdir -p $(PNR_FLOW_DIR)
	cd $(PNR_FLOW_DIR) && env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL \
	  make -f $(FLOW_HOME)/Makefile \
	    DESIGN_CONFIG=$(abspath $(PNR_CONFIG)) \
	    WORK_HOME=$(abspath $(PNR_FLOW_DIR)) \
	    SYNTH_NETLIST_FILES=$(abspath $(PNR_DIR)/synth/$(TOP).v) \
	    OPENROAD_EXE=$$(command -v $(LAYPNR)) \
	    NUM_CORES=$(PNR_CORES) \
	    finish > $(abspath $(PNR_DIR))/flow.log 2>&1 \
	  || { tail -40 $(PNR_DIR)/flow.log; exit 1; }

pnr-report:
	$(PYTHON) scripts/pnr_report.py --reports $(PNR_REPORTS) --logs $(PNR_LOGS) \
	  --equivalence $(EQ_DIR)/exit_status --gate-level $(GLS_DIR)/summary.txt \
	  --steps $(PNR_STEPS) --out $(PNR_DIR)/summary.rpt

# ----------------------------------------------------------------------------
# Routed netlist against the RTL: eqcheck
# ----------------------------------------------------------------------------
# eqcheck refuses inputs in its working folder and paths through links, so it
# runs in $(PNR_DIR) with every input in a folder below. The macros are kept
# as Liberty cells in both designs and compared at their pins.
EQ_DIR        = $(PNR_DIR)/eq
EQ_BUDGET_S  ?= 3600
EQ_LIBS       = $(ASAP7_WC_LIBS) $(ASAP7_MACRO_LIBS)

pnr-eq:
	$(call REQUIRE_TOOL,$(GATESYN))
	$(call REQUIRE_TOOL,$(EQCHECK))
	@test -f $(PNR_NETLIST) || { echo "error: $(PNR_NETLIST) missing" >&2; exit 1; }
	rm -rf $(EQ_DIR)
	@mkdir -p $(EQ_DIR)
	cp $(PNR_NETLIST) $(EQ_DIR)/net.v
	$(GATESYN) ref --top $(TOP) $(foreach l,$(EQ_LIBS),--lib $(l)) \
	  $(foreach m,$(MACRO_NAMES),--blackbox $(m)) \
	  -o $(EQ_DIR)/ref.v --findings $(EQ_DIR)/ref.found -f $(RTL_F) > $(EQ_DIR)/ref.log 2>&1 \
	  || { cat $(EQ_DIR)/ref.log; exit 1; }
	{ echo "input_paths:"; \
	  echo "  - ['eq/ref.v', 'eq/ref.v.boxes']"; \
	  echo "  - ['eq/net.v', 'eq/ref.v.boxes']"; \
	  echo "verilog_design1_top: '$(TOP)'"; \
	  echo "verilog_design2_top: '$(TOP)'"; \
	  echo "liberty_files: [$(subst $(space),$(comma) ,$(foreach l,$(EQ_LIBS),'$(l)'))]"; \
	  echo "mode: replace"; \
	  echo "golden_x: free"; \
	  echo "coarse_cells: true"; \
	  echo "clock: ['clk']"; \
	  echo "hints: ['synth/stages']"; \
	  echo "threads: $(PNR_CORES)"; \
	  echo "budget_wall_s: $(EQ_BUDGET_S)"; \
	  echo "report_json: eq/report.json"; \
	  echo "log_file: eq/eq.log"; \
	} > $(EQ_DIR)/job.yaml
	cd $(PNR_DIR) && $(EQCHECK) --config eq/job.yaml > eq/run.log 2>&1; \
	  status=$$?; echo $$status > eq/exit_status; tail -5 eq/run.log; \
	  test $$status -eq 0 || { echo "pnr-eq: eqcheck exit $$status, not a pass" >&2; exit 1; }

# ----------------------------------------------------------------------------
# Gate-level rows: Poppy, netlist from unknown values
# ----------------------------------------------------------------------------
GLS_DIR      = $(PNR_DIR)/gls
GLS_LIST    ?= dv/gls/gls.list
GLS_F       ?= dv/gls/tb_gls.f
ASAP7_CELL_MODELS = $(sort $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v)) \
                    $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v

# The netlist's top is renamed, because the RTL top runs beside it. Rows run
# GLS_JOBS at a time, each on one thread, and print their wall time.
GLS_JOBS    ?= 2

pnr-gls:
	$(call REQUIRE_TOOL,$(POPPY))
	@test -f $(PNR_NETLIST) || { echo "error: $(PNR_NETLIST) missing" >&2; exit 1; }
	rm -rf $(GLS_DIR)
	@mkdir -p $(GLS_DIR)
	sed 's/^module $(TOP)\([ (]\)/module $(TOP)_gate\1/' $(PNR_NETLIST) > $(GLS_DIR)/$(TOP)_gate.v
	@grep -qE '^module $(TOP)_gate[ (]' $(GLS_DIR)/$(TOP)_gate.v \
	  || { echo "error: no module $(TOP) in $(PNR_NETLIST)" >&2; exit 1; }
	@rows=$$(grep -v '^\s*#' $(GLS_LIST) | grep -c .) || true; \
	  test "$$rows" -gt 0 || { echo "error: no rows in $(GLS_LIST)" >&2; exit 1; }; \
	  run_row() { \
	    local top=$$1 test=$$2 seed=$$3 status=0 start=$$(date +%s); \
	    local log=$(GLS_DIR)/$$top.$$test.$$seed.log; \
	    $(POPPY) sim --threads 1 -f $(GLS_F) $(GLS_DIR)/$(TOP)_gate.v $(ASAP7_CELL_MODELS) -nospecify \
	      --top $$top --seed $$seed +TEST=$$test > $$log 2>&1 || status=$$?; \
	    local seconds=$$(( $$(date +%s) - start )); \
	    local verdict=FAIL; \
	    if test $$status -eq 0 && grep -q '^TEST PASSED' $$log \
	       && ! grep -qE 'TEST FAILED|^(ERROR|FATAL)|Assertion failed|assertion failed' $$log; then \
	      verdict=PASS; \
	    else \
	      touch $(GLS_DIR)/$$top.$$test.$$seed.fail; \
	    fi; \
	    echo "gls: $$test $$seed $$verdict ($$seconds s, $$log)"; \
	    echo "$$test $$seed $$verdict $$seconds" > $(GLS_DIR)/$$top.$$test.$$seed.result; \
	  }; \
	  running=0; \
	  while read -r top test seed rest; do \
	    case "$$top" in ''|\#*) continue;; esac; \
	    if test $$running -ge $(GLS_JOBS); then wait -n || true; running=$$((running - 1)); fi; \
	    run_row $$top $$test $$seed & \
	    running=$$((running + 1)); \
	  done < $(GLS_LIST); \
	  wait; \
	  failed=$$(find $(GLS_DIR) -name '*.fail' | wc -l); \
	  echo "gls: $$rows rows, $$failed failed"; \
	  { echo "rows $$rows"; cat $(GLS_DIR)/*.result 2>/dev/null; } > $(GLS_DIR)/summary.txt; \
	  test $$failed -eq 0
