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
   * - Prefetcher (zt_pref) not built
     - The L2 TLB prefetch port is tied off in the slice, and the prefetch targets cannot be
       measured.
   * - Counters (zt_perf) not built
     - The per-core counter banks answer PSLVERR.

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
