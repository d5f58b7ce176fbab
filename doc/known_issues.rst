Known issues
============

Each line names a rule or target the block does not meet yet, a weakness, a failing test or a
check that is not run, with its reason. Failing tests are listed with status ``known`` in their
test lists, so they do not fail CI.

Rules and figures not met
-------------------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Item
     - Reason
   * - Clock of the largest parameter set
     - ``make synth-large`` was not run on the RTL handed over, so the largest set has no figure
       with the port delays. Its earlier runs were stopped before their end, once when the machine
       ran out of memory. ``make synth`` of the default set meets 320 MHz at all three draws
       (README, Measured results).
   * - Proofs under assumptions
     - ``make formal`` proves every property of dv/formal/ without a bound, replay ordering and
       the walk-kill rule by k-induction with invariants that the checkers also assert
       (dv/README.rst, Formal proofs). The replay proofs take the power agents' state rules in
       place of their RTL, the hub proof models the slices, and the walker proofs narrow
       addresses and IDs and bound or free the walk-cache answers. The replay proof holds its
       queued fences to SFENCE.VMA broadcasts with a 3-bit tag, so a fault that shows only in
       other fields of a queued fence is left to the replay checker in simulation. The mark
       proofs decide coverage with the design's own rule, give the L2 arrays free contents and
       leave out the L1 arrays. That the MSHR of an L2 fill stays valid and is not allocated
       again until the fill has passed L3 is not proved. A variant of ``l2_mark`` that asserts
       it, with the walker answering only walks that it has accepted and not answered, was
       undecided after 15 minutes of abc pdr.
   * - Broadcast within 40 cycles while covered walks are in flight
     - A single-address broadcast reaches sync done in 18 to 21 cycles with four cores awake
       (``bcast_latency``), and in 22 when every core walks in regions that the fence does not cover
       (``bcast_walks_latency``). A fence that covers a protected walk waits for it, so the bound
       for any workload is 40 cycles plus the rest of one protected walk (Zaragoza-TLB interface,
       Forward progress), and the 40-cycle target is missed while walks of the fenced context run in
       the fenced page's own region, or for an HFENCE.GVMA while any guest walk of its VMID runs.
       For the worst walk, a cold nested Sv48 over Sv48x4 walk of 24 reads (Nested walks) with A and
       D set, at the 40-cycle memory, the walk answers the L2 24 x (40 + 7) + 3 = 1,131 cycles after
       it starts (Walker timing), its answer reaches the miss response 5 + 2 = 7 cycles later when
       no other fill waits (Port timing, Lookups), and the bound is 40 + 1,138 = 1,178 cycles. The
       specification gives no cycle figure for what can lengthen the walk further: a read still out
       when the walk was killed, a first pass of up to 23 reads before a walk that faults after a
       walk-cache hit is walked again, and with A/D update on up to 7 atomics and a read and an
       atomic for each compare mismatch.

       ``make test`` measures two workloads. ``bcast_protected_latency`` (seed 85) sends 32
       single-address SFENCE.VMA broadcasts from core 0 while cores 1 to 3 each keep two cold V=0
       Sv48 walks (four reads) of the fenced ASID open in the fenced page's 2 MiB region. Six of the
       32 took longer than 40 cycles, the worst 140 cycles from the fence port to
       ``fence_core_done`` (mean 38), and the test checks 40 cycles plus one walk of its kind, 320
       cycles. That is the worst of one run. Seeds 1 to 12 of the same test, run on the same build
       outside the test list, gave 139 to 179 cycles. ``bcast_walks_latency`` (seed 84) sends 24
       single-address HFENCE.GVMA broadcasts while every core keeps two nested Sv48 over Sv48x4
       walks of fresh pages, mapped by 4 KiB G-stage pages, open with the walk caches not emptied
       before each broadcast, and took 277 cycles at worst, because the fence covers every walk of
       its VMID whatever its address. Seeds 1 to 6, run the same way, gave 277 to 831 cycles. The
       test checks 40 cycles plus the testbench's own worst walk, which lets each of 24 reads wait
       behind the other seven walker contexts, 1,660 cycles. The ports do not show which walk was
       protected, so a long wait is taken as one for a protected walk. Meeting 40 cycles here would
       need protected walks to be stopped and their misses answered later, which the
       forward-progress rule exists to avoid.

