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
     - ``make synth`` misses 320 MHz at the slow corner with a worst slack of -155.5 ps (1,545,956
       cells; the synthesis tool's own layout estimate gives +1 ps). The worst path starts at the
       PMP/PMA answer input (``pmp_ptw_rsp``, with 30% of the period as input delay) and ends in
       the walker's context registers through about 32 gates of step logic. Two attempts were made
       at the clock: the first synthesis of the merged design failed by -259 ps in the prefetcher's
       training, which was then pipelined, and that left the walker path above. Registering the
       PMP/PMA answer in the walker would cost one cycle per read, which the walker's budget of 6
       added cycles does not allow, so the fix needs a shorter path from that register instead.
       ``make synth-large`` (8 cores, 64 DTLB entries, 8 contexts, depth 32) was run before the
       prefetcher change and missed by -247.9 ps in the prefetcher (3,281,305 cells). It has not
       been run since.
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
   * - CI run time over the ten-minute aim
     - ``.ci/run`` (``make ci``: lint, every test, elaboration, the planted-fault table and the
       instruction-set simulator cross-check) took 873 s on a clean clone on 8 cores, against the
       ten-minute aim. The four cluster testbench builds take most of it, because the design is
       flattened into each build and its generated C++ grows with the core count. The builds of
       1, 2, 4 and 8 cores are all needed to run each parameter at its minimum, default and
       maximum, so the eight-core build takes the smallest slices (dv/README.rst, Parameter
       sets).
   * - Replay-ordering and walk-kill proofs not written
     - The SymbiYosys proofs of replay ordering and of the walk-kill rule at two cores and queue
       depth 4 do not exist yet. The sleep-queue checker compares every replayed fence with a copy
       of the queue in simulation only, and ``make model`` checks the protocol in rumur.
   * - Coverage not measured
     - No line, branch or cover-point coverage is collected, so the 90% target of the coverage
       check is not measured.

Weaknesses
----------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Item
     - Reason
   * - Power agent settle time assumed of the slice
     - The power agent waits 6 cycles after each change of state. This assumes that the slice
       finishes its wake invalidation within 3 cycles of the pulse at its input and that its closed
       report returns within 6 cycles of ``drain``. The unit testbench models a slice that meets
       this, and no assertion checks it in the cluster.
   * - Settle time not in the protocol models
     - The models leave out the 6-cycle settle time of the power agent, and the cycle model cannot
       reach the hold of a wake from OFF by the core's own broadcast from before a reset.
   * - Lookups closed until the wake invalidation is not checked
     - The slice checker asserts that a wake pulse comes after the retention freeze and that a
       replayed fence reaches a slice no earlier than its wake pulse. No assertion checks that the
       core's lookup ports stay closed until the wake invalidation has taken effect.
   * - Covering fences can starve demand walks
     - Every covering fence restarts the walks it covers, and the specification sets no bound on
       how often that may happen. With fences about 100 cycles apart and nested walks of about
       700 cycles, a miss went unanswered for 20,000 cycles in an early run of
       ``pref_invariants``. The random walk-cache and prefetch tests now leave at least 1,500
       cycles between their page-table edits.
   * - Address fences empty the non-leaf walk caches of their context
     - An SFENCE.VMA or HFENCE.VVMA with an address invalidates every first-stage non-leaf entry
       of the contexts it covers, so fence-heavy code walks cold more often.
   * - Walker timing margin
     - A synthesis of zt_ptw alone at 320 MHz, run by hand with its own constraints and not kept in
       the flow, met the clock with 99 ps of slack (34 ps by the synthesis tool's estimate of the
       layout). Its longest path runs from a walker context through the walk-cache compare.
   * - ITLB next-page hints train the prefetcher as demand
     - The L2 does not tell a hint from a demand miss, so a hint that misses reports
       ``demand_miss`` and counts as an L2 miss, and a hint that hits a prefetched entry reports it
       as useful. The specification does not say how hints train the prefetcher.
   * - Useless reports undercount flashes
     - A flash, or a fill that drops a prefetched entry and its copy together, gives one useless
       report however many prefetched-unused entries it drops, and the report does not name their
       pages. The accuracy count of the prefetcher therefore sees fewer useless prefetches than
       there were.
   * - Prefetch MSHRs are not cancelled when the slice drains for sleep
     - The L2 has no drain input. Prefetch MSHRs already taken finish their walks, and the idle
       report of a draining slice waits for them. Only a covering fence start cancels them.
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
   * - Largest parameter set not simulated
     - The set with 8 cores, 64 DTLB entries, 8 walker contexts and a queue depth of 32 is linted,
       elaborated and synthesized, but no test build uses it. Each of its values is simulated in
       another build (dv/README.rst, Parameter sets).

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

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Test
     - Reason
   * - ``pwr_resets``
     - The power controller model of the cluster testbench expects a deny for a RUN request that
       was raised before a slice reset without a handshake and is still held when the core becomes
       AWAKE. The specification (Slice reset without a handshake) keeps that request and accepts
       it, and the cluster does so, so the test's model is to be corrected.
   * - ``regs_keep_handshake``
     - The test drives its own RET and OFF handshakes and resets on the power port, beside the
       power controller model that every cluster test installs. The model does not see the test's
       handshake, takes the following reset for one without a handshake, and then expects a deny
       for the test's RUN request, which the cluster accepts. The test is to be moved onto the
       controller model. ``regs_keep`` checks the same counters across slice resets and passes.

Checks not run
--------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Item
     - Reason
   * - Counter carry across bit 32
     - No counter can be preloaded, and 2^32 events do not fit in a test, so ``regs_bank`` and
       ``regs_keep`` only read every counter low word first and check that the high word has no
       bit above 47. A carry between the two reads is not reached.
   * - Writes with PSTRB bits clear, PPROT, a transfer across the end of the hub reset
     - The testbench's APB driver drives PSTRB all ones on writes, PPROT 0, and starts no transfer
       during a reset, so ``regs_hub`` and ``regs_bank`` do not reach these cases.
   * - Planted fault M035
     - Waived. The dropped term only matters for a miss-queue entry that is not valid, which the
       L2 never names in an answer. The equivalence check without that input constraint finds a
       difference, and no constrained proof was run.
   * - Planted fault M050
     - Waived. The prefetcher's feedback flag, set instead of cleared at the end of an interval,
       changes no throttle decision by the reasoning in the table, but ``make equiv-mutant
       ID=M050`` did not finish within 600 s, so it is not proved.
