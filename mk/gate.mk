# Gate-level checks of one unit netlist

IVERILOG ?= iverilog
VVP ?= vvp
GATE_TOP ?= sfl_cfg
GATE_SEED ?= 1
GATE_DIR := $(abspath $(BUILD)/gate/$(GATE_TOP))
GATE_NETLIST ?= $(BUILD)/synth/results/asap7/$(GATE_TOP)/base/1_2_yosys.v
GATE_PLATFORM := $(FLOW_HOME)/platforms/asap7
GATE_LIBERTY := $(sort $(wildcard $(GATE_PLATFORM)/lib/NLDM/asap7sc7p5t_*_RVT_TT_nldm_2*.lib*))
GATE_CELL_MODELS := $(sort $(wildcard $(GATE_PLATFORM)/verilog/stdcell/asap7sc7p5t_*.v))
GATE_SOURCE := $(firstword $(wildcard rtl/*/$(GATE_TOP).sv))
GATE_SHELL := $(GATE_DIR)/$(GATE_TOP).sv
GATE_RESET_BENCH := dv/gate/tb_reset_$(GATE_TOP).sv
GATE_UNIT_LIST := $(notdir $(patsubst %/,%,$(dir $(GATE_SOURCE))))/$(GATE_TOP).f

# Top-level test of each unit with a gate-level check
gate_test_sfl_cfg := cfg_smoke
gate_test_sfl_amo := amo_ops
gate_test_sfl_agu := lsu_split
GATE_TEST ?= $(gate_test_$(GATE_TOP))

.PHONY: gate gate-test gate-reset gate-tools
gate: gate-reset gate-test

gate-tools:
	@for tool in $(IVERILOG) $(VVP) $(YOSYS) $(VERILATOR); do \
	  command -v $$tool >/dev/null || { echo "gate: FAILED, $$tool is not installed" >&2; exit 1; }; \
	done
	@version=$$($(IVERILOG) -V 2>&1 < /dev/null | head -1 || true); \
	if ! [[ $$version =~ version\ (1[3-9]|[2-9][0-9])\. ]]; then \
	  echo "gate: FAILED, Icarus Verilog 13 or later is needed, found $$version" >&2; exit 1; \
	fi
	@[ -s $(GATE_NETLIST) ] || { echo "gate: FAILED, no netlist $(GATE_NETLIST), run make synth SYNTH_TOP=$(GATE_TOP) first" >&2; exit 1; }
	@[ -n "$(GATE_SOURCE)" ] || { echo "gate: FAILED, no rtl/<unit>/$(GATE_TOP).sv" >&2; exit 1; }
	@[ -f rtl/$(GATE_UNIT_LIST) ] || { echo "gate: FAILED, no file list for $(GATE_TOP) in rtl/" >&2; exit 1; }
	@[ -f $(GATE_RESET_BENCH) ] || { echo "gate: FAILED, $(GATE_RESET_BENCH) is missing, so $(GATE_TOP) has no reset bench" >&2; exit 1; }
	@[ -n "$(GATE_TEST)" ] || { echo "gate: FAILED, $(GATE_TOP) has no top-level test, name one with GATE_TEST=<test>" >&2; exit 1; }
	@[ -n "$(GATE_LIBERTY)" ] || { echo "gate: FAILED, no ASAP7 Liberty files in $(GATE_PLATFORM)" >&2; exit 1; }
	@[ -n "$(GATE_CELL_MODELS)" ] || { echo "gate: FAILED, no ASAP7 cell models in $(GATE_PLATFORM)" >&2; exit 1; }

# Rename the netlist module, so that it sits beside the RTL of the other units
$(GATE_DIR)/netlist.v: gate-tools FORCE
	@mkdir -p $(GATE_DIR)
	@echo "gate: netlist $(GATE_NETLIST)"
	@sed 's/^module $(GATE_TOP)(/module $(GATE_TOP)_netlist(/' $(GATE_NETLIST) > $@
	@grep -q "^module $(GATE_TOP)_netlist(" $@ || { echo "gate: FAILED, no module $(GATE_TOP) in $(GATE_NETLIST)" >&2; exit 1; }

# Starting from X in Icarus, every control output must be known after reset
gate-reset: $(GATE_DIR)/netlist.v
	@echo "gate: Icarus on the $(GATE_TOP) netlist with the ASAP7 cell models, log $(GATE_DIR)/reset.log"
	@$(IVERILOG) -g2012 -I dv/gate -o $(GATE_DIR)/reset.vvp -s tb_reset_$(GATE_TOP) $(GATE_RESET_BENCH) \
	  $(GATE_DIR)/netlist.v $(GATE_CELL_MODELS) > $(GATE_DIR)/reset_build.log 2>&1 || \
	  { grep -v "sorry: ifnone" $(GATE_DIR)/reset_build.log | head -20; \
	    echo "gate: FAILED, Icarus did not build the reset bench" >&2; exit 1; }
	@$(VVP) -n $(GATE_DIR)/reset.vvp > $(GATE_DIR)/reset.log 2>&1 || true
	@grep "^gate:" $(GATE_DIR)/reset.log | head -40
	@grep -qx "TEST PASSED" $(GATE_DIR)/reset.log || { echo "gate: FAILED, reset from X" >&2; exit 1; }
	@echo "gate: reset from X passed on the $(GATE_TOP) netlist"

# The Liberty functions give Verilator the cell models, because it does not
# read the user-defined primitives of the PDK's own models
$(GATE_DIR)/cells.v: gate-tools
	@mkdir -p $(GATE_DIR)
	@echo "gate: cell models from the ASAP7 Liberty files"
	@$(YOSYS) -q -p "read_liberty -ignore_miss_func $(GATE_LIBERTY); write_verilog -noattr $@" \
	  > $(GATE_DIR)/cells.log 2>&1 || { cat $(GATE_DIR)/cells.log; echo "gate: FAILED, no cell models" >&2; exit 1; }

# Give the netlist the parameters and ports of the unit
$(GATE_SHELL): gate-tools FORCE
	@mkdir -p $(GATE_DIR)
	@echo "gate: shell of $(GATE_TOP)_netlist from $(GATE_SOURCE)"
	@awk -v module=$(GATE_TOP) -v inner=$(GATE_TOP)_netlist -v instance=u_netlist -v fixed=1 \
	  -f dv/tests/model/shell.awk $(GATE_SOURCE) > $@.tmp || \
	  { echo "gate: FAILED, no shell of $(GATE_TOP) from $(GATE_SOURCE)" >&2; exit 1; }
	@mv $@.tmp $@

# Every unit but the one under test comes from its RTL
$(GATE_DIR)/rtl.f: gate-tools FORCE
	@mkdir -p $(GATE_DIR)
	@awk -v root=$(abspath rtl) -v unit="-F $(GATE_UNIT_LIST)" ' \
	  $$0 == unit { next } \
	  /^-F / { print "-F " root "/" $$2; next } \
	  /^\+incdir\+/ { print "+incdir+" root "/" substr($$0, 9); next } \
	  NF { print root "/" $$1 }' $(DESIGN_LIST) > $@
	@grep -q "$(GATE_TOP)" $@ && { echo "gate: FAILED, $(GATE_TOP) is still in the RTL list" >&2; exit 1; } || true

# A top-level test on the one-LSU bench, with the unit as a netlist
gate-test: $(GATE_DIR)/netlist.v $(GATE_DIR)/cells.v $(GATE_DIR)/rtl.f $(GATE_SHELL)
	@mkdir -p $(GATE_DIR)/sim
	@echo "gate: Verilator bench with the $(GATE_TOP) netlist, log $(GATE_DIR)/sim/build.log"
	@rm -f $(GATE_DIR)/sim/build.status
	@if $(VERILATOR) $(SIM_FLAGS) --main -Wno-lint -Wno-style -Mdir $(GATE_DIR)/sim -o Vsfl_tb_top --top sfl_tb_top \
	    -F $(MACRO_SIM_LIST) -f $(GATE_DIR)/rtl.f $(GATE_DIR)/cells.v $(GATE_DIR)/netlist.v -F dv/gate/gate.f $(GATE_SHELL) \
	    > $(GATE_DIR)/sim/build.log 2>&1 && \
	  $(MAKE) --no-print-directory $(sim_jobs) -C $(GATE_DIR)/sim -f Vsfl_tb_top.mk $(SIM_MAKE_FLAGS) \
	    >> $(GATE_DIR)/sim/build.log 2>&1; then \
	  echo ok > $(GATE_DIR)/sim/build.status; \
	else \
	  echo failed > $(GATE_DIR)/sim/build.status; \
	  awk '/%Error|error:/ && shown++ < 10 { print "  " $$0 }' $(GATE_DIR)/sim/build.log; \
	  echo "gate: FAILED, the bench did not build" >&2; exit 1; \
	fi
	@scripts/run_test.sh gate_$(GATE_TEST) $(GATE_DIR)/sim/Vsfl_tb_top $(GATE_DIR)/sim/build.status \
	  $(GATE_DIR)/gate_$(GATE_TEST).result $(GATE_SEED) 1800 +TEST=$(GATE_TEST)
	@[ "$$(cut -d' ' -f1 $(GATE_DIR)/gate_$(GATE_TEST).result)" = PASS ] || \
	  { echo "gate: FAILED, $(GATE_TEST) on the $(GATE_TOP) netlist" >&2; exit 1; }
	@echo "gate: $(GATE_TEST) passed with the $(GATE_TOP) netlist"
