# Formal proofs (SymbiYosys)

FORMAL_DIR := $(BUILD)/formal
FORMAL_SRC := dv/formal
FORMAL_TIMEOUT ?= 480

# The SQ hand-off proof carries the head entry copy beside the entries. abc
# pdr needed about seven minutes for it alone, and did not finish within 16
# minutes beside a synthesis run, so it gets a longer wall-clock limit than
# the other proofs
FORMAL_TIMEOUT_sq_drain_prove ?= 1800

# The store buffer and data cache tasks unroll their units by bounded model
# checking and need more than the default limit on a loaded machine
FORMAL_TIMEOUT_sb_drain_prove ?= 900
FORMAL_TIMEOUT_sb_drain_cover ?= 900
FORMAL_TIMEOUT_cache_own_prove ?= 900
FORMAL_TIMEOUT_cache_own_cover ?= 900
FORMAL_KNOWN_FAILING := $(FORMAL_SRC)/known_failing.txt

# Each proof is <folder>/<task>, or <folder> for a proof without tasks. The
# folder holds <folder>.sby and the harness. The SQ proof takes longest, so it
# is listed first to overlap the others under -j2.
FORMAL_PROOFS := sq_drain/prove sq_drain/cover \
                 cache_own/prove cache_own/cover sb_drain/prove sb_drain/cover \
                 amo_own/prove amo_own/cover \
                 fifo/depth2 fifo/depth3 fifo/depth4 fifo/cover \
                 rr_arb/ports4 rr_arb/ports5 rr_arb/cover \
                 oldest_pick/entries4 oldest_pick/entries6 oldest_pick/entries8 oldest_pick/cover \
                 lq_replay/entries4 lq_replay/entries8 lq_replay/cover \
                 cfg_apply/prove cfg_apply/ways cfg_apply/cover \
                 bit_pick/bits12 bit_pick/bits16

# Snoop sequencer proofs. The match task proves by k-induction that each
# held snoop sits in the sequencer slot of its ID with the harness's count,
# and the harness's first group of invariants. The order task proves the
# second group on top of them. The other tasks take the match as proved, and
# the pair and bound tasks both groups as well. The bound of one snoop and
# the response hold-off are proved by abc pdr, the bound of two and of four
# snoops by k-induction against the harness's deadline.
FORMAL_PROOFS += snoop_seq/match snoop_seq/order snoop_seq/alone snoop_seq/pair snoop_seq/holdoff \
                 snoop_seq/bound_induction snoop_seq/cover
FORMAL_TIMEOUT_snoop_seq_match ?= 900
FORMAL_TIMEOUT_snoop_seq_alone ?= 900
FORMAL_TIMEOUT_snoop_seq_pair ?= 900
FORMAL_TIMEOUT_snoop_seq_bound_induction ?= 3600
FORMAL_TIMEOUT_snoop_seq_cover ?= 900

# Data cache writes under way and forced lookups. The prove task is a
# k-induction of length 2, which closes because the harness also asserts the
# invariants of the cache and its environment. The partner tasks place the
# second line in the way that shares the data macro groups of the first,
# where the induction closes only at length 6.
FORMAL_PROOFS += write_bound/prove write_bound/cover write_bound/prove_partner write_bound/cover_partner
FORMAL_TIMEOUT_write_bound_prove ?= 900
FORMAL_TIMEOUT_write_bound_cover ?= 900
FORMAL_TIMEOUT_write_bound_prove_partner ?= 900
FORMAL_TIMEOUT_write_bound_cover_partner ?= 900

formal_name = $(subst /,_,$(1))
formal_folder = $(firstword $(subst /, ,$(1)))
formal_task = $(or $(word 2,$(subst /, ,$(1))),-)
FORMAL_NAMES := $(foreach p,$(FORMAL_PROOFS),$(call formal_name,$(p)))

define formal_proof
$(FORMAL_DIR)/$(call formal_name,$(1)).result: FORCE
	@scripts/run_proof.sh $(call formal_name,$(1)) \
	  $(FORMAL_SRC)/$(call formal_folder,$(1))/$(call formal_folder,$(1)).sby \
	  $(call formal_task,$(1)) $(or $(FORMAL_TIMEOUT_$(call formal_name,$(1))),$(FORMAL_TIMEOUT)) $$@
endef
$(foreach p,$(FORMAL_PROOFS),$(eval $(call formal_proof,$(p))))

# A proof listed as known failing may end in FAIL (a counterexample) without
# failing the target. An error, a time-out or a missing result always fails.
.PHONY: formal
formal: $(foreach n,$(FORMAL_NAMES),$(FORMAL_DIR)/$(n).result)
	@echo "formal: summary"
	@status=0; passed=0; failed=0; \
	if [ ! -f $(FORMAL_KNOWN_FAILING) ]; then \
	  echo "formal: $(FORMAL_KNOWN_FAILING) is missing" >&2; exit 1; \
	fi; \
	known=$$(awk '!/^(#|[[:space:]]*$$)/ { print $$1 }' $(FORMAL_KNOWN_FAILING)); \
	for name in $$known; do \
	  case " $(FORMAL_NAMES) " in *" $$name "*) ;; \
	    *) echo "formal: $(FORMAL_KNOWN_FAILING) lists $$name, which is not a proof" >&2; status=1 ;; \
	  esac; \
	done; \
	printf '%-24s %-14s %6s  %s\n' proof result seconds detail; \
	for name in $(FORMAL_NAMES); do \
	  file=$(FORMAL_DIR)/$$name.result; \
	  if [ -f $$file ]; then read -r result seconds detail < $$file; \
	  else result=MISSING; seconds=0; detail="no result file"; fi; \
	  listed=0; case " $$(echo $$known) " in *" $$name "*) listed=1 ;; esac; \
	  if [ "$$result" = PASS ]; then \
	    passed=$$((passed + 1)); \
	    if [ $$listed -eq 1 ]; then detail="WARNING: passes but is listed as known failing"; fi; \
	  elif [ "$$result" = FAIL ] && [ $$listed -eq 1 ]; then \
	    failed=$$((failed + 1)); result="FAIL(known)"; \
	    detail="$$(grep "^$$name[[:space:]]" $(FORMAL_KNOWN_FAILING) | sed "s/^$$name[[:space:]]*//")"; \
	  else \
	    failed=$$((failed + 1)); status=1; \
	  fi; \
	  printf '%-24s %-14s %6s  %s\n' "$$name" "$$result" "$$seconds" "$$detail"; \
	done; \
	echo "formal: $$passed proved, $$failed not proved"; \
	exit $$status
