Design review record
====================

The plan was reviewed before any RTL by reviewers who had no part in it. They
worked concrete cases through it and reported only faults they could show. A
second reading of the plan against the requirements added the rows marked
SR. Each row gives the failing case, its severity, the change made, and the
test or run that covers it. A test marked *not yet run* is planned and named
but does not exist yet, or exists but cannot pass until the unit it needs
lands. The status column is updated whenever the test suite runs.

.. list-table::
   :header-rows: 1
   :widths: 6 30 7 27 18 12

   * - id
     - failing case
     - severity
     - fix
     - test or run
     - status
   * - DR-01
     - TSO to RVWMO with a store to X waiting for ReadUnique and a flag store
       to Y owned in the SB. The switch only closed an epoch, so the flag
       drained first and another hart saw the flag with old data.
     - high
     - Every memory-model change waits until the LQ, SQ and SB are empty.
     - ``dr01_mode_switch_mp`` (multi-hart MP with switches in both
       directions between the data and flag stores); ``sb_epoch_mode_change``
       (visibility order across switches under snoops);
       ``cfg_mode_switch_busy_sc`` (switch while an SC waits behind a full
       store buffer and a snoop meets a filling MSHR)
     - ``dr01_mode_switch_mp`` passes on the behavioral four-LSU bench
       (``tb_ideal_dr01_mode_switch_mp``) and was not run on the RTL;
       ``cfg_mode_switch_busy_sc`` passes; ``sb_epoch_mode_change`` passes
       on seeds 1 to 5 (``make test``)
   * - DR-02
     - A load issued 0 to 2 cycles after an overlapping store searched the SQ
       before the store's address was written, and the store's CAM saw only
       performed loads. The same hole let a load in E2 or E3 escape a snoop,
       relaxing MP in TSO.
     - high
     - Every CAM against loads also checks loads in E2 to E4 of both pipes.
     - ``dr02_store_load_gap``, ``dr02_snoop_stage``
     - passes (``make test``)
   * - DR-03
     - SB entry B owned line Y, a snoop took Y while the head waited, and B
       never asked again. A miss could also evict the draining entry's line.
     - high
     - Owned bit per SB entry, cleared by snoop or eviction and requested
       again at the drain point. Victim selection and the flush engine skip
       lines with a live MSHR, the draining SB entry or an AMO lock. Under
       TSO the drain point is the four oldest entries. With only the oldest
       entry, snoops took the lines of the waiting entries, each entry cost
       one L2 round trip at the head, and a mode switch under that traffic
       was not acknowledged within the 3,000-cycle watchdog.
     - ``dr03_snoop_sb_nonhead``, ``dr03_thrash_during_drain``,
       ``sb_epoch_mode_change`` (seeds 1 to 5)
     - passes (``make test``)
   * - DR-04
     - ``amoadd.d`` then ``ld`` of the same word. The load forwarded rs2 from
       the AMO's SQ entry, or missed it because it had no address.
     - high
     - AMO and SC entries take their address from the load pipe, run the
       store-address CAM and never forward. Overlapping younger loads wait.
     - ``amo_ops`` (every AMO with younger loads in RVWMO and TSO),
       ``amo_random``; ``amo_smoke`` (an AMO with a younger load of its word
       issued before it performs)
     - pass (``make test``)
   * - DR-05
     - A load missing on a line another hart writes every 35 cycles was woken
       after the fill, but a SnpToInvalid right after the last beat took the
       line first, forever.
     - high
     - A just-filled line holds snoops until its merged loads have replayed
       once, at most 16 cycles. Merged loads replay first.
     - ``dr05_reader_writer`` with the cycle watchdog; ``snoop_bound_stack``
       (the hold stacked with the other snoop holds, answer time against 40
       cycles)
     - passes on the four-LSU bench (``make test SLOW=1``);
       ``snoop_bound_stack`` passes on seeds 1 to 5 (worst answer 38 cycles, seed 4)
   * - DR-05S
     - The store-side form of DR-05. A store buffer head missed on a line that
       another hart writes steadily. After every fill a snoop took the line
       before the head's ownership check came back, so the head never
       drained.
     - high
     - The hold after a fill covers every requester that waited on the MSHR.
       Merged loads are released 12 cycles after the fill, and a waiting
       store buffer entry (or AMO) by its first word written into the line,
       which the data cache reports to the MSHRs. The hold never lasts past
       12 cycles after the fill, and an error fill opens none.
     - ``dr05_sb_head_writer`` with the cycle watchdog;
       ``dr05_sb_head_snoop`` (one LSU, a snoop 1 to 8 cycles after every
       fill, the head store must be in the next answer);
       ``snoop_bound_stack`` (store buffer entries waiting on a fill, stacked
       with the other snoop holds)
     - ``dr05_sb_head_snoop`` passes (``make test``), and
       ``dr05_sb_head_writer`` passes on the four-LSU bench
       (``make test SLOW=1``); ``snoop_bound_stack`` passes on seeds 1 to 5
   * - DR-06
     - A replay re-entering at E2 used the tag row read for another load in
       E1 and hit a wrong way, and the two collided in E2.
     - high
     - Replays take the E1 slot with the stored VA, and issue ready drops in
       that cycle.
     - ``dr06_replay_storm``
     - passes (``make test``)
   * - DR-07
     - Disabling a fully dirty way with four WriteBacks outstanding and a
       30-cycle acknowledge took about 1,024 cycles against 600.
     - high
     - Writeback buffer entries free at the last beat, a 16-entry tracker
       holds addresses until acknowledged, and the L2 reserves 16 per L1.
       The flush engine presents one line a cycle and keeps several in
       flight, and the coherence port reads a dirty line while it looks up
       the next.
     - ``dr07_way_disable_dirty`` (measures against 600 cycles with the L2
       at 30 cycles); ``cfg_way_disable_reservation`` and
       ``dr12_flush_upgrade_lrsc`` (flushes that wait at a reserved line and
       at an open Upgrade)
     - ``dr07_way_disable_dirty`` passes: 432 cycles (``make test``, earlier
       flush 644 cycles); ``dr12_flush_upgrade_lrsc`` passes;
       ``cfg_way_disable_reservation`` fails (known issue)
   * - DR-08
     - E2 chained the DTLB CAM, PMP compares, tag compare and macro setup,
       about 2.5 to 2.9 ns against 2.604 ns.
     - high
     - PMP and PMA results are kept per DTLB entry, one bit per access kind,
       with a PMP granularity of 4 KiB. A superpage that a PMP or PMA
       boundary splits is held as 4 KiB pieces. Tag compare and arbitration
       move to E3 and the data read to E4.
     - ``make synth`` timing report; ``dtlb`` unit test (superpage split by
       a TOR bound, PMP change clearing the DTLB); ``xl_pmp_pma`` (PMP
       boundary in a superpage, PMP changes followed by SFENCE.VMA),
       ``sr5_sfence_split_superpage``; ``xl_apply_point`` (PMP and PMA
       changes at random points of random traffic, without SFENCE.VMA)
     - ``dtlb``, ``xl_pmp_pma``, ``sr5_sfence_split_superpage`` and
       ``xl_apply_point`` (seeds 1 to 5) pass;
       synthesis timing not run
   * - DR-09
     - SB data and the SSIT need more read ports than any macro has.
     - medium
     - SB data in flops. SSIT as three 1R1W register-file copies with valid
       bits in flops. Training is a read-modify-write that borrows the read
       ports of dispatch slots 1 and 2.
     - synthesis macro list; ``mdp`` unit bench (training reads and writes in
       the same cycles as lookups)
     - ``mdp`` passes (``make test``); synthesis not run
   * - DR-10
     - A PTE store sat in the SB while the walker read the old PTE after
       SFENCE.VMA.
     - high
     - SFENCE.VMA closes the SB epoch, and it is not accepted until the
       stores committed before it have drained. No walk request is presented
       while the fence waits, and every walk accepted before the handshake
       is marked stale and its fill dropped.
     - ``dtlb`` unit test (fence held while a committed store waits, stale
       fill dropped); ``dr10_remap`` at the top level (the PTE line is dirty
       in the hart's own L1, not shared with another hart);
       ``sb_epoch_sfence`` (no ownership request of an older store open at
       the handshake, and visibility order across the fence)
     - ``dtlb``, ``dr10_remap`` and ``sb_epoch_sfence`` pass
   * - DR-11
     - A split load's first part forwarded from a younger store and the
       older store to its second part resolved late. The exclusion for
       forwarded loads skipped the replay.
     - high
     - The LQ keeps address, mask, forwarding source and performed bit per
       part, and every CAM checks each part on its own.
     - ``dr11_split_late_store``, ``xl_split_fault``
     - ``dr11_split_late_store`` and ``xl_split_fault`` pass
   * - DR-12
     - The flush engine evicted an S line with an Upgrade outstanding, and a
       reservation survived its line's writeback.
     - high
     - The flush engine waits at any line with a live MSHR, and a
       reservation is cleared whenever its line leaves the cache. An apply
       that changes the memory model clears the reservation, and it waits
       until the AMO, LR or SC in the SQ has finished. The flush waits at the
       reserved line while the window is open and takes no new line while
       the atomics unit asks for the coherence port, so an older SC that
       performs inside the window does so before the flush takes its line.
     - ``dr12_flush_during_upgrade`` (flush during an Upgrade),
       ``dr12_lrsc_way_disable`` (way disable during an LR/SC window),
       ``dr12_flush_upgrade_lrsc`` (flush during an Upgrade and an LR/SC
       window together), ``cfg_way_disable_reservation`` (SC inside the
       window while the flush waits at the reserved line), protocol model
       ``make model``; ``amo_smoke`` and ``cfg_mode_switch_busy_sc`` (mode
       switch while an SC waits behind a full store buffer, and an SC after a
       mode switch)
     - ``amo_smoke``, ``dr12_flush_during_upgrade``,
       ``dr12_lrsc_way_disable``, ``dr12_flush_upgrade_lrsc``,
       ``cfg_mode_switch_busy_sc`` and ``cfg_way_disable_reservation`` pass
       (``make test``); the model passed when it was last run
   * - SR-1
     - Line X, dirty, waits in the writeback buffer. A load of X finds no
       MSHR and sends ReadShared, which can reach the L2 before the
       WriteBack and return stale data. Or X is refilled before the
       acknowledge and a snoop that matches the tracker drops the new store.
     - high
     - A miss or ownership request to a line in the writeback buffer or the
       tracker is held until the L2 acknowledges that line's WriteBack or
       Evict.
     - ``sr1_refetch_during_writeback``, protocol model ``make model``
     - test passes (``make test``)
   * - SR-2
     - A tag read for a load in E1 returned the evicted line A. In E3 the
       state flop already held B's fill state, and the load hit B's data.
     - high
     - The new tag is written at MSHR allocation, when the victim becomes I,
       and the state becomes valid only after the last fill beat.
     - ``sr2_stale_tag_fill``
     - passes (``make test``)
   * - SR-3
     - RVWMO: a younger load performed, a snoop invalidated the line, and an
       older load to the same address had no address yet, so no replay
       happened and CoRR was broken.
     - high
     - In RVWMO an older load, or load part, without an address counts as a
       match when deciding whether to replay a marked load.
     - ``sr3_corr_unresolved``
     - passes (``make test``)
   * - SR-4
     - RVWMO: loads after an SC.aqrl performed before it, and loads after a
       FENCE W,R did not wait for the store buffer.
     - high
     - Younger loads wait behind an SC with aq until it has performed or
       failed, that is, until it has left the SQ. Every fence holds younger
       loads until it has left the SQ, which needs the store buffer drained,
       in both modes.
     - ``sr4_sc_aq_sb``, ``litmus_sb_fence``; LQ side in the ``lq`` bench
       (order_wait and sq_order_block); ``amo_smoke`` (a load after SC.aqrl
       on one hart performs only after the SC has failed)
     - LQ side passes (``make test ONLY=lq``); ``amo_smoke`` passes;
       ``sr4_sc_aq_sb`` (LR/SC.aqrl rounds and FENCE W,R rounds) passes on
       the four-LSU behavioral bench and is not yet run on the RTL;
       ``litmus_sb_fence`` not yet run
   * - SR-5
     - A superpage split into 4 KiB pieces by a PMP boundary kept a stale
       piece after SFENCE.VMA by address.
     - high
     - Each DTLB entry keeps its leaf's page size for SFENCE.VMA matching
       and uses the 4 KiB size only for lookup.
     - ``dtlb`` unit test (2 MiB leaf at VA 0x40000000 split by a PMP bound,
       pieces at 0x40000000 and 0x40005000, leaf moved to another frame,
       fence at 0x40000000, store to 0x40005008 uses the new frame);
       ``sr5_sfence_split_superpage`` at the top level (the hart stores the
       new PTE itself)
     - both pass
   * - SR-6
     - A wrong-path store set the D bit through an A/D update and was then
       killed.
     - high
     - The top has ``rob_head_i``. A store, AMO, SC or CBO that needs D set
       holds a walk slot whose request is presented only when the oldest op
       waiting on it is the ROB head in a cycle without a kill. A killed
       owner releases the slot unsent.
     - ``dtlb`` unit test (no D update before the head or for a younger op,
       none for a killed store); ``dtlb_smoke`` (Sv39 random traffic with D
       updates at the head); ``sr6_speculative_dirty`` at the top level
       (eight killed stores to clean pages, D checked in memory)
     - ``dtlb``, ``dtlb_smoke`` and ``sr6_speculative_dirty`` pass
       (``make test``)
   * - PM-1
     - An Evict overtook the L1's snoop response of S for the same line, and
       the directory recorded a dropped line as shared.
     - high
     - A WriteBack or Evict leaves only after the L2 has accepted the snoop
       response for its line, and the L2 applies a snoop response before
       any request it accepts later.
     - ``make model`` (message model); ``test_l2_snoop_then_release``
     - model passes; test not yet run
   * - PM-2
     - An L1 in clean E answered SnpToInvalid with I and no data. The
       directory could not tell it from a release in flight and waited for a
       WriteBack that never came.
     - high
     - Clean E returns its data on SnpToInvalid.
     - ``make model`` (message model);
       ``test_l2_snoop_invalid_clean_exclusive``
     - model and test pass
   * - PM-3
     - A miss took as victim the line whose SB entry the drain selected in
       the same cycle, and the entry then wrote a line it no longer owned.
     - high
     - Victim selection and the flush engine treat the entry selected for
       drain in that cycle as draining.
     - ``make model`` (pipeline model)
     - model passes; RTL not checked by a directed test
   * - PM-4
     - Ready snoops were served out of order, and the 24-cycle hold budget did
       not cover waiting behind up to three other snoops.
     - medium
     - Snoops are served oldest first, and the wait behind other snoops comes
       out of the remaining 16 cycles.
     - ``make model`` (pipeline model); ``lsu_snoop`` measures the largest
       response time; ``snoop_bound_stack`` sends 0 to 3 snoops to other
       lines ahead of the one whose holds are stacked
     - model passes; ``snoop_bound_stack`` passes on seeds 1 to 5
   * - DR-13
     - ``snoop_bound_stack`` seed 4, AMO, load and store on one line under
       RVWMO. The AMO's ownership miss merged into the load's MSHR in the
       cycle in which that MSHR presented ``fill_done`` and was freed. The
       AMO then waited for a ``fill_done`` that had already gone by, so its
       hart never finished and the round hung. The registered SQ to store
       buffer hand-off had moved the AMO's start by a cycle onto that cycle.
     - high
     - A miss request for the line of an MSHR that presents ``fill_done`` in
       that cycle is refused and comes back in the next cycle, when it
       allocates a new MSHR or finds the line installed. The assertions
       ``a_no_merge_into_done`` (``sfl_mshr``) and ``a_fill_after_accept``
       (``sfl_amo``) check it.
     - ``snoop_bound_stack`` seed 4
     - passes on seeds 1 to 5 (worst answer 38 cycles)
   * - DR-14
     - The holds that may send a snoop back (store-side after-fill hold,
       store buffer write, reservation hold, SC line lock) were each bounded
       on their own, and by the specification's own figures they added up to
       44 cycles against the 40-cycle answer.
     - high
     - Each snoop has one hold budget of 24 cycles from presentation, less 4
       cycles for every other snoop held, shared by all holds. After it the
       lookup carries ``forced``, which every hold obeys, and only a word
       write under way can send it back once. The answer time is counted
       from presentation to the accepted last transfer, without the cycles
       in which the L2 holds off the response channel, and
       ``a_snoop_bound`` counts the same way.
     - ``snoop_bound_stack`` (seeds 1 to 5), ``snoop_bound_stack_mh``
       (seeds 1 to 5), ``a_snoop_bound`` in every test
     - ``snoop_bound_stack`` passes on seeds 1 to 5 (worst answer 34 cycles) and
       ``snoop_bound_stack_mh`` on seeds 1 to 5 (worst 34 cycles), with
       ``a_snoop_bound`` on (``make test``)
   * - DR-15
     - Two snoops held at once on two lines that store buffer entries were
       writing. The coherence port followed the entry of one line only, so
       the second snoop could be sent back by each new entry of its line.
     - medium
     - The port follows up to two lines in two wait registers, and each
       snoop waits for the one entry of its own line.
     - ``snoop_two_sb_lines`` (seeds 1 and 2), ``snoop_bound_stack``
     - both pass (``make test``)
   * - DR-16
     - An LR read its line, and in the two cycles before its reservation was
       set a snoop took the line, so an LR/SC loop on a line that other harts
       write often lost its SC.
     - medium
     - The LR's line lock runs from the port's lookup of its read to its
       execute cycle, and the reservation takes over in the next cycle, so
       the resistance starts with the read.
     - ``amo_lrsc``, ``replay_atomic_lrsc`` (seeds 1 to 5),
       ``lrsc_progress_mh`` (four harts in LR/SC increment loops on one line
       that they also store to)
     - all pass (``make test``); ``lrsc_progress_mh`` finishes every loop
       with an exact count, and 7 of 167 SCs fail
   * - XL-1
     - A store to a read-only page whose leaf had A clear missed in the
       DTLB. The walk request carried no privilege, SUM, MXR or access type,
       so the walker set A, and the store then took a page fault on the
       leaf's permissions. A stayed set in a leaf that no permitted access
       had used.
     - medium
     - The walk request carries ``priv``, ``sum``, ``mxr``, ``is_store`` and
       ``is_manage`` of the part that took the walk ID. The walker checks the
       leaf against them and sets A (and D) only when the leaf permits the
       access. Otherwise it returns the leaf unchanged and the part faults on
       its own E2 check. A part that merged into a refused walk and is
       permitted finds A clear and walks again with its own settings.
     - ``dtlb`` unit test (refused store, then a permitted load on the same
       page; SUM, MXR, U mode and CBO.CLEAN cases; a load merged into a
       refused store walk walks again; a load and a store in one cycle);
       the ``xl_*`` tests, ``dr10_remap``, ``sr5_sfence_split_superpage`` and
       ``sr6_speculative_dirty`` at the top level; ``xl_accessed_on_fault``
       (a faulting access leaves A clear and a permitted one sets it, with
       the walker model checking the leaf as specified)
     - all pass (``make test``)
   * - SB-1
     - The store buffer proof's environment could report a line lost in the
       cycle in which the L1 accepted a word of that line. The buffer then
       cleared the entry's written words and wrote the whole entry again
       once it owned the line, so a word that had reached the line before
       the snoop read it was written twice, over a store of another hart.
       The specification did not say what such a loss meant.
     - high
     - The specification states that the L1 accepts no word of a line from
       the cycle its lookup takes the line until an entry owns it again, and
       that every word accepted earlier is in the line the lookup reads. The
       L1 already behaved so (the lookup set blocks the drain, and the line
       is no longer E or M in the report cycle). The buffer keeps its written
       words on a loss and writes only the rest. ``a_no_accept_in_lookup``
       and ``a_no_accept_of_lost_line`` (``sfl_dcache``),
       ``a_no_loss_at_accept`` and ``a_no_loss_when_partial`` (``sfl_sb``)
       check it, and the proof's environment assumes the rule.
     - ``formal_sva_sb_loss_at_accept`` (losses aimed at the earliest cycle
       the rule allows), ``formal_sva``, ``sb``, ``lsu_random`` (seeds 1 to
       5), ``lsu_snoop``, ``dr03_*``, ``sb_epoch_*``, ``snoop_bound_stack``
       (seeds 1 to 5), ``snoop_two_sb_lines``, ``mh_random``,
       ``lsu_throughput``, ``lsu_hit_miss``, ``amo_cbo``
     - ``sb``, ``formal_sva`` and ``formal_sva_sb_loss_at_accept`` pass
       (``make test``). The top-level tests listed print TEST PASSED with
       the new assertions on, but their bench crashes while it writes its
       coverage file at exit, so ``make test`` records them as failed
   * - SB-2
     - Under RVWMO, entry A holds words 0 and 1 of line X and entry C words
       2 and 3 of line Y, in another set, and both own their lines. The
       drain chooses A at rank 0 and C at rank 1, both whole, in the cycle in
       which a store to word 6 of X joins A, so A is presented without its
       last mark. The L1 takes A's words and refuses C for a lookup in Y's
       set. The repeated offer held only C's words at rank 1, so A was left
       partly written but no longer offered. The L1 dropped its open entry,
       the every-set stop of a snoop then refused word 6, and a forced
       SnpToInvalid took X from A (``a_no_loss_when_partial``). Another hart
       could see A half written, and the bound of a write under way no longer
       held. TSO cannot reach it, because a store joins only the youngest
       entry there. A later entry that lost its line left a partly written
       entry out of the offer for one cycle in both modes, because the whole
       offer was dropped.
     - high
     - The store buffer presents the entry that has begun to write in every
       cycle as the lowest rank. When the repeated offer leaves it out, or a
       later entry of the chosen offer has lost its line, only rank 0 of the
       chosen offer is presented, which continues the entry. A repeated offer
       of the entry's own refused words drops its later ranks when one of
       them has lost its line. The dropped ranks are chosen again from the
       entries. ``a_partial_leads`` (``sfl_sb_drain``) checks the rule in
       every cycle, and the specification states it under Forced lookups.
     - ``sb_join_at_pick``; a probe bench of ``sfl_sb`` with ``sfl_dcache``
       swept over the join and lookup cycles (625 points, 15 of which reach
       the join at the pick), one of ``sfl_sb`` alone with a scripted accept
       (1,323 points, 90 reach it), and two directed probes of a later entry
       that loses its line; ``a_partial_leads`` in every test
     - ``sb_join_at_pick`` was not run with the fix. Before the fix the first
       probe fired ``a_no_loss_when_partial`` at one point and left the L1
       without its open entry at two, the second offered a later line ahead
       of the partly written entry at 24 points, and each loss probe left
       the entry unoffered for one cycle. With the fix no probe fails.
       ``sb``, ``formal_sva``, ``formal_sva_sb_loss_at_accept``,
       ``lsu_random`` (seeds 1 to 3), ``lsu_sb4_random``, ``mh_random``,
       ``snoop_stack_random_mh``, ``snoop_fill_storm_mh``,
       ``snoop_late_partial_entry``, ``snoop_next_entry_way``,
       ``snoop_three_sb_lines``, ``lsu_throughput`` (figures unchanged) and
       ``lsu_throughput_way0`` pass (``make test``), and the ``sb_drain``
       and ``write_bound`` tasks of ``make formal`` pass
   * - LO-1
     - Under TSO an AMO, LR or SC reports its result on ``amo_done_o`` in
       cycle *A*, and a snoop takes the line of a younger performed load in
       the same cycle. The LQ counted the atomic as not performed until its
       SQ entry drained in *A+1*, so it flagged the load. The registered pick
       named it in *A+1*, the cycle in which the core retires it on the
       strength of ``amo_done``, and the held violation kept naming the
       retired load. Under RVWMO the same happens to a younger load of the
       atomic's line.
     - high
     - The LQ counts an atomic as performed from the cycle in which the
       atomics unit frees its SQ entry, which is the cycle of its
       ``amo_done``. ``a_replay_unretired`` checks in every cycle that the
       violation output names a live LQ entry, by pointer and ROB index,
       that is not retiring in that cycle.
     - ``lq`` and ``lq_depth16`` unit tests (a plain older load performing
       around the event in ``test_tso_retire_race``); ``amo_load_pressure``,
       ``lsu_random`` (seeds 1 to 5), ``lsu_snoop``,
       ``tso_snoop_at_retire`` with the assertion on;
       ``lq_snoop_older_result`` (a snoop swept around an older same-line
       load's result in both modes)
     - ``lq``, ``lq_depth16``, ``amo_load_pressure``, ``lsu_random`` (seeds
       1 to 5), ``lsu_snoop``, ``tso_snoop_at_retire``, ``dr06_replay_storm``,
       ``sr3_corr_unresolved``, ``dr02_snoop_stage``,
       ``dr02_store_load_gap``, ``ld_hold_fence_acquire`` and
       ``lq_snoop_older_result`` pass (``make test``); the sweep did not
       reach the retired load on the tree before the fix either
   * - HB-1
     - Review of the hold budget. Snoop A is presented alone and spends its
       budget in cycle 23. Snoops B, C and D, presented in A's cycle 23, find
       no hold. If the snoop unit chose among its slots by readiness, B, C
       and D would take the coherence port and six data beats of the
       response channel ahead of A, and A's last beat would move past 40.
     - high
     - The snoop unit presents lookups and responses oldest first, by the
       age of each slot from presentation, so a later snoop never goes
       ahead of an older one. The specification now states the order.
     - ``snoop_stack_random_mh`` (ten seeds), ``snoop_bound_stack``,
       ``a_snoop_bound`` in every test
     - see the test plan; no proof of the bound exists
   * - HB-2
     - Review of the hold budget. The table charges 4 cycles for the return
       of the last refusal and the forced lookup. A victim or way-flush line
       that returns data holds the coherence port's read stage for two
       cycles, and the table does not show whether a forced lookup can wait
       behind it.
     - medium
     - From the cycle before a snoop's budget is spent until its lookup is
       served, the snoop unit raises ``snoop_urgent`` and the coherence port
       grants only the snoop client and the store buffer's ownership checks,
       which read no line (``a_urgent_no_read``). A request of another
       client taken earlier leaves the read stage within the 3 cycles that
       the table gives the forced lookup. The table charges 3 cycles because
       a refused snoop is picked again in the cycle its answer returns.
     - ``cfg_flush_snoop_all``, ``snoop_stack_random_mh`` (seeds 1 to 10,
       a way flush runs in it), ``snoop_forced_set_eviction`` (seeds 1 to 3,
       a forced lookup swept around a flush read of its set, largest answer
       19 cycles)
     - fixed; the listed tests pass (``make test``)
   * - HB-3
     - Review of the hold budget. The line lock was bounded at 12 cycles
       from read to write, while the worst-case table charges one repeat of
       4 cycles for an AMO or SC write under way. With 12 cycles the worst
       case would end past 40.
     - medium
     - The line lock text now bounds what a forced snoop waits for by the
       write under way (the word is written at most 3 cycles after the
       read's answer). The 12-cycle bound stays for snoops within their
       budget.
     - ``amo_snoop_lock``, ``snoop_bound_stack``
     - specification changed; tests as in the test plan
   * - HB-4
     - Review of the hold budget. The lock of an AMO or SC starts when the
       coherence port takes its lookup, before the read's answer. A snoop
       refused by the reservation in cycle 23 gives way to an SC lookup in
       cycles 24 to 26. Its forced lookup in cycle 27 meets the SC's lock,
       and its repeat in cycle 31 can meet it again if the SC's word is not
       yet written, which would put the answer past 40.
     - high
     - The coherence port takes no AMO, LR or SC request from the cycle
       before a snoop's budget is spent until its lookup is served
       (``snoop_urgent``), so no lock starts between the end of a budget and
       the forced lookup. ``snoop_stack_random_mh``
       showed the case on every seed before the fix: an SC lookup taken in
       cycle 24 held the read stage until cycle 27, the forced lookup in
       cycle 29 met its lock, and the answer took 40 cycles.
     - ``snoop_stack_random_mh`` (seeds 1 to 10), ``amo_snoop_lock``,
       ``lrsc_progress_mh``, ``mh_atomics``, ``snoop_sc_after_refusal``
       (seeds 1 to 3, the SC swept past the reservation's last refusal; it
       answered in 41 cycles before the fix and in at most 38 after)
     - fixed; the listed tests pass (``make test``)
   * - HB-5
     - Review of the hold budget. The coherence port follows the entries of
       two store buffer lines. A third snoop on a third line being written
       would wait under the busy line alone.
     - low
     - The port has a wait register for every snoop slot
       (``SB_SNOOP_WAITS`` equals ``SNOOP_MAX``). A register is freed only
       by a served snoop lookup of its line or by the loss of the line, so a
       refused snoop always finds its line's register or a free one
       (``a_wait_register_found``). A snoop sent back by a held merge takes
       a register too.
     - ``snoop_two_sb_lines`` (seeds 1 and 2), ``dr03_snoop_sb_nonhead``,
       ``snoop_stack_random_mh`` (seeds 1 to 10), ``snoop_three_sb_lines``
       (seeds 1 to 3, three forced snoops on three lines being written)
     - fixed; the listed tests pass (``make test``)
   * - HB-6
     - ``mh_random`` seed 5, hart 0, cycle 2,659: a forced SnpToInvalid
       lookup met a store buffer entry that had written part of its line.
       The entry's last word had been refused in cycle 2,658 by a load on
       its macro and in cycle 2,659 by the lookup's own set, so the drain
       presented nothing in cycle 2,660, and two fill beats into the same
       way refused it in cycles 2,661 and 2,662. The repeat in cycle 2,663
       found the entry still open and was sent back again
       (``a_forced_refused_once``). The specification had claimed that the
       entry finishes within 3 cycles.
     - high
     - A snoop whose forced lookup was sent back is picked again only when
       the coherence port no longer reports a word write under way on its
       line (``writing``: the open store buffer entry, the held merge, the
       locked AMO line). No new write of the line can start before the
       repeat, so the repeat always takes the line. The specification gives
       each write's end cycle and the cycles that can lengthen it.
     - ``mh_random_seed5``, ``mh_random``, ``dr03_snoop_sb_nonhead``,
       ``lsu_snoop``, ``a_forced_refused_once`` in every test
     - fixed; ``mh_random_seed5`` passes and has left the known failures
   * - HB-7
     - Review of the hold budget, after the fixes above. The budget charged 4
       cycles for each other snoop held. After this snoop's budget is spent,
       an older snoop can still take 6 cycles of the port (a forced lookup
       sent back and a lookup that reads the line), and a snoop presented
       after the budget was spent was not counted at all but could be looked
       up in the return cycles of a refusal.
     - medium
     - Each other snoop held shortens the budget by 6 cycles. While a snoop
       whose budget is spent waits, only snoops whose budgets are spent are
       picked (``a_spent_first``), and a snoop accepted in that time is not
       picked before the spent snoops it found waiting.
     - ``snoop_stack_random_mh`` (seeds 1 to 10), ``snoop_bound_stack_mh``,
       ``lrsc_progress_mh``
     - fixed; the listed tests pass (``make test``)
   * - HB-8
     - Review of the hold budget, after the fixes above. The table assumes
       that a store buffer entry met by a forced lookup writes its last word
       2 cycles after the refusal. An entry with words in both rows of a
       bank, more than one partial word left, or fill beats into its way
       takes longer, and so does a coherence read whose way a fill writes.
       A fill that the L2 sends after a snoop of the same line delays the
       snoop's lookup outside the count.
     - medium
     - The entry's part is settled with HB-9: new entries of the snoop's set
       are stopped, and the partial words of an offer are merged together,
       so an entry writes in two offers and the table charges its
       refusals. Fill beats and coherence reads in the entry's way, and
       fills that the L2 sends after a snoop of the same line, stay outside
       the count, because the L1 writes every fill beat in the cycle after
       it arrives and has no buffer to put a beat behind a store word.
     - ``a_snoop_bound`` in every test, ``snoop_late_partial_entry``
     - open for fill beats and coherence reads, listed in the README's
       known issues
   * - HB-9
     - Review of the revised hold budget. Snoop A to line X is held through
       its budget, so its last lookup that a hold may send back is in cycle
       23 and its forced lookup in cycle 26, as in the worst-case table.
       Under TSO, store buffer entry E1 of X holds seven single-byte stores
       in seven doublewords and waits behind an older entry of another line.
       No rule keeps E1 from writing its first word after the budget is
       spent, and it does so in cycle 25. The forced lookup in cycle 26
       (*L*) meets E1 open with six partial words left. The merge stage
       takes one a cycle and the lookup blocks the set in cycle 26, so the
       last merge write is in cycle 33, *E* is 34, the repeat is in cycle
       36, and the data beats are in cycles 42 and 43. The answer time is 43,
       or 42 if a lookup that is sent back does not block the set.
       Fill beats that take the macros of the words left add one cycle each,
       and with 12 MSHRs the L2 may send 24 beats back to back. HB-8 left
       these cycles outside the count, and the two spare cycles under 40
       cover neither case.
     - high
     - From the cycle before a snoop's budget is spent until its lookup is
       served, the data cache accepts no word of an entry that has not begun
       writing in the snoop's set (``snoop_stop``, a register in the snoop
       unit, compared by set only to keep the drain accept short). While a
       snoop waits, the busy entry of its line takes the macros ahead of
       loads (``snoop_wait`` into the drain hold register). The merge stage
       takes the partial words of an offer together, one per bank, instead
       of one a cycle, so an entry of eight partial words writes in two
       offers and ends 4 cycles after its first word. The budget stays at
       24 cycles. An entry met by a forced lookup began by cycle 21, ends
       by cycle 25 unless its words are refused, and each refusal costs up
       to 3 cycles, so with the snoop's own two lookups of the set *E* is at
       most 31 and the last beat is in cycle 40. Fill beats cannot be put
       behind the words left without a fill beat buffer (HB-8), and
       ownership checks of other lines in the set can refuse the words too.
     - ``snoop_late_partial_entry`` (three seeds, both modes, zero to three
       snoops ahead, an entry of five to eight partial words started from
       before to after the budget end), ``a_snoop_bound`` in every test
     - partly fixed; ``snoop_late_partial_entry`` passes with a largest
       answer of 21 cycles on seeds 1 to 3. Open for fill beats, coherence reads
       and ownership checks in the entry's way or set
   * - HB-10
     - Review of the revised hold budget. Snoop A alone is sent back by the
       reservation at its lookup in cycle 21 and is away from the port in
       cycles 21 and 22. The port takes the SC of the reserved line in cycle
       21, which is before ``snoop_urgent`` rises in cycle 22. The SC's
       lookup in cycle 22 starts the lock, its rows are read in cycles 23 and
       24, and its answer is in cycle 26. A's forced lookup is taken in cycle
       23 and meets the lock in cycle 24, so *L* is 24 and *E* is 29, that
       is *L* + 5. The Line lock text says that a snoop meets the lock no
       earlier than the read's answer, and the table of word writes gives
       *E* at most *L* + 3. Both are false here. The repeat is still in cycle
       31 and the answer time 38. When the budget is spent by a snoop
       accepted in cycle *c*, the atomics request can be taken in cycle
       *c* - 1 and *E* is *L* + 6.
     - low
     - Specification changed. The AMO and SC row of the word writes is
       bounded by the cycle *c* in which the budget is spent. The atomics
       request was taken by cycle *c* - 2, or by *c* - 1 when a snoop
       accepted in cycle *c* - 1 spent the budget (only for *c* up to 22,
       see HB-13), so *E* is at most *c* + 6, or *c* + 7, and never past
       cycle 29. The Line lock text says that a forced snoop can meet the
       lock before the read's answer. No RTL change.
     - ``amo_snoop_lock``, ``a_snoop_bound`` in every test
     - specification fixed; no directed test takes the SC request in the
       cycle before the port closes
   * - HB-11
     - Review of the revised hold budget. An AMO at the SQ head targets line
       X, which the L1 holds in S. The Line lock text starts the lock at the
       port's lookup of the op's line and ends it when the word is written,
       and the atomics unit sets the lock when the port takes
       ``COH_ATOMIC``. Neither says that a lookup that finds S or I sets no
       lock, so as written X is locked while the AMO's Upgrade is
       outstanding. The L2 then sends SnpToInvalid of X for another hart's
       ReadUnique and answers the Upgrade only after that snoop's response.
       The lock sends the snoop back, its forced lookup waits for the AMO's
       write, the write waits for the Upgrade, and ``snoop_urgent`` also
       blocks the AMO's second lookup. The snoop and the hart hang. The same
       holds for an LR, whose lock runs to its execute cycle. This also
       contradicts the outcome given for SnpToInvalid to an S line with an
       Upgrade outstanding.
     - medium
     - Proposed for the specification. A ``COH_ATOMIC`` lookup that finds the
       line in S or I sets no lock. The lock of an AMO, LR or SC starts at
       the lookup that finds the line in E or M, which is the read.
     - ``snoop_upgrade_amo`` and ``snoop_upgrade_lr`` (seeds 1 to 3 each,
       SnpToInvalid presented 0 to 27 cycles after the Upgrade reaches the
       L2, in both modes); ``amo_snoop_lock`` and ``mh_atomics``
     - specification fixed (Line lock: a read that does not find E or M ends
       the lock in its answer cycle). ``snoop_upgrade_amo`` and
       ``snoop_upgrade_lr`` pass on seeds 1 to 3. In all 56 rounds of each
       run the snoop met the waiting Upgrade, was answered I without data
       within 6 cycles, and the op read the other hart's value
   * - HB-12
     - Review of the revised hold budget. SnpToInvalid of X is accepted in
       cycle 0 and ``rst_ni`` is low in cycles 5 to 7. The reset empties the
       snoop slots, so no response for that snoop ever leaves the L1, while
       the specification requires an answer within 40 cycles and asks the L2
       only to treat the L1 as holding no line. An L2 built to those rules
       waits for the response and keeps counting the snoop among its four.
     - medium
     - Proposed for the specification. A reset discards every accepted snoop
       without a response. The L2 must count each snoop outstanding to the
       L1 at its reset as answered I without data.
     - ``reset_held_snoops`` (seeds 1 to 3, 24 resets each with snoops
       held by a reservation or open behind store buffer traffic); the
       testbench's L2 model drops the open snoops of a hart in its first
       reset cycle and counts each as answered I without data
     - specification fixed (Reset: accepted snoops are discarded, and the L2
       counts them as answered I without data). ``reset_held_snoops``
       passes on seeds 1 to 3. The resets found 80, 76 and 76 snoops open
       (20, 23 and 24 of them for 11 cycles or more), and no snoop response
       left the L1 in or after a reset
   * - HB-13
     - Bounded proof of the snoop bound at step 44 (``snoop_bound_alone``).
       SnpToInvalid A of line 0 is sent back by holds until its lookup in
       cycle 23 of its answer time. SnpToInvalid B of an E line is presented
       in A's cycle 22. The specification did not say whether a snoop counts
       as held in the cycle in which it is accepted. The MSHRs counted B
       from cycle 23, so A's budget was spent in 23 with or without B, and
       B was not placed behind A. A's forced lookup in cycle 26 was sent back
       by a held merge that ended in cycle 29. B, whose budget the other held
       snoops had spent, was looked up with data in cycle 30 and held the
       read stage, so A's repeat came in cycle 34 and its last beat in 41.
       ``snoop_bound_shared`` found the same with a way flush beside it.
     - high
     - A snoop counts as held from the cycle after its acceptance. Counting
       it in its acceptance cycle would carry the snoop input, which
       arrives late from the L2, through the budget compare into
       ``snoop_urgent`` and the coherence grant. A new snoop is placed
       instead behind every waiting snoop whose budget is spent by its
       first held cycle, worked out from registers with one more snoop
       added. Those budgets counted it for one cycle at most, so it never
       takes the port ahead of them. The specification states both rules.
     - ``snoop_seq_bound_induction``, ``snoop_seq_alone``,
       ``formal_sva_snoop_seq``, ``formal_sva_snoop_seq_stacked``,
       ``snoop_stack_random_mh`` (ten seeds), ``snoop_bound_stack``,
       ``snoop_bound_stack_mh``
     - fixed in the RTL; both proofs hold through step 44, the step of
       the counterexample, and stop at 45 steps, because step 45 did not
       finish in 40 minutes. The listed tests
       pass, with largest answers of 38 (``snoop_stack_random_mh``, every
       seed), 37 (``snoop_bound_stack``) and 36 (``snoop_bound_stack_mh``).
       The sequencer harness (``snoop_seq``) has since replaced the MSHR
       harness of the two proofs, and its four-snoop bound
       (``snoop_seq_bound_induction``) holds for every reachable state
   * - HB-14
     - Review of the response hold-off. SnpToInvalid A of line X (set 5,
       way 2) is alone, and its budget is spent in cycle 23. Its forced
       lookup in cycle 26 is sent back by entry E1 of X, which ends with *E*
       = 28, so the repeat is in cycle 30. Under TSO the next entry E2, of
       line Z in set 9 and way 2, becomes owned by an ownership check in
       cycle 28 and writes its first word in cycle 30. The stop covers only
       A's set, and from cycle 31 E2 is a write under way that takes the way
       2 macros ahead of coherence reads for up to 4 cycles. A's rows move
       from cycles 31 and 32 to 35 and 36, and its last beat to cycle 41.
     - high
     - Specification changed. From the cycle before a snoop's budget is
       spent until its line read has ended, no store buffer entry that has
       not written a word starts, in any set. A write under way that began
       earlier ends by *c* + 5 and delays the line read no further.
     - ``snoop_next_entry_way`` (seeds 1 to 3, both modes, one way
       enabled: a reserved line snooped behind two or three other snoops,
       an entry of partial words of it started 8 to 0 cycles before the
       budget end, prefetch fills into the way, and an owned entry of
       another set next in order); ``snoop_fill_storm_mh``; proofs
       ``snoop_seq_bound_induction`` and ``write_bound_prove``
     - ``snoop_next_entry_way`` passes on seeds 1 to 3 on the RTL before
       the change and on the merged hold-off and write priority RTL,
       largest answer 31 cycles. The ports do not show whether a forced
       lookup was sent back. ``snoop_fill_storm_mh`` passes on seeds 1 to
       5, largest answer 33 cycles. ``snoop_seq_bound_induction`` holds
       for every reachable state (k-induction of length 8, four snoops). ``write_bound_prove``
       holds for every reachable state (k-induction of length 2, one snoop,
       two store buffer entries, two lines of one set)
   * - HB-15
     - Review of the response hold-off. Same snoop A and entry E1, with A's
       last lookup that a hold may send back in cycle 23 and the forced
       lookup in 26. E1 writes its first word in cycle 21. Fill beats
       accepted in cycles 21 and 22 are written into E1's way in 22 and 23,
       and A's own lookup of set 5 also refuses E1 in cycle 23, so the store
       buffer presents nothing in cycle 24 after two refusals in a row.
       E1 writes in cycle 25, is refused by A's forced lookup in 26, and
       needs three more cycles, so *E* is 30, not *c* + 5 = 28. The repeat
       is in cycle 32 and the answer time 39, not 37.
     - medium
     - Design changed. A write under way is accepted through every lookup
       of its set, its own line's included, because the busy line sends
       each such lookup back, and a refused word is presented again in the
       next cycle with no empty cycle. *E* is at most *c* + 5 again, and the
       worst case is 37.
     - ``snoop_fill_storm_mh`` (24 beats ending in cycle *c* into the
       entry's way, first word in *c* - 2); proof ``write_bound_prove``;
       ``a_write_under_way_ends`` and ``a_snoop_bound`` in every test;
       ``snoop_next_entry_way`` (two fills into the entry's way 3 and 1
       cycles before the budget end)
     - ``snoop_next_entry_way`` passes (see HB-14), and so does
       ``snoop_fill_storm_mh`` on seeds 1 to 5. ``write_bound_prove``
       holds for every reachable state
   * - HB-16
     - Review of the response hold-off. Snoop A is sent back by holds from
       cycle 0 on, and snoop B is presented in A's cycle 16, so A's budget is
       spent in cycle 17. In cycle 16 the hold-off rule gives 16 + 2 + 6 =
       24 with *a* = 1, but in cycle 15 it gave 17, so
       ``l2_rsp_ready_o`` is still high in 16. A first beat accepted in 16
       keeps it high in 17, and the beats are written in 17 and 18. The
       specification said that the hold-off begins by the cycle before the
       budget is spent and that beats end by *c*. The stop as worded also
       misses cycle 16, so an entry of A's set can start then.
     - low
     - Specification changed. This happens only when a snoop accepted in
       *c* - 1 spends the budget, so *c* is at most 22. Beats then end by
       *c* + 1, *E* by *c* + 8 and a fill of the snoop's line by *c* + 4,
       all within the cycles of the worst case.
     - ``snoop_late_accept_fill`` (seeds 1 to 3, both modes: A held by a
       reservation, B presented in A's cycle 16, 17 or 17 plus the seed,
       a fill's first beat one cycle before, with or after B); proof
       ``snoop_seq_bound_induction``
     - ``snoop_late_accept_fill`` passes on seeds 1 to 3 on the RTL before
       the change and on the merged hold-off and write priority RTL, with
       B and the beat in their planned cycles in every round, largest
       answer 24 cycles, the fill held off in 4 to 6 of 18 rounds. The
       proof was not run for this row
   * - HB-17
     - Review of the response hold-off. The L2 keeps four SnpToInvalid of
       lines in M outstanding and presents a new one in the cycle a slot
       frees. The coherence port is busy with their lookups and line reads,
       and in every cycle one of them, at age 3 or more with three others
       held, waits for its lookup or line read, so ``l2_rsp_ready_o`` stays
       low. With 1,024 lines in M this lasts 2,800 cycles or more, while the
       specification said that a held response waits only until the held
       snoops have had their line reads.
     - medium
     - Specification changed. The L2 presents no new snoop to an L1 while a
       response to it has waited 40 cycles, so every response is accepted
       within 80 cycles. The L2 model must obey and check this.
     - ``snoop_holdoff_stream_mh`` (seeds 1 to 3, four LSUs, 40 M lines
       each streamed as above in two rounds, with 8 fills per LSU presented
       during the stream); the L2 model's deferral and 80-cycle check in
       every test
     - passes on seeds 1 to 3 on the merged hold-off and write priority
       RTL: largest response wait 65 cycles (limit 80), a snoop deferred in
       480 cycles, largest answer 27 cycles
   * - HB-18
     - Review of the response hold-off. Snoops are held, the L1 holds off a
       ReadShared response for MSHR 0 (line X), and the L1 is reset. The
       handshake rule keeps ``l2_rsp_valid_i`` high until the transfer, so
       after the reset the L1 accepts X's response while MSHR 0 may already
       serve a new miss of line Y, and installs X's data as Y. A second beat
       presented after its first beat was accepted just before the reset
       arrives alone. The hold-off text also said that a first beat is
       always followed by an open cycle.
     - high
     - Specification changed. At an L1 reset the L2 drops every response
       not delivered whole, which is the one case in which its valid may
       fall before the transfer, closes every transaction ID of the L1, and
       drops a WriteBack cut between its beats.
     - ``reset_rsp_in_flight`` (seeds 1 to 3, twelve resets each: with a
       beat held off, after a first beat, and with twelve fills going back
       to back, then misses from the first cycle after the reset); the L2
       model's check that no beat owed before a reset is accepted after it
     - passes on seeds 1 to 3 on the RTL before the change and on the
       merged hold-off and write priority RTL, where four resets of each
       seed came with a beat held off and 66 to 74 beats were dropped
   * - DA-1
     - Review of the drain accept rule (no line state lookup, and every drain
       word of the set refused in the ``line_lost`` cycle). These cases were
       worked through the drain table: SnpToInvalid and SnpToShared of a line
       whose entry is offered, with and without ``forced``; a victim
       ``COH_EVICT``; a way flush, including a flush lookup that overlaps the
       second row of an earlier line; a CBO eviction; two losses in
       consecutive cycles in one set and in two sets; an ownership check of
       the line looked up in cycle *L* - 1, so that the entry becomes owned
       at the end of *L* and loses the line at the end of *L* + 1; a line
       lost and owned again, which takes an L2 round trip and never ends
       before *L* + 2; TSO ranks, where a refused rank 0 stops the later
       ranks; and RVWMO entries of one epoch, where entries of other sets
       are still accepted and the wait vector keeps one line in order. The
       buffer learns of the loss in *L* + 1 and clears the owned bit at its
       end. The offer presented in *L* + 2 is chosen in *L* + 1 with the bit
       still set, and it is dropped whole at presentation, as are refused
       words presented again, so *L* + 1 is the only cycle after the loss in
       which a lost line is offered. The extra refusal of other lines of the
       set costs a write under way one cycle per loss in its set, and while
       a snoop waits only other snoops can cause one, within the 6 cycles
       charged for each. No case failed.
     - none
     - None needed. The claim holds only because the drop is taken at
       presentation from the owned bits of that cycle, not at the choice.
     - ``a_accept_owned_line``, ``a_no_accept_of_lost_line`` and
       ``a_no_loss_at_accept`` in every test; not run for this review
     - no fault found
   * - WR-1
     - Review of the write under way. The word of an AMO or SC is refused
       by lookups of its set, by line losses reported in its set and by
       coherence reads of its way, while the table of word writes named
       only fill beats. Worked for a snoop alone with *c* = 23, these
       refusals never fall on the word in the worst case, because the port
       serves only the op from cycle 21 and only snoops from 22, and the
       forced lookup meets the lock as soon as the read leaves the port.
       The op's line read, however, waits for fill beats and held merges in
       its way. The SC of line X in way 2 is taken in cycle 21 and looked up
       in 22. Fill beats of another set are written into way 2 in 22 and 23,
       and a merge held by them is written in 24. The rows are read in 25
       and 26, the answer *A* is in 28 and the word in 30, so *E* is 31, not
       29. The forced lookup in 28 is sent back, the repeat is in 33 and the
       last beat in 40, not 38.
     - medium
     - Specification changed. The AMO and SC row gives *A* at most *c* + 5
       and *E* at most *c* + 8, or *c* + 9 when a snoop accepted in cycle
       *c* - 1 spent the budget, and never past cycle 31, with the word's
       refusals worked out. The worst case is an answer in cycle 40, at the
       limit. No RTL change.
     - ``snoop_sc_read_fill`` (seeds 1 to 3, one way enabled, a fill
       beside the SC's read); ``a_snoop_bound`` and
       ``a_forced_refused_once`` in every test
     - specification fixed. ``snoop_sc_read_fill`` passes on seeds 1 to 3
       with a largest answer of 39 cycles when the fill's last beat is
       written in cycle 23, and 38 without it. No test reaches the held
       merge, so the 40-cycle case is worked by hand only
   * - WR-2
     - Review of the write under way. Under TSO, entry E1 of line X sends a
       snoop of X back and writes its last words in cycle *t*. The wait
       register blocks later entries of X only from the cycle in which E1
       is no longer under way, because it reads the open entry of cycle *t*,
       so entry E2 of X can start in *t* as rank 1 of the same offer, or
       while E1's last merge write waits. E2 then sends the snoop back
       again. The specification said that no later entry of the line is
       written until a snoop of the line is served.
     - low
     - Specification changed to the RTL's rule. The later entry costs hold
       budget only, because no entry starts while a snoop's stop holds, so
       a forced lookup is still sent back once at most. No RTL change.
     - ``a_forced_refused_once`` and ``a_stop_after_entry`` in every test;
       ``snoop_three_sb_lines``, ``snoop_late_partial_entry``
     - specification fixed; no test was run for this change
   * - WR-3
     - Review of the write under way. The specification said that the words
       of a write under way are accepted through line losses in their set.
       The data cache refuses them when the lost line is their own line
       (``lost_open_line``).
     - low
     - Specification changed to the RTL's rule: they are accepted through
       the losses of other lines in their set. The own line is never lost
       while an entry writes it, because the busy line sends back every
       lookup that would change it. No RTL change.
     - ``a_open_line_kept`` and ``a_no_accept_of_lost_line`` in every test
     - specification fixed; no test was run for this change
   * - WR-4
     - Review of the write under way. The stop of new store buffer entries
       and the response hold-off last while the snoop is in its check or
       lookup phase, that is through the coherence port's answer to its
       lookup, two cycles past the end of its line read. The specification
       ended them when the line read ends.
     - low
     - Specification changed to the RTL's rule, with the cycle of the
       port's answer defined. Stopping longer only keeps more entries and
       fill beats away from the line read. No RTL change.
     - the L2 model's hold-off check in every test;
       ``snoop_holdoff_stream_mh``, ``snoop_next_entry_way``
     - specification fixed; no test was run for this change
   * - WR-5
     - Review of the write under way, by reasoning. With three other snoops
       held, a budget is within two cycles of its end from cycle 3, so an
       L2 that keeps four snoops outstanding and refills each slot as it
       frees keeps the stop of new entries up in every set in nearly every
       cycle. Store buffer entries that have not started wait for a gap in
       the snoop stream.
     - low
     - None. The L1 does not hang, since an entry starts in the first cycle
       without a stop, but nothing bounds the L2's stream. Listed as a
       weakness in the README.
     - none
     - open, not measured
   * - WR-6
     - Found while working WR-1. The line read of an AMO, LR or SC waits for
       every fill beat and held merge in its way, and fills are held off
       only near the end of a snoop's budget. Three fills written back to
       back into the SC's way while its read waits keep the line lock for
       more than 12 cycles, which the Line lock text and ``a_lock_bound``
       in ``sfl_amo`` rule out. The snoop bound is not affected, because a
       forced lookup waits for the lock only after the hold-off has ended
       the beats.
     - low
     - RTL and specification changed. The L1 also holds off the response
       channel in the cycle after every cycle in which an AMO, LR or SC
       holds its line, never between the two beats of a response. For a
       lock that starts in cycle *R*, the last beat is written into the
       op's way by *R* + 2 and a held merge by *R* + 3, so the read is
       answered by *R* + 7 and the word written by *R* + 9, within the 12
       cycles. The hold-off rule and the L2 model's check name the lock,
       and the largest response wait of the L2 rule rises from 80 to 93
       cycles. The worst-case snoop answer stays at 40, because the beats
       of that case are accepted by the cycle in which the lock starts.
     - ``snoop_sc_read_fill_burst`` (seed 1); ``a_lock_bound`` and the
       L2 model's hold-off check in every test
     - fixed. ``snoop_sc_read_fill_burst`` passes on seed 1 with a largest
       answer of 38 cycles and a largest response wait of 15 cycles
   * - MS-1
     - Change for timing. The first layout of ``sfl_mshr`` at 4 entries
       missed setup by 90.3 ps on port-to-port paths from a load pipe's
       miss request into ``amo_miss_rsp_o``. The atomics unit's answer
       passed every requester's line compares against the MSHRs and the
       16 tracker entries, the same-line groups and the grant count. The
       change is reviewed for these cases: an acknowledge in the
       allocation cycle, a release pushed in the allocation cycle, two
       tracker entries of one line, a merge into a waiting entry, the
       ``release_wait`` of an entry's own victim pass, a snoop to the line
       while the entry waits, a reset of the L1 with an entry waiting, and
       an AMO miss with a load miss of the same line in one cycle.
     - medium
     - RTL and specification changed. A miss to a tracked line is
       allocated and answered, and its entry waits in the victim phase on
       ``track_wait`` for the acknowledge of the recorded tracker entry,
       offered to neither the victim engine nor the L2 request channel. An
       acknowledge in the allocation cycle clears the wait as it is
       written. A release in the allocation cycle sets ``release_wait`` as
       before. The tracker holds no line twice, because a tracked line is
       out of the cache and cannot return before its acknowledge. A snoop
       to the line is answered I from the tracker as before, so no row of
       the snoop worst case changes. Reset clears the entry. The AMO's miss
       leaves the same-line groups. It is refused for a cycle when an
       earlier requester asks for its line as a new line, gets an MSHR when
       the free entries under the limit outnumber the other group leaders,
       and takes the highest free entry.
     - ``a_one_release_per_line``, ``a_waits_apart``,
       ``a_track_wait_in_victim``, ``a_take_not_waiting``, ``a_send_ready``,
       ``a_one_owner_per_entry`` and ``a_amo_alone`` in every test;
       ``test_mshr_miss_held_behind_writeback``, ``amo_ops``,
       ``amo_load_pressure``, ``mh_atomics``; ``make synth
       SYNTH_TOP=sfl_mshr SYNTH_BUILD=mshr4``
     - fixed. ``make synth SYNTH_TOP=sfl_mshr SYNTH_BUILD=mshr4`` meets
       both corners, +259.2 ps at WC and +667.5 ps at BC on tree
       ``c293d4a``, and +255.7 ps and +671.8 ps on ``422d684`` with MS-2.
       On ``422d684`` the named tests pass on seed 1, as do ``mshr_alloc``
       and ``mshr_alloc_4`` (the allocator against a reference at 12 and
       4 MSHRs, with the acknowledge and release in the allocation cycle,
       merges into a waiting entry and the AMO cases)
   * - MS-2
     - Found by ``test_mshr_victim_vs_drain_select`` (seed 1) on the MS-1
       RTL. With one way enabled, a store to X and a later store to Y of
       the same set are committed with a fence between them. The MSHR of
       Y, allocated while Y's Evict was unacknowledged, waited through X's
       fill and evicted X in the cycles after its ``fill_done``, before the
       store buffer had written it. X's next miss then did the same to Y.
       The L2 saw ReadUnique and Evict or WriteBack of X and Y in turn
       until the cycle watchdog at cycle 24,073. In this test, before MS-1,
       the refused miss of Y came back later and the store buffer wrote X
       first. The fault is older than MS-1, though. ``mshr_sb_one_way``
       found the same alternation on the tree before MS-1 (``9c64905``)
       in RVWMO, with a store to a line issued just after its WriteBack
       and a 1-cycle acknowledge, and in TSO with two stores of one set
       committed back to back.
     - high
     - RTL and specification changed. For 12 cycles after a fill with
       loads or an ownership request waiting, its way is excluded from
       victim selection in its set. The way flush does not wait for it.
     - ``test_mshr_victim_vs_drain_select``, ``mshr_sb_one_way``
     - fixed. Both tests pass on tree ``422d684``, ``mshr_sb_one_way`` on
       seeds 1, 2 and 3
   * - MG-1
     - Review of the data macro groups. The words 4 to 7 of a line in way
       *v* are placed in group *v* XOR ``NUM_WAYS``/2, and the parameter
       table supports 4 to 8 ways. With ``NUM_WAYS`` = 6 there are groups 0
       to 5, and ``NUM_WAYS``/2 is 3. Way 4 then places its words 4 to 7 in
       group 7 and way 5 in group 6, neither of which exists, while ways 0
       and 3 and ways 1 and 2 pair as intended. With 5 or 7 ways, way 4
       names group 6 or 7 in the same way. The builds of 4 and 8 ways are
       not affected.
     - medium
     - Specification and RTL changed. Words 4 to 7 of way *v* are placed in
       group (*v* + ``NUM_WAYS`` - ``NUM_WAYS``/2) mod ``NUM_WAYS``, which
       is *v* XOR ``NUM_WAYS``/2 at 4 and 8 ways, so those builds do not
       change, and which names only built groups at 5 to 7 ways. At 5 and 7
       ways a way shares its two groups with two different ways. The waits
       between coherence reads, fill beats, held merges, drain words and
       loads each name the group of one row, not a partner way, so none of
       them changes. ``NUM_WAYS`` supports 4 to 8, and
       ``sfl_dcache`` stops elaboration outside that range.
     - ``make lint`` on the ``ways5``, ``ways6`` and ``ways7`` builds,
       ``lsu_random`` built at 5, 6 and 7 ways, and a Yosys equivalence
       check of ``sfl_dcache_data`` and ``sfl_dcache`` at 4 and 8 ways
       against the RTL before the change
     - fixed. On tree ``814d91a`` the three lists pass ``make lint``,
       ``lsu_random`` passes at 5, 6 and 7 ways on seeds 1 to 3, and Yosys
       (``equiv_make``, ``equiv_struct``, ``equiv_simple`` and
       ``equiv_induct``, with the macros as black boxes) proves every output
       and register of both modules equal to those of tree ``d14180c`` at 4
       and 8 ways
   * - MG-2
     - Review of the data macro groups against the snoop answer bound. A
       line read of way *v* now also waits for fill beats, held merges and
       writes under way in way *v* XOR ``NUM_WAYS``/2 of any set. These
       cases were worked for a snoop alone (budget spent in cycle 23) with
       snoop A of line X in way 2 and 8 ways: a write under way W of line
       Z in way 6 of another set that began in cycle 21, with fill beats of
       a way 2 line written in cycles 22 (group 2) and 23 (group 6) and W's
       held merge waiting for them. W's last words are taken by cycle 26
       and W ends by 28, so A's forced lookup in 26, which W does not send
       back, has its rows read in 28 and 29 and its last beat in 34. When W
       is an entry of X, A is sent back, the repeat is in 30 and the answer
       time is 37 as in the worst-case table. An AMO of line Y in way 6
       taken in cycle 21 has its rows read by 26, its answer in 28 and its
       word due in 30. A's lookup follows that read at the port, and its
       rows are read by 29. A row read on the word's group can only refuse
       the word, never wait for it.
       A fill beat and a row read on one group in one cycle, a write under
       way and a coherence read, and two loads on one macro at different
       rows resolve by the priority table. No case failed, and the worst
       cases stay at 37 cycles and at 40 for the AMO or SC line read.
     - none
     - None needed.
     - ``write_under_way_merge`` and ``lsu_throughput_way0``. The sweeps
       ``snoop_worst_answer`` and ``snoop_worst_answer_wide`` are listed as
       failing because they do not reach the 40-cycle case. None was run
       for this review
     - no fault found
   * - MG-3
     - Found while working the atomic word waits of MG-2, and not caused by
       the macro groups. The Line lock text allowed the word of an AMO or SC
       at most 2 cycles of refusals by lookups and line losses in its set
       and line reads on its group, which kept the lock within 12 cycles.
       Nothing limited the lookups of other lines of the set during the
       lock. The AMO of line X (set 5, way 2) starts its lock in cycle *R*,
       a fill beat of a way 2 line accepted in *R* is written on group 2 in
       *R* + 1, so the read is answered in *R* + 5 and the word is due in
       *R* + 7. SnpToInvalid of four S lines of set 5 in other ways are
       presented in *R* + 4 to *R* + 7 and looked up in *R* + 7 to *R* + 10,
       and their line losses are reported in *R* + 8 to *R* + 11. The word
       is refused in *R* + 7 to *R* + 11 and written in *R* + 12, so the lock
       lasts 13 cycles. With the fill beats and held merge of the text's own
       case the word is written in *R* + 14. Victim evictions in the set
       refuse the word in the same way. A way flush of X's way, or of the
       way that shares its macro groups, overlapped each lookup with the
       previous line's read, so its reads could refuse the word in every
       cycle for as long as dirty lines of the way were left.
     - low
     - RTL and specification changed. The word is accepted through every
       lookup and line loss, as the open store buffer entry is through those
       of other lines, because the lock sends back every lookup that would
       change its line. While the lock is held, the flush does not overlap
       its lookups with line reads, so only the two rows of one line read
       can refuse the word. The longest lock is 12 cycles, and the 93-cycle
       response wait stands. A forced lookup that the lock sends back still
       sees the word written 2 cycles after the read's answer, so the snoop
       answer bound of 40 cycles is unchanged.
     - ``lock_set_snoops`` (seeds 1 to 3), ``lock_set_snoops_three`` and
       ``lock_set_pressure`` (seeds 1 to 3 run, seed 1 in CI), which failed
       before the change and pass after it; ``a_lock_bound``, ``a_no_overlap_in_lock``,
       ``a_amo_word_macro_refusal`` and the probe assertions
       ``a_atomic_word_refused_twice`` and ``a_lock_ends_after_refusal`` in
       every test. ``lock_way_flush`` runs AMOs and SCs during way flushes
       of the op's way and of the way that shares its macro groups, and
       ``lock_longest`` sweeps around the specification's longest lock
     - fixed
   * - RH-1
     - Review of the release hold for unanswered snoops. A WriteBack or
       Evict of line X is picked in cycle *p* and presented from *p* + 1.
       These cases were worked: a snoop of X accepted before *p* and still
       held (the slot holds X, so no pick until the cycle after its last
       transfer is accepted, and the release is presented one cycle later),
       accepted in *p* (the pick is blocked by the accept), accepted in
       *p* + 1 (answered I without data from the writeback buffer or
       tracker while the L2 may already take the release, which the L2 rule
       on crossing snoops allows), accepted while the release is presented
       and not yet taken or while it waits for its acknowledge (answered I
       without data), and accepted after the acknowledge (answered from the
       cache state). With four snoops held and the oldest release held,
       younger releases wait behind it and reads go ahead, and no snoop
       answer waits for a release, because a snoop of a line in the
       writeback buffer or tracker meets no hold. A reset between an answer
       of I without data and the release loses the release with the rest
       of the L1, as the Reset section states. No case failed. The L2 rules
       do not forbid a new snoop of X in the cycle after each answer, which
       would keep X's release and every later release back without bound,
       but the directory has then recorded the L1 as I or waits for the
       WriteBack, so it does not do so.
     - none
     - None needed.
     - ``release_after_snoop`` (snoop swept from 4 cycles before to 40
       after the miss that evicts the line), ``cbo_upgrade_race``; not run
       for this review
     - no fault found
   * - WT-1
     - Review of the walk ID take-over. The README lists that a part which
       took over a released ID can complete without it when its page's
       entry is refilled with D set, and that the ID then stays reserved
       under the retired ROB index. The consequence is worse than a lost
       ID. Store X (ROB 40) leaves ID 0 reserved in this way and retires.
       Until the ROB has moved about 256 indices past 40, index 40 compares
       older than every live op, so no part can release ID 0 and no kill
       covers it. Loads of ROB 60 to
       62 miss on three pages and take IDs 1 to 3. The load of ROB 63
       misses on a fourth page, finds every ID busy and none releasable,
       and waits on a busy ID, which the lowest-index pick makes ID 0. The
       request of ID 0 is loaded only while ``rob_head_i`` names index 40,
       which cannot happen before ROB 63 retires, so ID 0 never closes,
       ROB 63 never executes again and the hart stops until an interrupt
       kills it. A later store that needs D on X's page, for example after
       software has cleared D, joins ID 0 and stops in the same way.
     - high
     - RTL and specification changed. An unsent D update is dropped, with
       the usual report, when a part of its owner executes again on the
       same page, ASID and mode and does not need D, and the head D update
       is held back in the cycle its owner is in E2 so that such an owner
       drops it. The proposed close of every unsent D update whose owner
       compares older than ``rob_head_i`` was not taken, because the DTLB
       unit bench names a younger op on ``rob_head_i`` while an older one
       waits for its D update. An owner that leaves its queue without
       executing again therefore still leaves its ID reserved (README,
       weaknesses).
     - ``xl_walk_id_takeover`` (seeds 1 to 5), which failed before the
       change and passes after it (tree ``07fa8e8``)
     - fixed for an owner that executes again, open for one that does not
   * - WT-2
     - Walk ID release between the pipes of one cycle. A load misses on ID 0,
       and three older stores hold IDs 1 to 3 for D updates while the load is
       the ROB head. An older store on the store pipe and a younger AMO on a
       load pipe both need D and wait on ID 0. After its fill they execute
       again in one cycle. The AMO takes the free ID 0 for its D update. The
       store finds no free ID, and because the release was picked from the
       registered table it finds nothing to release, so it waits on ID 0.
       When the older stores have committed, the store is the head and waits
       on a D update that is presented only when the younger AMO is the head,
       so nothing retires again. Parts that wait on one walk execute again
       in one cycle, so any two store-like ops to clean pages can meet this
       (for example CBO.ZERO and a younger SC).
     - high
     - RTL and specification changed. Each pipe picks the D update to release
       from the table as the earlier pipes left it, through one release flag
       per slot that each pipe passes to the later ones, so the store takes
       the AMO's update over and the AMO executes again after the report of
       the release. A part that finds nothing to release waits on ID 0 only
       when its D update is sent or held for an op no younger than the part,
       and ``a_wait_not_on_younger_update`` checks every waiting part against
       the table as the last pipe leaves it. The owner that leaves its queue
       without executing again (WT-1) is a different cause and stays open.
     - ``dtlb`` unit test, section of an older store or CBO.ZERO on the store
       pipe and a younger AMO or SC on either load pipe after the fill, which
       failed before the change with both ops left waiting on ID 0 and
       passes after it; ``xl_walk_id_takeover`` (seeds 1 to 5),
       ``xl_walk_id_head`` and ``xl_walk_id_head_min``
     - fixed; no top-level test of the case yet
