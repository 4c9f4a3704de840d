# Test list, included by the top-level Makefile
#
# Add a test with one line:
#
#   TESTS += <name>
#
# By default the bench is the directory dv/unit/<name>/ or dv/tests/<name>/.
# It holds tb.f, a Verilator file list whose paths are relative to tb.f,
# and the top module tb_<directory name>. The top-level benches in dv/tests
# share the build of dv/tests/lsu: lsu4, ideal and ideal4 hold only the
# plusargs that shape it, and lsu_min only the LSU parameters of its own
# library. A test passes only when it exits
# with status 0 and prints a line that is exactly TEST PASSED. A crash, a
# missing binary, the line TEST FAILED, WATCHDOG, %Error or %Fatal in its
# output, or the wall-clock limit is a failure.
#
# Optional settings for a test:
#
#   BENCH_<name>   := dv/tests/<dir>   run another bench (for example with other plusargs)
#   TOP_<name>     := <module>         top module, default tb_<bench directory name>
#   VFLAGS_<name>  := -G<PARAM>=<v>    extra Verilator build flags; gives the test its own binary
#   ARGS_<name>    := +<plusarg>       run-time plusargs
#   SEED_<name>    := <n>              seed, default 1
#   TIMEOUT_<name> := <s>              wall-clock limit in seconds, default 600
#
# A test that fails and cannot be fixed yet goes into dv/known_failing.txt
# with its reason; it still runs and is reported.

# Common primitives
TESTS += common

# MSHR allocation against a reference, at 12 and 4 MSHRs
TESTS += mshr_alloc mshr_alloc_4
BENCH_mshr_alloc_4 := dv/unit/mshr_alloc
VFLAGS_mshr_alloc_4 := -GMshrCount=4

# Top-level tests: one binary per LSU build, the test picked by +TEST.
# Single-hart tests run one LSU and multi-hart tests four.
LSU_TESTS := reset_only reset_first_access reset_mid_traffic \
             lsu_hit_miss lsu_forward lsu_split dr02_store_load_gap lsu_kill lsu_macro_conflict \
             lsu_random lsu_snoop dr03_snoop_sb_nonhead dr03_thrash_during_drain dr06_replay_storm \
             dr11_split_late_store lsu_throughput sr1_refetch_during_writeback sr2_stale_tag_fill \
             sr3_corr_unresolved dr02_snoop_stage test_l2_snoop_invalid_clean_exclusive \
             dtlb_smoke amo_smoke cfg_smoke
LSU4_TESTS := dr05_reader_writer mh_random
LSU4_TESTS += sr4_sc_aq_sb
LSU4_TESTS += mh_atomics
LSU_MIN_TESTS := lsu_min_random
# Translation and protection, atomics and CBOs
LSU_TESTS += xl_sv39_pages xl_sv48_pages xl_permissions xl_split_fault xl_pmp_pma xl_walks xl_sfence_asid \
             dr10_remap sr5_sfence_split_superpage sr6_speculative_dirty \
             amo_ops amo_lrsc amo_cbo amo_prefetch amo_random dr12_lrsc_way_disable
LSU_TESTS += amo_snoop_lock
# Forced snoop lookups beside an SC, three store buffer lines and an eviction,
# and an entry of partial words that starts around the end of the budget
LSU_TESTS += snoop_sc_after_refusal snoop_three_sb_lines snoop_forced_set_eviction
LSU_TESTS += snoop_late_partial_entry
# An SC on a reserved line whose snoop has its budget cut by three other held snoops
LSU_TESTS += snoop_share_stack
TESTS += $(LSU_TESTS) $(LSU4_TESTS) $(LSU_MIN_TESTS)
$(foreach t,$(LSU_TESTS),$(eval BENCH_$(t) := dv/tests/lsu))
$(foreach t,$(LSU4_TESTS),$(eval BENCH_$(t) := dv/tests/lsu4))
$(foreach t,$(LSU_MIN_TESTS),$(eval BENCH_$(t) := dv/tests/lsu_min))
$(foreach t,$(LSU_TESTS) $(LSU4_TESTS) $(LSU_MIN_TESTS),$(eval TOP_$(t) := sfl_tb_top)$(eval ARGS_$(t) := +TEST=$(t)))

# Program trace reader
TESTS += trace

# Load queue unit, at the default depth and at the smallest supported depth
TESTS += lq
TESTS += lq_depth16
BENCH_lq_depth16 := dv/unit/lq
VFLAGS_lq_depth16 := -GLQ_DEPTH=16

# Store buffer unit
TESTS += sb

# Dependence predictor unit
TESTS += mdp

# DTLB unit: translation, protection, walks and fences
TESTS += dtlb

# Testbench self-checks: the same tests against the behavioral LSU in the testbench
IDEAL_TESTS := tb_refmodel_check tb_l2_check tb_ideal_random tb_ideal_store_load_gap tb_ideal_reset
IDEAL4_TESTS := tb_ideal_mh_random tb_ideal_reader_writer
TESTS += $(IDEAL_TESTS) $(IDEAL4_TESTS)
$(foreach t,$(IDEAL_TESTS),$(eval BENCH_$(t) := dv/tests/ideal))
$(foreach t,$(IDEAL4_TESTS),$(eval BENCH_$(t) := dv/tests/ideal4))
$(foreach t,$(IDEAL_TESTS) $(IDEAL4_TESTS),$(eval TOP_$(t) := sfl_tb_top))
ARGS_tb_refmodel_check := +TEST=tb_refmodel_check
ARGS_tb_l2_check := +TEST=tb_l2_check
ARGS_tb_ideal_random := +TEST=lsu_random
ARGS_tb_ideal_store_load_gap := +TEST=dr02_store_load_gap
ARGS_tb_ideal_reset := +TEST=reset_mid_traffic
ARGS_tb_ideal_mh_random := +TEST=mh_random
ARGS_tb_ideal_reader_writer := +TEST=dr05_reader_writer

