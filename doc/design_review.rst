=============
Design review
=============

The plan was reviewed before design work by reviewers who had no part in it. They worked concrete
cases through it and reported only faults they could show. Every finding below was fixed in the
plan, and the fix is part of the interface specification. The test column names the test or run
that covers the case.

Architecture review
-------------------

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - DR-1
     - With an ASID reused across a satp write and SFENCE.VMA, a killed walk restarted with the old
       root and filled the old process's translation under that ASID after the fence was done.
     - high
     - A killed walk answers only the misses already waiting on it and fills nothing. Covered
       misses take no merges once the fence starts.
     - dir_asid_reuse (dv/tb/tests). For the walk caches, ptw_kill_fill and ptw_ctx2_kill_fill
       (dv/unit/ptw) move a pointer and fence at every cycle of a walk, dir_fence_last_pte fences a
       walk waiting on its last PTE, and the wcache_random tests swap non-leaf PTEs under live
       traffic, and both then require the next walk to use the new tables (dv/tb/tests).
   * - DR-2
     - A guest store that hit a combined entry with the G stage read-only, or with D clear, was
       re-requested, hit the same L2 entry again and livelocked or faulted without its GPA.
     - high
     - The L2 runs the shared check on a hit and turns a G-stage failure or a D-clear store into a
       miss, and the walk's fill overwrites the entry.
     - dir_dirty_l2, dir_guest_ro_gonly and dir_guest_ro (dv/tb/tests).
   * - DR-3
     - A slice reset with a walker read outstanding let a new walk reuse the ID and decode the old
       read's data, and a clamped ARVALID broke AXI.
     - high
     - An always-on AXI guard holds AR until accepted, tracks each ID, discards R beats of pre-reset
       reads and blocks an ID until its old read returns.
     - dir_reset_reads, dir_reset_reads_late and dir_reset_reads_short (dv/tb/tests).
   * - DR-4
     - A broadcast accepted just before a RET request was not yet seen by the hub, sleep was
       accepted, sync done was discarded and the core hung on wake.
     - medium
     - The slice keeps a broadcast-pending flag until sync done, and the power agent denies sleep
       while it is set.
     - pwr_deny_pending (dv/unit/pwr), and the assertion of the power agent checker that sleep is
       accepted only with no broadcast pending (rtl/assert/zt_pwr_checker.sv). ``make model`` in
       both models.
       Slice side at unit level: slice_pwr (dv/unit/fence) takes a broadcast in the cycle of the
       drain request and 1 and 2 cycles before it, and checks that ``closed`` never reports ahead
       of ``bcast_pending``.
       pwr_deny_bcast (dv/tb) requests RET 0 to 4 cycles after the core's own broadcast is taken,
       with the hub busy and idle, and presents a broadcast in each of the first DRAINING cycles.
       The power controller model fails every sleep accepted with a fence in flight.
       ``make formal`` (``formal-hub``) proves without a bound that no sleep is accepted with the
       core's broadcast pending, with the slices modelled, and the cluster checker
       (rtl/assert/zt_cluster_checker.sv) asserts it in every cluster test.
   * - DR-5
     - Prefetches could hold 8 of the 16 MSHRs while 10 L1 misses need one each, and an L1 miss was
       lost because the L2 cannot refuse it.
     - medium
     - Prefetches hold at most 6 MSHRs.
     - The L2 checker asserts that every L1 request finds or merges into an MSHR
       (rtl/assert/zt_l2tlb_checker.sv). At unit level, pref_cap (dv/unit/l2tlb) holds six
       prefetch MSHRs, then fills the 8 DTLB and 2 ITLB miss-queue entries and checks that all ten
       misses take the other MSHRs. At the top level, dir_pref_full_mq (dv/tb/tests) keeps every
       DTLB and ITLB miss-queue entry busy while page-stride streams run with prefetch on.
   * - DR-6
     - OFF was accepted but the retention reset never asserted. The queue was discarded on wake and
       the L1s kept entries that had not been fenced.
     - medium
     - A wake from OFF invalidates the L1s, L2 and walk caches explicitly.
     - pwr_off_noret (dv/unit/pwr) holds OFF with ``core_ret_rst_n`` high and checks that no
       lookup after the wake sees a completed fence, and pwr_random does the same at random.
       ``make model`` in the message model.
       Slice side at unit level: fence_wake (dv/unit/fence) and slice_pwr check the L2 flash, the
       walk-cache flush and the unfiltered L1 flush of ``wake_off`` in one cycle, with the L1s
       untouched by ``wake_ret``.
       pwr_off_ret_high (dv/tb) sleeps in OFF with ``core_ret_rst_n`` held high while the
       pages a core holds are edited, half of them fenced, and requires the new frames after the
       wake. pwr_random runs the same controller variant at random.
       The walk caches empty on the FLUSH_ALL start that the wake sends: wcache_flush
       (dv/unit/wcache) and ptw_fence_cache (dv/unit/ptw).
   * - DR-7
     - A single-address HFENCE.GVMA needed a VMID-wide L2 sweep of 256 to 512 cycles, far over the
       40-cycle shootdown target.
     - high
     - Each L2 entry has a V bit in flops, and every HFENCE.GVMA clears all V=1 entries in one cycle.
     - dir_gvma_latency and dir_gvma_latency_v0 (dv/tb/tests)
   * - DR-8
     - Under sustained L2 hits a fence waiting for the fill queue never left its first step, and a
       stale walk result could reach an L1 after the L1 invalidate.
     - high
     - Fills go ahead of lookups, the fence start drops covered queued fills, and the drain step
       waits for every L2 answer issued before the last clear.
     - dir_fence_under_hits (dv/tb/tests). At unit level, the arbiter checker
       (rtl/assert/zt_l2tlb_arb_checker.sv) asserts that a waiting fill always takes the next free
       slot and that a fence step passed over by a lookup takes the next slot without a fill, in
       every L2 unit test, and fill_rate (dv/unit/l2tlb) writes fills back to back.
   * - DR-9
     - Streams trained only on demand misses could cut demand walks by at most half, and found no
       free walker context when demand saturated the walker.
     - high
     - Streams also advance on the first demand hit to a prefetched entry, and a demand miss that
       merges into a prefetch promotes it. A walker saturated by demand alone is reported as a
       figure beside the target.
     - pref_stride and pref_random_rate (dv/tb/tests) measure demand walks and demand walk
       throughput with prefetch off and on. At unit level, pref_fill and l2_pref_train
       (dv/unit/l2tlb) check the training report on the first demand hit to a prefetched entry,
       pref_promote checks the promotion on a merge, and pref_train and pref_degree
       (dv/unit/pref) check that a stream advances on the first demand hit to a prefetched entry
       and stays the degree ahead.
   * - DR-10
     - Every fence killed every walk, so a burst of broadcasts stalled all walks in every slice.
     - medium
     - A fence kills only walks whose context it covers. The hub keeps one broadcast at a time, and
       the specification gives the queueing delay.
     - dir_bcast_burst (dv/tb/tests)
   * - DR-11
     - The DTLB lookup path was about 27 logic levels plus the input delay, over the 3.125 ns cycle.
     - medium
     - Lookups launch from LSU flops, each entry checks permissions beside its compare, the select is
       a one-hot OR, and miss tags are reserved before the cycle.
     - synthesis timing, make synth (see the README for the figure)
   * - DR-12
     - A demand miss merged into a prefetch whose walk faulted, the fault was dropped as a prefetch
       fault, and the load waited forever.
     - high
     - A merge promotes the prefetch to demand, so it returns faults.
     - dir_pref_fault (dv/tb/tests) trains a page-stride stream up to an invalid PTE and looks the
       page up at ten delays, and pref_invariants (dv/tb/tests) invalidates pages ahead of the
       streams. At unit level, pref_promote (dv/unit/l2tlb) merges a demand miss into a running
       prefetch walk and into one not yet requested, both of which fault, and checks that the
       miss gets the page fault. ptw_promote (dv/unit/ptw) covers the walker side.
   * - DR-13
     - A broadcast started in the cycle a replaying core became AWAKE, was appended to the finished
       queue and acknowledged, and the core opened lookups with a stale entry.
     - high
     - Leaving REPLAY is a commit under the hub's start interlock, decided on the queue's next state.
     - pwr_replay_end (dv/unit/pwr) starts a broadcast at 48 offsets around the end of replay, and
       the checkers assert the start interlock (rtl/assert/zt_hub_checker.sv) and the exit from
       REPLAY (rtl/assert/zt_pwr_checker.sv). ``make model`` in both models. ``make formal``
       (``formal-replay``) proves replay ordering without a bound at two cores and queue depth
       4, ``formal-replay_overflow`` the same at queue depth 2, and
       the hub's replay checker (rtl/assert/zt_hub_replay_checker.sv) asserts the same in every
       test.
       pwr_replay_sweep and pwr_replay_sweep_full (dv/tb), and the same sweep at queue depths 4
       and 32, take a covering broadcast at every cycle from 2 before RUN reaches the power port
       to 64 after it, past the end of replay, with 4 fences or a full queue waiting.
   * - DR-14
     - A lookup of page P in the cycle P's fill arrived merged into the freed miss-queue entry, or
       the entry was reused for another page and the load woke with that page's address.
     - high
     - The arriving fill takes part in that cycle's lookups, no lookup merges into an answered entry,
       and a freed tag stays unused for one cycle.
     - dir_fill_arrival (dv/tb/tests)
   * - DR-15
     - A load and a store to one new page, or two 4 KiB pages in one 2 MiB page, took two walks and
       could leave the page twice in an L2 set.
     - medium
     - MSHRs are keyed by context and VPN, walks do not depend on the access type, and a fill
       overwrites a way that already holds the page.
     - dir_one_walk (dv/tb/tests). At unit level, the L2 checker asserts that no set holds a page
       twice, including while fills are written back to back (fill_rate, dv/unit/l2tlb).

