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
   * - Walk caches (zt_wcache) not built
     - The walker reads every level of every walk from memory. The walker target assumes warm walk
       caches, and it has not been measured.
   * - Sleep queues, replay and the power agent not built
     - Every power request is denied. A slice reset is handled as a wake from OFF, so the L1s are
       invalidated and retained entries are not used.

Rules and figures not met
-------------------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Item
     - Reason
   * - Replayed fences run all five steps
     - Fences with the replay bit are executed like any other, because the pipelined replay that
       skips steps 1 to 3 is not built. No fence is replayed until the sleep queues exist.
   * - Fills one per 5 cycles
     - The L2 writes walk results one at a time, so a result reaches the L1 at least 5 cycles after
       the walk ends, and a slice takes at least 5 cycles for each walk result it stores.
   * - L2 replacement is round-robin
     - One global round-robin counter picks the victim way for every set, so replacement does not
       follow the use of the entries in a set.
   * - Prefetch targets not measured
     - The top-level tests pref_stride and pref_random, which compare demand walks with the
       prefetcher on and off, are not in the test lists yet, and the walker-target conditions
       need warm walk caches, which are not built. The prefetcher is tested at unit level only
       (dv/unit/pref).
   * - Drain does not cancel prefetches
     - The power agent is not built, so the slice's prefetch cancel input is held at 0. The
       prefetcher's response to it is tested at unit level (pref_enable).
   * - ``SQ_OVERFLOWS`` stays 0
     - The sleep queues are not built, so the hub never sends an overflow pulse to a counter bank.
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
   * - CI run time over the ten-minute aim
     - ``.ci/run`` (``make ci``: lint, every test, elaboration and the planted-fault table) took
       859 s on a clean clone on 8 cores. The Verilator builds of the cluster testbench, one for
       each of its three parameter sets, and the thirty planted-fault builds take most of it.

Failing tests
-------------

No test is listed as failing. Every line of the test lists has status ``pass``.