# The translation and atomics tests against the behavioral LSU; checks of the walker port, the L2
# port and the register port are skipped there
IDEAL_FEATURE_TESTS := xl_sv39_pages xl_sv48_pages xl_permissions xl_split_fault xl_pmp_pma xl_walks \
                       xl_sfence_asid dr10_remap sr5_sfence_split_superpage sr6_speculative_dirty \
                       amo_ops amo_lrsc amo_cbo amo_prefetch amo_random
TESTS += $(foreach t,$(IDEAL_FEATURE_TESTS),tb_ideal_$(t)) tb_ideal_sr4_sc_aq_sb
$(foreach t,$(IDEAL_FEATURE_TESTS),$(eval BENCH_tb_ideal_$(t) := dv/tests/ideal)$(eval TOP_tb_ideal_$(t) := sfl_tb_top)$(eval ARGS_tb_ideal_$(t) := +TEST=$(t)))
BENCH_tb_ideal_sr4_sc_aq_sb := dv/tests/ideal4
TOP_tb_ideal_sr4_sc_aq_sb := sfl_tb_top
ARGS_tb_ideal_sr4_sc_aq_sb := +TEST=sr4_sc_aq_sb

# Four-hart counters and locks on AMOs and LR/SC against the behavioral LSUs
TESTS += tb_ideal_mh_atomics
BENCH_tb_ideal_mh_atomics := dv/tests/ideal4
TOP_tb_ideal_mh_atomics := sfl_tb_top
ARGS_tb_ideal_mh_atomics := +TEST=mh_atomics

# Seeds on which a test failed once; each stays in the suite
SEED_CASES := dr03_snoop_sb_nonhead_seed2 dr03_snoop_sb_nonhead_seed5
TESTS += $(SEED_CASES)
$(foreach t,$(SEED_CASES),$(eval BENCH_$(t) := dv/tests/lsu)$(eval TOP_$(t) := sfl_tb_top))
ARGS_dr03_snoop_sb_nonhead_seed2 := +TEST=dr03_snoop_sb_nonhead
SEED_dr03_snoop_sb_nonhead_seed2 := 2
ARGS_dr03_snoop_sb_nonhead_seed5 := +TEST=dr03_snoop_sb_nonhead
SEED_dr03_snoop_sb_nonhead_seed5 := 5
SEED_CASES_CBO := amo_cbo_seed2 amo_cbo_seed4
TESTS += $(SEED_CASES_CBO)
$(foreach t,$(SEED_CASES_CBO),$(eval BENCH_$(t) := dv/tests/lsu)$(eval TOP_$(t) := sfl_tb_top)$(eval ARGS_$(t) := +TEST=amo_cbo))
SEED_amo_cbo_seed2 := 2
SEED_amo_cbo_seed4 := 4

# Reconfiguration and throughput tests
CFG_TESTS := lsu_throughput_way0 dr07_way_disable_dirty dr12_flush_during_upgrade cfg_mode_switch_time \
             cfg_mode_random cfg_fwd_random cfg_mdp_random cfg_lq_limit_random cfg_sq_limit_random \
             cfg_mshr_limit_random cfg_way_random cfg_all_random cfg_reject cfg_back_to_back cfg_reset_mid_apply \
             cfg_reset_mid_flush cfg_flush_snoop_all cfg_flush_sb_owner cfg_way_disable_fill cfg_way_capacity \
             cfg_fwd_disable_inflight cfg_mode_switch_busy
CFG4_TESTS := dr01_mode_switch_mp
TESTS += $(CFG_TESTS)
SLOW_TESTS += $(CFG4_TESTS)
$(foreach t,$(CFG_TESTS),$(eval BENCH_$(t) := dv/tests/lsu))
$(foreach t,$(CFG4_TESTS),$(eval BENCH_$(t) := dv/tests/lsu4))
$(foreach t,$(CFG_TESTS) $(CFG4_TESTS),$(eval TOP_$(t) := sfl_tb_top)$(eval ARGS_$(t) := +TEST=$(t)))

# Store buffer order and dependence predictor tests
SB_MDP_TESTS := sb_epoch_fence sb_epoch_fence_tso sb_epoch_mode_change sb_tso_order sb_rvwmo_coalesce \
                mdp_pair_trains mdp_disable_traffic mdp_clear mdp_kill_reuse mdp_replay_count
SB4_TESTS := sb_tso_order_mh dr05_sb_head_writer
TESTS += $(SB_MDP_TESTS)
SLOW_TESTS += $(SB4_TESTS)
$(foreach t,$(SB_MDP_TESTS),$(eval BENCH_$(t) := dv/tests/lsu))
$(foreach t,$(SB4_TESTS),$(eval BENCH_$(t) := dv/tests/lsu4))
$(foreach t,$(SB_MDP_TESTS) $(SB4_TESTS),$(eval TOP_$(t) := sfl_tb_top)$(eval ARGS_$(t) := +TEST=$(t)))