Two limits were kept. Concurrent broadcasts still wait for each other in the hub, and a page-stride
stream that saturates the walker with demand misses cannot be cut by prefetching. The
specification states both.

Second review
-------------

A second review of the plan raised six more cases. Each was settled in the interface
specification.

.. list-table::
   :header-rows: 1
   :widths: 34 8 36 22

   * - Failing case
     - Severity
     - Disposition
     - Test or run
   * - A wrong-path miss with the old root waited for a walker context across a satp write and
       SFENCE.VMA, then walked the old tables after the fence and filled every cache under the
       reused ASID.
     - high
     - Fixed in the plan. The fence start marks every covered L1 miss, L2 lookup in flight and MSHR
       as no-fill, and their later walks answer only existing waiters.
     - dir_waiting_miss and dir_waiting_miss_ctx8 (dv/tb/tests)
   * - An entry made with vsatp Bare hit after the guest turned paging on, and a paged entry hit
       after it turned paging off, with no fence needed by the architecture.
     - high
     - Fixed in the plan. Entries carry ``s1_bare`` and ``g_bare`` tag bits, compared on every
       lookup and fill match.
     - dir_vsatp_bare_gbare and dir_vsatp_bare (dv/tb/tests).
   * - An L2 lookup that read a valid bit before an unfiltered clear answered after the fence's
       drain and refilled the L1 with the old translation.
     - high
     - Fixed in the plan. The drain waits for every lookup that read the valid bits at or before the
       last clear to leave the L2 and deliver its answer.
     - dir_drain_l2_hit (dv/tb/tests)
   * - A broadcast queued before a slice reset completed after the core had woken and issued a new
       one, and its sync done was taken as the new broadcast's.
     - high
     - Fixed in the plan. A core's broadcast not yet in service is dropped at its reset, and one in
       service finishes without a sync done. The cycle model added that a request of a core in reset
       cannot start in that cycle. A core does not become AWAKE while that broadcast is still in
       service.
     - dir_orphan_bcast (dv/tb/tests), pwr_reset_start (dv/unit/pwr), hub_orphan (dv/unit/hub),
       and ``make model`` in both models
   * - A 4 KiB entry and a newer 2 MiB entry over the same page both matched, and the OR select gave
       a physical address that no page table holds.
     - high
     - Fixed in the plan. A fill invalidates every overlapping L1 entry of its context, and an
       arriving response overrides the stored entries.
     - dir_overlap (dv/tb/tests)
   * - A slice reset arriving without a handshake during a fill could leave a retained L1 entry half
       written, and slice outputs to the always-on region changed before the clamp.
     - high
     - Fixed in the plan. Reset assertion is synchronized, the core's ports close at once, and the
       clamp and the retention-write freeze come three cycles before the slice reset.
     - The checker of the reset sequencer (rtl/assert/zt_slice_rst_checker.sv), reset_core and
       reset_core_ret (dv/tb), and dir_reset_reads_short (dv/tb/tests)

