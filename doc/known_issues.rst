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
   * - The power agent's side of the wake rules is not checked
     - No assertion checks that a wake pulse reaches a slice after its retention freeze has
       dropped, that lookups stay closed until the wake invalidation has taken effect, or that
       replayed fences reach only a slice woken since its reset. The fence unit checker sees only
       the fence unit's ports.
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
       the flow, met the clock with 83 ps of slack (4 ps by the synthesis tool's estimate of the
       layout). Its longest path runs from a walker context through the walk-cache compare, so
       that margin is small.
   * - Layout flow not run
     - ``make pnr`` has not been run, so there are no placed and routed results, no timing after
       routing and no GDS.
   * - CI run time over the ten-minute aim
     - ``.ci/run`` (``make ci``: lint, every test, elaboration and the planted-fault table) took
       859 s on a clean clone on 8 cores. The Verilator builds of the cluster testbench, one for
       each of its three parameter sets, and the thirty planted-fault builds take most of it.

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
