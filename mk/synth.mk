# Synthesis and post-synthesis timing

FLOW_HOME ?= /opt/orfs/flow
SYNTH_BUILD ?= default
SYNTH_TOP ?= sfl_lsu
SYNTH_DIR := $(abspath $(BUILD)/synth)
SYNTH_CONFIG := $(abspath syn/config.mk)
SYNTH_RESULTS := $(SYNTH_DIR)/results/asap7/$(SYNTH_TOP)/base
SYNTH_REPORTS := $(SYNTH_DIR)/timing

# Run the flow with a clean make environment, because the project's own
# command-line variables (BUILD, ONLY) must not leak into it
SYNTH_FLOW := env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL TMPDIR=/tmp \
  SYNTH_REPORT_DIR=$(SYNTH_REPORTS) \
  $(MAKE) --no-print-directory -C $(FLOW_HOME) DESIGN_CONFIG=$(SYNTH_CONFIG) \
  WORK_HOME=$(SYNTH_DIR) SYNTH_BUILD=$(SYNTH_BUILD) SYNTH_TOP=$(SYNTH_TOP)

.PHONY: synth
synth:
	@command -v yosys >/dev/null || { echo "synth: FAILED, yosys is not installed" >&2; exit 1; }
	@command -v openroad >/dev/null || { echo "synth: FAILED, openroad is not installed" >&2; exit 1; }
	@[ -f $(FLOW_HOME)/Makefile ] || { echo "synth: FAILED, no flow in FLOW_HOME=$(FLOW_HOME)" >&2; exit 1; }
	@[ -f rtl/builds/$(SYNTH_BUILD).f ] || { echo "synth: FAILED, rtl/builds/$(SYNTH_BUILD).f is missing" >&2; exit 1; }

# Start from a clean work folder
	@rm -rf $(SYNTH_DIR)
	@mkdir -p $(SYNTH_REPORTS)

# Record the unit, build and sources, which make gate compares
	@scripts/netlist_source.sh $(SYNTH_TOP) $(SYNTH_BUILD) > $(SYNTH_DIR)/netlist_source.txt

# Synthesize
	@echo "synth: Yosys on rtl/builds/$(SYNTH_BUILD).f, top $(SYNTH_TOP), log $(SYNTH_DIR)/synth.log"
	@start=$$(date +%s); \
	if ! $(SYNTH_FLOW) synth > $(SYNTH_DIR)/synth.log 2>&1; then \
	  tail -20 $(SYNTH_DIR)/synth.log | sed 's/^/  /'; \
	  echo "synth: FAILED in the flow's synthesis, see $(SYNTH_DIR)/synth.log" >&2; exit 1; \
	fi; \
	echo "synth: synthesis done in $$(( $$(date +%s) - start )) s"
	@[ -s $(SYNTH_RESULTS)/1_synth.odb ] || { echo "synth: FAILED, 1_synth.odb is missing" >&2; exit 1; }
	@cp $(SYNTH_DIR)/netlist_source.txt $(SYNTH_RESULTS)/netlist_source.txt

# Time both corners
	@echo "synth: OpenSTA at corners WC and BC, log $(SYNTH_DIR)/timing.log"
	@if ! $(SYNTH_FLOW) run RUN_SCRIPT=$(abspath syn/timing.tcl) RUN_LOG_NAME_STEM=timing \
	    > $(SYNTH_DIR)/timing.log 2>&1; then \
	  tail -20 $(SYNTH_DIR)/timing.log | sed 's/^/  /'; \
	  echo "synth: FAILED in the timing script, see $(SYNTH_DIR)/timing.log" >&2; exit 1; \
	fi
	@grep "^timing:" $(SYNTH_DIR)/timing.log | sed 's/^timing: /synth: /'
	@for report in timing_summary.txt cells.txt setup_wc.rpt setup_bc.rpt hold_wc.rpt hold_bc.rpt \
	    endpoints_wc.rpt endpoints_bc.rpt; do \
	  [ -s $(SYNTH_REPORTS)/$$report ] || { echo "synth: FAILED, $$report is missing" >&2; exit 1; }; \
	done

# Summarize by unit
	@scripts/timing_by_unit.sh $(SYNTH_REPORTS)/endpoints_wc.rpt | tee $(SYNTH_REPORTS)/units_wc.txt
	@scripts/timing_by_unit.sh $(SYNTH_REPORTS)/endpoints_bc.rpt > $(SYNTH_REPORTS)/units_bc.txt

# Fail on negative setup slack, or on a corner that was not timed
	@awk '/^#/ { next } \
	  $$1 == "setup" { seen[$$2] = 1; \
	    if ($$3 !~ /^-?[0-9]+(\.[0-9]+)?$$/) { print "synth: FAILED, no setup slack for corner " $$2; bad = 1 } \
	    else if ($$3 + 0 < 0) { print "synth: FAILED, corner " $$2 " setup slack " $$3 " ps, " $$5 " endpoints"; bad = 1 } \
	    else { print "synth: corner " $$2 " setup slack " $$3 " ps" } } \
	  $$1 == "hold" { print "synth: corner " $$2 " hold slack " $$3 " ps (not a pass criterion before clock tree synthesis)" } \
	  END { if (!seen["WC"] || !seen["BC"]) { print "synth: FAILED, a corner is missing"; bad = 1 } \
	    exit bad }' $(SYNTH_REPORTS)/timing_summary.txt
	@echo "synth: passed, reports in $(SYNTH_REPORTS)"