Weaknesses
----------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Item
     - Reason
   * - Cover points inferred at the ports
     - The cover points read only the top-level ports and the testbench, so several are
       inferred. A promotion is a DTLB miss answered after 20 cycles but sooner than one memory
       read with no ITLB miss of the page open, which a merge in the L2 of two DTLB entries of
       one page (another access class or privilege) also meets. A protected walk is a miss open
       across three fences of its core, which does not show that the walk was protected. A
       replayed fence is a broadcast that completes while another core sleeps in RET or
       replays, as the handshakes show it. The completed wake is the accepted RUN, not the
       slice's wake-done report. The G-stage leaf hit excludes pages the core was answered
       since its last fence, but not pages the prefetcher put in the L2.
       The A/D update groups infer too. A late waiter kept and walked again is a miss answered
       after another miss of its page, with a read of a PTE that the model updates for it in
       between, which a miss that took a walk of its own in the cycles between the walk result
       reaching the L2 and its miss response also meets. In ``dir_svadu_cover_resend`` the group
       counted 8 loads kept for A and 19 stores kept for D, where the counter bank showed 5 and 15
       (the late access joined up to 8 cycles before the first one's answer in the others). A
       failed update in a shared walk is a
       pair of misses of one page open together, one translated and one faulted as a failed
       update would be. A retry after an L2 hit is a miss response with ``nonspec`` 1 within 20
       cycles and with no read. The stage of a leaf written is the one that the model's last walk
       naming its PTE gave it, so a G-stage leaf that maps both a VS table and the final GPA
       counts under the role of the latest such walk.
   * - Old tables judged by the scoreboard
     - Until a covering fence is done, the scoreboard accepts an answer that the model computes
       from any pairing of each stage's current tables with its tables before an unfenced edit
       (dv/README.rst). The model takes one version of each stage for a whole walk, so a walk
       that reads an old pointer from a walk cache and a new leaf of the same stage is accepted
       only where one version gives the same answer. The random edits change leaves only, so
       this case is not exercised. Edits recorded by the directed tests' own helper
       (``snapshot_va`` in dv/tb/tests/zt_walk_base.sv) carry no version, so for them an old
       fault is compared as recorded and no mix is offered. In the runs of ``random_4`` and the
       listed random seeds, every answer accepted through the pairings was an old first-stage
       table with the current G stage. A mix of an old VS leaf with a new G leaf is produced on
       purpose only by ``dir_mixed_stages``, and a mix that ends in a fault only by the model's
       own test (``ref_model``).
   * - L2 hit sizes inferred at the ports
     - ``cg_l2_page`` counts a miss answered within 20 cycles for a page the core was answered
       before as an L2 hit of the array that holds its size. The ports do not show which of
       superpage ways 0 and 1 held a 2 MiB page, so the two share one bin.
   * - Wake report not in the protocol models
     - The cycle model numbers drains and wakes with the request bit and decides on echoed reports,
       but its cores leave ASLEEP_OFF and REPLAY without the slice's ``woken`` report, because it
       does not model the wake invalidation. The message model has no report registers. The cycle
       model cannot reach the hold of a wake from OFF by the core's own broadcast from before a
       reset.
   * - Commits of the power agents delay broadcasts without a proved bound
     - The hub starts no broadcast in a cycle in which any power agent commits, and withdrawn
       sleep requests and slice resets also commit. In a trace of the hub
       harness (``dv/formal/zt_hub_formal.sv``) a broadcast waited 21 cycles from its acceptance
       to its sync done, six of them in a row of commits by the two cores. No proof bounds this
       wait, so that every broadcast gets its sync done rests on the limits on commits.
   * - Address fences cover every miss of their root page
     - MSHRs, L2 lookups in flight and open miss-queue entries do not know how far their walk has
       gone, so an SFENCE.VMA or HFENCE.VVMA with an address covers every miss of its context in
       the same 1 GiB page (512 GiB for Sv48). Those misses take no more merges and fill nothing,
       so under a stream of address fences the next access to such a page walks again.
   * - One L2 way for 64 KiB pages
     - Way 2 of the superpage array holds one 64 KiB page per index, so 64 KiB pages whose
       VA[21:16] agree replace each other, and the L2 holds at most 64 of them (4 MiB). 2 MiB
       pages keep two ways (128 entries).
   * - L1 replacement sees hits late
     - The L1s choose the slot of the next fill a cycle ahead from their pseudo-LRU state, which
       takes each hit one cycle after its lookup. A hit in the cycle before a fill, or in the
       fill's own cycle, does not protect its entry from that fill (Zaragoza-TLB interface,
       Entries and matching). The replacement tests (``dtlb_replace_e16``, ``dtlb_replace_e64``
       and ``itlb_replace`` in dv/unit) check each victim against a tree model with every touch
       at least five cycles before the fill, so they neither measure this window nor depend on
       it. They run at 16, 64 and 32 entries, so the padded tree of the default 48-entry DTLB has
       no replacement test.
   * - Address fences drop every prefetch stream of their context
     - The prefetcher compares contexts only, so an address fence drops the streams of its ASID
       whatever their pages.
   * - Miss bound of the testbench
     - The bound that ``fence_storm`` and the ``_nogap`` tests check is derived in the testbench
       (dv/README.rst, Miss answer bound). It counts at most two fences a miss, each at the length
       of an ASID sweep, and adds rounds of three walks for misses that wait for a walker context,
       so it is looser than the rule of three walks and the fences between them.
       ``fence_storm`` keeps at most four misses open per core with the prefetcher off, so the
       bound is not checked there with full miss queues.
   * - Address fences empty the non-leaf walk caches of their context
     - An SFENCE.VMA or HFENCE.VVMA with an address invalidates every first-stage non-leaf entry
       of the contexts it covers, so fence-heavy code walks cold more often.
   * - Walker timing margin
     - The walker's context registers meet 320 MHz at every draw of ``make synth`` of the RTL
       handed over, and at draw 2 they are the worst endpoints of the design (+13.2 ps, run 57 of
       tools/synth_timing_log.rst), from one context's state through the replay select and the
       beat's PTE decode into another context. At draw 1 of an earlier version of this RTL the
       same path missed by -10.4 ps (run 50), so the walker has little margin left at full size.
   * - Demand misses that merge into a hint
     - A fetch that misses on the page of a next-page hint whose request has already left for the
       ITLB waits on the hint, and a DTLB miss on that page merges into the hint's MSHR. Like every
       merge, neither reports to the prefetcher or counts in ``L2_MISSES``, and because the hint
       did not either, the demand use of that page is not seen although it waits for the walk.
       Found by reasoning, not measured.
   * - Useless reports undercount flashes
     - A flash, or a fill that drops a prefetched entry and its copy together, gives one useless
       report however many prefetched-unused entries it drops, and the report does not name their
       pages. The accuracy count of the prefetcher therefore sees fewer useless prefetches than
       there were.
   * - ``READS_HIGH`` reset value above small walkers
     - The reset value 7 cannot be reached by a walker with fewer than 7 contexts, so with
       ``WALK_CTX`` below 7 the walker's occupancy never lowers the prefetch level until software
       writes a smaller threshold.
   * - One stream for each context
     - Two interleaved page streams of one process (two arrays walked together) share a stream and
       retrain against each other, so neither is prefetched. Found by reasoning, not measured.
   * - Strides beyond 32,767 pages
     - A larger stride does not fit the 16-bit stride field and is never learned.
   * - Only the current context is prefetched
     - A stream of another context keeps its state but issues nothing until the core switches
       back to that context.
   * - Out-of-order misses
     - Demand misses from the three DTLB ports can reach the L2 out of page order. An event behind
       the stream's last VPN lowers its confidence. Found by reasoning, not measured.
   * - No prefetch walks while demand fills the walker
     - A prefetch walk needs three free walker contexts. A page-stride stream that keeps the DTLB
       miss queue full leaves fewer, so its prefetches wait and are promoted when the demand miss
       merges, and the demand walks are not cut. ``pref_stride`` leaves the walker room, so it
       does not show this case.
   * - Level-0 cycles include sleep
     - A slice in reset or asleep reports level 0, so ``LEVEL0_CYCLES`` also counts the time the
       slice was off.
   * - RUN at the end of a reset wake checked to a cycle
     - The random tests raise RUN requests at random, and some reach the power agent while the core
       still wakes from a cluster reset or from a slice reset without a handshake. The testbench
       sees the first AWAKE cycle only as the cycle in which the core's ports open, so it takes
       either answer when the ports opened in the cycle in which the agent takes the request or in
       the cycle after. An earlier opening must give a deny and a later one an accept.
       ``race_run_waking_core`` and ``race_run_waking_cluster`` raise RUN at every cycle of the
       wake and past it, and fail unless one request was taken within a cycle of the ports
       opening, so the case no longer rests on particular seeds of the random tests.
   * - Status registers compared against allowed values
     - The register model compares every random read, but the status fields only against the
       values allowed within 4 cycles of the read, derived from the ports (dv/README.rst, Register
       model), not against the hub's own state. ``IDLE`` is checked only to be 0 while the core is
       busy for the testbench, because prefetch walks do not show at the ports as such. A
       broadcast whose issuer was reset leaves ``BUSY``, ``ORPHAN``, ``ISSUER`` and the queue
       bounds open for 4,000 cycles. The counters are predicted only in ``regs_random``, whose
       banks do not count, and never under counting traffic, because the random tests read only
       the hub space. About one random offset in a hundred of the random tests is a register, so
       the status fields are compared mostly in the ``regs_random`` tests, which run 6,000
       cycles each.
   * - Planted-fault rows and moved lines
     - Nineteen rows of the planted-fault table named line numbers that later edits had moved:
       M003, M005, M006, M007, M010, M013, M018, M019, M020, M021, M025, M030, M032, M033, M036,
       M037, M038, M040 and M047. Each row was followed from the table revision that set its line
       to the current RTL, and every row now names the line that holds its text. The texts of
       M018 (7 times), M043 (5), M032 (4), M050 (3), M019, M040, M048 and M062 (2 each) occur more
       than once in their files. For each of these rows the code around its line where it was
       drawn was compared with the current file, and the row names the same statement. With the
       old numbers the runner's nearest-line rule still took the drawn line for every row, so no
       recorded run planted its fault elsewhere. Every row was applied to a scratch copy with
       ``scripts/mutants.py copy``, which changed only the row's line. The 19 moved rows were run
       again (``scripts/mutants.py run --ids`` with those rows, ``--jobs 2``): 17 were caught and
       M018 and M038 survived as equivalent, as recorded. The runner now refuses a row whose text
       occurs more than once and not at its line, so such a move fails ``make mutants``. A row
       whose text is unique still follows its text when it moves, and the run prints its new
       line. M038 later left the table with its line, when the demand bit of the ITLB miss queue
       was removed. M018 and M036 left it when the DTLB miss queue's tag plan was rebuilt from
       registered free lists, and M018 came back on the new loops (see "Planted-fault survivors
       proved in miters"). ``make mutants`` fails on every survivor that is neither proved
       equivalent nor waived.
   * - Largest parameter set simulated outside CI only
     - The set with 8 cores, 64 DTLB entries, 8 walker contexts and a queue depth of 32 runs two
       tests of 5,000 cycles in ``make test-largest``, which is not part of CI because its build
       took 3,292 s on a loaded machine (see the README). CI simulates each of its values in another
       build (dv/README.rst, Parameter sets).
   * - Planted-fault survivors proved in miters
     - Two survivors had left the planted-fault table although their logic is still in the DTLB
       miss queue. M018 (``<`` to ``<=`` in the loop that took the miss tag from the merge, join
       and free entries) left when the tag plan was rebuilt from registered free lists, and M035
       (``valid_q[e] &&`` dropped from an entry's fence cover) left when the address cover rule
       rewrote its line. Both came back with their original faults, and no fault was rewritten or
       redrawn. The old loop's job is now split between two loops, so M018 came back twice, as
       M087 (line 202 of rtl/zt_dtlb_mq.sv, the merge tag) and M088 (line 213, the free tags that
       give the join and allocation tags). M035 came back as M089 (line 171). All three survive the
       22 DTLB unit tests. ``make equiv-mutant`` exits 0 for M087 and M088, because the added pass
       ORs entry number 8 into a 3-bit tag, where it is 0. For M089 it exits 1, with a difference
       at ``rsp_fill`` that needs an L2 answer naming a free entry. The L2 never sends one, and the
       DTLB checker fails any test that does (``a_rsp_waiters``, ``a_req_once``). ``make
       mutant-proof ID=M089`` proves the row equivalent by k-induction in a SymbiYosys miter of
       the miss queue that assumes this answer rule, and ``make mutant-proof ID=M050`` proves
       M050 in a miter of the prefetcher, so M050 is no longer waived. The miters' cover runs
       (``PROOF_TASK=cover``) show that each fault does change its copy's state. The proofs hold
       at the default parameters only, and M087 and M088 rely on the queue depth of 8 being a
       power of two. ``make mutants`` repeats the named proof of every row that survives its
       test and fails when the proof fails, so a later RTL change cannot leave a stale
       equivalence in the table. Ten rows (M090 to M099) were then drawn from the lines of hardware
       A/D update. M095 survived the L2 unit tests and is caught by merge_after_alloc, written for
       it. M096 survived every walker unit test until the walker's atomic tracking got its own
       checker, whose assertion on the R flag of a context outside ATOMIC now catches it in
       ptw_ad_random. ``make mutant-proof ID=M096`` also proves, in a miter of the walker's
       atomic unit, that the fault does not change that unit's outputs, so the kill comes from
       the assertion on its state alone. M099 (a promotion that meets another walk's PMP answer
       in one cycle) survived every walker unit test and is caught by ptw_promote_answer, written
       for it.
   * - Planted faults that stay out of the table
     - M038 (``demand_q[DEMAND] <= 1'b1;`` in the ITLB miss queue) does not come back, because the
       demand entry's demand bit was removed as never read, and no line does its job. M008
       dropped ``&& !gpa_fits`` from the walker's nested root-table range check, which left
       ``req_nested(``. That check now sits in ``start_g`` of rtl/zt_ptw_pkg.sv as ``if
       (!gpa_fits(gpa, walk.ctx.hgatp.mode)) begin``, which has no ``&&`` term, so the row's text
       cannot be planted, and dropping the function name there as the fault did does not build
       (syntax error). M042 (``CTX_READ = 3'd5,`` to ``3'd6,``, on an unchanged line) does not
       build, because two walker states would share one code. A row that does not build leaves
       the table, and neither fault was replaced by another. M036 was caught before its line
       left.
   * - Planted faults of the timing and A/D update changes
     - Twelve rows (M100 to M111) were drawn from the lines added by the timing changes, the
       list of failed updates, the mismatch count and the idle status, and their tests were
       chosen, before any run. Seven survived their first tests. M103 and M105 are caught by
       other tests of their units (``ptw_pmp_kill`` and ``dtlb_random``), and M101 by a check
       added to the DTLB testbench that the DTLB never reports idle while a miss waits. ``make
       equiv-mutant ID=M106`` proves M106 equivalent (two constant bits of the tree that are
       equal for every entry count), and ``make mutant-proof ID=M110`` proves M110 in the atomic
       unit's miter, which now compares the second-beat flag and the W payload only while a beat
       is valid. M109 (the G-stage leaf victim's late touch) and M100 (a kill mark on a walk
       whose answer leaves in the kill's cycle) are waived with their reasons, which come from
       reading the RTL and not from a proof. ``ptw_kill_finished`` was written for M100 and
       reaches that cycle, but the marks it leaves are never read. The table has 91 rows: 83
       killed, 6 proved equivalent (M050, M087, M088, M089, M106, M110) and 2 waived, the most
       that the rules allow.
   * - Late waiters kept without a limit of their own
     - The L2 keeps a waiter whose check fails only on a bit its access may set and sends the walk
       again. It has no count of its own, so in the design a disagreement between the walker's
       and the L2's view of which accesses take part would walk the same page over and over. In
       simulation the L2 checker fails the test at the second keep of one waiter
       (``a_keep_once``), because the walk sent again carries that waiter's access from its start.
       The assertion held in every L2 unit test, among them ``random_adue`` and ``random_adue_2``,
       which send walks again, in the cluster tests of ``make test TESTS=svadu`` and in
       ``walk_throughput_adue``. A copy of the L2 whose walks sent again carry an empty access set
       failed it in each of the six L2 unit tests that send walks again.
   * - Compare mismatches without a bound
     - Each compare mismatch reads the PTE again and may send one more atomic, so a walk, and a
       fence that waits for it, is bounded only by how often other agents write that PTE. The
       bound of 24 reads and 7 atomics a walk holds only without mismatches.
   * - One atomic at a time in the AXI guard
     - The guard collects one atomic (AW and two W beats) at a time, and it refuses an AW while an
       AR of the same ID is presented, even one that is not taken. Its AW ready depends on the
       slice's AR ID through logic, a path from the slice to the always-on region and back whose
       timing was not looked at apart from ``make synth``.
   * - A second G-stage walk for a refused store
     - The walker asks for a written G-stage leaf on the final GPA for any store in the access set,
       even one that the VS stage refuses. Such a store costs one G-stage walk more than needed.
   * - Update checks of the cluster testbench
     - The end-of-test check of which A and D bits the atomics set pools every core's accesses for
       each PTE, so a prefetch on one core that sets a bit a demand access of another core could
       ask for is not seen. Answers from tables older than 6,000 cycles before an A or D change
       are not accepted. The DTLB unit testbench's L2 model never sets D, so ``dtlb_random_adue``
       checks the DTLB's answer rule and not the end-to-end result. The directed mismatch cases
       run in single-stage Sv39 and in a G-stage leaf with vsatp Bare, and none in a VS leaf. The
       Spike cases have no write-only PMP denial (the program's PMP cannot express it), and
       ``dir_svadu_sleep`` meets its atomic with a demand miss, so the drain's wait for an atomic
       alone is tested only in ``slice_drain_atomic`` and ``slice_idle_atomic`` (dv/unit/fence).
   * - Implicit bit not compared by the scoreboard
     - The scoreboard compares a fault's exception, reason and, for a guest-page fault, its GPA,
       but not ``implicit``. Only the directed tests that name the fault check it
       (``dir_svadu_dr30`` and the ``dir_svadu_two_faults`` tests).
   * - A speculative store in a walk that sets D
     - The scoreboard accepts either the translation or retry once non-speculative for a
       speculative store that shares a walk with a non-speculative store whose updates set D,
       because it judges against the tables before and after the update. Only
       ``dir_svadu_spec_shared`` and ``dir_svadu_spec_denied`` check the exact answer. Where the
       final G-stage leaf has A clear and the walk's atomic for it fails, the specification and
       the model give the speculative store the fault of that atomic, because it needed A there,
       but no test covers the case.
   * - Store flag on every DTLB port
     - The DTLB honours ``nonspec`` on any port that presents a store, while the specification
       has stores on port 2 only. No test presents a store on ports 0 and 1.

   * - A failed write of a VS leaf after an earlier walk-cache hit
     - A fault of the G-stage walk that the write of a VS leaf's update needs is a failed update
       of the accesses that needed it, and is not walked again when a walk-cache hit took part
       earlier in the walk, as for a failed atomic. The guest-physical address that this G-stage
       walk translates may then come from a cached first-stage pointer. Only a fault after a
       G-stage pointer hit within that G-stage walk is walked again (``ptw_ad_write_cached``).
   * - Atomics that mismatch in the reference model
     - The model compares with memory and walks again after a mismatch only for the D update of
       the G-stage leaf of the VS leaf's table, and only with ``compare_now`` set, which the
       ``dir_gwrite`` tests and the scoreboard's check against recent table versions use. A
       mismatch on any other atomic is not modelled. If the read again finds that G-stage leaf
       replaced by a pointer or another mapping, the model still writes the VS leaf at the old
       address, and no test covers that case.
   * - Read bound of a walk that is walked again
     - The specification's bound of 24 reads holds for one pass. A walk that meets a fault after
       a walk-cache hit, and a miss that the L2 keeps because its own check of a cached result
       fails, are walked again from the top, so one miss can take up to 23 + 24 reads.
   * - Entries made from a cached walk result
     - The L2 walks again only for the waiters of a walk result. An L1 or L2 entry made from a
       result that a walk-cache hit took part in is checked on later hits like any entry, so a
       store that hits an entry made for a load over a stale walk-cache entry still faults
       without a walk from memory, until a fence removes the entry.
   * - Walks sent again ignore the walk caches
     - Every walk that the L2 sends again, also one for a late waiter that needs an A or D update,
       now reads every level from memory. With update off, a miss that finds an answered MSHR
       takes SUM and MXR as 0 for its check of a cached result, so it may walk where its own bits
       would have let it take the stored result. Neither cost was measured.
   * - ITLB merge notice checked by directed tests only
     - ``itlb_l2_merge`` is driven by the ITLB unit test ``itlb_hint_merge_late``, the L2 unit test
       ``adue_hint_merge`` and the cluster test ``dir_svadu_hint_merge_fetch``. No random L2 unit
       test drives it and no checker assertion covers it. A fetch that the ITLB sends again after
       an ``RSN_A_CLEAR`` answer of its hint counts as an L2 demand miss and trains the
       prefetcher, unlike a fetch kept on the hint's own MSHR.
   * - Late store over a faulting final GPA, top-level cases
     - ``dir_final_gpa_late_held`` and ``dir_final_gpa_late_sweep`` make the store join after the VS
       leaf was decoded by holding a read or sweeping its delay behind an S-mode load, over tables
       whose every level sits in its own G-stage region so that the first walk has no cache hit.
       A prefetch walk promoted by a U-mode load, a load that needs A in the same position and a
       failed update of the walk sent again are not built at the top level.
       ``ptw_final_gpa_fault`` and ``adue_final_fault`` cover the walker and the L2 alone.
   * - Late lookups seen only at the ports
     - The ``dir_late_sweep`` tests time a late lookup from the walker's last R or B beat and the
       counter bank, not from the L2's own stages, in the default build at one memory latency
       (8 cycles) without jitter. They sweep a stale first-stage pointer only. A stale G-stage
       leaf and a late join onto a failed update are not swept at the top level. The L2's own
       registered late-keep decision is checked against the one formed at L3 by an assertion in
       every simulation.
   * - Late lookup over a stale cached result
     - A lookup that fails its check of a cached result after the answer walks in an MSHR of its
       own. That walk may take the same stale walk-cache entry again and is then kept and sent
       again, so the miss costs 2 L2 misses and 3 demand walks (``dir_late_sweep_stale``). This
       follows the specification, and the cost was not measured beyond that test.
   * - Sleep kind of a RET accept in the power checker
     - ``a_accept_state`` takes a RET accept with the core in either sleep state, while the
       specification accepts RET only into ASLEEP_RET. The cluster tests read the sleep kind
       from CORE_STATUS and from the walks after the wake.
   * - State changed in the first cycle of a deny
     - The ``pwr_deny_change`` tests change ``state`` one cycle after the deny first reaches the
       port, and the ``pwr_accept_change`` tests in the cycle in which the accept does, so no test
       changes ``state`` in the first cycle of a deny.
   * - Update check of global entries
     - The cluster scoreboard accepts a translation whose own tables still need an update when
       another address space's tables translate the address to the same global page with no
       update needed, because a global entry serves every ASID. The lookup's own leaf is then not
       checked.

Simulator cross-check differences
---------------------------------

``make iss`` runs the same accesses over the same images in the reference model and in Spike. No
access differs at present. An access that does is listed in ``dv/iss/known_differences.txt`` and
here, so that the run reports it without failing. A range fault on a guest-physical address above
bit 49 gives htval 0 in the project and the whole address shifted right by 2 in Spike. The
architecture allows both, and the cross-check accepts that pair by rule, as Verification describes
under Instruction-set simulator cross-check.

Failing tests
-------------

No test is listed with status ``known``. The two-failure tests (``dir_svadu_two_faults`` and its
``_fetch`` and ``_both`` variants), ``dir_svadu_mismatch_overlap`` and ``random_svadu_3`` failed
when they were written and pass since every failed update of a walk carries its own fault and
the counter bank adds every compare mismatch of a cycle.

The ``rst_pulse_*`` tests (dv/tb/tests) first failed on a ``core_rst_n`` pulse 3 to 5 edges after
an earlier reset ended, which the slice missed while it left that reset. They pass since the reset sequencer holds such a pulse and runs the slice
reset again (Zaragoza-TLB interface, Resets; DR-23).

Checks not run
--------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Item
     - Reason
   * - CI held to two cores
     - ``.ci/run`` was not run held to two cores. The clean-clone run of the RTL handed over took
       1,681 s and 10,372 processor-seconds on 8 cores with nothing else running (551 checks
       passed, none failed), within the half-hour aim. Half its processor time, about 5,200 s, is
       the estimate for two cores, under the 7,200 s limit of a CI run.
   * - Drain release of prefetch MSHRs at the top level, in part
     - pwr_drain_prefetch (dv/tb) trains a page stream on one core, waits for the prefetch walk of
       the next page to read its leaf PTE, requests RET 14 cycles later and raises a demand miss
       of that page from 12 cycles before the request to 6 cycles after it. The ports show the
       release only indirectly, so a prefetch MSHR counts as held at the drain when its leaf read
       was issued before the ports closed and its R beat came later than one cycle after the
       close. By that count the drain found it held at all 19 offsets. The demand miss was served
       by the prefetch walk at offsets -12 to -1, by a walk of its own at 0 to 2 and after the
       wake from 3 on (``make test``, the FIGURE line of pwr_drain_prefetch). The same sweep with
       an OFF request (``pwr_drain_prefetch_off``) and with the swept miss on the ITLB
       (``pwr_drain_prefetch_fetch``) gave the same counts. With the prefetched page in a new
       2 MiB region and the request timed from the walk's pointer read
       (``pwr_drain_prefetch_early``), the demand miss was served by the prefetch walk at offsets
       -12 to 2 and after the wake from 3 on. Every offset of the four tests had its sleep
       accepted, its miss answered and no miss tag open after the wake. Not swept: the ITLB's
       next-page hint and a prefetch MSHR still waiting for a walker context.
   * - ``IDLE`` during a stale atomic, at the top level
     - slice_idle_atomic (dv/unit/fence) reads the power agent's idle output, which the cluster
       connects to ``CORE_STATUS.IDLE``, while an atomic left by a core reset holds the AXI guard,
       once with the core awake and once during a drain. No cluster test reads ``CORE_STATUS``
       during such a hold, and the register model checks ``IDLE`` only to be 0 while the core is
       busy for the testbench.
   * - Port close within the setup time of a clock edge, in the cluster
     - The power agent and the reset sequencer each take the port close through their own
       two-stage synchronizer, so either can see it one cycle late when ``core_rst_n`` falls just
       before an edge. slice_sync_late (dv/unit/fence) wires the agent, the sequencer and the
       slice as the cluster does, makes each synchronizer late or on time with ``+sync_late``,
       and passes with the slice checker's wake-after-freeze assertion (``make test
       TESTS=slice_sync_late``). When only the agent is late, a wake pulse reaches the slice's
       register at the fourth edge after the close and the freeze rises at the sixth. That is the
       two cycles the assertion needs, with none to spare. The fewest spare cycles are 1 on time,
       2 with the sequencer late (the freeze then rises at the seventh edge) and 1 with both late.
       No cluster test runs with a late synchronizer, and a synchronizer that resolves more than
       one edge late is not modelled.
   * - Walk-cache replacement and context reuse races, at the top level
     - The ``wcache_share`` tests (dv/tb/tests) fill the walk caches from more distinct table
       pages than they hold, and kill and drop walks while other walks wait for a walker context,
       at random. The entry that a fill replaces and the cycle in which a fence starts are not
       visible at the ports, so a fill that replaces an entry another walk hit in the cycle
       before, and a walk that takes the context of a walk killed or dropped in the cycle before,
       are not built on purpose, and the runs do not count how often they occurred. The
       ``wcache_sweep`` tests with ``+anchor=beat`` take the fence from the cycle in which the R
       beat of the edited PTE reaches the slice, the earliest fence that orders an edit the memory
       makes as it returns that read, so the start cycles they reach around the beat's arrival at
       the walker depend on the fence port's start latency, which the specification does not give.
   * - ITLB double hit under a smaller response, at the top level
     - dir_napot_double_hit (dv/tb/tests) gives the ITLB a stale 4 KiB entry under new 64 KiB and
       2 MiB pages and a stale 2 MiB entry under a new 1 GiB page, but no stale entry under a
       smaller response. The DTLB gets that case from a store to a stale entry with D clear, which
       the L1 handles as a miss. A fetch has no such miss of a page the ITLB holds, and a
       next-page hint is never sent for a page it holds. A hint walked before a remap and answered
       after a demand fill of the new 2 MiB page would do, but the demand walk follows the
       first-stage pointer that the hint's walk cached and reads the same small page, so the case
       was not arranged from the ports. The ITLB unit test itlb_double_hit (dv/unit/itlb) makes it
       with L2 answers that its testbench times.
