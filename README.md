# Zaragoza-TLB

Zaragoza-TLB is a two-stage address-translation subsystem for a cluster of one to eight RISC-V
cores with the H extension. Each core has its own translation slice in its own power domain. An
always-on region joins the slices through a shootdown hub with a sleep queue for each core, runs
each core's power handshake, guards each slice's AXI master and sequences each slice's reset.

```
        slice c (core c's power domain)                               always-on region
 +---------------------------------------------------------+    +--------------------------+
 |  LSU x3 --> zt_dtlb --+                                  |    |  zt_hub <------- APB4     |
 |                       +--> zt_l2tlb --> zt_ptw --AXI-----+--->|  zt_axi_guard ---> AXI5   |
 |  IFU -----> zt_itlb --+                      +---PMP-----+--->|  ----------------> PMP    |
 |                                                          |    |                          |
 |  fences --> zt_fence <---- broadcast, delivery, ack -----+--->|  zt_slice_rst <-- resets  |
 |             zt_pref (stride prefetch into zt_l2tlb) <----+----|  zt_perf (counters)       |
 |                      <---- drain, wake / status ---------+--->|  zt_pwr <-- power ctrl    |
 +---------------------------------------------------------+    +--------------------------+
```

## Features

- L1 DTLB with 16 to 64 fully associative entries (48 by default) and three lookup ports, and an
  L1 ITLB with 32 entries and a next-page hint. Both answer in the next cycle, hold 4 KiB,
  64 KiB, 2 MiB, 1 GiB and 512 GiB pages, and keep their entries in retention flops.
- 64 KiB pages (Svnapot) in both stages, always enabled, with every reserved use of the N bit
  reported as a reserved-bits fault.
- L2 TLB of 2,048 4 KiB entries (8 ways) and 256 superpage entries (4 ways: two for 2 MiB pages,
  one for 64 KiB pages and one for 1 GiB pages) in SRAM macros, with a four-cycle pipelined hit,
  sixteen merging MSHRs and out-of-order walk answers.
- Page-table walker with 2 to 8 concurrent walks sharing one AXI master: Sv39 and Sv48,
  Sv39x4 and Sv48x4 G-stage walks, and nested walks. Every read and every A/D update is checked on
  the PMP/PMA port.
  Faults are classified with a reason code and the GPA. Walk caches in flops (64 first-stage
  non-leaf entries, 32 G-stage non-leaf entries and a 128-entry G-stage leaf TLB) skip most reads.
- Hardware update of A and D (Svadu) in both stages, turned on by menvcfg.ADUE and
  henvcfg.ADUE. The walker sets the bits with an AXI5 AtomicCompare of the PTE on its own master
  after a PMP/PMA write check. A compare mismatch reads the PTE again, and a failed update faults
  only the accesses that needed it. Speculative stores set A only and are answered retry once
  non-speculative when they need D. With both bits clear the cluster follows Svade as before.
- Instruction-set simulator cross-check of the reference model's walks and faults in Spike with
  the H extension, and with Svadu over tables with A and D clear (make iss, in CI).
- SFENCE.VMA, HFENCE.VVMA and HFENCE.GVMA with every operand filter, local or broadcast. Walks,
  misses and fills that a fence covers never fill a TLB after the fence is done.
- Shootdown hub that serializes broadcasts in one global order and returns one sync done to the
  issuer, with APB4 identification, status and error registers (sw/zt_regs.h).
- Per-core power agent with a four-phase RUN, RET and OFF handshake that drains the slice before
  it accepts sleep and decides on the slice's closed and wake reports, each tagged with the
  request it answers. A drain releases the slice's prefetch MSHRs and kills their walks. Broadcasts for a sleeping core wait in its sleep queue (4 to 32 fences, 16 by
  default, collapsing to a flush-all marker on overflow) and are replayed at one a cycle before
  its first lookup after waking.
- Per-slice reset sequencing that closes the core's ports at once, clamps the slice's outputs and
  freezes retention writes before the slice reset asserts.
- Stride prefetcher in each slice with eight streams, fence cancellation and four throttle levels
  chosen from prefetch accuracy and walker occupancy. It fills only the L2 TLB.
- Always-on counter bank for each core with sixteen 48-bit event counters (atomics and compare mismatches among them) and the prefetcher
  settings, on the APB4 port.

## Documents

