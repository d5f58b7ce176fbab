Known issues
============

Each line names a missing feature, a rule the RTL does not meet yet, a step not run or a failing
test, with its reason. The failing tests are listed with status ``known`` in their test lists, so
they do not fail CI.

Features not built
------------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Item
     - Reason

Rules and figures not met
-------------------------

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
   * - Replay-ordering proof not written
     - The SymbiYosys proof of replay ordering at two cores and queue depth 4 does not exist yet.
       The sleep queue checker compares every replayed fence with a copy of the queue in
       simulation only.
   * - Lookups closed until the wake invalidation is not checked
     - The slice checker asserts that a wake pulse comes after the retention freeze and that a
       replayed fence reaches a slice no earlier than its wake pulse. No assertion checks that the
       core's lookup ports stay closed until the wake invalidation has taken effect.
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
   * - Walker throughput measured in the walker testbench only
     - ``ptw_throughput`` feeds the walker directly (10.06 demand walks per 100 cycles, and 9.03
       with 12 cycles of miss path per walk in ``ptw_throughput_path12``). The throughput of a whole
       slice, with the L1 and L2 TLBs in the miss path, has not been measured.
   * - Walker timing checked by a unit synthesis outside the flow
     - The full-size cluster has not been synthesized with the walk caches. A synthesis of zt_ptw
       alone at 320 MHz and the slow corner, run by hand with its own constraints and not kept in
       the flow, met the clock with 99 ps of slack (34 ps by the synthesis tool's estimate of the
       layout). Its longest path runs from a walker context through the walk-cache compare, so
       that margin is small.
   * - Prefetch targets not measured
     - The top-level tests pref_stride and pref_random, which compare demand walks with the
       prefetcher on and off, are not in the test lists yet, and the walker-target conditions
       need warm walk caches, which are not built. The prefetcher is tested at unit level only
       (dv/unit/pref).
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
       merges, and the demand walks are not cut. The top-level measurement that would show it is
       not in the test lists.
   * - Level-0 cycles include sleep
     - A slice in reset or asleep reports level 0, so ``LEVEL0_CYCLES`` also counts the time the
       slice was off.
   * - Layout flow not run
     - ``make pnr`` has not been run, so there are no placed and routed results, no timing after
       routing and no GDS.
   * - Walker target not met
     - ``walk_throughput`` (``make test``) measures 1.60 demand walks per 100 cycles per slice and
       10.66 reads per walk against the target of 8, because every walk still reads every level
       from memory.
   * - Prefetch targets not measured
     - ``pref_stride`` and ``pref_random_rate`` (``make test``) run, but with no prefetcher and no
       way to switch prefetch on and off they show no cut (0% on the stride stream) and no cost.
   * - Covering fences can starve demand walks
     - Every covering fence restarts the walks it covers, and the specification sets no bound on
       how often that may happen. With fences about 100 cycles apart and nested walks of about
       700 cycles, a miss went unanswered for 20,000 cycles in an early run of
       ``pref_invariants``. The random walk-cache and prefetch tests now leave at least 1,500
       cycles between their page-table edits.
   * - CI run time over the ten-minute aim
     - ``.ci/run`` (``make ci``: lint, every test, elaboration and the planted-fault table) took
       859 s on a clean clone on 8 cores before the power tests and the parameter-range builds were
       added, and it has not been run end to end since. The cluster testbench builds and the thirty
       planted-fault builds take most of it. The design is flattened into each cluster build, so
       its generated C++ grows with ``CORES``: 18 MB at one core, 44 MB at two, 82 MB at four and
       117 MB at eight. Testing ``CORES`` at 1, 2 and 8 beside the default needs four cluster builds
       where there were three, which generate 261 MB of C++ against 176 MB, so the run time is
       expected to rise with them. Under shared load with two builds at a time (``make test
       JOBS=2``) the four cluster builds took 517 s (small), 660 s (pair), 683 s (default) and
       1,136 s (large) in one run, and the large build took 1,353 s in another, which is close to
       the runner's build limit of 1,800 s.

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
   * - ``walk_throughput``
     - Measures 1.60 demand walks per 100 cycles per slice, target 8, because the walk caches are
       not built.
   * - ``dir_wcache_faults``, ``dir_wcache_faults_sv48``, ``dir_wcache_faults_v0``
     - Every fault report agrees with the model, but every walk after its sibling page's walk
       makes exactly as many reads as a walk with nothing cached, because the walk caches are not
       built. The test expects a walk fault met after a walk-cache hit to be walked again from
       the top, and a walk that succeeds to save reads.
   * - ``pref_stride``, ``pref_random_rate``, ``pref_invariants``, ``dir_pref_fault``,
       ``dir_pref_full_mq``, ``pref_two_contexts``, ``pref_throttle_levels``
     - The prefetch enable is written in the counter bank, which answers PSLVERR, and the
       prefetcher is not built. Apart from that error, ``dir_pref_fault``, ``dir_pref_full_mq`` and
       ``pref_two_contexts`` find every answer as the model gives it.
   * - ``regs_bank``, ``regs_keep``, ``regs_keep_handshake``
     - The counter banks answer PSLVERR.
   * - ``pwr_resets``
     - The power controller model of the cluster testbench expects a deny for a RUN request that
       was raised before a slice reset without a handshake and is still held when the core becomes
       AWAKE. The specification (Slice reset without a handshake) keeps that request and accepts
       it, and the cluster does so, so the test's model is to be corrected.

Checks not run
--------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Item
     - Reason
   * - Counter-bank map
     - The register section still lists the counter banks as reserved. The prefetch and counter
       tests follow the counter-bank map, CTRL fields and throttle rule specified with the
       prefetcher, kept in one place (``dv/tb/tests/zt_walk_base.sv``), which must follow the
       register section once it gives the map.
   * - Walk-cache rules
     - ``dir_wcache_faults`` follows the rule, specified with the walk caches, that a walk which
       meets a fault after a walk-cache hit is walked again from the top with every cache hit
       ignored. It must follow the interface specification if that rule changes when the walk
       caches land.
   * - Counter carry across bit 32
     - No counter can be preloaded, and 2^32 events do not fit in a test, so ``regs_bank`` and
       ``regs_keep`` only read every counter low word first and check that the high word has no
       bit above 47. A carry between the two reads is not reached.
   * - Writes with PSTRB bits clear, PPROT, a transfer across the end of the hub reset
     - The testbench's APB driver drives PSTRB all ones on writes, PPROT 0, and starts no transfer
       during a reset, so ``regs_hub`` and ``regs_bank`` do not reach these cases.
