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
   * - Fills one per 5 cycles
     - The L2 writes walk results one at a time, so a result reaches the L1 at least 5 cycles after
       the walk ends, and a slice takes at least 5 cycles for each walk result it stores.
   * - L2 replacement is round-robin
     - One global round-robin counter picks the victim way for every set, so replacement does not
       follow the use of the entries in a set.
   * - MXR not applied to the G-stage leaf of a VS page table
     - The specification lets sstatus.MXR make an execute-only G-stage leaf readable for the
       implicit read of a VS page table. The walker checks R and U only, for a leaf read from memory
       and for a G-stage leaf cache hit alike, and the walker testbench's reference walk does the
       same, so no test covers the difference.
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