# Ordering boundaries, load holds, an invalidation at retire and the store-side DR-05 on one LSU
ORDER_TESTS := sb_epoch_amo sb_epoch_lr sb_epoch_sc sb_epoch_release sb_epoch_sfence sb_epoch_cbo_clean \
               sb_epoch_cbo_flush sb_epoch_cbo_inval ld_hold_fence_acquire tso_snoop_at_retire dr05_sb_head_snoop \
               cfg_mode_switch_busy_sc dr12_flush_upgrade_lrsc cfg_way_disable_reservation
TESTS += $(ORDER_TESTS)
$(foreach t,$(ORDER_TESTS),$(eval BENCH_$(t) := dv/tests/lsu)$(eval TOP_$(t) := sfl_tb_top)$(eval ARGS_$(t) := +TEST=$(t)))

# The same tests against the behavioral LSU, where it models what they need
CFG_IDEAL := cfg_mode_random cfg_fwd_random cfg_lq_limit_random cfg_sq_limit_random cfg_all_random cfg_reject \
             cfg_back_to_back cfg_reset_mid_apply cfg_fwd_disable_inflight cfg_mode_switch_time lsu_throughput \
             sb_epoch_fence sb_epoch_fence_tso sb_epoch_mode_change sb_tso_order mdp_pair_trains \
             mdp_disable_traffic mdp_kill_reuse mdp_replay_count
CFG_IDEAL4 := dr01_mode_switch_mp sb_tso_order_mh dr05_sb_head_writer
TESTS += $(foreach t,$(CFG_IDEAL) $(CFG_IDEAL4),tb_ideal_$(t))
$(foreach t,$(CFG_IDEAL),$(eval BENCH_tb_ideal_$(t) := dv/tests/ideal))
$(foreach t,$(CFG_IDEAL4),$(eval BENCH_tb_ideal_$(t) := dv/tests/ideal4))
$(foreach t,$(CFG_IDEAL) $(CFG_IDEAL4),$(eval TOP_tb_ideal_$(t) := sfl_tb_top)$(eval ARGS_tb_ideal_$(t) := +TEST=$(t)))

# Random traffic at the store buffer, DTLB and LQ sizes of the layout builds
# (rtl/builds/sb4.f, dtlb16.f and lq8.f), which CI does not test. They join
# the run with SLOW=1.
LAYOUT_SIZE_TESTS := lsu_sb4_random lsu_dtlb16_random lsu_lq8_random
SLOW_TESTS += $(LAYOUT_SIZE_TESTS)
$(foreach t,$(LAYOUT_SIZE_TESTS),$(eval BENCH_$(t) := dv/tests/lsu)$(eval TOP_$(t) := sfl_tb_top)$(eval ARGS_$(t) := +TEST=lsu_random))
VFLAGS_lsu_sb4_random := +define+SFL_SB_DEPTH=4
VFLAGS_lsu_dtlb16_random := +define+SFL_DTLB_ENTRIES=16
VFLAGS_lsu_lq8_random := -GLQ_DEPTH=8

# Multi-hart tests join the run with SLOW=1
ifeq ($(SLOW),1)
TESTS += $(SLOW_TESTS)
endif

# Axiom check of the reference model against hand-written traces
TESTS += tb_axioms_check
BENCH_tb_axioms_check := dv/tests/ideal
TOP_tb_axioms_check := sfl_tb_top
ARGS_tb_axioms_check := +TEST=tb_axioms_check

# Litmus tests: each runs its plain and fenced forms, or its atomic form, in
# RVWMO and then TSO, 75 iterations per form and mode. IRIW clocks the four
# LSUs of the bench and the other shapes two.
LITMUS_SHAPES := mp sb lb iriw 2p2w corr
LITMUS_TESTS := $(foreach s,$(LITMUS_SHAPES),litmus_$(s) litmus_$(s)_atomic)
TESTS += $(LITMUS_TESTS)
$(foreach t,$(LITMUS_TESTS),$(eval BENCH_$(t) := $(if $(filter litmus_iriw%,$(t)),dv/tests/lsu4,dv/tests/lsu2)))
$(foreach t,$(LITMUS_TESTS),$(eval TOP_$(t) := sfl_tb_top)$(eval ARGS_$(t) := +TEST=$(t))$(eval TIMEOUT_$(t) := 1800))

# make litmus runs LITMUS_ITERATIONS per form and mode of every litmus test,
# split into LITMUS_SHARDS runs on seeds 1 to LITMUS_SHARDS that make -j
# runs side by side, and then merges their outcome tables. It runs outside CI.
# The shards start in seed order, so that a run stopped early has about the
# same count for every test.
LITMUS_ITERATIONS ?= 2500
LITMUS_SHARDS ?= 10
LITMUS_SHARD_ITERATIONS := $(shell echo $$(( ($(LITMUS_ITERATIONS) + $(LITMUS_SHARDS) - 1) / $(LITMUS_SHARDS) )))
LITMUS_SHARD_TESTS := $(foreach n,$(shell seq $(LITMUS_SHARDS)),$(foreach t,$(LITMUS_TESTS),$(t)_shard$(n)))
define litmus_shard
BENCH_$(1)_shard$(2) := $$(BENCH_$(1))
TOP_$(1)_shard$(2) := sfl_tb_top
ARGS_$(1)_shard$(2) := +TEST=$(1) +LITMUS_ITERATIONS=$(LITMUS_SHARD_ITERATIONS)
SEED_$(1)_shard$(2) := $(2)
TIMEOUT_$(1)_shard$(2) := 14400
endef
$(foreach t,$(LITMUS_TESTS),$(foreach n,$(shell seq $(LITMUS_SHARDS)),$(eval $(call litmus_shard,$(t),$(n)))))

