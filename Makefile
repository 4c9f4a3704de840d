# Sawfish-LSU build, lint, test and elaboration

SHELL := /bin/bash
.SHELLFLAGS := -eu -o pipefail -c
.DEFAULT_GOAL := all

BUILD ?= build
NPROC := $(shell nproc 2>/dev/null || echo 1)

VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
VERIBLE_FORMAT ?= verible-verilog-format

# Design file lists
TOP := sfl_lsu
DESIGN_LIST := rtl/sfl_lsu.f
COMMON_LIST := rtl/common/common.f
PKG := rtl/sfl_pkg.sv
MACRO_SIM_LIST := rtl/common/macros/macros_sim.f
BUILD_LISTS := $(sort $(wildcard rtl/builds/*.f))
UNIT_LISTS := $(sort $(wildcard rtl/*/sfl_*.f))
COMMON_TOPS := $(sort $(basename $(notdir $(wildcard rtl/common/sfl_*.sv))))
# Elaborate the default and the smallest build. The other builds differ from
# these only in sizes that the two runs already take to each end, and the
# layout builds are elaborated by every synthesis run of them.
ELAB_LISTS := rtl/builds/default.f rtl/builds/min.f
WAIVERS := lint/verilator_waivers.vlt

# Verilator flags
LINT_FLAGS := --lint-only -Wall $(WAIVERS)
SLANG_FLAGS := -q --error-limit=100 -Werror
SIM_JOBS ?= $(NPROC)
# Benches run for seconds but take minutes to compile, so the C++ is built at
# -O1, the run-once construction code at -O0, and long functions are split so
# that no single file dominates a parallel compile
SIM_OPT ?= -O1
# Keep an elaboration $error or $fatal fatal under -Wno-fatal, so that no
# bench is built with parameters that the RTL refuses
ELAB_CHECKS := -Werror-USERERROR -Werror-USERFATAL
SIM_FLAGS := --cc --exe --timing --assert -Wno-fatal $(ELAB_CHECKS) --x-assign unique --x-initial unique \
             --output-split-cfuncs 2000 $(WAIVERS)
SIM_MAKE_FLAGS = OPT_FAST=$(SIM_OPT) OPT_GLOBAL=$(SIM_OPT) OPT_SLOW=-O0 OBJCACHE=$(OBJCACHE)

# Compile through ccache where it is installed. The cache lives in the build
# folder and is shared by every bench and mutant build started from here.
OBJCACHE ?= $(shell command -v ccache 2>/dev/null)
export CCACHE_DIR ?= $(abspath $(BUILD))/ccache

# A C++ compile joins the job slots of make -j, and takes SIM_JOBS of its own
# when make runs without -j
sim_jobs = $(if $(findstring jobserver,$(MAKEFLAGS)),,-j$(SIM_JOBS))

# Tests
TESTS :=
include dv/tests.mk
KNOWN_FAILING := dv/known_failing.txt
ONLY ?=
RUN_TESTS := $(if $(ONLY),$(ONLY),$(TESTS))

.PHONY: all help lint test elab model synth programs mutants coverage format clean tools list-tests FORCE
FORCE:

all: lint test elab

help:
	@echo "Targets:"
	@echo "  lint     Verilator -Wall and slang on every build and unit file list"
	@echo "  test     every test in dv/tests.mk (ONLY=<names> runs a subset)"
	@echo "  elab     Yosys elaboration of the default and smallest builds with structural checks"
	@echo "  model    protocol models (mk/model.mk)"
	@echo "  synth    synthesis and timing of the default build (SYNTH_TOP=<unit> for one unit)"
	@echo "  programs RV64 programs and their memory traces (mk/programs.mk)"
	@echo "  mutants  mutant runs for the units in dv/mutants/enabled_units.txt"
	@echo "  coverage line, branch and cover point coverage of rtl/ on the one-LSU bench (mk/coverage.mk)"
	@echo "  formal   SymbiYosys proofs in dv/formal (mk/formal.mk)"
	@echo "  format   Verible formatting in place (FORMAT_FILES=<files> for a subset)"
	@echo "  clean    remove $(BUILD)"
	@echo "Outputs go under BUILD=$(BUILD)."

