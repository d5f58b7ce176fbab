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
     - ``make synth`` misses 320 MHz at the slow corner. On the final RTL it gives a worst slack
       of -42.5 ps and a total of -820.1 ps (1,523,497 cells, area 301,789 µm²), with 54 failing
       endpoints, all in one core's walker context registers, on the path from the AXI read
       register through the PTE decode. Synthesis now builds at high effort. The same RTL at two
       other draws of the synthesis (``make synth SYNTH_SEED=1`` and ``SYNTH_SEED=2``) missed by
       -157.1 and -194.4 ps, again in the walker's contexts and also in the prefetcher's step
       adder and the DTLB miss queue. Main's RTL before the reset sequencer's changes, which do
       not touch those units, met the clock at high effort with +41.7 ps. So the design has no
       margin at this clock, and the figure of one run moves by about 150 ps with the draw and
       with small changes of the text. Registering the AXI read beat before the walker's
       decode would cut the failing path but adds a cycle to every walker read, against the 6
       cycles per read that the specification gives, and was not tried.
       At medium effort, the earlier default, the final RTL before those changes missed by
       -88.1 ps (251 endpoints in the prefetcher's step adder, the walker's walk-cache match
       registers from the PMP answer, the DTLB array and the DTLB miss queue). Earlier runs
       missed by -131.1 ps and -26.9 ps with other units failing.
       The prefetcher holds each stream's stepped next VPN in a register. A first run of the
       final prefetcher missed by -437.8 ps in the counter banks, from the APB write data through
       the increment of a counter load, and a byte-wise carry still missed by -367.3 ps. The load
       is now staged for the cycle after the write, and no counter bank path fails.
       Three attempts changed the RTL of the failing paths at medium effort without improving
       the worst slack by more than the spread between runs, and were not kept: the walker's
       answered read taking part in the AR arbitration before its PMP answer (-239.8 ps), the
       walk caches' bare key compares registered with the valid bits applied a cycle later,
       together with split key compares in the DTLB miss queue and an AND-OR step in the
       prefetcher (-101.5 ps), and that change with the L1 array's victim chosen after its slot
       search and the miss queue's event count formed for each allocation plan (-131.6 ps). The
       RTL has no path from the PMP answer into the walk caches, but the medium-effort netlists
       had one through gates shared with the contexts' next state.
       The runs are logged in ``tools/synth_timing_log.rst``.
       ``make synth-large`` (8 cores, 64 DTLB entries, 8 contexts, depth 32) misses by -100.4 ps
       on the final design at high effort, with a total of -38,185.3 ps (3,216,493 cells, area
       628,891 µm²) and 2,014 failing endpoints. Most lie in the 64-entry L1 arrays, from the
       replacement state into the entries (1,682 in the ITLB arrays, worst -39.9 ps, and 156 in
       the DTLB arrays, worst -44.2 ps). The worst runs in the prefetcher, from its last-written
       flag into the stream registers (136 endpoints), and 20 are in the walker's contexts from
       the AXI read register (-18.5 ps). Only draw 0 was run.
   * - Hold at the fast corner of the layout
     - ``make pnr`` ran once from start to end (5,954 s for the layout, peak 5.65 GB in detailed
       routing) and stopped at ``pnr-report``: every net is routed with no router DRC violation,
       setup is met at both corners and hold at WC (+42.1 ps), but hold misses at BC by -50.7 ps
       (total -8,132.9 ps), on output ports such as ``dtlb_lsu_ready[2]``. The port clock's
       latency of 500 ps is the tree's delay at WC (514 to 543 ps at the clock tree step),
       while at BC the tree reaches the registers in about 255 ps, so at BC the outputs must be
       held about 250 ps longer than the tree gives them. The hold repair had padded them to
       +44.2 ps at global routing, where the estimated tree at BC was longer than the extracted
       one after routing. A port clock latency that follows the tree at each corner, or a hold
       margin at the fast corner, would be needed. Neither was tried, because the constraint
       change made was the one fixed figure.
   * - Hold buffers after the port clock
     - The port clock cut the hold buffers at the clock tree from about 20,000 (4,157 failing
       ends, worst -480 ps) to 9,137 (834 ends, worst -185.6 ps). Global routing added 4,657
       more (181 ends, worst -25.9 ps, between registers), so the routed netlist holds 13,794.
   * - Routed netlist not proved equal to the RTL
     - ``make pnr-equiv`` proves each kept unit of the netlist against its own RTL and then the
       top with the units as boxes. On the synthesized netlist of the layout run, 12 of the 13
       modules are proved, on 2 threads of a machine loaded by other builds. ``zt_ptw`` could
       not be proved after two attempts: it gave no answer at 1,200 s, and again at 1,800 s with
       hints from a synthesis of the walker alone, with 1,244 bits of the walker's context
       registers undecided. Each run had about a quarter of a core's time, so a run on an idle
       machine may decide it. ``zt_l2tlb`` gave no answer at 1,800 s (11,880 compare points
       undecided, among them the macros' pins) and was proved at the second attempt in 2,738 s
       with a budget of 3,600 s, which is the default since. ``zt_slice_rst`` and
       ``zt_cluster`` are proved only with the checker's guard
       against pulses on clocks and clears turned off, because the last register of each reset
       synchronizer finds no partner of its own in the reference, so glitches on the resets
       that these modules build are not looked for. The routed netlist of the run was not
       checked at all: the layout added ports to every unit, because its setting to keep module
       ports had not reached it, and the checker refused each module (exit 3). The setting is
       now made in the floorplan step. On a netlist written after that step the units keep the
       ports of their text, but the flow's removal of dead logic takes the drivers of unit
       output bits that nothing reads (such as ``fence_ptw_probe[97]`` of ``zt_fence``), and
       the checker refuses an undriven net that it compares. On that netlist ``zt_slice_rst``,
       ``zt_pwr``, ``zt_perf`` and ``zt_pref`` are proved, and ``zt_fence``, ``zt_axi_guard``,
       ``zt_hub``, ``zt_slice`` and ``zt_cluster`` are refused for this reason (the walker, the
       L1 and L2 TLBs were not run there). ``make pnr-equiv`` therefore fails on a routed
       netlist until those bits keep their drivers or are left out of the comparison.
   * - Replay-ordering and walk-kill proofs bounded only
     - ``make formal`` proves without a bound the hub's sync done, broadcast hold and DR-4 rule,
       the L2's fill decision, the ``nofill`` marks that a fence start sets on the L2's pipeline
       slots, MSHRs and walk request, the L1 miss queues' fill rule, and the walker's reach
       (``walk_reach``) against its level and mode. Replay ordering is proved to depth 22 and
       the walk-kill rule in the walker to depth 12, at two cores, and nothing past those
       depths. At queue depth 4 the replay depth reaches a full queue but not its overflow. A
       run of the same proof at depth 28 (sby on a copy of ``dv/formal/replay.sby``) had not
       finished its 23rd step after 5 minutes, with step 22 at 141 s of solver time. Its cover
       task run to depth 32 on a copy reached the first overflow at cycle 23 and the replay of
       the flush-all marker after it at cycle 25, so a proof at queue depth 4 needs a depth of
       at least 25. A variant of the harness without slice resets reached the overflow only at
       cycle 29. The
       overflow is therefore proved only by ``replay_overflow`` at queue depth 2, below the
       range of ``SQ_DEPTH``, where depth 22 reaches an overflow, the replay of the flush-all
       marker and the wake after it. Unbounded runs of ``replay`` and ``walk_kill``
       with abc pdr had not finished after 30 and 15 minutes. The replay proofs take the power
       agents' state rules in place of their RTL, the hub proof models the slices, and the
       walker proofs narrow addresses and IDs and bound or free the walk-cache answers
       (dv/README.rst, Formal proofs). The mark proofs decide coverage with the design's own
       rule, give the L2 arrays free contents and leave out the L1 arrays. That the MSHR of an
       L2 fill stays valid and is not allocated again until the fill has passed L3 is not
       proved. A variant of ``l2_mark`` that asserts it, with the walker answering only walks
       that it has accepted and not answered, was undecided after 15 minutes of abc pdr.
   * - Broadcast within 40 cycles while covered walks are in flight
     - A single-address broadcast reaches sync done in 18 to 21 cycles with four cores awake
       (``bcast_latency``), and in 21 when the other cores walk in other regions
       (``bcast_walks_latency``). A fence that covers a protected walk waits for it (Zaragoza-TLB
       interface, Forward progress), so the 40-cycle target is missed while walks of the fenced
       context run in the fenced page's own region. ``bcast_protected_latency`` sends 32
       single-address SFENCE.VMA broadcasts from core 0 while cores 1 to 3 each keep two cold Sv48
       walks of the fenced ASID open in the fenced page's 2 MiB region. On those cores 60 fence
       starts killed at least one walk, and 6 of the 32 broadcasts took longer than 40 cycles, the
       worst 116 cycles from the fence port to ``fence_core_done`` (mean 31). Five more seeds run
       by hand gave a worst of 130 to 134 cycles. The test checks the bound of that section, 40
       cycles plus one walk, here 320 cycles for a 4-read walk at the 40-cycle memory. An
       HFENCE.GVMA with guest walks of its VMID in flight took 816 cycles in
       ``bcast_walks_latency``, because it covers every walk of the VMID whatever its address. The
       ports do not show which walk was protected, so a long wait is taken as one for a protected
       walk. Meeting 40 cycles here would need protected walks to be stopped and their misses
       answered later, which the forward-progress rule exists to avoid.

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
   * - Address fences empty the non-leaf walk caches of their context
     - An SFENCE.VMA or HFENCE.VVMA with an address invalidates every first-stage non-leaf entry
       of the contexts it covers, so fence-heavy code walks cold more often.
   * - Walker timing margin
     - The PMP/PMA answer only selects between prepared outcomes at the walker's context
       registers and AR request. At high effort the path from the AXI read register through the
       PTE decode into the context registers is the worst in every run of the final RTL, from
       -42.5 to -194.4 ps by the draw (see Clock of the full-size design). At medium effort the
       path from the PMP answer into the walk-cache match registers missed by up to -131.6 ps.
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
       The case, and that of a CORE_STATUS read queued behind a random APB read, is kept by a
       random seed (``pwr_random_small_run_waking``, ``pwr_random_small_apb_order`` and
       ``reset_cluster_pair_run_waking``) that fails when the case no longer occurs. The seeds
       that first raised them stopped doing so when the slice reset's entry grew by three cycles,
       and were drawn again: of 150 seeds of ``pwr_random`` on the small build, 3 raised the RUN
       case and 2 the queued read. A directed test would not depend on the timing.
   * - Random APB reads not compared
     - The random tests read random offsets of the register map and check only the transfer's
       handshake, not PRDATA or PSLVERR. Register values are compared by the ``regs_*`` and
       ``apb_regs`` tests and by the status reads of ``pwr_random``.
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
       line. The equivalence proofs of M018 and M038 date from before the walk match of fences
       and the DTLB event count changed both miss queues, and were not run again. By reading, neither
       change touches the faulty lines or what they drive, and the demand bit of the ITLB miss
       queue's demand flags is still read nowhere.
   * - CI run time close to its aim
     - ``.ci/run`` took 1,631 s on a clean clone on 8 cores, against the half-hour aim, and an
       earlier run 1,756 s. The four cluster testbench builds with coverage points take most of it
       (413 s for one core, 838 s for two, 1,015 s for four and 1,327 s for eight), because the
       design is flattened into each
       build and its generated code grows with the core count. The runner compiles small files in
       groups and through a compiler cache (Verification, Builds), and hierarchical Verilation,
       which would build a slice once, does not support the timing of the checkers' properties.
   * - Largest parameter set simulated outside CI only
     - The set with 8 cores, 64 DTLB entries, 8 walker contexts and a queue depth of 32 runs two
       tests of 5,000 cycles in ``make test-largest``, which is not part of CI because its build
       took 3,292 s on a loaded machine (see the README). CI simulates each of its values in another
       build (dv/README.rst, Parameter sets).
   * - Walk-cache unit tests look up held keys only
     - wcache_fence and wcache_flush look up only the keys that their model still holds, so an
       entry that kept hitting after a fence or a flush would pass them. A planted fault that let
       invalid G-stage leaf entries hit survived wcache_flush and was killed by ptw_fence_cache.
       The back-to-back fill in wcache_fill repeats a key that the cache already holds, so a
       compare that missed the entry written in the cycle before would pass it. Such a fault
       survived wcache_fill and was killed by ptw_random_kill, ptw_throughput and
       ptw_nested_random through the one-hit assertion of the walk caches. Both faults were
       planted in an RTL change for timing that was not kept (see Clock of the full-size
       design).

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

No listed test is failing. The ``rst_pulse_*`` tests (dv/tb/tests) first failed on a
``core_rst_n`` pulse 3 to 5 edges after an earlier reset ended, which the slice missed while it
left that reset. They pass since the reset sequencer holds such a pulse and runs the slice
reset again (Zaragoza-TLB interface, Resets; DR-23).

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
   * - Port close within the setup time of a clock edge
     - The power agent and the reset sequencer each take the port close through their own
       two-stage synchronizer, so either can see it one cycle late when ``core_rst_n`` falls just
       before an edge. In the worst case only the agent is late, and it can still send a wake
       pulse two cycles after the cycle of the close. The pulse is then in the slice's register
       two cycles before the freeze rises at the sixth edge after the close, which meets the slice
       checker's wake-after-freeze assertion with no cycle to spare. This holds by counting the
       cycles of the RTL. The testbenches drive ``core_rst_n`` between edges and the simulator
       does not model a late synchronizer, so that case is not simulated.
   * - Planted fault M050
     - Waived, because no throttle decision can differ. The prefetcher's feedback flag, set
       instead of cleared at the end of an interval, is read only by the level choice (and by its
       own next value). The reset, the enable bit and every interval end clear the flag together
       with both accuracy scores, and every accuracy report sets it. So whenever the correct flag
       is clear, no report has come since the scores were cleared and both scores are 0. With both
       scores at 0 a set flag gives the same level as a clear one: the low score is not below 0,
       so the level does not drop on accuracy, and the high score reaches 0, so the level rises as
       it does with no report. The scores, the occupancy count and the interval count do not
       depend on the flag. The nine tests of the prefetcher's unit testbench, pref_throttle and
       pref_throttle_c2 among them, pass with the fault planted (``scripts/mutants.py copy M050``
       and ``scripts/run_tests.py --rtl``), and the testbench compares the level with its model
       every cycle. No directed test was added, because none can fail. ``make equiv-mutant
       ID=M050`` ran to its end in 14 minutes within its 1,800 s budget and gave no answer (exit
       2), because the flag holds a different value in reachable states, so registers paired by
       name differ, and the equivalence job names no reset. It was not run again. It is not
       proved.