.PHONY: litmus
litmus:
	@echo "litmus: $(LITMUS_SHARDS) shards of $(LITMUS_SHARD_ITERATIONS) iterations per form and mode for each test"
	@status=0; $(MAKE) --no-print-directory test ONLY="$(LITMUS_SHARD_TESTS)" || status=1; \
	  scripts/litmus_table.sh $(TEST_DIR) $(LITMUS_SHARDS) $(LITMUS_TESTS) || status=1; \
	  exit $$status

# Litmus forms on the behavioral LSU, which check the tests themselves
IDEAL_LITMUS_TESTS := $(foreach s,$(LITMUS_SHAPES),tb_ideal_litmus_$(s))
TESTS += $(IDEAL_LITMUS_TESTS)
$(foreach s,$(LITMUS_SHAPES),$(eval BENCH_tb_ideal_litmus_$(s) := dv/tests/ideal4)$(eval TOP_tb_ideal_litmus_$(s) := sfl_tb_top)$(eval ARGS_tb_ideal_litmus_$(s) := +TEST=litmus_$(s)))
IDEAL_LITMUS_ATOMIC_TESTS := $(foreach s,$(LITMUS_SHAPES),tb_ideal_litmus_$(s)_atomic)
TESTS += $(IDEAL_LITMUS_ATOMIC_TESTS)
$(foreach s,$(LITMUS_SHAPES),$(eval BENCH_tb_ideal_litmus_$(s)_atomic := dv/tests/ideal4)$(eval TOP_tb_ideal_litmus_$(s)_atomic := sfl_tb_top)$(eval ARGS_tb_ideal_litmus_$(s)_atomic := +TEST=litmus_$(s)_atomic))

# Program replay: one test per trace listed in dv/tests/cases/programs.list
REPLAY_PROGRAMS := $(shell grep -v '^\#' dv/tests/cases/programs.list 2>/dev/null)
REPLAY_TESTS := $(addprefix replay_,$(REPLAY_PROGRAMS))
TESTS += $(if $(REPLAY_TESTS),$(REPLAY_TESTS),replay_list_missing)
$(foreach p,$(REPLAY_PROGRAMS),$(eval BENCH_replay_$(p) := dv/tests/lsu)$(eval TOP_replay_$(p) := sfl_tb_top)$(eval ARGS_replay_$(p) := +TEST=replay +TRACE=dv/tests/cases/$(p).trace))
BENCH_replay_list_missing := dv/tests/lsu
TOP_replay_list_missing := sfl_tb_top
ARGS_replay_list_missing := +TEST=replay

# L2 error responses on each request type, with snoops crossing them
ERROR_TESTS := err_read_shared err_read_unique err_upgrade err_writeback err_evict err_mixed
TESTS += $(ERROR_TESTS)
$(foreach t,$(ERROR_TESTS),$(eval BENCH_$(t) := dv/tests/lsu)$(eval TOP_$(t) := sfl_tb_top)$(eval ARGS_$(t) := +TEST=$(t)))

# Directed tests from the protocol model counterexamples
PROTOCOL_TESTS := test_l2_evict_after_snoop_response test_mshr_miss_held_behind_writeback \
                  test_mshr_victim_vs_drain_select test_mshr_victim_vs_snoop test_snoop_oldest_first_budget \
                  test_mshr_fill_hold_reader_progress
TESTS += $(PROTOCOL_TESTS)
$(foreach t,$(PROTOCOL_TESTS),$(eval BENCH_$(t) := dv/tests/lsu)$(eval TOP_$(t) := sfl_tb_top)$(eval ARGS_$(t) := +TEST=$(t)))

# Directed tests for mutant rows that the other tests miss
MUTANT_TESTS := mshr_flush_victim_room
TESTS += $(MUTANT_TESTS)
$(foreach t,$(MUTANT_TESTS),$(eval BENCH_$(t) := dv/tests/lsu)$(eval TOP_$(t) := sfl_tb_top)$(eval ARGS_$(t) := +TEST=$(t)))

# Random top-level tests on five fixed seeds: seed 1 under the plain name and
# seeds 2 to 5 as <name>_seed<n>. A seed that failed once stays in the list.
# The litmus tests are left out, because each already runs hundreds of
# iterations with random timing.
SEEDED_TESTS := reset_mid_traffic lsu_split lsu_kill lsu_random lsu_snoop dr03_thrash_during_drain \
                dr06_replay_storm lsu_min_random mh_random err_mixed
