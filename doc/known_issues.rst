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
       859 s on a clean clone on 8 cores. The Verilator builds of the cluster testbench, one for
       each of its three parameter sets, and the thirty planted-fault builds take most of it.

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
   * - sstatus.MXR applies to implicit first-stage PTE reads
     - The interface specification (Translation, Fault order) lets a G-stage leaf with X and
       sstatus.MXR set pass the implicit read of a first-stage page table, and the model follows
       it. The privileged architecture limits MXR to explicit memory accesses, so Spike raises a
       load guest-page fault on the PTE's own address. Directed test ``dir_iss_implicit_mxr``
       shows that the cluster also raises that fault, so the RTL departs from the specification
       and agrees with the architecture. The specification's rule is to be brought in line with
       the architecture, and the model changed with it.

Failing tests
-------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Test
     - Reason
   * - ``dir_iss_implicit_mxr``
     - With sstatus.MXR set, the cluster refuses the implicit read of a first-stage page table
       through an execute-only G-stage leaf, where the specification and the model allow it (see
       the MXR row of `Simulator cross-check differences`_).
