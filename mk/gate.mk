# Gate-level checks of one unit netlist

IVERILOG ?= iverilog
VVP ?= vvp
GATE_TOP ?= sfl_cfg
GATE_SEED ?= 1

# Layout build of each unit that is laid out at a reduced size
gate_build_sfl_dtlb := dtlb16
gate_build_sfl_lq := lq8
gate_build_sfl_sb := sb4
gate_build_sfl_sq := sq12
gate_build_sfl_mshr := mshr4
GATE_BUILD ?= $(or $(gate_build_$(GATE_TOP)),default)
GATE_BUILD_LIST := rtl/builds/$(GATE_BUILD).f
GATE_PARAMS := $(shell grep -hoE '^-G[A-Z_]+=[0-9]+$$' $(GATE_BUILD_LIST) 2>/dev/null)
GATE_DEFINES := $(shell grep -hoE '^\+define\+[A-Z_]+=[0-9]+$$' $(GATE_BUILD_LIST) 2>/dev/null)
GATE_PLUSARGS := $(patsubst -G%,+%,$(GATE_PARAMS))

GATE_DIR := $(abspath $(BUILD)/gate/$(GATE_TOP)-$(GATE_BUILD))
GATE_NETLIST ?= $(BUILD)/synth/results/asap7/$(GATE_TOP)/base/1_2_yosys.v
GATE_RECORD := $(dir $(GATE_NETLIST))netlist_source.txt
GATE_PLATFORM := $(FLOW_HOME)/platforms/asap7
GATE_LIBERTY := $(sort $(wildcard $(GATE_PLATFORM)/lib/NLDM/asap7sc7p5t_*_RVT_TT_nldm_2*.lib*))
GATE_CELL_MODELS := $(sort $(wildcard $(GATE_PLATFORM)/verilog/stdcell/asap7sc7p5t_*.v))
GATE_SOURCE := $(firstword $(wildcard rtl/*/$(GATE_TOP).sv))
GATE_SHELL := $(GATE_DIR)/$(GATE_TOP).sv
GATE_LSU_TOP := $(GATE_DIR)/$(TOP).sv
GATE_MACRO_MODELS := $(addprefix $(dir $(MACRO_SIM_LIST)),$(shell cat $(MACRO_SIM_LIST) 2>/dev/null))
GATE_RESET_BENCH := dv/gate/tb_reset_$(GATE_TOP).sv
GATE_UNIT_LIST := $(notdir $(patsubst %/,%,$(dir $(GATE_SOURCE))))/$(GATE_TOP).f

# Top-level test of each unit with a gate-level check
gate_test_sfl_cfg := cfg_smoke
gate_test_sfl_amo := amo_ops
gate_test_sfl_agu := lsu_split
gate_test_sfl_mdp := mdp_pair_trains
gate_test_sfl_dtlb := xl_sv39_pages
gate_test_sfl_lq := lsu_random
gate_test_sfl_sb := lsu_random
gate_test_sfl_sq := lsu_forward
gate_test_sfl_mshr := lsu_hit_miss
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
	@[ -s $(GATE_NETLIST) ] || { echo "gate: FAILED, no netlist $(GATE_NETLIST), run make synth SYNTH_TOP=$(GATE_TOP) SYNTH_BUILD=$(GATE_BUILD) first" >&2; exit 1; }
	@[ -f $(GATE_BUILD_LIST) ] || { echo "gate: FAILED, no build list $(GATE_BUILD_LIST)" >&2; exit 1; }
	@[ -s $(GATE_RECORD) ] || { echo "gate: FAILED, no source record $(GATE_RECORD), so the unit and build of the netlist are not known" >&2; exit 1; }
	@expected=$$(scripts/netlist_source.sh $(GATE_TOP) $(GATE_BUILD)); \
	for field in top build sources; do \
	  want=$$(awk -v field=$$field '$$1 == field { print $$2 }' <<< "$$expected"); \
	  have=$$(awk -v field=$$field '$$1 == field { print $$2 }' $(GATE_RECORD)); \
	  [ -n "$$want" ] && [ "$$want" = "$$have" ] || \
	    { echo "gate: FAILED, the netlist has $$field '$$have' in $(GATE_RECORD), where $(GATE_TOP) of build $(GATE_BUILD) in this tree has '$$want'" >&2; exit 1; }; \
	done; \
	echo "gate: netlist of $(GATE_TOP), build $(GATE_BUILD), synthesized from tree $$(awk '$$1 == "tree" { print $$2 }' $(GATE_RECORD))"
	@awk '!/^-F \.\.\/$(TOP)\.f$$/ && !/^-G[A-Z_]+=[0-9]+$$/ && !/^\+define\+[A-Z_]+=[0-9]+$$/ && NF { \
	  print "gate: FAILED, line " FNR " of $(GATE_BUILD_LIST) is not a parameter or define: " $$0 > "/dev/stderr"; bad = 1 } \
	  END { exit bad }' $(GATE_BUILD_LIST)
	@[ -n "$(GATE_MACRO_MODELS)" ] || { echo "gate: FAILED, no macro models in $(MACRO_SIM_LIST)" >&2; exit 1; }
	@[ -n "$(GATE_SOURCE)" ] || { echo "gate: FAILED, no rtl/<unit>/$(GATE_TOP).sv" >&2; exit 1; }
	@[ -f rtl/$(GATE_UNIT_LIST) ] || { echo "gate: FAILED, no file list for $(GATE_TOP) in rtl/" >&2; exit 1; }
	@[ -f $(GATE_RESET_BENCH) ] || { echo "gate: FAILED, $(GATE_RESET_BENCH) is missing, so $(GATE_TOP) has no reset bench" >&2; exit 1; }
	@[ -n "$(GATE_TEST)" ] || { echo "gate: FAILED, $(GATE_TOP) has no top-level test, name one with GATE_TEST=<test>" >&2; exit 1; }
	@[ -n "$(GATE_LIBERTY)" ] || { echo "gate: FAILED, no ASAP7 Liberty files in $(GATE_PLATFORM)" >&2; exit 1; }
	@[ -n "$(GATE_CELL_MODELS)" ] || { echo "gate: FAILED, no ASAP7 cell models in $(GATE_PLATFORM)" >&2; exit 1; }

# Rename the netlist module, so that it sits beside the RTL of the other units
$(GATE_DIR)/netlist.v: gate-tools FORCE
	@mkdir -p $(GATE_DIR)
	@echo "gate: netlist $(GATE_NETLIST), build $(GATE_BUILD)"
	@sed 's/^module $(GATE_TOP)(/module $(GATE_TOP)_netlist(/' $(GATE_NETLIST) > $@
	@grep -q "^module $(GATE_TOP)_netlist(" $@ || { echo "gate: FAILED, no module $(GATE_TOP) in $(GATE_NETLIST)" >&2; exit 1; }

# Starting from X in Icarus, every control output must be known after reset
gate-reset: $(GATE_DIR)/netlist.v
	@echo "gate: Icarus on the $(GATE_TOP) netlist with the ASAP7 cell models, log $(GATE_DIR)/reset.log"
	@$(IVERILOG) -g2012 -I dv/gate -o $(GATE_DIR)/reset.vvp -s tb_reset_$(GATE_TOP) $(GATE_RESET_BENCH) \
	  $(GATE_DIR)/netlist.v $(GATE_MACRO_MODELS) $(GATE_CELL_MODELS) > $(GATE_DIR)/reset_build.log 2>&1 || \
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

# Set the build's parameters as the defaults of a copy of a module, so that
# the LSU top passes them down without a change to the bench
gate_set_defaults = for setting in $(patsubst -G%,%,$(GATE_PARAMS)); do \
	  sed -i -E "s/^(\s*parameter\s+int\s+unsigned\s+$${setting%%=*}\s*=\s*)[0-9]+/\1$${setting\#*=}/" $(1); \
	done

# Copy the LSU top with the build's parameters
$(GATE_LSU_TOP): gate-tools FORCE
	@mkdir -p $(GATE_DIR)
	@echo "gate: $(TOP) with the settings of $(GATE_BUILD_LIST): $(or $(strip $(GATE_PARAMS) $(GATE_DEFINES)),none)"
	@cp rtl/top/$(TOP).sv $@.tmp
	@$(call gate_set_defaults,$@.tmp)
	@for setting in $(patsubst -G%,%,$(GATE_PARAMS)); do \
	  grep -qE "^\s*parameter\s+int\s+unsigned\s+$${setting%%=*}\s*=\s*$${setting#*=}\b" $@.tmp || \
	    { echo "gate: FAILED, no parameter $${setting%%=*} in rtl/top/$(TOP).sv" >&2; exit 1; }; \
	done
	@mv $@.tmp $@

# Give the netlist the parameters and ports of the unit. The unit's
# parameters that the build sets take its values, which the netlist has built in.
$(GATE_SHELL): gate-tools FORCE
	@mkdir -p $(GATE_DIR)
	@echo "gate: shell of $(GATE_TOP)_netlist from $(GATE_SOURCE)"
	@cp $(GATE_SOURCE) $(GATE_DIR)/source.sv
	@$(call gate_set_defaults,$(GATE_DIR)/source.sv)
	@awk -v module=$(GATE_TOP) -v inner=$(GATE_TOP)_netlist -v instance=u_netlist -v fixed=1 \
	  -f dv/tests/model/shell.awk $(GATE_DIR)/source.sv > $@.tmp || \
	  { echo "gate: FAILED, no shell of $(GATE_TOP) from $(GATE_SOURCE)" >&2; exit 1; }
	@mv $@.tmp $@

# Every unit but the one under test comes from its RTL, and the top from its
# copy. The unit's own package stays, because its shell imports it.
$(GATE_DIR)/rtl.f: gate-tools FORCE
	@mkdir -p $(GATE_DIR)
	@awk -v root=$(abspath rtl) -v unit="-F $(GATE_UNIT_LIST)" -v top=top/$(TOP).sv -v copy=$(GATE_LSU_TOP) ' \
	  $$0 == unit { \
	    folder = $$2; sub(/\/[^\/]*$$/, "", folder); \
	    while ((getline line < (root "/" $$2)) > 0) if (line ~ /_pkg\.sv$$/) print root "/" folder "/" line; \
	    next } \
	  $$1 == top { print copy; next } \
	  /^-F / { print "-F " root "/" $$2; next } \
	  /^\+incdir\+/ { print "+incdir+" root "/" substr($$0, 9); next } \
	  NF { print root "/" $$1 }' $(DESIGN_LIST) > $@
	@grep -vx "$(GATE_LSU_TOP)" $@ | grep -v "_pkg\.sv$$" | grep -qE "/$(GATE_TOP)[._]" && \
	  { echo "gate: FAILED, $(GATE_TOP) is still in the RTL list" >&2; exit 1; } || true
	@grep -qx "$(GATE_LSU_TOP)" $@ || { echo "gate: FAILED, no top/$(TOP).sv in $(DESIGN_LIST)" >&2; exit 1; }

# A top-level test on the one-LSU bench, with the unit as a netlist
gate-test: $(GATE_DIR)/netlist.v $(GATE_DIR)/cells.v $(GATE_DIR)/rtl.f $(GATE_SHELL) $(GATE_LSU_TOP)
	@mkdir -p $(GATE_DIR)/sim
	@echo "gate: Verilator bench of build $(GATE_BUILD) with the $(GATE_TOP) netlist, log $(GATE_DIR)/sim/build.log"
	@rm -f $(GATE_DIR)/sim/build.status
	@if $(VERILATOR) $(SIM_FLAGS) $(GATE_DEFINES) --main -Wno-lint -Wno-style -Mdir $(GATE_DIR)/sim -o Vsfl_tb_top --top sfl_tb_top \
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
	  $(GATE_DIR)/gate_$(GATE_TEST).result $(GATE_SEED) 1800 +TEST=$(GATE_TEST) $(GATE_PLUSARGS)
	@[ "$$(cut -d' ' -f1 $(GATE_DIR)/gate_$(GATE_TEST).result)" = PASS ] || \
	  { echo "gate: FAILED, $(GATE_TEST) on the $(GATE_TOP) netlist, build $(GATE_BUILD)" >&2; exit 1; }
	@echo "gate: $(GATE_TEST) passed with the $(GATE_TOP) netlist, build $(GATE_BUILD)"