EXTRA_SEEDS := 2 3 4 5
define seeded_test
TESTS += $(1)_seed$(2)
BENCH_$(1)_seed$(2) := $$(BENCH_$(1))
TOP_$(1)_seed$(2) := sfl_tb_top
ARGS_$(1)_seed$(2) := $$(ARGS_$(1))
SEED_$(1)_seed$(2) := $(2)
endef
$(foreach t,$(SEEDED_TESTS),$(foreach s,$(EXTRA_SEEDS),$(eval $(call seeded_test,$(t),$(s)))))
$(foreach t,mh_random $(addprefix mh_random_seed,$(EXTRA_SEEDS)),$(eval TIMEOUT_$(t) := 1800))

# dr03_snoop_sb_nonhead already keeps seeds 2 and 5, which failed once
$(foreach s,3 4,$(eval $(call seeded_test,dr03_snoop_sb_nonhead,$(s))))

# A mode switch under store traffic and snoops, on seeds 2 to 5 as well
$(foreach s,$(EXTRA_SEEDS),$(eval $(call seeded_test,sb_epoch_mode_change,$(s))))
# replay_atomic_lrsc lost an SC to snoop noise on seed 1, so it runs on all five seeds
$(foreach s,$(EXTRA_SEEDS),$(eval $(call seeded_test,replay_atomic_lrsc,$(s))))
# Snoop answer bound with the holds stacked on one line, and the apply point of the
# translation, PMP and PMA inputs under random traffic, each on five seeds
BOUND_TESTS := snoop_bound_stack xl_apply_point
TESTS += $(BOUND_TESTS)
$(foreach t,$(BOUND_TESTS),$(eval BENCH_$(t) := dv/tests/lsu)$(eval TOP_$(t) := sfl_tb_top)$(eval ARGS_$(t) := +TEST=$(t)))
$(foreach t,$(BOUND_TESTS),$(foreach s,$(EXTRA_SEEDS),$(eval $(call seeded_test,$(t),$(s)))))
BOUND4_TESTS := snoop_bound_stack_mh
TESTS += $(BOUND4_TESTS)
$(foreach t,$(BOUND4_TESTS),$(eval BENCH_$(t) := dv/tests/lsu4)$(eval TOP_$(t) := sfl_tb_top)$(eval ARGS_$(t) := +TEST=$(t)))
$(foreach t,$(BOUND4_TESTS),$(foreach s,$(EXTRA_SEEDS),$(eval $(call seeded_test,$(t),$(s)))))
# AMOs, LR and SC under a load stream on their own data macro, with a snoop of
# the atomic line, on five seeds
PRESSURE_TESTS := amo_load_pressure
TESTS += $(PRESSURE_TESTS)
$(foreach t,$(PRESSURE_TESTS),$(eval BENCH_$(t) := dv/tests/lsu)$(eval TOP_$(t) := sfl_tb_top)$(eval ARGS_$(t) := +TEST=$(t)))
$(foreach t,$(PRESSURE_TESTS),$(foreach s,$(EXTRA_SEEDS),$(eval $(call seeded_test,$(t),$(s)))))

# Loads with a younger store at their own SQ position, on five seeds
FWD_TESTS := lsu_forward_younger
TESTS += $(FWD_TESTS)
$(foreach t,$(FWD_TESTS),$(eval BENCH_$(t) := dv/tests/lsu)$(eval TOP_$(t) := sfl_tb_top)$(eval ARGS_$(t) := +TEST=$(t)))
$(foreach t,$(FWD_TESTS),$(foreach s,$(EXTRA_SEEDS),$(eval $(call seeded_test,$(t),$(s)))))

# The two- and four-LSU shapes of the bench share their LSU library with the
# one-LSU bench, so their tests run in make test. Those listed in
# FOUR_LSU_LONG run too long for CI and join the run only with SLOW=1. The
# multi-LSU tests go first, because they run longest and make -j starts tests
# in list order.
FOUR_LSU_LONG :=
FOUR_LSU_TESTS := $(foreach t,$(TESTS) $(SLOW_TESTS),$(if $(filter dv/tests/lsu2 dv/tests/lsu4,$(BENCH_$(t))),$(t)))
ifneq ($(SLOW),1)
TESTS := $(filter-out $(FOUR_LSU_LONG),$(FOUR_LSU_TESTS)) $(filter-out $(FOUR_LSU_TESTS),$(TESTS))
SLOW_TESTS := $(filter-out $(TESTS),$(SLOW_TESTS) $(FOUR_LSU_LONG))
endif

# Formal harnesses in simulation: the concurrent form of every proof's
# properties, under random inputs that meet the proofs' assumptions
TESTS += formal_sva

# Store buffer harness with line losses aimed at the earliest cycle the L1
# allows after a word of that line is accepted. The L1 never reports a loss in
# the cycle it accepts a word of the line or in the cycle after, and the
# harness assumes exactly that, so the written words stay written.
TESTS += formal_sva_sb_loss_at_accept
BENCH_formal_sva_sb_loss_at_accept := dv/unit/formal_sva
TOP_formal_sva_sb_loss_at_accept := tb_formal_sva
ARGS_formal_sva_sb_loss_at_accept := +sb_loss_after_accept

# Snoop sequencer harness with the coherence port, holds, writes under way
# and fills as free inputs within their limits, alone and with four snoops
# held most of the time
TESTS += formal_sva_snoop_seq formal_sva_snoop_seq_stacked
BENCH_formal_sva_snoop_seq_stacked := dv/unit/formal_sva_snoop_seq
TOP_formal_sva_snoop_seq_stacked := tb_formal_sva_snoop_seq
ARGS_formal_sva_snoop_seq_stacked := +stacked

