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
   * - Clock of the full-size design
     - ``make synth`` misses 320 MHz at the slow corner with a worst slack of -26.9 ps and a total
       of -107.6 ps (1,551,143 cells, area 301,728 µm²). The synthesis tool's own layout estimate gives
       +3 ps. The four failing paths, one per slice, run in the prefetcher from a stream's stride
       through the adder that steps the stream's next VPN at issue. The synthesis tool builds that
       38-bit sum as a ripple chain even where it is written in two parts. Before this run the
       PMP/PMA answer was made a late select in the walker, and three attempts at the clock
       fixed the prefetcher's issue and training adders, the walker arbiter that picks the next
       step ahead of the walk-cache compare, and the event count of the DTLB miss queue. The first
       two attempts missed by -208.6 ps and -148.0 ps, because the tool built slower logic
       throughout while the prefetcher missed by far. The remaining path needs the stepped VPN
       held in a register a cycle ahead of issue, which is not done.
       ``make synth-large`` (8 cores, 64 DTLB entries, 8 contexts, depth 32) missed by -79.6 ps
       (3,274,423 cells, area 631,238 µm²) in the prefetcher's training adder, and by -20.5 ps
       from a walker context's state through the step arbiter into the walk-cache compare. It ran
       on the design before the fixes of those two paths. A second run on the final design was
       killed when the machine, shared with other jobs, ran out of its 23 GB of memory, so the
       largest set has no figure for the final design.
   * - Layout run resumed
     - The layout of the small build passes ``make pnr-report`` at 320 MHz at both corners, but
       not from one uninterrupted ``make pnr-layout``. The first run was stopped in detailed
       routing after 5,840 s, when the machine ran out of memory (the router had reached 5.6 GB
       on a machine of 23 GB without swap that 8 workers share). Detailed routing and the final
       reports were then resumed from the global route with the same settings. The router needs
       about 6 GB at this size, so ``make pnr`` should run where that much memory is free.
   * - Hold buffers on the lookup inputs
     - At the clock tree the hold repair met 4,157 failing ends (worst -480 ps, from the lookup
       ports into the L1 response registers) with about 20,000 buffers. These inputs have a
       minimum delay of 20 ps from the clock port, while the registers see the tree's 490 to
       515 ps. A clock latency for the port delays in the constraints would model the core's
       own tree and save most of these buffers. It has not been tried.
   * - Routed netlist not proved equal to the RTL
     - ``make pnr-equiv`` on the routed netlist of the small build (385,453 cells) ran for
       1,740 s with no answer and was stopped at the end of the working session, so no proof is
       shown. Two attempts were made before on the
       synthesized netlist (319,106 cells). The first ended with no answer when its 3,600 s
       budget ran out (exit 2), because the synthesis stages name the L2 macros, which the check
       could not find, so it searched without hints. The second gave the check the macros'
       Liberty models, so that the stages were read, and was stopped with no answer after 920 s
       to leave memory for the router. The equivalence guide advises a design this size to be
       checked unit by unit, which needs a layout that keeps the units' hierarchy.
   * - CI run time over the half-hour aim
     - ``.ci/run`` (lint, every test with coverage points, elaboration, the planted-fault table,
       the simulator cross-check, the coverage check, the proofs and the four-state run) took
       1,992 s on a clean clone on 8 cores, against the half-hour aim. A second copy of the same
       run was started beside it by mistake and stopped after about 7 minutes, so the figure is
       somewhat high. The four cluster testbench builds with coverage points take most of it
       (1,234 s to 1,679 s each for the two-, four- and eight-core builds), because the design is
       flattened into each build and its generated code grows with the core count.
   * - Replay-ordering and walk-kill proofs bounded only
     - ``make formal`` proves the hub's sync done, broadcast hold and DR-4 rule, and the L2's fill
       decision, without a bound. Replay ordering is proved to depth 22 and the walk-kill rule in
       the walker to depth 12, at two cores and queue depth 4, and nothing past those depths. The
       replay depth reaches a full queue of four but, by a count of cycles per broadcast, not
       its overflow.
       Unbounded runs of both with abc pdr had not finished after 30 and 15 minutes. The replay
       proof takes the power agents' state rules in place of their RTL, the hub proof models the
       slices, and the walker proof narrows addresses and IDs and answers walk-cache lookups
       freely (dv/README.rst, Formal proofs). The walker proof takes the page size that a walk
       can still produce from the walker's own context (``walk_reach``), so a wrong level there
       is not found by it. That the L2 marks every covered pipeline slot and MSHR ``nofill`` at
       the fence start, and that the L1s fill nothing marked ``nofill``, is not proved.
   * - Cover bins not hit
     - 9 of the 187 bins of the test plan's cover points are not hit in the CI run
       (dv/README.rst, Coverage). Each is listed with its reason in
       ``dv/coverage_known_misses.tsv``, and ``make coverage`` reports those as known misses
       instead of failing on them, as it does on any other bin not hit. They need tests that do
       not exist yet: a guest-page fault answered at once on DTLB port 1, G-stage faults with
       reasons ``RSN_NONLEAF_LAST`` and ``RSN_RESERVED_ENC``, four replayed HFENCE.VVMA and
       HFENCE.GVMA filters, and G-stage walk-cache hits at level 3 and on a leaf. The
       protected-walk and wake-done bins are inferred at the ports (see Weaknesses).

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
   * - Broadcast latency measured with walks in other regions
     - ``bcast_walks_latency`` keeps its walks in other 512 GiB regions than the fenced pages, so
       no walk in flight is covered. A walk still at the root of the same region can be killed by
       the rule, and a broadcast that then waits for a protected walk is not measured there.
   * - Address fences empty the non-leaf walk caches of their context
     - An SFENCE.VMA or HFENCE.VVMA with an address invalidates every first-stage non-leaf entry
       of the contexts it covers, so fence-heavy code walks cold more often.
   * - Walker timing margin
     - The PMP/PMA answer only selects between prepared outcomes at the walker's context
       registers and AR request, and no walker path fails in ``make synth``. In the second attempt
       at the clock the path from a context's state through the step arbiter into the walk-cache
       compare missed by -77 ps, while the tool built slower logic throughout. The arbiter was
       then made shallower, and that path met the clock in the last run, but its margin is not
       reported because only failing endpoints are listed.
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
   * - Retention lost while asleep in RET
     - The specification gives the change to ASLEEP_OFF on ``core_ret_rst_n`` for a slice reset
       without a handshake only, and does not say what a core asleep in RET after an accepted
       request becomes when its retention is reset. The design reports ASLEEP_OFF and drops the
       queue, so the wake is one from OFF, and pwr_reset_asleep_ret accepts either state. With
       ``core_ret_rst_n`` asserted inside the sleep's own slice reset, ``CORE_STATUS`` read
       ASLEEP_OFF with 3 fences still counted during the reset, and a count of 0 after it.
   * - Level-0 cycles include sleep
     - A slice in reset or asleep reports level 0, so ``LEVEL0_CYCLES`` also counts the time the
       slice was off.
   * - Cluster testbench not clean in four states
     - The fetch stream of the cluster testbench starts from a fetch address that is never set
       (``fetch_pc`` in the testbench package). Verilator starts it at a random value, but a
       four-state simulator starts it unknown, so the ITLB is sent unknown addresses until the
       stream jumps. ``random_small_1`` (seed 1) and ``reset_core_small`` (seed 3) fail in the
       four-state simulator on the RTL for this reason, with ``va=xxxxxxxxxxxxxxxx`` in their
       miss-response mismatches, and ``random_small_1`` hangs on the synthesized netlist. The
       netlist test of ``make pnr`` is therefore ``pwr_drain``, which has no such fetch stream.
   * - Hub reads past its arrays at one core
     - With ``CORES`` at 1 the hub indexes ``core_request_fence`` and ``core_asleep`` with an
       issuer number that can name a core beyond the array, which simulation reads as x. No such
       core can issue, but synthesis warns of it and the equivalence check of ``make pnr``
       compares those x values as don't-care.
   * - Largest parameter set simulated outside CI only
     - The set with 8 cores, 64 DTLB entries, 8 walker contexts and a queue depth of 32 runs two
       tests of 5,000 cycles in ``make test-largest``, which is not part of CI because its build
       took 3,292 s on a loaded machine (see the README). CI simulates each of its values in another
       build (dv/README.rst, Parameter sets).
   * - Cluster testbench not clean in four states
     - The fetch stream of the cluster testbench starts from a fetch address that is never set
       (``fetch_pc`` in the testbench package). Verilator starts it at a random value, but a
       four-state simulator starts it unknown, so the ITLB is sent unknown addresses until the
       stream jumps. ``random_small_1`` (seed 1) and ``reset_core_small`` (seed 3) fail in the
       four-state simulator on the RTL for this reason, with ``va=xxxxxxxxxxxxxxxx`` in their
       miss-response mismatches, and ``random_small_1`` hangs on the synthesized netlist. The
       netlist test of ``make pnr`` is therefore ``pwr_drain``, which has no such fetch stream.
   * - Hub reads past its arrays at one core
     - With ``CORES`` at 1 the hub indexes ``core_request_fence`` and ``core_asleep`` with an
       issuer number that can name a core beyond the array, which simulation reads as x. No such
       core can issue, but synthesis warns of it and the equivalence check of ``make pnr``
       compares those x values as don't-care.
   * - Wake hold taken from an asynchronous edge
     - The power agent holds a wake while the core's ports are closed for a reset, and the ports
       close as ``core_rst_n`` falls, without a synchronizer. When ``core_rst_n`` falls within the
       setup time of an edge, the agent's flops can disagree on whether the wake was sent. Either
       way the clamp rises three cycles later and the agent wakes the core again after the reset,
       but a pulse sent in that cycle meets the freeze, which the slice checker's wake-after-freeze
       assertion would report. The testbench drives ``core_rst_n`` between edges, so this case is
       not simulated.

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

