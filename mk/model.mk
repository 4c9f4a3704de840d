# Protocol models (Rumur)

MODEL_DIR ?= $(BUILD)/model
MODEL_SRC := dv/protocol
MODEL_RUMUR ?= rumur
MODEL_CC ?= cc
MODEL_CFLAGS := -O2 -mcx16
MODEL_TIMEOUT ?= 300

# Size of each run: model, then its constants as NAME=VALUE. The pipeline
# runs keep one snoop outstanding. The two store buffer runs have no atomic
# ops and keep the snoop budget of four cycles that they passed before the
# line lock. The atomics run has a store buffer of one entry. Larger forms
# did not finish within the limit on a shared machine.
MODEL_RUN_l2_messages_3x1 := sfl_l2_messages L1_COUNT=3 LINE_COUNT=1 WB_DEPTH=1 TRACKER_DEPTH=1 ERROR_RESPONSES=true
MODEL_RUN_l2_messages_2x2 := sfl_l2_messages L1_COUNT=2 LINE_COUNT=2 WB_DEPTH=1 TRACKER_DEPTH=1 ERROR_RESPONSES=false
MODEL_RUN_l1_pipeline_tso := sfl_l1_pipeline SB_MODE=TSO SNOOP_LIMIT=1 SNOOP_BUDGET=4 ATOMICS=false
MODEL_RUN_l1_pipeline_rvwmo := sfl_l1_pipeline SB_MODE=RVWMO SNOOP_LIMIT=1 SNOOP_BUDGET=4 ATOMICS=false
MODEL_RUN_l1_pipeline_atomics := sfl_l1_pipeline SB_DEPTH=1 SNOOP_LIMIT=1 ATOMICS=true

MODEL_RUNS := l2_messages_3x1 l2_messages_2x2 l1_pipeline_tso l1_pipeline_rvwmo \
  l1_pipeline_atomics

# Write the sized copy, generate the verifier, compile it and run it. A
# run passes only with exit status 0 and the verifier's "No error found".
# A verifier stopped by the time limit prints no state count, so a missing
# count must not end the recipe before the limit is reported.
define model_check
	@set -e; \
	name=$(1); set -- $(MODEL_RUN_$(1)); model=$$1; shift; \
	src=$(MODEL_SRC)/$$model.m; out=$(abspath $(MODEL_DIR))/$$name; \
	test -f $$src || { echo "model: $$name: missing $$src"; exit 1; }; \
	script=""; \
	for setting in "$$@"; do \
	  script="$$script s/^  $${setting%%=*} : .*;/  $${setting%%=*} : $${setting#*=};/;"; \
	done; \
	echo "model: $$name: sizing $$model $$*"; \
	sed -e "$$script" $$src > $$out.m; \
	for setting in "$$@"; do \
	  grep -q "^  $${setting%%=*} : $${setting#*=};" $$out.m \
	    || { echo "model: $$name: constant $${setting%%=*} not found in $$src"; exit 1; }; \
	done; \
	echo "model: $$name: generating verifier"; \
	$(MODEL_RUMUR) --quiet --output $$out.c $$out.m; \
	echo "model: $$name: compiling"; \
	$(MODEL_CC) $(MODEL_CFLAGS) -o $$out $$out.c -lpthread; \
	echo "model: $$name: checking (limit $(MODEL_TIMEOUT) s, log $$out.log)"; \
	start=$$(date +%s); status=0; \
	timeout $(MODEL_TIMEOUT) $$out > $$out.log 2>&1 || status=$$?; \
	seconds=$$(( $$(date +%s) - start )); \
	grep -A2 "^State Space Explored" $$out.log | tail -n 1 | sed "s/^[[:space:]]*/model: $$name: /" || true; \
	if [ $$status -eq 124 ]; then \
	  echo "model: $$name: FAIL, no result within $(MODEL_TIMEOUT) s"; exit 1; \
	fi; \
	if [ $$status -ne 0 ] || ! grep -q "No error found" $$out.log; then \
	  sed -n '/following is the error trace/,/^Startstate/p' $$out.log | head -n 4; \
	  grep "not hit" $$out.log || true; \
	  echo "model: $$name: FAIL (exit status $$status, $$seconds s)"; exit 1; \
	fi; \
	echo "model: $$name: pass in $$seconds s"
endef

.PHONY: model model-tools $(addprefix model-,$(MODEL_RUNS))

model-tools:
	@command -v $(MODEL_RUMUR) > /dev/null \
	  || { echo "model: $(MODEL_RUMUR) not found (apt-get install rumur)"; exit 1; }
	@command -v $(MODEL_CC) > /dev/null \
	  || { echo "model: $(MODEL_CC) not found"; exit 1; }
	@command -v timeout > /dev/null \
	  || { echo "model: timeout not found"; exit 1; }
	@mkdir -p $(MODEL_DIR)

# Run one after another, because each verifier uses every core.
model-l2_messages_3x1: model-tools
	$(call model_check,l2_messages_3x1)

model-l2_messages_2x2: model-tools model-l2_messages_3x1
	$(call model_check,l2_messages_2x2)

model-l1_pipeline_tso: model-tools model-l2_messages_2x2
	$(call model_check,l1_pipeline_tso)

model-l1_pipeline_rvwmo: model-tools model-l1_pipeline_tso
	$(call model_check,l1_pipeline_rvwmo)

model-l1_pipeline_atomics: model-tools model-l1_pipeline_rvwmo
	$(call model_check,l1_pipeline_atomics)

model: $(addprefix model-,$(MODEL_RUNS))
	@echo "model: all runs passed"