The protocol models of the hub found three more cases (a reset during replay, a request starting
in its core's reset cycle, and a stale drain report after a deny). They are listed with their rules
and tests in the interface specification, section "Protocol model results".

Review of the closure changes
-----------------------------

A later review read the changes made after the first complete design, among them the forward
progress of walks that fences kill.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - DR-16
     - A process that unmaps pages with single-address broadcasts killed every walk of its ASID on
       the other cores, so the second broadcast protected a walk and the third waited for that
       whole walk, far over the shootdown target, while every other broadcast waited in the hub.
     - high
     - An SFENCE.VMA or HFENCE.VVMA with an address kills only walks whose VA lies in the fenced
       page at the largest page size the walk can still produce. MSHRs, L2 lookups and open
       miss-queue entries compare at the root page size of their mode.
     - dir_kill_other_page (dv/tb/tests) fences a page of the walk's ASID in another 1 GiB page
       at six points of a cold walk and requires no kill, one read per level and a filled result,
       and fences the walk's own page and requires the kill. ptw_random_kill,
       ptw_nested_random and ptw_kill_sweep (dv/unit/ptw) require every kill of a walk whose
       4 KiB page holds the fenced address and no kill outside the root page. dtlb_fence
       (dv/unit/dtlb) keeps a miss open across an address fence to another 1 GiB page.
       fence_storm and bcast_walks_latency (dv/tb/tests) measure single-address broadcasts with
       walks of the same ASID in flight on the other cores. bcast_protected_latency
       (dv/tb/tests) keeps those walks in the fenced page's own 2 MiB region, where they are
       killed and protected, and bounds each broadcast at the target plus one walk.
   * - DR-17
     - A walk killed by an ASID fence after a satp write that kept the ASID was protected, and its
       fill from the old root landed after the fence, as in DR-1.
     - high
     - A protected walk, like every restarted walk, answers only the misses waiting on it and
       fills nothing. A fence that would kill it waits before its start until it has answered.
     - dir_asid_reuse_protected (dv/tb/tests) repeats dir_asid_reuse with the walk killed twice
       before the satp write, checks that the third fence kills nothing, and requires both pages
       from the new root. ptw_protect and ptw_ctx2_protect (dv/unit/ptw) hold a covering fence
       until the protected walk answers and let a fence to another page pass. fence_hold
       (dv/unit/fence) holds fences at their start at random. The walker checker asserts that a
       protected walk neither fills nor is killed, that no walk becomes protected while a fence
       is held, and that a held fence is released once the walks it waited on have answered
       (rtl/assert/zt_ptw_checker.sv).
   * - DR-18
     - A fence killed a walk in the cycle its PMP/PMA answer arrived. An allowed read went out on
       the killed context, and its beat could be taken as the root PTE of the restarted walk. A
       denial ended the killed walk with an access fault instead of restarting it.
     - high
     - A kill in the cycle of the answer takes precedence. The read is not issued, no fault is
       reported, and the walk restarts. The issue checker asserts that no read is loaded for a
       context that is killed in that cycle or marked for restart.
     - ptw_pmp_kill and ptw_ctx2_pmp_kill (dv/unit/ptw) start a covering fence at each cycle from
       10 before to 4 after the answer of a walk's second read, allowed and denied, and check that
       no AR is loaded for the killed walk, that it answers only after a restart, and that each
       miss is answered once. dir_pmp_kill (dv/tb/tests) sends the fence from a core at each cycle
       from 16 before to 4 after the same check, where the issue checker and the scoreboard
       judge it. It does not measure at which of those cycles the kill meets the answer.
   * - DR-19
     - The wake-done report was a slice output held at 0 by the clamp while the core slept, so a
       wake never completed and the RUN request was never answered.
     - high
     - The clamp is released when the wake starts. The slice reports ``woken`` once the wake
       invalidation has taken effect, with the request bit of that wake, and the power agent opens
       the ports on that report only.
     - RET and OFF wakes in the cluster with the reports in place: replay_latency,
       replay_latency_pair, replay_latency_large, pwr_sleep_wake,
       pwr_off_ret_high, pwr_resets, pwr_first_lookup, pwr_replay_sweep and pwr_random_1 (dv/tb).
       The cluster checker
       (rtl/assert/zt_cluster_pwr_checker.sv) asserts that no lookup or fence is taken between a wake
       pulse or slice reset and the wake report, and that no sleep is accepted without the closed
       report of its drain. The slice checker asserts that ``woken`` follows the invalidation.
       pwr_random_wake and pwr_latency_wake (dv/unit/pwr) delay the report by 0 to 12 cycles.
   * - DR-20
     - During a drain a miss already accepted merged into a prefetch MSHR in the cycle the drain
       released it. The miss was never answered, the slice never reported idle, and the power
       request hung.
     - high
     - Release and merges are decided together at L3, and a merge in the release cycle keeps the
       MSHR as a demand one. A released MSHR takes no later merge.
     - drain_merge (dv/unit/l2tlb) brings a demand miss to L3 in each cycle from 3 before the
       drain's arrival at the L2 to 6 after it, onto a held prefetch MSHR whose walk is sent or
       not yet sent. Misses up to the release cycle merge and keep the MSHR as a demand one, later
       ones open their own MSHR, every miss is answered, the L2 returns to idle with no prefetch
       MSHR left, and the released walks are killed. At the top level, pwr_drain_prefetch (dv/tb)
       raises a demand miss of a page under a prefetch walk at 19 offsets around a RET request of
       the same core, and checks that each miss is answered once with the model's translation
       and that the sleep is accepted. pwr_drain_prefetch_off, _fetch and _early run the same
       sweep with an OFF request, with the miss on the ITLB, and with the prefetch walk still
       reading a pointer PTE. Which offsets met the release is inferred from the walker reads
       (see the known issues).
   * - DR-21
     - Software preloaded a counter that counts every cycle with two 32-bit writes. The lower half
       wrapped between them, and the write of the upper half lost the carry.
     - medium
     - The write of ``COUNTER_HI`` is held in the bank and loads with the write of ``COUNTER_LO``,
       so all 48 bits load in one cycle, and an event in that cycle counts on top.
     - regs_counter_load (dv/tb/tests) preloads ``LEVEL0_CYCLES`` below a carry across bit 32 with
       a gap between the two writes and reads it back after the carry, writes in the cycle of an
       event and reads a pair across a carry. At unit level, perf_load (dv/unit/perf) does the
       same with exact values.
   * - DR-22
     - A core woken from RET was reset with ``core_rst_n`` 1 to 6 cycles after RUN reached its
       power port. The power agent saw the reset only when the clamp rose, three cycles after the
       ports had closed, and sent the wake pulse in the cycles before, so the pulse reached the
       slice under the retention freeze and its invalidation was dropped. By reading the
       specification and the RTL, no fence or invalidation was lost, because the agent wakes the
       core again after every reset, and a replayed fence whose L1 step meets the freeze is not
       acknowledged, so the queue collapses to the flush-all marker. The wake-invalidation rule
       of the interface was broken.
     - low
     - The power agent sends no wake pulse while the core's ports are closed for a reset, which
       they are from the cycle ``core_rst_n`` falls. A wake due meanwhile is sent when the clamp
       drops after that reset. The power checker asserts that no wake is sent while the ports are
       closed.
     - pwr_reset_replay_ret_early (dv/tb) at ``+delay=3``, and run by hand at every delay from
       1 to 14 cycles after RUN, with ``core_ret_rst_n`` and with ``core_rst_n`` alone
       (``+keep_ret``, listed as pwr_reset_replay_ret_early_core at delay 3). With
       ``core_rst_n`` alone the L1s keep the two pages remapped without a fence at delays 1 to
       6, where the reset now falls before the replay starts, and lose them to the flush-all
       marker at 7 to 14, where the reset cuts the replay short. Every fenced page answers with
       its new mapping at every delay. Run by hand on the design before the fix with the
       simulator's error limit raised, delays 1 to 6 failed the assertion once each, with and
       without ``core_ret_rst_n``, and passed every other check of the test. A second reset
       that raised the freeze again one cycle after the first had ended failed the same assertion
       in the four-state simulator before the fix (pwr_random, seed 63) and passes after it
       (``make four-state FOUR_STATE_TEST=pwr_random FOUR_STATE_SEED=63``).
   * - DR-23
     - A short pulse of ``core_rst_n`` that came after the slice resets had been released, while the
       reset sequencer still held the clamp, was synchronized and gone before the sequencer
       returned to its run state, which was the only state that took a request. The slice was
       not reset for it. A short pulse of ``core_rst_n`` and ``core_ret_rst_n`` together also lost
       its retention reset, because the sequencer kept only the retention request of the last
       cycle before the slice reset.
     - medium
     - The sequencer holds a request that comes during the release and runs the slice reset again
       when the release ends, with the clamp, the freeze and the port gate kept up. It collects the
       retention request from the cycle it takes the reset until the slice reset.
     - slice_rst_pulse (dv/unit/fence) sends a pulse of both resets shorter than a cycle on its
       own and at each of the 13 cycles from the end of a 2-cycle reset to one cycle after the
       ports reopen, and requires a slice reset and a retention reset after each. It also checks
       the cycle counts of the Resets section. On the design before the fix the slice reset was
       missed at 2 of 10 offsets, and the retention reset at 7 of them and for the pulse alone.
       At the top level, seven of the ten rst_pulse tests (dv/tb) failed on that design for a
       pulse 3 to 5 edges after an earlier reset ended, and all ten pass after the fix. Planted
       faults M070 to M073 (dv/mutants/mutants.tsv).
   * - DR-24
     - The power agent held a wake while the core's ports were closed for a reset by reading the
       port gate, which falls with ``core_rst_n`` at any time in the cycle, without a
       synchronizer. When ``core_rst_n`` fell within the setup time of an edge, the agent's flops
       could disagree on whether the wake pulse was sent.
     - low
     - The agent takes the port close through a two-stage synchronizer, and the sequencer raises
       the clamp and the freeze six cycles after the close instead of three, so a pulse sent
       before the agent sees the close is flushed before the freeze. A wake due after a reset
       goes out two cycles after the clamp drops. The power checker asserts that no wake is sent
       while the synchronized close is set.
     - pwr_reset_replay_ret_early and pwr_reset_replay_ret_early_core (dv/tb), run again by hand
       at every delay from 1 to 14 cycles after RUN with and without ``+keep_ret``, all passing
       with the slice checker's wake-after-freeze assertion. The pwr_reset tests of dv/tb and
       dv/unit/pwr, and planted fault M074. slice_sync_late (dv/unit/fence) runs the close with
       the agent's synchronizer, the sequencer's or both resolving one edge late, and passes
       with no cycle to spare when only the agent is late (see the known issues).

An HFENCE.GVMA still kills every V=1 walk of its VMIDs, because combined entries and nested walks
are not indexed by guest-physical address, so it can wait for a protected guest walk. The
specification gives that bound.

Review of the Svnapot and walker-budget changes
-----------------------------------------------

Two changes were made to the plan after release 1.0: 64 KiB pages (Svnapot) in every unit, with L2
superpage way 2 given to them, and a seventh cycle per walker read to register the R beat. A
reviewer who had no part in them read the requirements and the whole plan.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - DR-25
     - A guest 2 MiB VS page was backed by 64 KiB G pages. An access filled a fractured 64 KiB L1
       entry for another 64 KiB piece of it. The guest fenced the 2 MiB page by its base, the L1
       matched the entry at 64 KiB, the entry survived, and the old translation was returned after
       the done pulse.
     - high
     - The L1s match every entry at its VS leaf size, 64 KiB entries included.
     - dir_napot_fence_vs64_g4k, dir_napot_fence_vs2m_g4k and dir_napot_fence_vs2m_g64
       (dv/tb/tests) fence fractured 64 KiB and 4 KiB entries under a 64 KiB and a 2 MiB VS leaf,
       held in the L1s, by an address in another piece of the leaf. Round 2 of pwr_napot_replay
       (dv/tb/tests) replays the same fence from the sleep queue. At unit level, dtlb_napot_fence
       (dv/unit/dtlb) and itlb_napot_fence (dv/unit/itlb) do the same, with a V=0 64 KiB entry,
       and dtlb_napot_fence also fences an open miss under a 2 MiB VS leaf at another 64 KiB
       piece, which must take no merge and no fill.
   * - DR-26
     - A nested walk had read its old 2 MiB VS leaf and waited on a G level-0 PTE of a 64 KiB G
       page. An HFENCE.VVMA at the 2 MiB base compared at the combined 64 KiB size, missed, and
       the walk filled a stale fractured entry after the fence was done.
     - high
     - Walks, MSHRs and miss-queue entries compare at the VS leaf size, which is the leaf's own
       size once read and at least 64 KiB before, never the combined size.
     - Walker: ptw_reach (dv/unit/ptw) starts a covering address fence at each cycle of the last
       read of that walk, of a 64 KiB VS leaf over a 4 KiB G leaf, and of single-stage 4 KiB and
       64 KiB leaves fenced at another 4 KiB page of their 64 KiB page, and requires every kill
       up to the answer to mark the walk. The walker checker asserts that a walk has a reach of
       at least 64 KiB until its VS leaf is read (rtl/assert/zt_ptw_checker.sv), and the
       walk_reach proof binds the reach rules into the walker, with N free in the PTEs it reads.
       MSHRs: mshr_cover (dv/unit/l2tlb) fences an MSHR of a 64 KiB piece of a 2 MiB VS page by
       HFENCE.VVMA at another piece. The L2's MSHRs and lookups and the L1 miss queues compare at
       the root page size of their mode, which is never below the VS leaf size.
       Top level: dir_napot_fence_vs2m_g64 (dv/tb/tests) starts the HFENCE.VVMA on every cycle
       of that walk's last read, and every 4 cycles elsewhere from the miss to past the fill.
   * - DR-27
     - The OS remapped a 64 KiB region from 4 KiB pages to a NAPOT page before fencing. A response
       for the new page arrived while a load of another 4 KiB page of it hit the stale 4 KiB entry
       in the same cycle, and the one-hot OR mixed two PPNs.
     - high
     - Entries that the arriving response overlaps are masked out of that cycle's hits, for every
       size. The L2 gives its superpage ways a fixed priority, smaller page first.
     - dir_napot_double_hit (dv/tb/tests) lets a stale 4 KiB entry hit under a 64 KiB and a
       2 MiB response and a stale 2 MiB entry under a 1 GiB response on DTLB ports 0, 1 and 2
       and the ITLB, and a stale 2 MiB entry under a 64 KiB and a 4 KiB response on DTLB ports
       0 and 1, with the multiple-hit assertion of the L1 checkers on. At unit level,
       dtlb_double_hit (dv/unit/dtlb) covers every size pair on DTLB ports 0, 1 and 2, and
       itlb_double_hit (dv/unit/itlb) the same on the ITLB. L2 priority: hit_priority
       (dv/unit/l2tlb) nests entries of four sizes so that one to four ways hit, with the L2
       checker's smallest-hit assertion on every lookup.
   * - DR-28
     - A fetch at the end of a 64 KiB or 2 MiB page hinted for VA plus the page size, which lies
       past the next page when the next region uses 4 KiB pages, and the hint was wasted.
     - low
     - The hint asks for the page's base plus its size.
     - dir_napot_hint (dv/tb/tests), and itlb_hint_napot (dv/unit/itlb) at the end of a 64 KiB
       and a 2 MiB page followed by 4 KiB pages.
   * - DR-29
     - The plan said that no walk cache holds a PTE with N set, so a G-stage leaf cache built that
       way would not hold 64 KiB G leaves, and a guest over them would walk the G stage for every
       table page.
     - low
     - The G-stage leaf cache holds 64 KiB G leaves with their size. Only the non-leaf caches never
       hold N.
     - walk_throughput_napot (dv/tb/tests) measures walker throughput over 64 KiB G pages, and
       ptw_throughput_g64k (dv/unit/ptw) does the same in the walker testbench. Both figures
       are given in the Measured figures section of the interface specification. ptw_napot_gleaf (dv/unit/ptw) checks that
       a 64 KiB G leaf answers for its pages and for a guest table page never walked, and
       wcache_napot (dv/unit/wcache) checks its fills and HFENCE.GVMA at each of its pages.

The budgets were rechecked without a fault. With 7 cycles per read and 12 per walk on the miss
path, a miss takes 1.5 x (40 + 7) + 12 = 82.5 cycles, which gives 9.7 walks per 100 cycles with
eight walks in flight. 2 MiB pages get 128 L2 entries instead of 192, and no target depends on
them. The 64 KiB compare adds only mask bits kept in flops to the L1 lookup.

Review of hardware A/D update
-----------------------------

Hardware update of A and D (Svadu) was added to the plan after the Svnapot changes, and a reviewer
who had no part in it read the requirements and the whole plan. The five cases below were fixed in
the plan before the RTL was written. The review also walked through, without a fault, AXI IDs
shared by reads and atomics, the wait for both R and B, a compare mismatch and its re-read,
atomics of killed walks, two cores updating one PTE, and ADUE written while misses are in flight.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - DR-30
     - A load and a non-speculative store shared a walk of a leaf with A set and D clear. The PMP
       check forbade writes to the table page, the D update was denied, and the walk-wide access
       fault reached the load, which needed no write. An error on B, or a G-stage leaf without W
       under the VS leaf, did the same.
     - high
     - A failed update faults only the accesses that needed it, through ``update_failures`` on
       the walk and L2 answers. The other waiters go on with the PTE as read.
     - dir_svadu_dr30 (dv/tb/tests): the shared walk with the D update denied by the PMP write
       check, failed with SLVERR on B and refused by a G-stage leaf without W. The load must
       translate and then hit, and the store must fault. ptw_ad_fail (dv/unit/ptw) and
       dtlb_update_failed (dv/unit/dtlb) check the same split in their units. The two-failure
       tests (dir_svadu_two_faults and its _fetch and _both variants, dv/tb/tests) and
       ptw_ad_two_failures (dv/unit/ptw) fail two updates of one walk with different faults and
       check that each access takes the fault of its own update.
   * - DR-31
     - A page with A clear and D set was first touched by a speculative store. The access set held
       nothing for it, A was never set, and the store took an A-clear page fault on a valid
       writable page.
     - high
     - A speculative store is a write that may set A but never D, with its own bits in the access
       set. When it needs D it is answered retry once non-speculative.
     - dir_svadu_dr31 (dv/tb/tests): a speculative store first on A-clear pages with D set and
       with D clear, for V=0 and for the G stage with vsatp Bare. A is set, the retry answer comes
       only when D is clear, and the non-speculative retry sets D with a second atomic.
   * - DR-32
     - A guest store to a copy-on-write VS page (W clear) over a G-stage leaf with D clear failed
       the VS check, but the final G-stage leaf still got D. A misaligned superpage also got A or
       D before its fault.
     - medium
     - An access takes part in a stage's update only after passing every check of the earlier
       stages and every check of that stage's leaf other than A and D, alignment included.
     - dir_svadu_dr32 (dv/tb/tests): both cases, with the VS and G-stage leaves checked unchanged
       after the fault against the reference model, and iss_svadu_nested.txt against Spike with
       Svadu (make iss).
   * - DR-33
     - A store merged late into a completed walk was sent again, and two fences then killed that
       walk, so the miss waited four walks. A walk sent again after a fence covered its MSHR
       filled from the old context, bringing back DR-1. With every bit clear, the G-stage leaf of
       the VS leaf's table was walked a second time for its D, giving up to 28 reads.
     - medium
     - A walk sent again starts with one kill counted and fills nothing if a fence covered its
       MSHR. The walk keeps the address and value of the G-stage leaf it read last, so that
       leaf's D needs no second walk, and a walk reads at most 24 PTEs and sends at most 7
       atomics.
     - dir_svadu_dr33 (dv/tb/tests): a store kept and walked again, then two covering fences,
       within three walks plus the fences, and DR-1 with the walk sent again. The L2 checker's
       a_keep_once fails any test in which a waiter is kept a second time. dir_svadu_worst
       and ptw_ad_worst (dv/unit/ptw) count 24 reads and 7 atomics on the worst nested walk.
       adue_fence_resend (dv/unit/l2tlb) checks that the walk sent again fills nothing.
   * - DR-34
     - Under Svade, or when the missing bit could not be set by the waiter's access, a late waiter
       was walked again only to take the same fault. A promoted prefetch walk never wrote,
       because its access set was taken before the demand waiter came.
     - low
     - A waiter is kept only when its stage has the update on and the missing bit is one its
       access may set. Merges and promotions that arrive before the leaf is decoded add their
       access to the walk's set.
     - dir_svadu_dr34 (dv/tb/tests): a late merge under Svade takes its fault with no second walk,
       a speculative store merged late gets its retry answer with no walk sent again, and a load
       that promotes a prefetch walk before its leaf is decoded has A set by that walk.
       adue_late_off and adue_promote (dv/unit/l2tlb) check the same in the L2.
       ptw_promote_answer (dv/unit/ptw) meets a promotion notice with another walk's PMP answer
       and checks that the other walk stays a prefetch walk.
