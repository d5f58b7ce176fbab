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
   * - Fills one per 5 cycles
     - The L2 writes walk results one at a time, so a result reaches the L1 at least 5 cycles after
       the walk ends, and a slice takes at least 5 cycles for each walk result it stores.
   * - L2 replacement is round-robin
     - One global round-robin counter picks the victim way for every set, so replacement does not
       follow the use of the entries in a set.
   * - Layout flow not run
     - ``make pnr`` has not been run, so there are no placed and routed results, no timing after
       routing and no GDS.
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

``make iss`` runs the same accesses over the same images in the reference model and in Spike. The
accesses below differ, and ``dv/iss/known_differences.txt`` lists them so that the run reports
them without failing.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Item
     - Reason
   * - Guest-physical addresses above bit 49 lose their upper bits in ``fault.gpa``
     - A guest-page fault with ``RSN_GPA_RANGE`` on a GPA with bits 63 to 50 set (V=1 with vsatp
       Bare, or a first-stage leaf or pointer PPN with bits 43 to 38 set) reports bits 49 to 12
       only, because ``fault.gpa`` is 50 bits wide. Spike writes the whole address shifted right
       by 2 to htval. The privileged architecture allows htval to hold that value or zero, so the
       core cannot form a correct htval from ``fault.gpa`` for these faults. The interface
       specification does not say how the core forms htval here. Directed test
       ``dir_iss_wide_gpa`` pins the model's answer and checks the cluster against it.

Failing tests
-------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Test
     - Reason
   * - ``pwr_sleep_wake``, ``pwr_queue``, ``pwr_replay_sweep``, ``pwr_replay_sweep_full``,
       ``pwr_deny_bcast``, ``pwr_deny_state``, ``pwr_drain``, ``pwr_off_ret_high``,
       ``pwr_first_lookup``, ``pwr_resets`` and ``replay_latency``, and their runs in the small,
       pair and large builds
     - The power agent is not built, so every sleep request is denied. Each test stops at its
       first refused sleep. ``pwr_resets`` passes its resets without a handshake and stops at the
       sleep before its replay resets.
   * - ``pwr_reset_bcast`` and ``pwr_reset_bcast_pair``
     - A slice reset with ``core_rst_n`` alone keeps the L1 entries, and broadcasts that complete
       during the reset do not remove the entries they cover. After the reset the core hits the
       old translations, where the interface specification (Slice reset without a handshake)
       requires the L1s to be invalidated at the end of every slice reset until the sleep queues
       exist, and the queued fences to be replayed once they do. ``pwr_deny_state`` meets the
       same fault in its second round.