| Document | Content |
|---|---|
| doc/interface.rst | ports, registers, translation and fence rules, reset behaviour |
| doc/design_review.rst | review findings, their fixes and the tests that cover them |
| doc/known_issues.rst | rules and targets not met, failing tests, checks not run |
| dv/README.rst | test lists, how to run one test and how coverage is collected |
| tools/README.rst | the tools behind each make target and their versions |

## Release

The identification register reads 0x5A54_0102 (major 1, minor 2), the minor version that adds
hardware A/D update to 0x5A54_0101 (64 KiB pages), which added to release 1.0 (0x5A54_0100). This
version has every feature listed above, and no data corruption or hang is known in it, but it is
not a release. The 320 MHz clock after synthesis is met at all three draws (`make synth`), and
the largest set has no synthesis figure with the port delays. The layout of the small build meets
every criterion at both corners and its routed netlist is proved equal to the RTL (`make pnr`).
The missing figure of the largest set and the other targets and checks that the block does not
meet are listed in doc/known_issues.rst with their best figures and reasons, among them the
40-cycle broadcast while walks that the fence covers are in flight.

## Measured results

| Target | Requirement | Measured | Make target (test) |
|---|---|---|---|
| DTLB hits per cycle per core | 3, no bubble | 3.00, and 3.00 on 64 KiB pages | make test (dtlb_hit_rate, dtlb_three_hits, dir_napot_hits) |
| Single-address broadcast to sync done, four cores awake | 40 cycles | SFENCE.VMA 21, HFENCE.VVMA 21, HFENCE.GVMA 18 | make test (bcast_latency) |
| The same with walks of the fenced ASID in flight on every core, in regions that the fence does not cover | 40 cycles | SFENCE.VMA 22, HFENCE.VVMA 22 | make test (bcast_walks_latency) |
| HFENCE.GVMA with guest walks of its VMID in flight, which waits for protected walks | 40 cycles | not met. Bound for any workload: 40 cycles plus the rest of one protected walk (Zaragoza-TLB interface, Forward progress), 1,178 cycles for a 24-read walk with A and D set at the 40-cycle memory and more with atomics or a second pass. bcast_walks_latency measured 277 at worst of its 24 broadcasts, with two nested Sv48 over Sv48x4 walks of fresh pages over 4 KiB G-stage pages open on every core and the walk caches not emptied (Known issues) | make test (bcast_walks_latency) |
| SFENCE.VMA with walks of the fenced ASID in the fenced page's own 2 MiB region on three cores, which waits for protected walks | 40 cycles | not met. Bound for any workload as in the row above. bcast_protected_latency measured 140 at worst of its 32 broadcasts, 6 of them over 40, with two cold V=0 Sv48 walks (four reads) open on each of cores 1 to 3. That is the worst of one run, not of the workload (Known issues) | make test (bcast_protected_latency) |
| Longest miss answer under fences of every kind 20 to 100 cycles apart, cold nested walks | three walks and the fences between them | 2,419 cycles with 15 fences, against a bound of 4,860 plus 552 a fence | make test (fence_storm_1 to fence_storm_3) |
| Full sleep queue replay (16 fences), RUN at the power port to the first lookup | 64 cycles | 31 | make test (replay_latency) |
| The same at queue depth 4 (8 cores) and 32 (2 cores) | none set | 19 and 47 | make test (replay_latency_large, replay_latency_pair) |
| Demand walks per 100 cycles per slice, warm walk caches, A and D set | 8 | 8.28 on the slowest of four slices, 1.55 to 1.59 reads per walk | make test (walk_throughput) |
| The same with every A and D bit clear and ADUE on in both stages | none set (a figure beside the target) | 4.73 on the slowest slice (4.73 to 4.78), 1.68 to 1.74 reads per walk, 1,732 atomics | make test (walk_throughput_adue) |
| Worst nested Sv48 over Sv48x4 walk with every A and D bit clear | at most 24 reads and 7 atomics | 24 reads and 7 atomics | make test (dir_svadu_worst, ptw_ad_worst) |
| The same over 64 KiB G-stage pages in place of 2 MiB ones | none set (a figure beside the target) | 4.48 on the slowest slice, 3.16 to 3.36 reads per walk, because 256 MiB of random guest pages lie far beyond the 8 MiB that the G-stage leaf TLB covers at this page size | make test (walk_throughput_napot) |
| Prefetch cut of demand walks, page-stride stream | at least 50% | 90% on every core | make test (pref_stride) |
| Prefetch cost in demand walk throughput, random stream | at most 5% | none (8.20 to 8.41 walks per 100 cycles off, 8.41 to 8.55 on) | make test (pref_random_rate) |
| Cycles added by the walker to each read | at most 7 | 7 | make test (ptw_latency) |
| L2 hit latency at one lookup a cycle | 4 cycles | 4 | make test (hit_latency) |
| Line coverage of the RTL in rtl/ and rtl/lib/, checkers and macro models left out | 90% | 99.4% (3,381 of 3,402 lines) | make coverage |
| Branch coverage of the same RTL | 90% | 98.5% (1,247 of 1,266 arms) | make coverage |
| Cover points of the test plan | every bin hit | 245 of 245 bins, the 34 of the five covergroups of hardware A/D update among them | make coverage |
| CI run time (.ci/run on a clean clone, 8 cores) | half an hour | met in the one passing run of the RTL handed over, alone on the machine: 1,681 s, 551 checks passed and none failed, 10,372 processor-seconds. Not run held to two cores. Largest checks by processor time: tests 6,516 s, planted faults 3,272 s, walk_reach 299 s, lint of the largest set 89 s, walk_kill 67 s, lint of the default set 33 s, l2_mark 33 s | .ci/run |
| Clock of slices and hub, ASAP7 slow corner, after synthesis | 320 MHz | met at all three draws of the RTL handed over, with the port delays applied: +102.9 ps at draw 0, +107.8 ps at draw 1 and +13.2 ps at draw 2 (the walker's context registers), no negative total. 1,739,689 to 1,742,418 cells, 333,546.7 to 333,805.5 µm² | make synth (SYNTH_SEED=0, 1 and 2) |
| The same for the largest parameter set (8 cores, 64 DTLB entries, 8 contexts, depth 32) | 320 MHz | no figure with the port delays: not run on this RTL, and the runs on earlier RTL were stopped before their end (doc/known_issues.rst) | make synth-large |
| Layout of the small build (1 core, 16 DTLB entries, 2 contexts, depth 4) at 320 MHz, slow and fast corners | no negative setup or hold slack, every net routed, no router DRC violation | met on the RTL handed over: worst setup slack +541.4 ps (WC) and +1,511.7 ps (BC), worst hold slack +34.4 ps (WC) and +8.9 ps (BC), no negative total, 403,937 signal nets all routed, 0 router DRC violations, 405,713 cells and 12 macros, 75,273 µm², 42.1% of the core | make pnr (pnr-layout, pnr-report) |
| Hold buffers of the layout | none set | 2,325 inserted: 1 in the floorplan step, 624 at the clock tree and 1,700 after global routing, each repair aiming at a 15 ps margin | make pnr (pnr-layout) |
| Run time of the layout | none | 1,396 s on 4 threads, beside a clean-clone CI run. Synthesis of the small build (357,120 cells) takes about a minute | make pnr (pnr-layout) |
| Synthesized small build leaves reset from X | every control output known | on the RTL handed over, with the units kept: all 22 control outputs known in each of the 200 cycles after reset | make pnr-reset-x |
| One cluster test on the synthesized netlist | passes | on the same netlist: pwr_drain (seed 23) passes in 7,253 cycles | make pnr-netlist-test |
| Routed netlist equal to the RTL | proved | proved: all 23 modules of the routed netlist of the RTL handed over, with the checker's guard against pulses on clocks and clears on in every one (see Layout). The L2 TLB took the longest proof, 55 s | make pnr-equiv |
| Replay ordering and the walk-kill rule, two cores, queue depth 4 | SymbiYosys proofs | proved without a bound by k-induction at depth 3 (replay 3 s and walk_kill 559 s in the last CI run, beside the other checks) | make formal (formal-replay, formal-walk_kill) |

## Running

You need Verilator 5.052, slang, make and python3, the synthesis tool named in
tools/README.rst for `make elab` and `make synth`, SymbiYosys with Yosys's `read_slang` and the
yices and Bitwuzla solvers for `make formal`, and the simulator named there for `make four-state`. `make iss` also needs the Debian packages
gcc-riscv64-unknown-elf and device-tree-compiler, and installs Spike from the Python package
`spike` on first use (dv/README.rst).

| Command | What it does |
|---|---|
| `make ci` | lint, every test, the elaboration check, the planted faults, the simulator cross-check, the coverage check, the proofs and the four-state run; the test command of CI (.ci/run) |
| `make lint` | Verilator -Wall and slang on the default, smallest and largest parameter sets |
| `make test` | every test in the dv/ test lists; `make test TESTS=pattern` runs a subset |
| `make coverage` | runs every test and checks line and branch coverage of the RTL and the test plan's cover bins (dv/README.rst, Coverage) |
| `make coverage-report` | the same check on the last test run, without running the tests again |
| `make test-largest` | a short random run and a power-cycling run in the largest parameter set, from dv/tb/largest.list (outside CI, because its build is long) |
| `make elab` | reads the whole design and refuses latches, loops, undriven and multiply driven nets |
| `make mutants` | runs the planted-fault table dv/mutants/mutants.tsv |
| `make mutant-proof ID=<row>` | proves one planted fault equivalent in a formal miter of its module (dv/mutants/), which `make mutants` repeats for every row that names it |
| `make iss` | runs the reference model's walks and faults in the Spike instruction-set simulator with the H extension and compares loaded tags and trap records (in CI) |
| `make formal` | runs the SymbiYosys proofs of dv/formal/ (hub, replay ordering at queue depths 4 and 2, walk-kill rule, walk reach, L2 fill decision, the `nofill` marks of a fence start in the L2 and the L1 miss queues) at two cores (in CI, dv/README.rst) |
| `make four-state` | runs the cluster test pwr_queue in the four-state simulator with every checker bound (in CI, tools/README.rst) |
| `make model` | model-checks the hub, fence and sleep protocol (rumur, outside CI) |
| `make synth` | synthesizes the full-size cluster at 320 MHz and reports timing (outside CI) |
| `make synth-large` | the same for the largest parameter set: 8 cores, 64 DTLB entries, 8 walker contexts, queue depth 32 (outside CI) |
| `make pnr` | synthesizes, places and routes the small build, checks the layout reports, proves the routed netlist equal to the RTL and simulates the synthesized netlist (outside CI) |

`make test-largest` was run once with `JOBS=2` at the lowest scheduling priority, on a machine of
8 cores with a load average near 40. Both tests passed: random_largest (5,000 cycles of random
traffic, 14.2 s) and pwr_random_largest (5,000 cycles with random power cycling, 11.2 s). The build
took 3,292 s. On the same machine and load, and at normal priority, the default cluster build of
the same commit took about 2,330 s. Neither was timed on an idle machine.

`make ci` starts the two longest proofs (walk_kill and walk_reach) and the Verilator lint of the
largest set in a make of their own at normal priority, and runs every other check beside them at
nice 10 (`CI_NICE`). The walk-kill proof runs on Bitwuzla, which took a quarter of the processor
time of yices (dv/README.rst, Formal proofs). In the last clean-clone run of `.ci/run`, on 8 cores
with nothing else running, the whole run took 1,681 s, the test run 937 s, the planted-fault table
699 s, walk_reach 527 s, the Verilator lint of the largest set 321 s and walk_kill 274 s. Verilator's lint-only run goes through its whole optimization of the flattened
design, which sets the lint's length.

## Layout

`make pnr` lays out the small build (1 core, 16 DTLB entries, 2 walker contexts, queue depth 4)
on ASAP7 with OpenROAD-flow-scripts, from the settings in syn/config.mk and the constraints in
syn/zt_cluster.sdc. The full-size design has about 1.5 million cells, and even the small build has
about 330,000 after synthesis, far more than the 40,000 above which the requirements allow a
reduced build. The small build was chosen over a unit-by-unit layout because it still holds every
unit, the always-on region and all twelve L2 macros (eight of 256 x 128 bits and four of 64 x
256), so the paths between units and into the macros are timed as they are in the product. The
L2 arrays do not change with these parameters. The flow needs `FLOW_HOME` set to the
OpenROAD-flow-scripts folder and writes everything to build/pnr/. The figures in Measured results
come from full runs of `make synth` and `make pnr` with no ECO or metal-only change, and the tree
holds no ECO script or patch. They were run on the RTL one commit before the one handed over,
which differs from it only in where one expression of the walker's package breaks its lines.

These modules stay modules through synthesis and layout (`SYNTH_KEEP_MODULES` in syn/config.mk):

- the units `zt_slice`, `zt_dtlb`, `zt_itlb`, `zt_l2tlb`, `zt_ptw`, `zt_fence`, `zt_pref`,
  `zt_hub`, `zt_axi_guard`, `zt_perf`, `zt_pwr` and `zt_slice_rst`;
- the walker's parts `zt_ptw_step`, `zt_ptw_beat`, `zt_ptw_pte_decode`, `zt_wcache`,
  `zt_ptw_issue`, `zt_ptw_atomic` and `zt_ptw_ctx`;
- the reset synchronizer `zt_rst_sync`.

Each keeps the ports of its text and is built with the timing of the whole design. The layout
adds no ports to them and keeps the logic as synthesis built it (tools/README.rst), so the routed
netlist can be proved one module at a time. The walker is proved with its parts as boxes,
because as one module it gave the equivalence checker no answer. The reset synchronizer is a
module so that the resets it makes are compared at its pins, which keeps the checker's guard
against pulses on clocks and clears on for every module.

The port delays in syn/zt_cluster.sdc count from the clock as it reaches the last flop of the
always-on reset synchronizer (`-reference_pin`), because the flops outside that drive and read
the ports sit on the same clock tree. Before the tree is built the clock is ideal, so synthesis
and placement time the ports from the clock itself. After it the ports follow the tree at each
corner, which reached that flop at 491.7 ps at WC and 287.9 ps at BC in the layout of an
earlier RTL.

At these parameters some bits at the units' borders are read by no unit. All of them are fields
of structs that several units share, such as fence requests, walk contexts, L2 answers, the
prefetcher's training record and the AXI R beat. The flow's removal of dead logic and its
buffering would leave them without a source, so the floorplan hook (syn/floorplan.tcl) keeps the
net of each one. Where a bit has other loads, the hook gives the unread pin a buffer of its own, so
that hold repair can still reach the net. Its log lists them: 4,382 bits in the layout of the RTL
handed over, 4,085 of them on a buffer of their own and 297 nets kept whole, none of which feeds a
register.

The target runs these steps in order and stops at the first failure:

1. Synthesis of the small build at the slow corner.
2. Place and route at the slow and fast corners (WC and BC). Recovery and removal checks are off
   before placement (syn/data_pins_only.tcl), because the reset nets are only buffered there.
3. syn/check_layout.py reads the flow's reports. It fails on a missing report or section, an
   unparsed line, an unrouted net, a router DRC violation or a negative setup or hold slack at
   either corner. The figures it reads come from syn/corner_report.tcl.
4. The equivalence check of the routed netlist against the RTL, one module at a time. Each module
   is proved against its own RTL at the parameters that its parent passes down to it. The other
   kept modules and the L2 macros are compared at their pins, and the top's own logic is proved
   last with every unit as a box. A copy of a module that the layout changed in one place is
   proved against the same RTL. Only a proof of every module passes, and no answer or a time-out
   fails.
5. dv/gate/tb_reset_x.sv on the synthesized netlist in the four-state simulator. Every register
   starts unknown and every input but the clock is unknown during reset. After reset the
   testbench drives every input to its idle value (zero on every port), reads the 22 control
   outputs it lists (ready, valid, done, accept, deny, PREADY and PSLVERR) for 200 cycles and
   fails on any unknown bit.
6. The cluster test `pwr_drain` (seed 23) on the synthesized netlist in the same simulator.

On the RTL handed over every step passes. The table gives the equivalence results of step 4 by
module, two proofs at once, each on 4 threads, every one with the checker's guard against pulses on
clocks and clears on.

| Module | Result | Time (s) |
|---|---|---|
| zt_axi_guard | proved | 2 |
| zt_dtlb | proved | 10 |
| zt_fence | proved | 1 |
| zt_hub | proved | 1 |
| zt_itlb | proved | 7 |
| zt_l2tlb | proved | 480 |
| zt_perf | proved | 1 |
| zt_pref | proved | 1 |
| zt_ptw (parts as boxes) | proved | 2 |
| zt_ptw_atomic | proved | 1 |
| zt_ptw_beat | proved | 1 |
| zt_ptw_ctx | proved | 2 |
| zt_ptw_issue | proved | 1 |
| zt_ptw_pte_decode | proved | 0 |
| zt_ptw_step | proved | 2 |
| zt_pwr | proved | 1 |
| zt_rst_sync (u_hold_core) | proved | 1 |
| zt_rst_sync, copy for u_aon_rst_sync | proved | 0 |
| zt_rst_sync, copy for u_hold_ret | proved | 1 |
| zt_slice (units as boxes) | proved | 0 |
| zt_slice_rst | proved | 1 |
| zt_wcache | proved | 17 |
| zt_cluster (units as boxes) | proved | 5 |

The tools behind each step and their versions are in tools/README.rst.