# Print the test names, for scripts
list-tests:
	@echo $(TESTS)

# Tool check
tools:
	@for tool in $(VERILATOR) $(SLANG) $(YOSYS) jq timeout shuf; do \
	  if ! command -v $$tool >/dev/null; then \
	    echo "tools: $$tool is not installed, so the checks cannot run" >&2; exit 1; \
	  fi; \
	done
	@if ! $(VERILATOR) --version | grep -qE "^Verilator 5\."; then \
	  echo "tools: Verilator 5 is needed, found $$($(VERILATOR) --version)" >&2; exit 1; \
	fi
	@if ! $(YOSYS) -q -p "help read_slang" >/dev/null 2>&1; then \
	  echo "tools: $(YOSYS) has no read_slang command" >&2; exit 1; \
	fi
	@echo "tools: $$($(VERILATOR) --version)"
	@echo "tools: $$($(SLANG) --version)"
	@echo "tools: $$($(YOSYS) -V)"

# ---------------------------------------------------------------------------
# Lint
# ---------------------------------------------------------------------------

# One job per file list and tool. A job records PASS or FAIL and never
# stops make, so that every list is reported before lint fails.
LINT_DIR := $(BUILD)/lint
lint_name = $(basename $(notdir $(1)))

define lint_build
$(LINT_DIR)/build-$(call lint_name,$(1)).verilator: FORCE | tools
	@mkdir -p $(LINT_DIR)
	@echo "lint: verilator $(1)"
	@if $(VERILATOR) $(LINT_FLAGS) -F $(MACRO_SIM_LIST) -F $(1) --top $(TOP) \
	    > $$@.log 2>&1; then echo PASS > $$@; else echo FAIL > $$@; fi
$(LINT_DIR)/build-$(call lint_name,$(1)).slang: FORCE | tools
	@mkdir -p $(LINT_DIR)
	@echo "lint: slang $(1)"
	@if $(SLANG) $(SLANG_FLAGS) -F $(MACRO_SIM_LIST) -F $(1) --top $(TOP) \
	    > $$@.log 2>&1; then echo PASS > $$@; else echo FAIL > $$@; fi
LINT_JOBS += $(LINT_DIR)/build-$(call lint_name,$(1)).verilator
LINT_JOBS += $(LINT_DIR)/build-$(call lint_name,$(1)).slang
endef

# A unit list names only the unit's own files, so the shared files go first
define lint_unit
$(LINT_DIR)/unit-$(call lint_name,$(1)).verilator: FORCE | tools
	@mkdir -p $(LINT_DIR)
	@echo "lint: verilator $(1)"
	@if $(VERILATOR) $(LINT_FLAGS) -F $(COMMON_LIST) $(PKG) -F $(MACRO_SIM_LIST) -F $(1) \
	    --top $(call lint_name,$(1)) > $$@.log 2>&1; then echo PASS > $$@; else echo FAIL > $$@; fi
$(LINT_DIR)/unit-$(call lint_name,$(1)).slang: FORCE | tools
	@mkdir -p $(LINT_DIR)
	@echo "lint: slang $(1)"
	@if $(SLANG) $(SLANG_FLAGS) -F $(COMMON_LIST) $(PKG) -F $(MACRO_SIM_LIST) -F $(1) \
	    --top $(call lint_name,$(1)) > $$@.log 2>&1; then echo PASS > $$@; else echo FAIL > $$@; fi
LINT_JOBS += $(LINT_DIR)/unit-$(call lint_name,$(1)).verilator
LINT_JOBS += $(LINT_DIR)/unit-$(call lint_name,$(1)).slang
endef

# Each shared primitive alone, at its default parameters
define lint_common
$(LINT_DIR)/common-$(1).verilator: FORCE | tools
	@mkdir -p $(LINT_DIR)
	@echo "lint: verilator $(1)"
	@if $(VERILATOR) $(LINT_FLAGS) -F $(COMMON_LIST) -F $(MACRO_SIM_LIST) --top $(1) \
	    > $$@.log 2>&1; then echo PASS > $$@; else echo FAIL > $$@; fi