# Data cache harness of the writes under way and the forced lookups, with
# loads, fill beats, lookups and ownership checks as free inputs, under RVWMO
# and under TSO, where the younger of two offered entries can start behind
# the older one
TESTS += formal_sva_write formal_sva_write_tso
BENCH_formal_sva_write_tso := dv/unit/formal_sva_write
TOP_formal_sva_write_tso := tb_formal_sva_write
ARGS_formal_sva_write_tso := +tso

# Snoop holds stacked at random on shared lines of four harts (ten seeds), two
# snoops held on two store buffer lines, LR/SC increment loops of four harts on
# one line, and a snoop swept around an older same-line load's result
SNOOP4_TESTS := snoop_stack_random_mh lrsc_progress_mh
SNOOP_TESTS := snoop_two_sb_lines lq_snoop_older_result
TESTS += $(SNOOP4_TESTS) $(SNOOP_TESTS)
$(foreach t,$(SNOOP4_TESTS),$(eval BENCH_$(t) := dv/tests/lsu4))
$(foreach t,$(SNOOP_TESTS),$(eval BENCH_$(t) := dv/tests/lsu))
$(foreach t,$(SNOOP4_TESTS) $(SNOOP_TESTS),$(eval TOP_$(t) := sfl_tb_top)$(eval ARGS_$(t) := +TEST=$(t)))
$(foreach s,2 3 4 5 6 7 8 9 10,$(eval $(call seeded_test,snoop_stack_random_mh,$(s))))
$(eval $(call seeded_test,snoop_two_sb_lines,2))

# Fill bursts, coherence reads and ownership checks aimed at the sets of store
# buffer entries that forced snoops wait on, four LSUs, on five seeds
STORM4_TESTS := snoop_fill_storm_mh
TESTS += $(STORM4_TESTS)
$(foreach t,$(STORM4_TESTS),$(eval BENCH_$(t) := dv/tests/lsu4)$(eval TOP_$(t) := sfl_tb_top)$(eval ARGS_$(t) := +TEST=$(t)))
$(foreach t,$(STORM4_TESTS),$(foreach s,$(EXTRA_SEEDS),$(eval $(call seeded_test,$(t),$(s)))))
$(foreach t,snoop_fill_storm_mh $(addprefix snoop_fill_storm_mh_seed,$(EXTRA_SEEDS)),$(eval TIMEOUT_$(t) := 1800))

# Accessed bit of a leaf after a faulting and after a permitted access
TESTS += xl_accessed_on_fault
BENCH_xl_accessed_on_fault := dv/tests/lsu
TOP_xl_accessed_on_fault := sfl_tb_top
ARGS_xl_accessed_on_fault := +TEST=xl_accessed_on_fault

# The forced snoop lookups on two more seeds each
$(foreach t,snoop_sc_after_refusal snoop_three_sb_lines snoop_forced_set_eviction snoop_late_partial_entry snoop_share_stack,$(foreach s,2 3,$(eval $(call seeded_test,$(t),$(s)))))

# SnpToInvalid of an S line while an AMO or LR at the SQ head waits for its
# Upgrade, and a reset with snoops held, each on seeds 1 to 3. The Sv39 random
# traffic of dtlb_smoke, whose split accesses reach unmapped pages, runs on
# seeds 2 and 3 as well.
REVIEW_TESTS := snoop_upgrade_amo snoop_upgrade_lr reset_held_snoops
TESTS += $(REVIEW_TESTS)
$(foreach t,$(REVIEW_TESTS),$(eval BENCH_$(t) := dv/tests/lsu)$(eval TOP_$(t) := sfl_tb_top)$(eval ARGS_$(t) := +TEST=$(t)))
$(foreach t,$(REVIEW_TESTS),$(foreach s,2 3,$(eval $(call seeded_test,$(t),$(s)))))
$(foreach s,2 3,$(eval $(call seeded_test,dtlb_smoke,$(s))))

# An SC in the last cycles of the reservation window, alone and after a held
# snoop, and a mode switch behind a waiting SC with a snoop on an open read and
# the store buffer full, each on seeds 1 to 3
CORNER_TESTS := amo_sc_window_edge cfg_switch_sc_snoop_sb_full
TESTS += $(CORNER_TESTS)
$(foreach t,$(CORNER_TESTS),$(eval BENCH_$(t) := dv/tests/lsu)$(eval TOP_$(t) := sfl_tb_top)$(eval ARGS_$(t) := +TEST=$(t)))
$(foreach t,$(CORNER_TESTS),$(foreach s,2 3,$(eval $(call seeded_test,$(t),$(s)))))

# Response hold-off and write priority: a forced snoop sent back by an entry
# with the next entry of another set in the same way, a snoop accepted in the
# cycle before another's budget end beside a fill's first beat, an SC line
# read beside fill beats in its way, four snoops of M lines streamed while
# misses wait (four LSUs), and resets with responses in flight, each on seeds
# 1 to 3
HOLDOFF_TESTS := snoop_next_entry_way snoop_late_accept_fill snoop_sc_read_fill reset_rsp_in_flight
HOLDOFF4_TESTS := snoop_holdoff_stream_mh
TESTS += $(HOLDOFF_TESTS) $(HOLDOFF4_TESTS)
$(foreach t,$(HOLDOFF_TESTS),$(eval BENCH_$(t) := dv/tests/lsu))
$(foreach t,$(HOLDOFF4_TESTS),$(eval BENCH_$(t) := dv/tests/lsu4))
$(foreach t,$(HOLDOFF_TESTS) $(HOLDOFF4_TESTS),$(eval TOP_$(t) := sfl_tb_top)$(eval ARGS_$(t) := +TEST=$(t)))
$(foreach t,$(HOLDOFF_TESTS) $(HOLDOFF4_TESTS),$(foreach s,2 3,$(eval $(call seeded_test,$(t),$(s)))))

