# Line, branch and cover point coverage of the RTL

COV_DIR := $(BUILD)/coverage
COV_BENCH := dv/tests/lsu
COV_TOP := sfl_tb_top
COV_CONFIG := dv/coverage/coverage.vlt
COV_MONITOR := -F dv/coverage/cover.f
COV_MODEL_LIST := dv/tests/model/model.f
COV_EXCLUSIONS := dv/coverage/exclusions.txt
COV_TARGET := 90

# Build the bench and the RTL in one Verilator run with coverage. make test
# links the LSU as a separately verilated library behind a shell module, so
# the bench list is taken without that shell and without the shared package,
# which the LSU list brings, and its paths are made relative to the top.
COV_FLAGS := --main --exe --timing --assert -Wno-fatal --x-assign unique --x-initial unique \
             --coverage-line --coverage-user --output-split-cfuncs 2000 $(WAIVERS) $(COV_CONFIG)

# Every seed-1 test of the one-LSU bench except the long throughput runs,
# which add L1-hit traffic only
COV_SKIP := lsu_throughput lsu_throughput_way0
COV_TESTS ?= $(filter-out $(COV_SKIP),$(foreach t,$(TESTS),$(if $(and $(filter $(COV_BENCH),$(BENCH_$(t))),$(if $(SEED_$(t)),,1),$(if $(VFLAGS_$(t)),,1)),$(t))))

COV_SOURCES := $(shell find rtl dv/tb dv/coverage dv/tests/model $(COV_BENCH) -type f 2>/dev/null)

.PHONY: coverage

# Build the coverage bench. The C++ compile shares the job slots of make -j.
$(COV_DIR)/bench/build.status: $(COV_SOURCES) | tools
	@mkdir -p $(COV_DIR)/bench
	@echo "coverage: building $(COV_BENCH)/tb.f with line and user coverage"
	@rm -f $@
	@if [ ! -f $(COV_BENCH)/tb.f ] || [ ! -f $(COV_MODEL_LIST) ]; then \
	  echo "coverage: $(COV_BENCH)/tb.f or $(COV_MODEL_LIST) is missing" | tee $(COV_DIR)/bench/build.log; \
	  echo failed > $@; \
	elif ! awk -v dir=$(COV_BENCH) '/^[[:space:]]*($$|\/\/|#)/ || /model\/sfl_lsu\.sv$$/ || /sfl_pkg\.sv$$/ { next } \
	    /^\+incdir\+/ { print "+incdir+" dir "/" substr($$0, 9); next } \
	    /^-[Ff] / { print $$1, dir "/" $$2; next } { print dir "/" $$0 }' \
	    $(COV_BENCH)/tb.f > $(COV_DIR)/bench/bench.f; then \
	  echo "coverage: $(COV_BENCH)/tb.f cannot be read" | tee $(COV_DIR)/bench/build.log; \
	  echo failed > $@; \
	elif $(VERILATOR) $(COV_FLAGS) -Mdir $(COV_DIR)/bench -o V$(COV_TOP) --top $(COV_TOP) \
	    -F $(COV_MODEL_LIST) -f $(COV_DIR)/bench/bench.f $(COV_MONITOR) > $(COV_DIR)/bench/build.log 2>&1 && \
	  $(MAKE) --no-print-directory $(sim_jobs) -C $(COV_DIR)/bench -f V$(COV_TOP).mk $(SIM_MAKE_FLAGS) \
	    >> $(COV_DIR)/bench/build.log 2>&1; then \
	  echo ok > $@; echo "coverage: bench built"; \
	else \
	  echo failed > $@; echo "coverage: bench build FAILED, see $(COV_DIR)/bench/build.log"; \
	fi

# Run one test on the coverage bench with its own data file
cov_run = mkdir -p $(COV_DIR)/data $(COV_DIR)/tests && rm -f $(COV_DIR)/data/$(1).dat && \
  scripts/run_test.sh $(1) $(COV_DIR)/bench/V$(COV_TOP) $(COV_DIR)/bench/build.status $(2) \
    $(call test_seed,$(1)) $(call test_timeout,$(1)) $(ARGS_$(1)) \
    +verilator+coverage+file+$(COV_DIR)/data/$(1).dat

# In make test, record the result for the summary and keep a copy for make coverage
define cov_test
$(TEST_DIR)/$(1).result: $(COV_DIR)/bench/build.status FORCE | $(BINARY_STATUS)
	@$(call cov_run,$(1),$$@)
	@cp $$@ $(COV_DIR)/tests/$(1).result
endef

# In make coverage, take the run of make test where it is newer than the
# bench and the test list, and run the test otherwise
define cov_reuse
$(COV_DIR)/tests/$(1).run: $(COV_DIR)/bench/build.status FORCE \
    $(if $(and $(filter test,$(MAKECMDGOALS)),$(filter $(1),$(COV_RUN_TESTS))),| $(TEST_DIR)/$(1).result)
	@if [ $(COV_DIR)/tests/$(1).result -nt $(COV_DIR)/bench/build.status ] && \
	    [ $(COV_DIR)/tests/$(1).result -nt dv/tests.mk ]; then \
	  echo "coverage: $(1) taken from make test"; \
	else \
	  $(call cov_run,$(1),$(COV_DIR)/tests/$(1).result); \
	fi
endef

# Merge the passing runs and judge rtl/ against the target
coverage: $(foreach t,$(COV_TESTS),$(COV_DIR)/tests/$(t).run)
	@command -v verilator_coverage >/dev/null || { echo "coverage: FAILED, verilator_coverage is not installed" >&2; exit 1; }
	@[ -n "$(strip $(COV_TESTS))" ] || { echo "coverage: FAILED, no tests in COV_TESTS" >&2; exit 1; }
	@[ "$$(cat $(COV_DIR)/bench/build.status)" = ok ] || { echo "coverage: FAILED, the bench did not build" >&2; exit 1; }
	@rm -f $(COV_DIR)/merged.dat
	@data=(); failed=0; \
	for test in $(COV_TESTS); do \
	  read -r result detail < $(COV_DIR)/tests/$$test.result; \
	  if [ "$$result" = PASS ]; then \
	    if [ ! -s $(COV_DIR)/data/$$test.dat ]; then \
	      echo "coverage: $$test passed but wrote no coverage data" >&2; failed=1; \
	    fi; \
	    data+=($(COV_DIR)/data/$$test.dat); \
	  elif grep -q "^$$test[[:space:]]" $(KNOWN_FAILING); then \
	    echo "coverage: $$test left out, known failing ($$result)"; \
	  else \
	    echo "coverage: $$test $$result, $$detail" >&2; failed=1; \
	  fi; \
	done; \
	if [ $$failed -ne 0 ]; then echo "coverage: FAILED, a test did not give its data" >&2; exit 1; fi; \
	if [ $${#data[@]} -eq 0 ]; then echo "coverage: FAILED, no test passed" >&2; exit 1; fi; \
	echo "coverage: merging $${#data[@]} of $(words $(COV_TESTS)) runs"; \
	verilator_coverage --write $(COV_DIR)/merged.dat "$${data[@]}"
	@scripts/coverage_report.py --merged $(COV_DIR)/merged.dat --exclusions $(COV_EXCLUSIONS) \
	  --out $(COV_DIR) --target $(COV_TARGET)