$(LINT_DIR)/common-$(1).slang: FORCE | tools
	@mkdir -p $(LINT_DIR)
	@echo "lint: slang $(1)"
	@if $(SLANG) $(SLANG_FLAGS) -F $(COMMON_LIST) -F $(MACRO_SIM_LIST) --top $(1) \
	    > $$@.log 2>&1; then echo PASS > $$@; else echo FAIL > $$@; fi
LINT_JOBS += $(LINT_DIR)/common-$(1).verilator
LINT_JOBS += $(LINT_DIR)/common-$(1).slang
endef

# A build list that sets only parameters at their defaults elaborates exactly
# like an earlier list, so it is linted once under that list's name
TOP_DEFAULTS := $(shell sed -nE 's/^[[:space:]]*parameter[[:space:]]+int[[:space:]]+unsigned[[:space:]]+([A-Z_]+)[[:space:]]*=[[:space:]]*([0-9]+).*/-G\1=\2/p' rtl/top/$(TOP).sv)
build_key = $(shell grep -vxF $(addprefix -e ,$(TOP_DEFAULTS)) $(1) | sort | tr -d ' \n')
LINT_KEYS :=
define lint_pick
ifneq ($(filter $(call build_key,$(1)),$(LINT_KEYS)),)
LINT_SAME += $(1)
SAME_AS_$(1) := $(LIST_OF_$(call build_key,$(1)))
else
LINT_KEYS += $(call build_key,$(1))
LIST_OF_$(call build_key,$(1)) := $(1)
LINT_BUILD_LISTS += $(1)
endif
endef
$(foreach list,$(BUILD_LISTS),$(eval $(call lint_pick,$(list))))

LINT_JOBS :=
$(foreach list,$(LINT_BUILD_LISTS),$(eval $(call lint_build,$(list))))
$(foreach list,$(UNIT_LISTS),$(eval $(call lint_unit,$(list))))
$(foreach top,$(COMMON_TOPS),$(eval $(call lint_common,$(top))))

lint: $(LINT_JOBS)
	@if [ ! -f $(DESIGN_LIST) ]; then \
	  echo "lint: FAILED, $(DESIGN_LIST) is missing, so the design cannot be linted" >&2; exit 1; \
	fi
	@if [ -z "$(BUILD_LISTS)" ]; then \
	  echo "lint: FAILED, no build lists in rtl/builds" >&2; exit 1; \
	fi
	@$(foreach list,$(LINT_SAME),echo "lint: $(list) sets only default parameters, so it is linted as $(SAME_AS_$(list))";) true
	@failed=0; \
	for job in $(LINT_JOBS); do \
	  result=$$(cat $$job); \
	  echo "lint: $$result $$(basename $$job)"; \
	  if [ "$$result" != PASS ]; then \
	    failed=$$((failed + 1)); \
	    awk '/%(Warning|Error)|error:|warning:|^[<>] / && shown++ < 20 { print "  " $$0 }' $$job.log; \
	    echo "  full log: $$job.log"; \
	  fi; \
	done; \
	if [ $$failed -ne 0 ]; then echo "lint: FAILED, $$failed of $(words $(LINT_JOBS)) jobs" >&2; exit 1; fi; \
	echo "lint: all $(words $(LINT_JOBS)) jobs passed"

# ---------------------------------------------------------------------------
# Tests
# ---------------------------------------------------------------------------

TEST_DIR := $(BUILD)/tests
SIM_DIR := $(BUILD)/sim

# Settings of one test, with their defaults
test_bench = $(or $(BENCH_$(1)),$(firstword $(wildcard dv/unit/$(1) dv/tests/$(1))),dv/unit/$(1))
test_top = $(or $(TOP_$(1)),tb_$(notdir $(call test_bench,$(1))))
binary_bench = $(if $(filter $(call test_bench,$(1)),$(SHAPED_BENCHES)),$(SHARED_BENCH),$(call test_bench,$(1)))
test_binary_key = $(if $(VFLAGS_$(1)),$(1),$(notdir $(call binary_bench,$(1)))$(if $(call test_plain,$(1)),_plain))
test_seed = $(or $(SEED_$(1)),1)
test_timeout = $(or $(TIMEOUT_$(1)),600)