# Three fills into an SC's way during its line read, on seed 1 only
TESTS += snoop_sc_read_fill_burst
BENCH_snoop_sc_read_fill_burst := dv/tests/lsu
TOP_snoop_sc_read_fill_burst := sfl_tb_top
ARGS_snoop_sc_read_fill_burst := +TEST=snoop_sc_read_fill_burst

# An AMO line read behind fill beats and a held merge as a lone snoop's
# budget is spent, on seed 1. The wide sweep, with more gap patterns and the
# LR, byte store and SC or AMO rounds, takes about 9 minutes and runs only
# with SLOW=1.
WORST_TESTS := snoop_worst_answer snoop_worst_answer_wide
TESTS += $(WORST_TESTS)
$(foreach t,$(WORST_TESTS),$(eval BENCH_$(t) := dv/tests/lsu)$(eval TOP_$(t) := sfl_tb_top)$(eval ARGS_$(t) := +TEST=$(t)))

# Give the wide sweep 30 minutes, because beside layouts it ran past the
# default 600 s limit at about cycle 187,000
TIMEOUT_snoop_worst_answer_wide := 1800
ifneq ($(SLOW),1)
TESTS := $(filter-out snoop_worst_answer_wide,$(TESTS))
SLOW_TESTS += snoop_worst_answer_wide
endif

# AMO and SC line locks with snoops of four S lines of the locked line's set
# presented around the lock's first cycle, with and without fills into the
# locked line's way, on seeds 1 to 3
LOCK_TESTS := lock_set_snoops
TESTS += $(LOCK_TESTS)
$(foreach t,$(LOCK_TESTS),$(eval BENCH_$(t) := dv/tests/lsu)$(eval TOP_$(t) := sfl_tb_top)$(eval ARGS_$(t) := +TEST=$(t)))
$(foreach t,$(LOCK_TESTS),$(foreach s,2 3,$(eval $(call seeded_test,$(t),$(s)))))

# Line lock length at the L2 port with snoops, fills and an eviction in the locked line's set
LOCK_BOUND_TESTS := lock_set_snoops_three lock_set_pressure
TESTS += $(LOCK_BOUND_TESTS)
$(foreach t,$(LOCK_BOUND_TESTS),$(eval BENCH_$(t) := dv/tests/lsu)$(eval TOP_$(t) := sfl_tb_top)$(eval ARGS_$(t) := +TEST=$(t)))

# The longest line lock, and a line lock during a way flush of its way or of the other way of its macro groups
LOCK_WORST_TESTS := lock_longest lock_way_flush
TESTS += $(LOCK_WORST_TESTS)
$(foreach t,$(LOCK_WORST_TESTS),$(eval BENCH_$(t) := dv/tests/lsu)$(eval TOP_$(t) := sfl_tb_top)$(eval ARGS_$(t) := +TEST=$(t)))

# A store to the line of a store buffer entry committed around the cycle in
# which that entry and another are picked together, with a snoop in the other
# entry's set and a forced snoop of the joined line, on seeds 1 to 3
JOIN_TESTS := sb_join_at_pick
TESTS += $(JOIN_TESTS)
$(foreach t,$(JOIN_TESTS),$(eval BENCH_$(t) := dv/tests/lsu)$(eval TOP_$(t) := sfl_tb_top)$(eval ARGS_$(t) := +TEST=$(t)))
$(foreach t,$(JOIN_TESTS),$(foreach s,2 3,$(eval $(call seeded_test,$(t),$(s)))))

# Seeds 2 and 3 of the join sweep take about 170 s each, so they run only with
# SLOW=1
JOIN_SLOW := $(foreach s,2 3,sb_join_at_pick_seed$(s))
ifneq ($(SLOW),1)
TESTS := $(filter-out $(JOIN_SLOW),$(TESTS))
SLOW_TESTS += $(JOIN_SLOW)
endif

# Misses of a line while its WriteBack or Evict waits for its acknowledge
# (CBO and capacity releases, long and random acknowledges), AMO and load
# misses of one line around one cycle with the MSHRs near their limit, and
# random traffic on a few sets with long acknowledges, in both models, and
# two store buffer lines of one set with one way enabled. Seed 1
# runs in CI, seeds 2 and 3 with SLOW=1.
MSHR_TESTS := mshr_release_reuse mshr_amo_same_cycle mshr_release_random mshr_sb_one_way
TESTS += $(MSHR_TESTS)
$(foreach t,$(MSHR_TESTS),$(eval BENCH_$(t) := dv/tests/lsu)$(eval TOP_$(t) := sfl_tb_top)$(eval ARGS_$(t) := +TEST=$(t)))
$(foreach t,$(MSHR_TESTS),$(foreach s,2 3,$(eval $(call seeded_test,$(t),$(s)))))
MSHR_SLOW := $(foreach t,$(MSHR_TESTS),$(foreach s,2 3,$(t)_seed$(s)))
ifneq ($(SLOW),1)
TESTS := $(filter-out $(MSHR_SLOW),$(TESTS))
SLOW_TESTS += $(MSHR_SLOW)
endif

