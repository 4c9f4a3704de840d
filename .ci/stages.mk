# CI stages

STAGE_DIR ?= build/ci
STAGES := formal lint test elab coverage mutants

.PHONY: all $(addprefix stage-,$(STAGES))
all: $(addprefix stage-,$(STAGES))

# Start the proofs first, because the SQ hand-off proof alone runs for about
# 20 minutes on one core
stage-coverage: stage-test
stage-mutants: stage-coverage

$(addprefix stage-,$(STAGES)):
	+@.ci/run --stage $(patsubst stage-%,%,$@) $(STAGE_DIR)/stage-$(patsubst stage-%,%,$@)