# Coverage settings and the coverage target
ifneq ($(wildcard mk/coverage.mk),)
include mk/coverage.mk
else
COV_TESTS :=
COV_MODEL_BENCHES :=
coverage:
	@echo "coverage: FAILED, mk/coverage.mk is missing, so coverage cannot be measured" >&2
	@exit 1
endif

# The top-level benches share one testbench build, which takes the LSU as a
# library verilated on its own. A shaped bench runs that build with the
# plusargs of its folder (hart count, behavioral LSU). A relinked bench links
# the same objects with an LSU library of its own parameters, which its tb.f
# gives as -G lines and the testbench reads as plusargs.
SHARED_BENCH := dv/tests/lsu
SHAPED_BENCHES := $(patsubst %/plusargs,%,$(wildcard dv/tests/*/plusargs))
RELINKED_BENCHES := dv/tests/lsu_min
MODEL_BENCHES := $(SHARED_BENCH) $(RELINKED_BENCHES)
$(foreach b,$(SHAPED_BENCHES),$(eval BENCH_ARGS_$(b) := $(shell cat $(b)/plusargs)))
$(foreach b,$(RELINKED_BENCHES),$(eval BENCH_ARGS_$(b) := $(patsubst -G%,+%,$(shell grep -hoE '^-G[A-Z_]+=[0-9]+' $(b)/tb.f))))
# A test whose coverage is never read (a seed case, a four-LSU or behavioral
# LSU test, a throughput run) runs on a relinked copy of the shared bench
# with a library that has no coverage points. The points cost about 60% of
# the run time of a top-level test.
test_plain = $(and $(filter $(SHARED_BENCH),$(call binary_bench,$(1))),$(if $(filter $(1),$(COV_TESTS)),,1))

MODEL_LIST := dv/tests/model/model.f
MODEL_PARAMS := LQ_DEPTH SQ_DEPTH MSHR_COUNT NUM_WAYS
MODEL_DEFINES := SFL_SB_DEPTH SFL_DTLB_ENTRIES
MODEL_FLAGS := --cc --timing --assert -Wno-fatal $(ELAB_CHECKS) --x-assign unique --x-initial unique \
               --output-split-cfuncs 2000 -CFLAGS -DVL_TIME_CONTEXT --lib-create sfl_lsu_model $(WAIVERS)
MODEL_FILES := sfl_lsu_model.o V$(TOP)__ALL.a
empty :=
space := $(empty) $(empty)
model_flags = $(sort $(shell grep -hoE '^(-G($(subst $(space),|,$(MODEL_PARAMS)))|\+define\+($(subst $(space),|,$(MODEL_DEFINES))))=[0-9]+' \
                $(1)/tb.f 2>/dev/null) \
                $(filter $(foreach p,$(MODEL_PARAMS),-G$(p)=%) $(foreach d,$(MODEL_DEFINES),+define+$(d)=%),$(2)))
model_coverage = $(if $(filter no,$(COVERAGE)),,$(if $(filter $(1),$(COV_MODEL_BENCHES)),_cov))
model_key = lsu_model$(subst $(space),,$(subst =,,$(subst +define+SFL_,_,$(subst -G,_,$(call model_flags,$(1),$(2))))))$(if $(3),,$(call model_coverage,$(1)))
bench_model = $(if $(filter $(1),$(MODEL_BENCHES)),$(call model_key,$(1),$(2),$(3)))
SHARED_MODEL := $(call bench_model,$(SHARED_BENCH),)

# The benches reach the library through a shell with the port list of the top
LIB_SHELL := $(SIM_DIR)/shell/$(TOP).sv
$(LIB_SHELL): rtl/top/$(TOP).sv dv/tests/model/shell.awk
	@mkdir -p $(@D)
	@echo "build: library shell from rtl/top/$(TOP).sv"
	@awk -f dv/tests/model/shell.awk rtl/top/$(TOP).sv > $@.tmp
	@mv $@.tmp $@

# One LSU library per parameter set, taken from the -G and +define lines of the
# bench and the test. A library with coverage also carries the bound cover points.
# Verilator draws the wrapper hash at random on every run, and the bench
# objects check it, so every library takes the hash of the library that the
# bench was compiled against: with BENCH_OBJECTS set, the main build's library
# of the same name or its coverage form, and otherwise the shared bench's
# library. COVERAGE=no builds the libraries without coverage points, for runs
# whose coverage is never read (the mutant rows).
model_hash_source = $(if $(BENCH_OBJECTS),$(firstword $(wildcard $(BENCH_OBJECTS)/sim/$(1) $(BENCH_OBJECTS)/sim/$(1)_cov)),$(if $(filter-out $(SHARED_MODEL),$(1)),$(SIM_DIR)/$(SHARED_MODEL)))
define sim_model
$(SIM_DIR)/$(1)/build.status: $(if $(BENCH_OBJECTS),,$(if $(call model_hash_source,$(1)),$(SIM_DIR)/$(SHARED_MODEL)/build.status)) FORCE | tools
	@mkdir -p $(SIM_DIR)/$(1)
	@echo "build: LSU library $(1) $(2)"
	@rm -f $$@
	@if [ ! -f $(MODEL_LIST) ]; then \
	  echo "build: $(1) FAILED, $(MODEL_LIST) is missing" | tee $(SIM_DIR)/$(1)/build.log; \
	  echo failed > $$@; \
	elif $(VERILATOR) $(MODEL_FLAGS) $(if $(3),$(COV_LIB_FLAGS)) $(2) -Mdir $(SIM_DIR)/$(1) --top $(TOP) \
	    -F $(MODEL_LIST) $(if $(3),$(COV_LIB_FILES)) > $(SIM_DIR)/$(1)/build.log 2>&1 && \
	  $(if $(call model_hash_source,$(1)),hash=$$$$(sed -n 's/.*expected_hash__V = \([0-9]*\)U;.*/\1/p' \
	    $(call model_hash_source,$(1))/sfl_lsu_model.cpp) && [ -n "$$$$hash" ] && \
	  { grep -q "expected_hash__V = $$$${hash}U;" $(SIM_DIR)/$(1)/sfl_lsu_model.cpp || \
	    sed -i "s/expected_hash__V = [0-9]*U;/expected_hash__V = $$$${hash}U;/" $(SIM_DIR)/$(1)/sfl_lsu_model.cpp; } && )\
	  $(MAKE) --no-print-directory $$(sim_jobs) -C $(SIM_DIR)/$(1) -f V$(TOP).mk $(SIM_MAKE_FLAGS) \
	    $(MODEL_FILES) >> $(SIM_DIR)/$(1)/build.log 2>&1; then \
	  echo ok > $$@; echo "build: $(1) done"; \
	else \
	  echo failed > $$@; echo "build: $(1) FAILED, see $(SIM_DIR)/$(1)/build.log"; \
	  awk '/%Error|error:/ && shown++ < 10 { print "  " $$$$0 }' $(SIM_DIR)/$(1)/build.log; \
	fi
endef

# Verilate the shared bench, or take its verilated and compiled objects and
# relink them with another library: for a relinked bench, and for every
# library bench with BENCH_OBJECTS set, which lets a mutant run relink its own
# library with the objects of the main build
bench_verilate = $(VERILATOR) $(SIM_FLAGS) $(4) $(if $(call model_coverage,$(2)),$(COV_BENCH_FLAGS),--main) \
  -Mdir $(SIM_DIR)/$(1) -o V$(3) --top $(3) -F $(2)/tb.f \
  $(if $(5),$(LIB_SHELL) $(SIM_DIR)/$(5)/sfl_lsu_model.sv)
bench_origin = $(if $(BENCH_OBJECTS),$(BENCH_OBJECTS)/sim,$(SIM_DIR))/$(notdir $(SHARED_BENCH))
bench_relinked = $(and $(2),$(or $(BENCH_OBJECTS),$(filter-out $(notdir $(SHARED_BENCH)),$(1))))
bench_copy = rm -rf $(SIM_DIR)/$(1).copy && cp -a $(bench_origin) $(SIM_DIR)/$(1).copy && \
  rm -rf $(SIM_DIR)/$(1) && mv $(SIM_DIR)/$(1).copy $(SIM_DIR)/$(1) && rm -f $(SIM_DIR)/$(1)/V$(3)
bench_source = $(if $(call bench_relinked,$(1),$(5)),$(bench_copy),$(bench_verilate))

# One binary per bench, or per test when the test has its own build flags.
# The binary is relinked when its library is newer.
define sim_binary
$(SIM_DIR)/$(1)/build.status: $(if $(5),$(SIM_DIR)/$(5)/build.status $(LIB_SHELL)) \
    $(if $(and $(call bench_relinked,$(1),$(5)),$(if $(BENCH_OBJECTS),,1)),$(bench_origin)/build.status) FORCE | tools $(MODEL_STATUS)
	@mkdir -p $(SIM_DIR)/$(1)
	@echo "build: $(1) from $(2)/tb.f, top $(3)$(if $(call bench_relinked,$(1),$(5)), with the objects of $(bench_origin) and library $(5))"
	@rm -f $$@
	@if [ ! -f $(2)/tb.f ]; then \
	  echo "build: $(1) FAILED, $(2)/tb.f is missing" | tee $(SIM_DIR)/$(1)/build.log; \
	  echo failed > $$@; \
	elif [ -n "$(5)" ] && [ "$$$$(cat $(SIM_DIR)/$(5)/build.status 2>/dev/null)" != ok ]; then \
	  echo "build: $(1) FAILED, the LSU library in $(SIM_DIR)/$(5) did not build" | tee $(SIM_DIR)/$(1)/build.log; \
	  echo failed > $$@; \
	elif $(call bench_source,$(1),$(2),$(3),$(4),$(5)) > $(SIM_DIR)/$(1).log 2>&1 && \
	  mv $(SIM_DIR)/$(1).log $(SIM_DIR)/$(1)/build.log && \
	  for file in $(if $(5),$(addprefix $(SIM_DIR)/$(5)/,$(MODEL_FILES))); do \
	    [ $$$$file -ot $(SIM_DIR)/$(1)/V$(3) ] || rm -f $(SIM_DIR)/$(1)/V$(3); \
	  done && \
	  $(MAKE) --no-print-directory $$(sim_jobs) -C $(SIM_DIR)/$(1) -f V$(3).mk $(SIM_MAKE_FLAGS) \
	    $(if $(5),USER_LDLIBS="$(addprefix $(abspath $(SIM_DIR)/$(5))/,$(MODEL_FILES))") \
	    >> $(SIM_DIR)/$(1)/build.log 2>&1; then \
	  echo ok > $$@; echo "build: $(1) done"; \
	else \
	  [ ! -f $(SIM_DIR)/$(1).log ] || mv $(SIM_DIR)/$(1).log $(SIM_DIR)/$(1)/build.log; \
	  echo failed > $$@; echo "build: $(1) FAILED, see $(SIM_DIR)/$(1)/build.log"; \
	  awk '/%Error|error:/ && shown++ < 10 { print "  " $$$$0 }' $(SIM_DIR)/$(1)/build.log; \
	fi
endef

# Run one test. A test on a bench whose library has coverage writes its own
# data file for make coverage.
test_binary = $(SIM_DIR)/$(call test_binary_key,$(1))/V$(call test_top,$(1))
test_coverage = $(if $(call test_plain,$(1)),,$(call model_coverage,$(call test_bench,$(1))))
library_args = $(if $(call bench_model,$(call binary_bench,$(1)),),$(patsubst -G%,+%,$(filter -G%,$(VFLAGS_$(1)))))
run_one_test = $(if $(call test_coverage,$(1)),mkdir -p $(COV_DIR)/data && rm -f $(call cov_data,$(1)) && ) \
  scripts/run_test.sh $(1) $(call test_binary,$(1)) $(SIM_DIR)/$(call test_binary_key,$(1))/build.status \
    $(TEST_DIR)/$(1).result $(call test_seed,$(1)) $(call test_timeout,$(1)) \
    $(BENCH_ARGS_$(call test_bench,$(1))) $(call library_args,$(1)) $(ARGS_$(1)) \
    $(if $(call test_coverage,$(1)),+verilator+coverage+file+$(call cov_data,$(1)))

# With KEEP_PASSED=yes a pass newer than the binary and the test list is kept
define sim_test
$(TEST_DIR)/$(1).result: $(SIM_DIR)/$(call test_binary_key,$(1))/build.status FORCE | $(BINARY_STATUS)
	@if [ "$(KEEP_PASSED)" = yes ] && [ $$@ -nt $(call test_binary,$(1)) ] && [ $$@ -nt dv/tests.mk ] && \
	    grep -q '^PASS ' $$@; then \
	  echo "test: $(1) PASS kept from the run that ended at $$$$(date -r $$@ +%H:%M:%S)"; \
	else \
	  $(call run_one_test,$(1)); \
	fi
endef

# Rules for every test that make test or make coverage can run
RULE_TESTS := $(sort $(RUN_TESTS) $(COV_TESTS))
BINARY_KEYS := $(sort $(foreach t,$(RULE_TESTS),$(call test_binary_key,$(t))))
$(foreach t,$(RULE_TESTS),$(eval BINARY_OF_$(call test_binary_key,$(t)) := $(t)))
$(foreach k,$(BINARY_KEYS),$(eval MODEL_OF_$(k) := $(call bench_model,$(call binary_bench,$(BINARY_OF_$(k))),$(VFLAGS_$(BINARY_OF_$(k))),$(call test_plain,$(BINARY_OF_$(k))))))
MODEL_KEYS := $(sort $(foreach k,$(BINARY_KEYS),$(MODEL_OF_$(k))))
$(foreach k,$(BINARY_KEYS),$(if $(MODEL_OF_$(k)),$(eval MODEL_SOURCE_$(MODEL_OF_$(k)) := $(k))))

# Build in three waves, so that make -j gives its slots to the LSU libraries
# first, then to the benches, then to the tests. Otherwise every small build
# holds one slot and the library compile, which every top-level test waits
# for, gets little more than one.
RUN_KEYS := $(sort $(foreach t,$(RUN_TESTS),$(call test_binary_key,$(t))))
MODEL_STATUS := $(foreach m,$(sort $(foreach k,$(RUN_KEYS),$(MODEL_OF_$(k)))),$(SIM_DIR)/$(m)/build.status)
BINARY_STATUS := $(foreach k,$(RUN_KEYS),$(SIM_DIR)/$(k)/build.status)
$(foreach m,$(MODEL_KEYS),$(eval $(call sim_model,$(m),$(call model_flags,$(call binary_bench,$(BINARY_OF_$(MODEL_SOURCE_$(m)))),$(VFLAGS_$(BINARY_OF_$(MODEL_SOURCE_$(m))))),$(filter %_cov,$(m)))))
$(foreach k,$(BINARY_KEYS),$(eval $(call sim_binary,$(k),$(call binary_bench,$(BINARY_OF_$(k))),$(call test_top,$(BINARY_OF_$(k))),$(VFLAGS_$(BINARY_OF_$(k))),$(MODEL_OF_$(k)))))
$(foreach t,$(RULE_TESTS),$(eval $(call sim_test,$(t))))
$(foreach t,$(COV_TESTS),$(eval $(call cov_reuse,$(t))))

# Start the multi-LSU tests first, because each runs several times longer
# than a one-LSU test and would otherwise finish alone at the end
LONG_TESTS := $(foreach t,$(RUN_TESTS),$(if $(filter dv/tests/lsu2 dv/tests/lsu4,$(BENCH_$(t))),$(t)))
TEST_QUEUE := $(LONG_TESTS) $(filter-out $(LONG_TESTS),$(RUN_TESTS))

test: $(foreach t,$(TEST_QUEUE),$(TEST_DIR)/$(t).result)
	@if [ -z "$(strip $(RUN_TESTS))" ]; then echo "test: FAILED, no tests listed" >&2; exit 1; fi
	@echo "test: summary"
	@ALL_TESTS="$(TESTS) $(SLOW_TESTS)" scripts/test_summary.sh $(KNOWN_FAILING) $(TEST_DIR) $(RUN_TESTS)

# ---------------------------------------------------------------------------
# Elaboration
# ---------------------------------------------------------------------------

ELAB_DIR := $(BUILD)/elab
ELAB_JOBS := $(foreach list,$(ELAB_LISTS),$(ELAB_DIR)/$(call lint_name,$(list)).status)

$(ELAB_DIR)/%.status: FORCE | tools
	@mkdir -p $(ELAB_DIR)/$*
	@if scripts/elab.sh rtl/builds/$*.f $(TOP) $(ELAB_DIR)/$* 2>&1 | tee $(ELAB_DIR)/$*/elab.log; \
	then echo PASS > $@; else echo FAIL > $@; fi

elab: $(ELAB_JOBS)
	@if [ ! -f $(DESIGN_LIST) ]; then \
	  echo "elab: FAILED, $(DESIGN_LIST) is missing, so the design cannot be elaborated" >&2; exit 1; \
	fi
	@failed=0; \
	for job in $(ELAB_JOBS); do \
	  echo "elab: $$(cat $$job) $$(basename $$job .status)"; \
	  [ "$$(cat $$job)" = PASS ] || failed=$$((failed + 1)); \
	done; \
	if [ $$failed -ne 0 ]; then echo "elab: FAILED, $$failed of $(words $(ELAB_JOBS)) builds" >&2; exit 1; fi; \
	echo "elab: all $(words $(ELAB_JOBS)) builds passed"

# ---------------------------------------------------------------------------
# Protocol models
# ---------------------------------------------------------------------------

ifneq ($(wildcard mk/model.mk),)
include mk/model.mk
else
model:
	@echo "model: FAILED, mk/model.mk is missing, so no protocol model can run" >&2
	@exit 1
endif

# ---------------------------------------------------------------------------
# Formal proofs
# ---------------------------------------------------------------------------

ifneq ($(wildcard mk/formal.mk),)
include mk/formal.mk
else
formal:
	@echo "formal: FAILED, mk/formal.mk is missing, so no proof can run" >&2
	@exit 1
endif

# ---------------------------------------------------------------------------
# Synthesis and programs, outside CI
# ---------------------------------------------------------------------------

ifneq ($(wildcard mk/synth.mk),)
include mk/synth.mk
else
synth:
	@echo "synth: FAILED, mk/synth.mk is missing, so synthesis cannot run" >&2
	@exit 1
endif

ifneq ($(wildcard mk/pnr.mk),)
include mk/pnr.mk
else
pnr:
	@echo "pnr: FAILED, mk/pnr.mk is missing, so no layout can run" >&2
	@exit 1
endif

ifneq ($(wildcard mk/programs.mk),)
include mk/programs.mk
else
programs:
	@echo "programs: FAILED, mk/programs.mk is missing, so no program can be built" >&2
	@exit 1
endif

# ---------------------------------------------------------------------------
# Mutants
# ---------------------------------------------------------------------------

# The + lets the mutant builds share the job slots of make -j
mutants: | tools
	+@BUILD=$(BUILD) scripts/run_mutants.sh

# ---------------------------------------------------------------------------
# Formatting
# ---------------------------------------------------------------------------

FORMAT_FLAGS := --port_declarations_indentation=indent --formal_parameters_indentation=indent \
                --named_port_indentation=indent --named_parameter_indentation=indent
FORMAT_FILES ?= $(shell find rtl dv -name '*.sv')

format:
	@command -v $(VERIBLE_FORMAT) >/dev/null || { echo "format: $(VERIBLE_FORMAT) not found" >&2; exit 1; }
	@for file in $(FORMAT_FILES); do \
	  echo "format: $$file"; \
	  $(VERIBLE_FORMAT) $(FORMAT_FLAGS) --inplace $$file; \
	done

clean:
	rm -rf $(BUILD)