# The oldest store issued last behind four or five younger stores and AMOs that
# hold walk IDs for their D updates, with the AMOs on either load pipe, on the
# default and the smallest build and against the behavioral LSU. CBO.CLEAN,
# CBO.FLUSH and CBO.INVAL on dirty lines under page and PMP permissions that
# allow a load only, a store only, both or neither.
XLATE_FAULT_TESTS := xl_walk_id_head xl_cbo_perm_mix
TESTS += $(XLATE_FAULT_TESTS) xl_walk_id_head_min
$(foreach t,$(XLATE_FAULT_TESTS),$(eval BENCH_$(t) := dv/tests/lsu)$(eval TOP_$(t) := sfl_tb_top)$(eval ARGS_$(t) := +TEST=$(t)))
BENCH_xl_walk_id_head_min := dv/tests/lsu_min
TOP_xl_walk_id_head_min := sfl_tb_top
ARGS_xl_walk_id_head_min := +TEST=xl_walk_id_head
TESTS += $(foreach t,$(XLATE_FAULT_TESTS),tb_ideal_$(t))
$(foreach t,$(XLATE_FAULT_TESTS),$(eval BENCH_tb_ideal_$(t) := dv/tests/ideal)$(eval TOP_tb_ideal_$(t) := sfl_tb_top)$(eval ARGS_tb_ideal_$(t) := +TEST=$(t)))

# The oldest store takes over a walk ID released by a younger D update while an
# older load holds the ROB head, and its 2 MiB page is filled again with D set at
# a swept cycle around its issue. Four misses with no op in flight must then get
# all four walk IDs. Seeds 1 to 5.
TESTS += xl_walk_id_takeover
BENCH_xl_walk_id_takeover := dv/tests/lsu
TOP_xl_walk_id_takeover := sfl_tb_top
ARGS_xl_walk_id_takeover := +TEST=xl_walk_id_takeover
$(foreach s,$(EXTRA_SEEDS),$(eval $(call seeded_test,xl_walk_id_takeover,$(s))))

# Coherence port faults: a victim line's release against a snoop of that
# line, swept over 45 cycles, a CBO.FLUSH or CBO.INVAL of an S line against
# the Upgrade of a younger store to that line, swept over the store's commit,
# and two store buffer entries of one way offered together after a fill, in
# TSO with slow acknowledges and a busy request channel
COH_FAULT_TESTS := release_after_snoop cbo_upgrade_race write_under_way_merge
TESTS += $(COH_FAULT_TESTS)
$(foreach t,$(COH_FAULT_TESTS),$(eval BENCH_$(t) := dv/tests/lsu)$(eval TOP_$(t) := sfl_tb_top)$(eval ARGS_$(t) := +TEST=$(t)))

# Ops to clean pages waiting together on one walk with every walk ID busy, on
# the default and the smallest build, and random programs of them
WALK_WAIT_TESTS := xl_walk_id_wait_younger xl_dirty_random
TESTS += $(WALK_WAIT_TESTS) xl_walk_id_wait_younger_min
$(foreach t,$(WALK_WAIT_TESTS),$(eval BENCH_$(t) := dv/tests/lsu)$(eval TOP_$(t) := sfl_tb_top)$(eval ARGS_$(t) := +TEST=$(t)))
BENCH_xl_walk_id_wait_younger_min := dv/tests/lsu_min
TOP_xl_walk_id_wait_younger_min := sfl_tb_top
ARGS_xl_walk_id_wait_younger_min := +TEST=xl_walk_id_wait_younger
$(foreach s,2 3,$(eval $(call seeded_test,xl_dirty_random,$(s))))
# One line in every way of 16 sets read back from the L1 and the L2, and random traffic, at 5 to 7 ways
WAYS_FILL_TESTS := ways_fill_readback ways_fill_readback_ways5 ways_fill_readback_ways7
WAYS_RANDOM_TESTS := lsu_random_ways5 lsu_random_ways6 lsu_random_ways7
TESTS += $(WAYS_FILL_TESTS) $(WAYS_RANDOM_TESTS)
$(foreach t,$(WAYS_FILL_TESTS) $(WAYS_RANDOM_TESTS),$(eval BENCH_$(t) := dv/tests/lsu)$(eval TOP_$(t) := sfl_tb_top))
$(foreach t,$(WAYS_FILL_TESTS),$(eval ARGS_$(t) := +TEST=ways_fill_readback))
$(foreach t,$(WAYS_RANDOM_TESTS),$(eval ARGS_$(t) := +TEST=lsu_random))
VFLAGS_ways_fill_readback := -GNUM_WAYS=6
VFLAGS_ways_fill_readback_ways5 := -GNUM_WAYS=5
VFLAGS_ways_fill_readback_ways7 := -GNUM_WAYS=7
VFLAGS_lsu_random_ways5 := -GNUM_WAYS=5
VFLAGS_lsu_random_ways6 := -GNUM_WAYS=6
VFLAGS_lsu_random_ways7 := -GNUM_WAYS=7
