# Line, branch and cover point coverage of the RTL

COV_DIR := $(BUILD)/coverage
COV_BENCH := dv/tests/lsu
COV_CONFIG := dv/coverage/coverage.vlt
COV_MONITOR := -F dv/coverage/cover.f
COV_EXCLUSIONS := dv/coverage/exclusions.txt
COV_TARGET := 90

# The LSU library at the default parameters carries the coverage points, and
# every test of COV_TESTS writes its own data file. make coverage then merges
# the runs of make test instead of running the tests again. The bench itself
# takes a coverage flag and its own main only to write the file, which it does
# only when the test names one. The other tests of the shared bench run on a
# copy linked with a library without coverage points.
COV_MODEL_BENCHES := dv/tests/lsu dv/tests/lsu4
COV_LIB_FLAGS := --coverage-line --coverage-user $(COV_CONFIG)
COV_LIB_FILES := $(COV_MONITOR)
COV_BENCH_FLAGS := --coverage-user $(COV_CONFIG) $(abspath dv/tests/model/bench_main.cpp)
cov_data = $(COV_DIR)/data/$(1).dat

# Every seed-1 test of the one-LSU bench except the long throughput runs,
# which add L1-hit traffic only
COV_SKIP := lsu_throughput lsu_throughput_way0
COV_TESTS ?= $(filter-out $(COV_SKIP),$(foreach t,$(TESTS),$(if $(and $(filter $(COV_BENCH),$(BENCH_$(t))),$(if $(SEED_$(t)),,1),$(if $(VFLAGS_$(t)),,1)),$(t))))

.PHONY: coverage

# Take the run of make test where it is newer than the bench binary and the
# test list, and run the test otherwise
define cov_reuse
$(COV_DIR)/tests/$(1).run: $(SIM_DIR)/$(call test_binary_key,$(1))/build.status FORCE \
    $(if $(filter test,$(MAKECMDGOALS)),| $(TEST_DIR)/$(1).result)
	@mkdir -p $(COV_DIR)/tests
	@if [ $(TEST_DIR)/$(1).result -nt $(call test_binary,$(1)) ] && \
	    [ $(TEST_DIR)/$(1).result -nt dv/tests.mk ]; then \
	  echo "coverage: $(1) taken from make test"; \
	else \
	  $(call run_one_test,$(1)); \
	fi
	@touch $$@
endef

# Merge the passing runs and judge rtl/ against the target
coverage: $(foreach t,$(COV_TESTS),$(COV_DIR)/tests/$(t).run)
	@command -v verilator_coverage >/dev/null || { echo "coverage: FAILED, verilator_coverage is not installed" >&2; exit 1; }
	@[ -n "$(strip $(COV_TESTS))" ] || { echo "coverage: FAILED, no tests in COV_TESTS" >&2; exit 1; }
	@rm -f $(COV_DIR)/merged.dat
	@data=(); failed=0; \
	for test in $(COV_TESTS); do \
	  read -r result detail < $(TEST_DIR)/$$test.result; \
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