No listed test is failing.

Checks not run
--------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Item
     - Reason
   * - Drain release of prefetch MSHRs at the top level, in part
     - pwr_drain_prefetch (dv/tb) trains a page stream on one core, waits for the prefetch walk of
       the next page to read its leaf PTE, requests RET 14 cycles later and raises a demand miss
       of that page from 12 cycles before the request to 6 cycles after it. The ports show the
       release only indirectly, so a prefetch MSHR counts as held at the drain when its leaf read
       was issued before the ports closed and its R beat came later than one cycle after the
       close. By that count the drain found it held at all 19 offsets. The demand miss was served
       by the prefetch walk at offsets -12 to -1, by a walk of its own at 0 to 2 and after the
       wake from 3 on (``make test``, the FIGURE line of pwr_drain_prefetch). Not swept: the ITLB
       and its next-page hint, a prefetch walk still reading non-leaf levels, a prefetch MSHR
       still waiting for a walker context, and OFF requests.
   * - Planted fault M050
     - Waived. The prefetcher's feedback flag, set instead of cleared at the end of an interval,
       changes no throttle decision by the reasoning in the table. ``make equiv-mutant ID=M050``
       ran to its end in 14 minutes within its 1,800 s budget and gave no answer (exit 2),
       because the flag holds a different value in reachable states, so registers paired by name
       differ, and the equivalence job names no reset. It is not proved.
