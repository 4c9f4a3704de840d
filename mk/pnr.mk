# Layout of one unit

FLOW_HOME ?= /opt/orfs/flow
PNR_CONFIG := $(abspath syn/config.mk)
PNR_TOP ?=
PNR_BUILD ?= default
PNR_DIR := $(abspath $(BUILD)/pnr/$(PNR_TOP)-$(PNR_BUILD))
PNR_LOGS := $(PNR_DIR)/logs/asap7/$(PNR_TOP)/base
PNR_RESULTS := $(PNR_DIR)/results/asap7/$(PNR_TOP)/base
PNR_FLOW_REPORTS := $(PNR_DIR)/reports/asap7/$(PNR_TOP)/base
PNR_REPORTS := $(PNR_DIR)/signoff
PNR_STAGES := synth floorplan place cts route final

# Run the flow with a clean make environment, as make synth does
PNR_FLOW := env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL TMPDIR=/tmp \
  PNR_REPORT_DIR=$(PNR_REPORTS) \
  $(MAKE) --no-print-directory -C $(FLOW_HOME) DESIGN_CONFIG=$(PNR_CONFIG) \
  WORK_HOME=$(PNR_DIR) SYNTH_BUILD=$(PNR_BUILD) SYNTH_TOP=$(PNR_TOP)

# Flow targets of each stage. The last stage stops at the final report and
# netlist, because no GDS is needed here.
pnr_target_synth := synth
pnr_target_floorplan := floorplan
pnr_target_place := place
pnr_target_cts := cts
pnr_target_route := route
pnr_target_final := $(PNR_LOGS)/6_report.log $(PNR_RESULTS)/6_final.v

.PHONY: pnr pnr-check pnr-tools
pnr-tools:
	@[ -n "$(PNR_TOP)" ] || { echo "pnr: FAILED, name the unit with PNR_TOP=<unit>, because the whole LSU is too large to lay out" >&2; exit 1; }
	@command -v yosys >/dev/null || { echo "pnr: FAILED, yosys is not installed" >&2; exit 1; }
	@command -v openroad >/dev/null || { echo "pnr: FAILED, openroad is not installed" >&2; exit 1; }
	@[ -f $(FLOW_HOME)/Makefile ] || { echo "pnr: FAILED, no flow in FLOW_HOME=$(FLOW_HOME)" >&2; exit 1; }
	@[ -f rtl/builds/$(PNR_BUILD).f ] || { echo "pnr: FAILED, rtl/builds/$(PNR_BUILD).f is missing" >&2; exit 1; }

pnr: pnr-tools
# Start from a clean work folder
	@rm -rf $(PNR_DIR)
	@mkdir -p $(PNR_DIR)
	@git describe --always --dirty --abbrev=7 > $(PNR_DIR)/tree 2>/dev/null || echo unknown > $(PNR_DIR)/tree
	@echo "pnr: $(PNR_TOP) from rtl/builds/$(PNR_BUILD).f of tree $$(cat $(PNR_DIR)/tree) in $(PNR_DIR)"
	@scripts/netlist_source.sh $(PNR_TOP) $(PNR_BUILD) > $(PNR_DIR)/netlist_source.txt

# Run the flow stage by stage
	@date +%s > $(PNR_DIR)/start_time
	@for stage in $(PNR_STAGES); do \
	  case $$stage in \
	    synth) targets="$(pnr_target_synth)";; \
	    floorplan) targets="$(pnr_target_floorplan)";; \
	    place) targets="$(pnr_target_place)";; \
	    cts) targets="$(pnr_target_cts)";; \
	    route) targets="$(pnr_target_route)";; \
	    final) targets="$(pnr_target_final)";; \
	  esac; \
	  echo "pnr: $$stage started $$(date -u +%H:%M), log $(PNR_DIR)/$$stage.log"; \
	  start=$$(date +%s); \
	  if ! $(PNR_FLOW) $$targets > $(PNR_DIR)/$$stage.log 2>&1; then \
	    tail -20 $(PNR_DIR)/$$stage.log | sed 's/^/  /'; \
	    echo "pnr: FAILED in $$stage, see $(PNR_DIR)/$$stage.log" >&2; exit 1; \
	  fi; \
	  echo "pnr: $$stage done in $$(( $$(date +%s) - start )) s"; \
	  [ $$stage != synth ] || cp $(PNR_DIR)/netlist_source.txt $(PNR_RESULTS)/netlist_source.txt; \
	done
	@echo $$(( $$(date +%s) - $$(cat $(PNR_DIR)/start_time) )) > $(PNR_DIR)/run_seconds
	@$(MAKE) --no-print-directory pnr-check PNR_TOP=$(PNR_TOP) PNR_BUILD=$(PNR_BUILD)

# Time the routed design at both corners and check every report. This
# target can be run again on a finished work folder.
pnr-check: pnr-tools
	@[ -s $(PNR_RESULTS)/6_final.odb ] || { echo "pnr: FAILED, $(PNR_RESULTS)/6_final.odb is missing" >&2; exit 1; }
	@mkdir -p $(PNR_REPORTS)
	@echo "pnr: signoff timing at corners WC and BC, log $(PNR_DIR)/signoff.log"
	@if ! $(PNR_FLOW) run RUN_SCRIPT=$(abspath syn/pnr/signoff.tcl) RUN_LOG_NAME_STEM=signoff \
	    > $(PNR_DIR)/signoff.log 2>&1; then \
	  tail -20 $(PNR_DIR)/signoff.log | sed 's/^/  /'; \
	  echo "pnr: FAILED in the signoff script, see $(PNR_DIR)/signoff.log" >&2; exit 1; \
	fi
	@scripts/pnr_check.sh $(PNR_DIR) $(PNR_TOP)

# Gate-level checks
ifneq ($(wildcard mk/gate.mk),)
include mk/gate.mk
else
gate gate-test gate-reset:
	@echo "gate: FAILED, mk/gate.mk is missing, so no gate-level check can run" >&2
	@exit 1
endif
