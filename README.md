# Zaragoza-TLB

Zaragoza-TLB is a two-stage address-translation subsystem for a cluster of one to eight RISC-V
cores with the H extension. Each core has its own translation slice in its own power domain. An
always-on region joins the slices through a shootdown hub with a sleep queue for each core, runs
each core's power handshake, guards each slice's AXI4 read port and sequences each slice's reset.

```
        slice c (core c's power domain)                               always-on region
 +---------------------------------------------------------+    +--------------------------+
 |  LSU x3 --> zt_dtlb --+                                  |    |  zt_hub <------- APB4     |
 |                       +--> zt_l2tlb --> zt_ptw --AR/R----+--->|  zt_axi_guard ---> AXI4   |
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
- Page-table walker with 2 to 8 concurrent walks sharing one AXI4 read master: Sv39 and Sv48,
  Sv39x4 and Sv48x4 G-stage walks, and nested walks. Every read is checked on the PMP/PMA port.
  Faults are classified with a reason code and the GPA. Walk caches in flops (64 first-stage
  non-leaf entries, 32 G-stage non-leaf entries and a 128-entry G-stage leaf TLB) skip most reads.
- Instruction-set simulator cross-check of the reference model's walks and faults in Spike with
  the H extension (make iss, in CI).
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
- Always-on counter bank for each core with fourteen 48-bit event counters and the prefetcher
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

The identification register reads 0x5A54_0101 (major 1, minor 1), the minor version that adds
64 KiB pages to release 1.0 (0x5A54_0100). This version has every feature listed above, and no
data corruption or hang is known in it, but it is not a release: its layout misses hold at the
fast corner (`make pnr`). The targets and checks it does not meet are listed in
doc/known_issues.rst with their best figures and reasons. The main ones are the 320 MHz clock
after synthesis of the full-size design (`make synth`), the layout's hold at the fast corner, the
40-cycle broadcast while walks that the fence covers are in flight, and the equivalence proof of
the routed netlist (`make pnr-equiv`).
The measured results below give the CI time.

## Measured results

| Target | Requirement | Measured | Make target (test) |
|---|---|---|---|
| DTLB hits per cycle per core | 3, no bubble | 3.00, and 3.00 on 64 KiB pages | make test (dtlb_hit_rate, dtlb_three_hits, dir_napot_hits) |
| Single-address broadcast to sync done, four cores awake | 40 cycles | SFENCE.VMA 21, HFENCE.VVMA 21, HFENCE.GVMA 18 | make test (bcast_latency) |
| The same with walks of the fenced ASID in flight on every other core | 40 cycles | SFENCE.VMA 21, HFENCE.VVMA 21 | make test (bcast_walks_latency) |
| HFENCE.GVMA with guest walks of its VMID in flight, which waits for protected walks | 40 cycles | not met: 816 (doc/known_issues.rst) | make test (bcast_walks_latency) |
| SFENCE.VMA with walks of the fenced ASID in the fenced page's own 2 MiB region on three cores, which waits for protected walks | 40 cycles | not met: 116 at worst, 6 of 32 broadcasts over 40 (doc/known_issues.rst) | make test (bcast_protected_latency) |
| Longest miss answer under fences of every kind 20 to 100 cycles apart, cold nested walks | three walks and the fences between them | 2,831 cycles with 13 fences, against a bound of 4,860 plus 552 a fence | make test (fence_storm_1 to fence_storm_3) |
| Full sleep queue replay (16 fences), RUN at the power port to the first lookup | 64 cycles | 29 | make test (replay_latency) |
| The same at queue depth 4 (8 cores) and 32 (2 cores) | none set | 17 and 45 | make test (replay_latency_large, replay_latency_pair) |
| Demand walks per 100 cycles per slice, warm walk caches | 8 | 8.26 on the slowest of four slices, 1.53 to 1.60 reads per walk | make test (walk_throughput) |
| The same over 64 KiB G-stage pages in place of 2 MiB ones | none set (a figure beside the target) | 4.48 on the slowest slice, 3.16 to 3.36 reads per walk, because 256 MiB of random guest pages lie far beyond the 8 MiB that the G-stage leaf TLB covers at this page size | make test (walk_throughput_napot) |
| Prefetch cut of demand walks, page-stride stream | at least 50% | 90% on every core | make test (pref_stride) |
| Prefetch cost in demand walk throughput, random stream | at most 5% | none (8.33 to 8.46 walks per 100 cycles off, 8.50 to 8.71 on) | make test (pref_random_rate) |
| Cycles added by the walker to each read | at most 7 | 7 | make test (ptw_latency) |
| L2 hit latency at one lookup a cycle | 4 cycles | 4 | make test (hit_latency) |
| Line coverage of the RTL in rtl/ and rtl/lib/, checkers and macro models left out | 90% | 99.3% (2,834 of 2,853 lines) | make coverage |
| Branch coverage of the same RTL | 90% | 98.2% (1,021 of 1,040 arms) | make coverage |
| Cover points of the test plan | every bin hit | 201 of 211 bins, the 10 others listed in doc/known_issues.rst | make coverage |
| CI run time (.ci/run on a clean clone, 8 cores) | half an hour | not met: 2,042 s (386 checks passed, 0 failed), with 2.5 GB left in build/ at its end | .ci/run |
| Clock of slices and hub, ASAP7 slow corner, after synthesis | 320 MHz | not met at any of three draws: worst slack -10.8 ps (draw 0, total -646.0 ps, 1,525,967 cells, area 304,519 µm², 106 failing endpoints in the walker's first-stage walk-cache match registers from the context registers), -200.1 ps (draw 1) and -204.5 ps (draw 2), both worst in the DTLB response register from the miss queue's staged slot | make synth (SYNTH_SEED=0, 1 and 2) |
| The same for the largest parameter set (8 cores, 64 DTLB entries, 8 contexts, depth 32) | 320 MHz | not run on this RTL. On the RTL before 64 KiB pages: not met, worst slack -100.4 ps (3,216,493 cells), most failing endpoints in the 64-entry L1 arrays' replacement, which now chooses its slot a cycle ahead | make synth-large |
| Layout of the small build (1 core, 16 DTLB entries, 2 contexts, depth 4) at 320 MHz, slow and fast corners | no negative setup or hold slack, every net routed, no router DRC violation | not met: hold at BC (doc/known_issues.rst). Worst setup slack +634.2 ps (WC) and +1,363.5 ps (BC), worst hold slack +42.1 ps (WC) and -50.7 ps (BC, total -8,132.9 ps, on output ports), 392,821 signal nets all routed, 0 router DRC violations. 390,542 cells and 12 macros, 71,774.2 um2, 42.9% of the core | make pnr (pnr-layout, pnr-report) |
| Hold buffers of the layout | none set | 13,794 in the routed netlist: 9,137 at the clock tree (834 failing ends, worst -185.6 ps) and 4,657 after global routing (181 ends, worst -25.9 ps). The layout before the port clock took about 20,000 at the clock tree (4,157 failing ends, worst -480 ps) | make pnr (pnr-layout) |
| Run time of the layout | none | 5,954 s on 4 threads of a machine shared by 8 workers (load 17 to 28), from start to end in one run, with a peak of 5.65 GB in detailed routing. Synthesis of the small build took about 100 s | make pnr (pnr-layout) |
| Synthesized small build leaves reset from X | every control output known | on the flat netlist before the units were kept (not run since): all 19 control outputs known in each of the 200 cycles after reset | make pnr-reset-x |
| One cluster test on the synthesized netlist | passes | on the flat netlist before the units were kept (not run since): pwr_drain (seed 23) passes in 7,151 cycles, as on the RTL | make pnr-netlist-test |
| Routed netlist equal to the RTL | proved | not proved: the layout added ports to the units, so no unit of the routed netlist could be checked. On the synthesized netlist 12 of 13 modules are proved (see Layout and doc/known_issues.rst) | make pnr-equiv |
| Replay ordering and the walk-kill rule, two cores, queue depth 4 | SymbiYosys proofs | proved without a bound by k-induction at depth 3 (replay 6 s, walk_kill 45 s) | make formal (formal-replay, formal-walk_kill) |

## Running

You need Verilator 5.052, slang, make and python3, the synthesis tool named in
tools/README.rst for `make elab` and `make synth`, SymbiYosys with Yosys's `read_slang` for
`make formal`, and the simulator named there for `make four-state`. `make iss` also needs the Debian packages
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

## Layout

`make pnr` lays out the small build (1 core, 16 DTLB entries, 2 walker contexts, queue depth 4)
on ASAP7 with OpenROAD-flow-scripts, from the settings in syn/config.mk and the constraints in
syn/zt_cluster.sdc. The full-size design has about 1.5 million cells, and even the small build has
319,106 after synthesis, far more than the 40,000 above which the requirements allow a reduced
build. The small build was chosen over a unit-by-unit layout because it still holds every unit,
the always-on region and all twelve L2 macros (eight of 256 x 128 bits and four of 64 x 256), so
the paths between units and into the macros are timed as they are in the product. The L2 arrays
do not change with these parameters. The flow needs `FLOW_HOME` set to the OpenROAD-flow-scripts
folder and writes everything to build/pnr/.

The units stay modules through synthesis and layout: `zt_slice`, `zt_dtlb`, `zt_itlb`, `zt_l2tlb`,
`zt_ptw`, `zt_fence`, `zt_pref`, `zt_hub`, `zt_axi_guard`, `zt_perf`, `zt_pwr` and `zt_slice_rst`
(`SYNTH_KEEP_MODULES` in syn/config.mk). Each keeps the ports of its text and is built with the
timing of the whole design, and the layout adds no ports to them, so the routed netlist can be
proved one unit at a time.

The port delays in syn/zt_cluster.sdc count from a virtual clock `clk_port` with a source latency
of 500 ps, the insertion delay of the block's own clock tree, because the flops outside that
drive and read the ports sit on the same tree. Before the tree is built the clock `clk` has the
same figure as its ideal latency, so synthesis and placement time the ports as from the clock
itself, and after it the port paths need no hold buffers for the tree's delay.

The target runs these steps in order and stops at the first failure:

1. Synthesis of the small build at the slow corner.
2. Place and route at the slow and fast corners (WC and BC). Recovery and removal checks are off
   before placement (syn/data_pins_only.tcl), because the reset nets are only buffered there.
3. syn/check_layout.py reads the flow's reports and fails on a missing report or section, an
   unparsed line, an unrouted net, a router DRC violation or a negative setup or hold slack at
   either corner. The figures it reads come from syn/corner_report.tcl.
4. The equivalence check of the routed netlist against the RTL, one module at a time. Each unit
   is proved against its own RTL at the parameters that the cluster passes down to it, with the
   other units and the L2 macros compared at their pins, and the top's own logic is proved last
   with every unit as a box. Only a proof of every module passes, and no answer or a time-out
   fails (results below).
5. dv/gate/tb_reset_x.sv on the synthesized netlist in the four-state simulator. Every register
   starts unknown and every input but the clock is unknown during reset. After reset the
   testbench reads the 19 control outputs it lists (ready, valid, done, accept, deny, PREADY and
   PSLVERR) for 200 cycles and fails on any unknown bit.
6. The cluster test `pwr_drain` (seed 23) on the synthesized netlist in the same simulator.

The table gives the equivalence results by module. The synthesized netlist is that of the layout
run (`make pnr-equiv EQUIV_NETLIST=build/synth-small/zt_cluster.v`, each module on 2 threads of
the loaded machine). The routed netlist of that run could not be checked, because the layout added
ports to every unit, so that each module's ports differ from its text. The layout now keeps them
(tools/README.rst), as a netlist written after its floorplan step shows, but no layout has been
routed with that setting, and the floorplan step still removes the drivers of unit outputs that
nothing reads, which the check refuses (doc/known_issues.rst).

| Module | Synthesized netlist | Time (s) |
|---|---|---|
| zt_fence | proved | 27 |
| zt_axi_guard | proved | 18 |
| zt_pwr | proved | 18 |
| zt_perf | proved | 36 |
| zt_pref | proved | 20 |
| zt_hub | proved | 15 |
| zt_dtlb | proved | 294 |
| zt_itlb | proved | 240 |
| zt_slice (units as boxes) | proved | 14 |
| zt_slice_rst | proved without the pulse guard on clears | 13 |
| zt_cluster (units as boxes) | proved without the pulse guard on clears | 20 |
| zt_ptw | no answer at 1,200 s, and again at 1,800 s with hints | 1,200 and 1,800 |
| zt_l2tlb | no answer at 1,800 s, proved at the second attempt | 1,800 and 2,738 |

The tools behind each step and their versions are in tools/README.rst.
