===============================
Zaragoza-TLB interface
===============================

Zaragoza-TLB translates virtual addresses for one to eight RISC-V cores with the H extension.
Each core has its own translation slice (L1 DTLB and ITLB, L2 TLB, walker and fence unit) in its
own power domain, and the slices share an always-on region that holds the shootdown hub, one power
agent per core, the AXI guards and the APB4 register port. Everything runs on one clock, ``clk``.
This document specifies what you see at the ports and registers of ``zt_cluster``. All types are
packed structs and enums from ``zt_pkg``, and every per-core port is an array indexed by core.

Parameters
----------

.. list-table::
   :header-rows: 1
   :widths: 20 15 15 50

   * - Parameter
     - Default
     - Range
     - Meaning
   * - ``CORES``
     - 4
     - 1 to 8
     - cores, and slices
   * - ``DTLB_ENTRIES``
     - 48
     - 16 to 64
     - entries of each L1 DTLB
   * - ``WALK_CTX``
     - 8
     - 2 to 8
     - concurrent walks per slice, and AXI IDs in use
   * - ``SQ_DEPTH``
     - 16
     - 4 to 32
     - fences held in each core's sleep queue

A value outside its range stops elaboration with an error. The ITLB has 32 entries, the L2 TLB
2,048 entries of 4 KiB and 256 superpage entries, and the DTLB miss queue 8 entries. Physical
addresses have 56 bits, guest-physical addresses 50 bits, ASIDs 16 bits and VMIDs 14 bits.

Ports
-----

Every output is driven from a flop. A channel of the project's own types carries ``valid`` inside
its struct, and a transfer takes place in a cycle where ``valid`` and the matching ready signal are
both 1. Channels without a ready signal are never back-pressured.

.. list-table::
   :header-rows: 1
   :widths: 24 8 28 40

   * - Port
     - Dir
     - Type
     - Use
   * - ``clk``
     - in
     - logic
     - the only clock
   * - ``rst_n``
     - in
     - logic
     - cluster reset, active low
   * - ``core_rst_n``
     - in
     - logic [CORES-1:0]
     - slice reset, active low
   * - ``core_ret_rst_n``
     - in
     - logic [CORES-1:0]
     - retention reset of a slice, active low
   * - ``lsu_dtlb_req``
     - in
     - zt_lookup_req_t [CORES][3]
     - data lookups, ports 0 and 1 for loads, port 2 for stores and AMOs
   * - ``dtlb_lsu_ready``
     - out
     - logic [CORES][3]
     - lookup port ready
   * - ``dtlb_lsu_rsp``
     - out
     - zt_lookup_rsp_t [CORES][3]
     - lookup answers, one cycle after the request
   * - ``dtlb_lsu_miss_rsp``
     - out
     - zt_miss_rsp_t [CORES]
     - DTLB miss responses
   * - ``ifu_itlb_req``
     - in
     - zt_lookup_req_t [CORES]
     - instruction lookups
   * - ``itlb_ifu_ready``
     - out
     - logic [CORES]
     - lookup port ready
   * - ``itlb_ifu_rsp``
     - out
     - zt_lookup_rsp_t [CORES]
     - lookup answers
   * - ``itlb_ifu_miss_rsp``
     - out
     - zt_miss_rsp_t [CORES]
     - ITLB miss responses
   * - ``core_tlb_ctx``
     - in
     - zt_ctx_t [CORES]
     - translation CSRs of each core, sampled with every lookup
   * - ``core_fence_req``
     - in
     - zt_fence_req_t [CORES]
     - fence requests
   * - ``fence_core_ready``
     - out
     - logic [CORES]
     - fence port ready
   * - ``fence_core_done``
     - out
     - logic [CORES]
     - one-cycle pulse when the core's fence is complete
   * - ``ptw_mem_arvalid``, ``mem_ptw_arready``
     - out, in
     - logic [CORES]
     - AR handshake of the walker reads
   * - ``ptw_mem_ar``
     - out
     - zt_axi_ar_t [CORES]
     - AR payload
   * - ``mem_ptw_rvalid``, ``ptw_mem_rready``
     - in, out
     - logic [CORES]
     - R handshake of the walker reads and atomics
   * - ``mem_ptw_r``
     - in
     - zt_axi_r_t [CORES]
     - R payload
   * - ``ptw_mem_awvalid``, ``mem_ptw_awready``
     - out, in
     - logic [CORES]
     - AXI5 AW handshake of the walker's A/D updates
   * - ``ptw_mem_aw``
     - out
     - zt_axi_aw_t [CORES]
     - AW payload
   * - ``ptw_mem_wvalid``, ``mem_ptw_wready``
     - out, in
     - logic [CORES]
     - AXI5 W handshake
   * - ``ptw_mem_w``
     - out
     - zt_axi_w_t [CORES]
     - W payload
   * - ``mem_ptw_bvalid``, ``ptw_mem_bready``
     - in, out
     - logic [CORES]
     - AXI5 B handshake
   * - ``mem_ptw_b``
     - in
     - zt_axi_b_t [CORES]
     - B payload
   * - ``ptw_pmp_req``
     - out
     - zt_pmp_req_t [CORES]
     - PMP/PMA check of each walker read and each A/D update
   * - ``pmp_ptw_rsp``
     - in
     - zt_pmp_rsp_t [CORES]
     - check answer, one cycle after the request
   * - ``pctl_pwr_req``
     - in
     - zt_pwr_req_t [CORES]
     - power controller request
   * - ``pwr_pctl_rsp``
     - out
     - zt_pwr_rsp_t [CORES]
     - accept or deny
   * - ``apb_hub_req``
     - in
     - zt_apb_req_t
     - APB4 requester signals
   * - ``hub_apb_rsp``
     - out
     - zt_apb_rsp_t
     - APB4 completer signals

Port types
~~~~~~~~~~

The tables list the fields of each struct from the most significant to the least.

.. list-table:: zt_lookup_req_t
   :header-rows: 1
   :widths: 20 20 60

   * - Field
     - Type
     - Meaning
   * - ``valid``
     - logic
     - request present
   * - ``va``
     - logic [63:0]
     - virtual address (a guest VA when ``virt`` is 1)
   * - ``access``
     - zt_access_e
     - ``ACC_LOAD`` 0, ``ACC_STORE`` 1 (stores and AMOs), ``ACC_HLVX`` 2, ``ACC_FETCH`` 3 (ITLB only)
   * - ``virt``
     - logic
     - effective V bit of the access
   * - ``priv``
     - zt_priv_e
     - effective privilege, ``PRIV_U`` 0, ``PRIV_S`` 1, ``PRIV_M`` 3 (2 is reserved and never used)
   * - ``nonspec``
     - logic
     - the store will commit, on DTLB port 2 only

``access`` for the DTLB is load or HLVX on ports 0 and 1 and store on port 2, and for the ITLB it
is always ``ACC_FETCH``. An HLV or HSV instruction presents ``virt`` 1 and its effective privilege.
``nonspec`` is 0 for a store that the LSU may still cancel and 1 once the store is certain to
commit (see `Speculative stores`_). Loads, HLVX and fetches ignore it.

.. list-table:: zt_lookup_rsp_t
   :header-rows: 1
   :widths: 20 20 60

   * - Field
     - Type
     - Meaning
   * - ``valid``
     - logic
     - answer present
   * - ``kind``
     - zt_rsp_kind_e
     - ``RSP_HIT`` 0, ``RSP_FAULT`` 1, ``RSP_MISS`` 2, ``RSP_RETRY`` 3, ``RSP_NONSPEC`` 4
   * - ``pa``
     - logic [55:0]
     - physical address, for a hit
   * - ``pbmt``
     - logic [1:0]
     - effective PBMT, for a hit
   * - ``tag``
     - logic [2:0]
     - miss-queue entry to wait on, for a miss
   * - ``fault``
     - zt_fault_t
     - fault report, for a fault

.. list-table:: zt_miss_rsp_t
   :header-rows: 1
   :widths: 20 20 60

   * - Field
     - Type
     - Meaning
   * - ``valid``
     - logic
     - response present
   * - ``tag``
     - logic [2:0]
     - miss-queue entry answered
   * - ``ppn``
     - logic [43:0]
     - host PPN of the 4 KiB page that holds the missing VA, when ``fault.exc`` is ``EXC_NONE``
   * - ``pbmt``
     - logic [1:0]
     - effective PBMT
   * - ``fault``
     - zt_fault_t
     - fault report, ``exc`` is ``EXC_NONE`` for a translation
   * - ``nonspec``
     - logic
     - retry once non-speculative, with ``ppn``, ``pbmt`` and ``fault`` zero

.. list-table:: zt_fault_t
   :header-rows: 1
   :widths: 20 20 60

   * - Field
     - Type
     - Meaning
   * - ``exc``
     - zt_exc_e
     - ``EXC_NONE`` 0, ``EXC_PAGE`` 1, ``EXC_GUEST_PAGE`` 2, ``EXC_ACCESS`` 3
   * - ``reason``
     - zt_reason_e
     - reason code, see `Faults`_
   * - ``gpa``
     - logic [49:0]
     - guest-physical address of a guest-page fault, see `Fault order`_
   * - ``implicit``
     - logic
     - the guest-page fault happened on a VS-stage page-table read, or on the write of a VS leaf's
       A/D update

``zt_pkg`` turns ``exc`` and the access into the RISC-V exception cause with ``zt_cause``: 12, 13
and 15 for page faults, 20, 21 and 23 for guest-page faults, and 1, 5 and 7 for access faults, for a
fetch, a load (or HLVX) and a store respectively.

.. list-table:: zt_ctx_t
   :header-rows: 1
   :widths: 20 20 60

   * - Field
     - Type
     - Meaning
   * - ``satp``
     - zt_satp_t
     - ``mode`` [3:0], ``asid`` [15:0], ``ppn`` [43:0]
   * - ``vsatp``
     - zt_satp_t
     - same layout, for V=1
   * - ``hgatp``
     - zt_hgatp_t
     - ``mode`` [3:0], ``zero`` [1:0], ``vmid`` [13:0], ``ppn`` [43:0]
   * - ``sum``, ``mxr``
     - logic
     - sstatus.SUM and sstatus.MXR
   * - ``vsum``, ``vmxr``
     - logic
     - vsstatus.SUM and vsstatus.MXR
   * - ``menv_pbmte``
     - logic
     - menvcfg.PBMTE
   * - ``henv_pbmte``
     - logic
     - henvcfg.PBMTE
   * - ``menv_adue``
     - logic
     - menvcfg.ADUE
   * - ``henv_adue``
     - logic
     - henvcfg.ADUE

Modes use the CSR encodings: 0 is Bare, 8 is Sv39 (Sv39x4 in hgatp) and 9 is Sv48 (Sv48x4). You
must present no other value of ``mode``, and the ``zero`` field of ``hgatp`` must be 0.

.. list-table:: zt_fence_req_t and zt_fence_t
   :header-rows: 1
   :widths: 20 20 60

   * - Field
     - Type
     - Meaning
   * - ``valid``
     - logic
     - request present (zt_fence_req_t)
   * - ``fence.kind``
     - zt_fence_kind_e
     - ``FENCE_SFENCE_VMA`` 0, ``FENCE_HFENCE_VVMA`` 1, ``FENCE_HFENCE_GVMA`` 2, ``FENCE_FLUSH_ALL`` 3
   * - ``fence.has_addr``
     - logic
     - filter by address (rs1 is not x0)
   * - ``fence.addr``
     - logic [63:0]
     - a VA, or a guest-physical address for HFENCE.GVMA
   * - ``fence.has_asid``
     - logic
     - filter by ASID (rs2 is not x0 for SFENCE.VMA and HFENCE.VVMA)
   * - ``fence.asid``
     - logic [15:0]
     - ASID
   * - ``fence.has_vmid``
     - logic
     - filter by VMID (rs2 is not x0 for HFENCE.GVMA)
   * - ``fence.vmid``
     - logic [13:0]
     - VMID, also the guest of an HFENCE.VVMA
   * - ``fence.broadcast``
     - logic
     - broadcast form, executed by every core through the hub
   * - ``fence.replay``
     - logic
     - used inside the cluster, the core must drive 0

.. list-table:: zt_axi_ar_t and zt_axi_r_t
   :header-rows: 1
   :widths: 20 20 60

   * - Field
     - Type
     - Meaning
   * - ``ar.id``
     - logic [2:0]
     - ARID, the walker context
   * - ``ar.addr``
     - logic [55:0]
     - ARADDR, 8-byte aligned
   * - ``ar.len``
     - logic [7:0]
     - ARLEN, always 0
   * - ``ar.size``
     - logic [2:0]
     - ARSIZE, always 3 (8 bytes)
   * - ``ar.burst``
     - logic [1:0]
     - ARBURST
   * - ``ar.prot``
     - logic [2:0]
     - ARPROT
   * - ``r.id``
     - logic [2:0]
     - RID
   * - ``r.data``
     - logic [63:0]
     - RDATA, the PTE
   * - ``r.resp``
     - logic [1:0]
     - RRESP, OKAY 0, EXOKAY 1, SLVERR 2, DECERR 3
   * - ``r.last``
     - logic
     - RLAST, 1 on every beat

.. list-table:: zt_axi_aw_t, zt_axi_w_t and zt_axi_b_t
   :header-rows: 1
   :widths: 20 20 60

   * - Field
     - Type
     - Meaning
   * - ``aw.id``
     - logic [2:0]
     - AWID, the walker context
   * - ``aw.addr``
     - logic [55:0]
     - AWADDR, the address of the PTE, 8-byte aligned
   * - ``aw.len``
     - logic [7:0]
     - AWLEN, always 1 (two beats)
   * - ``aw.size``
     - logic [2:0]
     - AWSIZE, always 3 (8 bytes a beat)
   * - ``aw.burst``
     - logic [1:0]
     - AWBURST, INCR (01) when AWADDR bit 3 is 0 and WRAP (10) when it is 1
   * - ``aw.prot``
     - logic [2:0]
     - AWPROT, always 001
   * - ``aw.atop``
     - logic [5:0]
     - AWATOP, always AtomicCompare (110001, ``AXI_ATOP_COMPARE``)
   * - ``w.data``
     - logic [63:0]
     - WDATA, the compare value on the first beat and the swap value on the second
   * - ``w.strb``
     - logic [7:0]
     - WSTRB, always all ones
   * - ``w.last``
     - logic
     - WLAST, 1 on the second beat only
   * - ``b.id``
     - logic [2:0]
     - BID
   * - ``b.resp``
     - logic [1:0]
     - BRESP, encoded as RRESP

.. list-table:: Other port types
   :header-rows: 1
   :widths: 20 25 55

   * - Type
     - Fields
     - Meaning
   * - zt_pmp_req_t
     - ``valid``, ``addr`` [55:0], ``write``
     - an access of 8 bytes at ``addr`` to be checked, a walker read with ``write`` 0 or an A/D
       update with ``write`` 1
   * - zt_pmp_rsp_t
     - ``valid``, ``allow``
     - ``allow`` 1 lets the read or the update go out
   * - zt_pwr_req_t
     - ``req``, ``state`` (zt_pwr_state_e)
     - four-phase request for ``PWR_RUN`` 0, ``PWR_RET`` 1 or ``PWR_OFF`` 2
   * - zt_pwr_rsp_t
     - ``accept``, ``deny``
     - answer to the request
   * - zt_apb_req_t
     - ``psel``, ``penable``, ``pwrite``, ``paddr`` [15:0], ``pwdata`` [31:0], ``pstrb`` [3:0],
       ``pprot`` [2:0]
     - APB4 requester signals
   * - zt_apb_rsp_t
     - ``prdata`` [31:0], ``pready``, ``pslverr``
     - APB4 completer signals

Port timing
-----------

Lookups
~~~~~~~

A lookup is taken in a cycle where ``req.valid`` and ready are both 1, and it is answered exactly
one cycle later on the response port with ``valid`` 1 and one of five kinds.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Kind
     - Meaning
   * - ``RSP_HIT``
     - ``pa`` holds the full physical address and ``pbmt`` the effective PBMT.
   * - ``RSP_FAULT``
     - ``fault`` holds the exception and reason. The core takes the trap.
   * - ``RSP_MISS``
     - ``tag`` names a miss-queue entry. The access waits for the miss response with that tag.
   * - ``RSP_RETRY``
     - No miss-queue entry was free. You must present the lookup again later. An entry is free
       again from the cycle after its miss response.
   * - ``RSP_NONSPEC``
     - A speculative store needs D set (see `Speculative stores`_). You must present it again with
       ``nonspec`` 1 once it is certain to commit.

The ports stay ready in normal operation. Ready is low while the slice is in reset, and whenever the
core is not AWAKE (see `Power states`_), which includes the wake after a reset and the replay of the
sleep queue. The three DTLB ports are looked up in the same cycle and do not depend on each other.
Hits update the pseudo-LRU state in port order. When a fetch hits in the last 64 bytes of its page,
the ITLB may also ask the L2 for the next page. That page starts at the base of the hit entry's page
plus the entry's size, which for a 64 KiB or larger page is not the VA plus the size. That request
never answers at the port. A fault on it is dropped, and the same page is not asked for again until
the next fence starts. The request carries the ``hint`` flag to the L2. A hint fills the L2 and the
ITLB like a demand miss and is walked as a demand walk, but it never sets A or D, and it is not a
demand miss for the prefetcher or the counters.

A miss merges into an open miss-queue entry with the same key (4 KiB page, translation context,
access class, privilege and, for a store while ``menv_adue`` is 1, ``nonspec``), including an
entry opened in the same cycle by another port. `Misses and merges`_ gives the further condition when A/D update is on. The DTLB
has 8 entries and the ITLB one demand entry. Each entry is answered by exactly one miss response,
which answers every lookup that named its tag. Miss responses come at most one per cycle on each
miss response port and are never back-pressured, so your core must always take them. The miss
response for a tag always comes after every lookup response that named that tag.

For a translation the miss response carries the host PPN of the 4 KiB page that holds the missing
VA and the effective PBMT, so the physical address is ``{ppn, va[11:0]}``. For a fault it carries
the fault report for the access class of the entry. For an entry of speculative stores that need D
set it carries ``nonspec`` 1, and every store that named the tag must be presented again as for
``RSP_NONSPEC``. The ITLB never answers ``RSP_NONSPEC`` and never sets ``nonspec``.

An L2 answer reaches the L1 at least two cycles before the miss response of each entry that it
answers, and the L1 stores its translation in that cycle, so a lookup of that page taken in the
cycle of the miss response already hits. From that cycle on, the answered entries take no merges,
and a lookup with their key that misses opens a new entry. The miss responses of answered entries
go out one a cycle, in round-robin order of their tags in the DTLB and the demand entry first in the
ITLB, so an entry can wait behind others. A walk result reaches the L1 five cycles after
its walk ends when no other fill is waiting in the L2 (see `L2 TLB`_). A lookup of a page whose
result has reached the L2 but is not yet written there is answered from that result, without a
second walk, unless the result lacks a bit that the lookup may set with A/D update on. Such a
lookup takes a walk of its own.

Translation context
~~~~~~~~~~~~~~~~~~~

``core_tlb_ctx`` is sampled with every lookup. A miss carries the context it was looked up with to
the end of its walk, ADUE bits included, so a CSR write while a miss is in flight never mixes two
contexts in one walk.
A lookup made after the write uses the new context, and it opens its own miss-queue entry when it
misses. Entries are tagged with ASID and VMID, so a change of either selects other entries. A
change between Bare and a paged mode takes effect at once, because entries are also tagged
with the ``s1_bare`` and ``g_bare`` bits (see `Translation`_).

Fence port
~~~~~~~~~~

A fence is taken when ``core_fence_req.valid`` and ``fence_core_ready`` are both 1. The slice then
holds ready low until the fence is complete, so every core has exactly one fence in flight at most.
``fence_core_done`` pulses for one cycle when the fence is complete. A local fence is complete when
its slice has finished the five steps in `Fences`_. A broadcast fence is complete when the hub's
sync done for it reaches the slice, which is after every awake core has finished the fence. The
issuing slice does not execute a broadcast on its own, since the hub delivers the fence to every
awake core, the issuer included. Drive ``fence.replay`` 0 and do not use ``FENCE_FLUSH_ALL``,
which the cluster keeps for its own flushes.

AXI master
~~~~~~~~~~

Each slice reads page-table entries through its own AXI master with the AR and R channels, and
writes their A and D bits with AXI5 atomics on the AW, W, R and B channels (see `AXI atomics`_).
With both ADUE bits clear in every context, AW and W stay idle. Every read is a single 64-bit beat
with RLAST set. The ID is the walker context, so IDs 0 to ``WALK_CTX`` - 1 are used, and each ID
has at most one transaction outstanding, a read or an atomic. The memory can return reads and
atomics of different IDs in any order. ``ptw_mem_rready`` and ``ptw_mem_bready`` are always 1, and
every R and B beat is taken in the cycle it is presented. An R beat of a read with SLVERR or DECERR
ends its walk with an access fault (reason ``RSN_BUS_ERROR``). ARPROT is 001 (privileged, secure,
data), and your memory must accept any ARBURST value.

The AXI channels are driven by an AXI guard in the always-on region. The guard holds AR, AW and W
stable until they are accepted, including through a slice reset, and it never issues a read or an
atomic on an ID whose earlier transaction has not finished. A read finishes with its R beat and an
atomic with both its R beat and its B response. R and B beats of transactions issued before a slice
reset are taken and discarded, and a sticky status bit records that this happened (see
`Registers`_). A beat that the guard has already registered when the clamp rises is discarded in
the same way. After a slice reset, a transaction whose ID is still blocked by a pre-reset one holds
up every later AR and AW of that slice until the old one has finished.

AXI atomics
~~~~~~~~~~~

An A/D update is one AtomicCompare of the 8-byte PTE, with the field values given in the table of
zt_axi_aw_t. The first W beat holds the compare value, which is the PTE as the walk read it, and
the second holds the swap value, which is the same PTE with A, or A and D, set. Your memory must
compare the 8 bytes at AWADDR with the compare value, write the swap value when they are equal, and
return the old 8 bytes in one R beat with RLAST set and RID equal to AWID, and one B response with
BID equal to AWID. R and B can come in either order. The walk goes on only when both are in, so the
update is visible before the access that needed it.

The walker may present AW and the two W beats in any order that AXI allows. The guard registers AW
and both W beats before it presents any of them, so your memory sees a whole atomic or none. An
atomic whose three parts have not all reached the guard when the clamp of a slice reset rises is
dropped and never presented. Your memory must accept the W beats before, with or after AW, as AXI
allows.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Answer
     - Outcome
   * - R and B OKAY or EXOKAY, old value equal to the compare value
     - The update took place, and the walk goes on with the swap value.
   * - R and B OKAY or EXOKAY, old value different
     - The PTE changed after it was read. The walk reads it again and decides again, as for a
       first read at that level, and the mismatch is counted.
   * - R or B with SLVERR or DECERR
     - The update fails with an access fault (reason ``RSN_BUS_ERROR``). The PTE in memory may hold
       either value.

A failed update faults only the accesses that needed it (see `Failed updates`_).

PMP/PMA check
~~~~~~~~~~~~~

Before each walker read, the slice presents the read's physical address on ``ptw_pmp_req`` with
``write`` 0, and before each atomic the PTE's address with ``write`` 1. Every cycle with ``valid`` 1
is one check, and your checker must answer in the next cycle with ``pmp_ptw_rsp.valid`` 1 and
``allow``, applying the rules for a read or for a write as ``write`` says. An allowed read enters the
AR arbiter in the cycle of the answer. A denied read is never issued, and its walk ends with an
access fault (reason ``RSN_PMP``). A denied atomic is never issued, and the update fails with the
same fault. The request is held at 0 while the slice is clamped or in reset.

The answer has the timing budget of the other inputs (see `Input and output delays`_). The walker
prepares both outcomes of the step in the cycle of the check, so the answer only selects between
them at the walker's context registers and its AR request.

A fence that kills the walk in the cycle of the answer takes precedence over the answer. The read
or atomic is not issued and no fault is reported, whether the answer allows or denies it, and the
walk restarts from its root (a killed prefetch walk is dropped). The restarted walk checks each of
its reads and atomics again.

Power handshake
~~~~~~~~~~~~~~~

The power controller raises ``req`` with the requested state and holds both until the cluster
answers with ``accept`` or ``deny``. It then drops ``req``, and the cluster drops its answer in
reply. ``req`` passes through a two-flop synchronizer, because the controller may run on its own
clock, so the answer comes at least three cycles after ``req`` rises and drops two to three cycles
after ``req`` drops. ``state`` is sampled without a synchronizer, so it must be stable from the
rise of ``req`` until the answer. The value 3 of ``state`` is denied. The rules for accepting are
in `Power states`_.

APB4 port
~~~~~~~~~

The register port is an APB4 completer on a 16-bit address space with 32-bit registers, and its
timing and map are given in `Registers`_. An access to an unmapped offset answers PSLVERR. The port
is in the always-on region, so registers can be accessed while any slice is in reset or asleep.

Input and output delays
~~~~~~~~~~~~~~~~~~~~~~~

The block is constrained for a 320 MHz clock (3,125 ps) with the budgets below for the logic
outside it. Times count from the rising edge of ``clk`` as it reaches the block's registers,
because the flops outside that drive and read the ports are expected on the same clock tree.

.. list-table::
   :header-rows: 1
   :widths: 40 35 25

   * - Ports
     - Stable by, after the edge
     - Changes no earlier than
   * - ``lsu_dtlb_req``, ``ifu_itlb_req``, ``core_tlb_ctx``
     - 15% of the period (469 ps)
     - 20 ps after the edge
   * - every other input but the synchronized ones below, ``pctl_pwr_req.state`` and
       ``pmp_ptw_rsp`` included
     - 30% of the period (938 ps)
     - 20 ps after the edge
   * - every output
     - 70% of the period (2,188 ps), which leaves 30% to the logic outside
     - 20 ps after the edge

``rst_n``, ``core_rst_n``, ``core_ret_rst_n`` and ``pctl_pwr_req.req`` are not timed, because each
passes through a synchronizer (see `Power handshake`_ and `Resets`_), so they can change at any
point of the cycle. Each input is taken as driven by a BUFx2 cell of the standard-cell library,
and each output as loaded with 2 fF.

Translation
-----------

Regime
~~~~~~

An access with V=0 is translated by satp, and one with V=1 is translated by vsatp and then by
hgatp. An access with ``priv`` M is never translated. The effective translation is Bare when the
first stage and the G stage are both Bare. A Bare lookup answers ``RSP_HIT`` with ``pa`` =
``va[55:0]`` and ``pbmt`` 0 in the next cycle, without a walk and without a permission check.

Address checks
~~~~~~~~~~~~~~

A VA that is not sign-extended for a paged first stage answers ``RSP_FAULT`` with ``EXC_PAGE`` and
``RSN_NONCANONICAL``. For Sv39 bits 63 to 38 must be equal, and for Sv48 bits 63 to 47. With V=1,
vsatp Bare and hgatp paged, the VA is the guest-physical address. If it has a bit set above bit 40
(Sv39x4) or bit 49 (Sv48x4), the lookup answers ``RSP_FAULT`` with ``EXC_GUEST_PAGE`` and
``RSN_GPA_RANGE``, and ``fault.gpa`` is formed as for any guest-page fault (see `Fault order`_). A
final GPA of a VS walk out of range for hgatp gives the same guest-page fault from the walk.

Entries and matching
~~~~~~~~~~~~~~~~~~~~

An entry holds a final translation, from a VA to a host physical page. For V=1 it combines the VS
stage and the G stage, and its page size is the smaller of the two leaf sizes. Page sizes are 4 KiB,
64 KiB, 2 MiB, 1 GiB and 512 GiB. A 512 GiB page, and a combined entry whose G leaf is smaller than
its VS leaf, are held in the L1s only.

.. list-table:: Entry tag
   :header-rows: 1
   :widths: 18 82

   * - Field
     - Rule
   * - ``virt``
     - V of the access that made the entry
   * - ``vmid``
     - hgatp.VMID, compared only when ``virt`` is 1
   * - ``asid``
     - satp.ASID for V=0, vsatp.ASID for V=1, not compared when ``glob`` is 1
   * - ``glob``
     - G bit of the first-stage leaf
   * - ``s1_bare``
     - the first stage was Bare, compared with the current mode on every lookup and fill
   * - ``g_bare``
     - the G stage was Bare, or V=0, compared in the same way
   * - ``vpn``
     - VA[49:12], or GPA[49:12] when the first stage was Bare, compared above the page size
   * - ``size``
     - page size

An entry is only created from PTEs whose A bit is set, so no entry holds A clear. An entry can hold
D clear in either stage. A lookup compares the VPN above the entry's page size and takes the bits
below it from the VA. A 64 KiB entry compares VPN[37:4], so PA[15:12]
is VA[15:12], and the bits of ``vpn`` and ``ppn`` below the page size are ignored.

A fill into an L1 removes every entry of the same context whose page overlaps the new page,
compared at the larger of the two sizes, so one lookup never matches two entries. A global entry
counts as the same context for every ASID. Such an entry is normally gone already, because the
fence that follows a remap removes it, but a remap without a fence can leave a stale 4 KiB entry
under a new 64 KiB page, or a stale 2 MiB entry over a new 4 KiB page, and the fill removes it too.

A translation arriving at an L1 takes part in the lookups of its cycle when it is stored. In that
cycle the entries that it overlaps are left out of the hits, whatever their size, even when the L1
drops the translation because a fence covers its miss. A lookup in the arriving page takes the new
translation, and a lookup that lies only in an overlapped entry misses. An L2 answer marked
no-fill, such as the answer of a killed walk, is not stored and leaves no entry out of the hits.

A fill takes the lowest-numbered invalid entry, or else the victim of a binary tree pseudo-LRU.
The tree has the entries as its leaves in index order, padded to the next power of two, and a
walk from the root never enters a half that holds only padding, so a DTLB of 48 entries never
chooses a leaf above 47. Every hit and every fill points each node on its path away from the
entry, the three DTLB ports in port order and the fill last. The tree takes each hit one cycle
after its lookup, and the slot of the next fill is chosen one cycle ahead, so a hit in the cycle
before a fill, or in the fill's own cycle, does not protect its entry from that fill.

64 KiB pages
~~~~~~~~~~~~

The cluster implements Svnapot in both stages. It has no enable bit, so it is always on. A leaf PTE
at level 0 with N (bit 63) set and PPN[3:0] = 1000 maps a 64 KiB page aligned to 64 KiB. The walk
replaces PPN[3:0] with VPN[3:0] of the address being translated, which for a G-stage PTE is the
guest-physical address. The walker reads only the PTE of the 4 KiB page that missed, so you must
write the same PTE into all 16 entries of the page, as the privileged architecture requires. A walk
to another 4 KiB page of the same 64 KiB page reads that page's own entry.

Every other use of N is reserved and ends the walk with ``RSN_RESERVED_BITS``.

.. list-table::
   :header-rows: 1
   :widths: 55 45

   * - PTE with N set
     - Result
   * - leaf at level 0, PPN[3:0] = 1000
     - 64 KiB page
   * - leaf at level 0, any other PPN[3:0]
     - reserved-bits fault
   * - leaf at level 1 or above
     - reserved-bits fault
   * - pointer
     - reserved-bits fault

The fault is ``EXC_PAGE`` for a first-stage PTE, that is a VS-stage PTE or a PTE of a walk with
V=0. It is ``EXC_GUEST_PAGE`` for a G-stage PTE, with ``fault.gpa`` and ``implicit`` as for any
guest-page fault (see `Fault order`_). N is checked together with bits 60 to 54, so a reserved N
is reported ahead of a PBMT, alignment or A-bit fault in the same PTE.

A combined entry takes the smaller of its two leaf sizes, as every combined entry does. It is
fractured when its size is smaller than its VS leaf, and ``leaf.vs_size`` keeps the VS leaf size
for fences.

.. list-table::
   :header-rows: 1
   :widths: 28 34 18 20

   * - VS leaf
     - G leaf
     - Entry size
     - Fractured
   * - 64 KiB
     - 64 KiB or larger
     - 64 KiB
     - no
   * - 64 KiB
     - 4 KiB
     - 4 KiB
     - yes
   * - 2 MiB or larger
     - 64 KiB
     - 64 KiB
     - yes
   * - 4 KiB
     - 64 KiB
     - 4 KiB
     - no

A walk with V=0, or with V=1 and vsatp or hgatp Bare, has one leaf, and its entry has that leaf's
size.

.. list-table:: Where a 64 KiB page is held
   :header-rows: 1
   :widths: 22 78

   * - Unit
     - Holding
   * - L1 DTLB and ITLB
     - any 64 KiB entry, fractured or not. The entry compares VPN bits above bit 3 and takes
       PA[15:12] from the VA.
   * - L2 TLB
     - unfractured 64 KiB entries in superpage way 2, indexed by VA[21:16]. Fractured ones are
       held in the L1s only.
   * - G-stage leaf cache
     - 64 KiB G leaves with their size. A hit takes PA[15:12] from the GPA.
   * - Non-leaf walk caches
     - never a PTE with N set

Because the page size is not known before the walk, two misses to different 4 KiB pages of one
64 KiB page take two walks, and the second fill replaces the first. An address fence covers a
64 KiB entry from any of its 4 KiB pages, because every unit matches the address at the entry's VS
leaf size. An HFENCE.GVMA with an address removes a 64 KiB G leaf when any of its 4 KiB pages holds
the address.

Permission check
~~~~~~~~~~~~~~~~

One check function is shared by the L1s, the L2 and the walker. The first stage is checked unless
it is Bare, and then the G stage when V=1 and hgatp is not Bare.

.. list-table::
   :header-rows: 1
   :widths: 18 41 41

   * - Access
     - First stage
     - G stage (every access counts as a U access)
   * - Fetch
     - X
     - X, U
   * - HLVX
     - X
     - X, U
   * - Store
     - W, then D
     - W, U, then D
   * - Load
     - R, or X with MXR (vsstatus.MXR or sstatus.MXR for V=1)
     - R, or X with sstatus.MXR, and U

In the first stage, a U access needs U set, and an S access to a page with U set needs SUM
(vsstatus.SUM for V=1) and is never allowed for a fetch. A failed first-stage
check raises a page fault, and a failed G-stage check a guest-page fault. Within each stage
permission is checked before D clear on a store. A clear A bit is a walk fault (see `Faults`_) in a
stage with A/D update off.

On an L1 or L2 hit, a fault other than a G-stage failure or a clear D bit answers ``RSP_FAULT`` at
once. A G-stage failure or D clear on a store is handled as a miss instead, and the walk decides.
The walk then reports the guest-page fault with its GPA, or finds D now set and fills the entry
again. A speculative store that finds D clear in a stage with A/D update on is the one exception,
and is answered ``RSP_NONSPEC`` (see `Speculative stores`_). Faults are never cached.

With both ADUE bits clear the cluster follows Svade. It never writes A or D, a clear A bit faults,
and a store to a page with D clear faults. `Hardware A/D update`_ gives what changes in a stage
where an ADUE bit turns the update on.

PBMT
~~~~

A leaf PTE's PBMT field must not be 3, and a nonzero value needs PBMTE. Otherwise the walk faults
with ``RSN_PBMT``. PBMTE is henvcfg.PBMTE alone for VS-stage PTEs, and menvcfg.PBMTE for G-stage
PTEs and for the PTEs of a V=0 walk. A pointer PTE with a nonzero PBMT field is a reserved-bits
fault. The effective PBMT of a combined translation is the VS value when it is nonzero, and
the G value otherwise.

Faults
~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 8 27 65

   * - Code
     - Reason
     - Cause
   * - 0
     - ``RSN_NONE``
     - no fault, or with ``EXC_ACCESS`` a walk in an unsupported mode
   * - 1
     - ``RSN_INVALID``
     - V clear in a PTE
   * - 2
     - ``RSN_RESERVED_ENC``
     - W set with R clear
   * - 3
     - ``RSN_RESERVED_BITS``
     - reserved PTE bits set, N set other than in a 64 KiB leaf, or D, A, U or PBMT set in a
       pointer PTE
   * - 4
     - ``RSN_NONLEAF_LAST``
     - a pointer PTE at the last level
   * - 5
     - ``RSN_PERMISSION``
     - R, W, X or U check failed
   * - 6
     - ``RSN_A_CLEAR``
     - A clear in the leaf, in a stage with A/D update off
   * - 7
     - ``RSN_D_CLEAR``
     - D clear in the leaf on a store, in a stage with A/D update off
   * - 8
     - ``RSN_MISALIGNED``
     - misaligned superpage
   * - 9
     - ``RSN_PBMT``
     - invalid PBMT
   * - 10
     - ``RSN_NONCANONICAL``
     - VA not sign-extended
   * - 11
     - ``RSN_GPA_RANGE``
     - guest-physical address out of range
   * - 12
     - ``RSN_PMP``
     - page-table read or A/D update denied by the PMP/PMA check
   * - 13
     - ``RSN_BUS_ERROR``
     - page-table read answered SLVERR or DECERR, or A/D update answered SLVERR or DECERR on R
       or B

The exception is set by the stage whose PTE or check failed. A fault in a first-stage PTE or check
is a page fault. A fault in a G-stage PTE or check is a guest-page fault, including one met while
translating the address of a VS page-table entry or the write of a VS leaf's A/D update. A denied
or failed read or A/D update is an access fault in either stage. The exception, and so the trap
cause, follows the privileged architecture. The reason is for diagnosis only.

Fault order
~~~~~~~~~~~

The translation that a walk finds does not depend on the access that asked for it, so one walk can
answer a load and a store to the same page. With A/D update on, the bits that the walk sets depend
on the accesses waiting on it, as `Hardware A/D update`_ describes. A walk reports the first fault
it meets, in this order:

1. A mode other than Bare, Sv39 and Sv48 (Sv39x4 and Sv48x4 in hgatp) ends the walk before any
   read with ``EXC_ACCESS`` and ``RSN_NONE``.
2. A first-stage VA that is not canonical gives ``RSN_NONCANONICAL``.
3. The PTEs are then checked in walk order, from the top level down. In a nested walk the address of
   each VS page table, and after the VS leaf the final GPA, is first checked against the range of
   hgatp (``RSN_GPA_RANGE``) and then translated by the G stage, whose PTEs are checked in the same
   way.

Each PTE is checked in the order of the table below, and the first check that fails ends the walk.

.. list-table::
   :header-rows: 1
   :widths: 8 62 30

   * - Order
     - Check
     - Reason
   * - 1
     - the PMP/PMA check denies the read, which is not issued
     - ``RSN_PMP``
   * - 2
     - the read is answered SLVERR or DECERR
     - ``RSN_BUS_ERROR``
   * - 3
     - V clear
     - ``RSN_INVALID``
   * - 4
     - W set with R clear
     - ``RSN_RESERVED_ENC``
   * - 5
     - a bit of 60 to 54 set, or N set other than in a leaf at level 0 with PPN[3:0] = 1000
       (see `64 KiB pages`_)
     - ``RSN_RESERVED_BITS``
   * - 6
     - a pointer with D, A, U or a nonzero PBMT
     - ``RSN_RESERVED_BITS``
   * - 7
     - a leaf with an invalid PBMT (see `PBMT`_)
     - ``RSN_PBMT``
   * - 8
     - a pointer at level 0
     - ``RSN_NONLEAF_LAST``
   * - 9
     - a misaligned superpage
     - ``RSN_MISALIGNED``
   * - 10
     - a leaf with A clear, in a stage with A/D update off
     - ``RSN_A_CLEAR``

In a stage with A/D update on, check 10 does not apply, and a leaf that passes checks 1 to 9 is
updated as `Hardware A/D update`_ describes. Checks 1 and 2 raise ``EXC_ACCESS`` in either stage.
Checks 3 to 10 raise ``EXC_PAGE`` in a first-stage PTE and ``EXC_GUEST_PAGE`` in a G-stage PTE.
The G-stage leaf that maps a VS page table must also allow a U-mode load (R and U). Neither sstatus.MXR nor vsstatus.MXR applies to these
implicit reads, because the privileged architecture limits MXR to explicit accesses. Otherwise the walk ends with ``EXC_GUEST_PAGE``, ``RSN_PERMISSION`` and
``implicit`` 1. The G-stage leaf of the VS leaf's table must allow W as well when the VS leaf is
updated (see `Nested walks`_).

Each waiting access is then checked against the translation as in `Permission check`_. A fault in
the G-stage walk of the final GPA is reported only to the accesses that the VS leaf allows. An
access that the VS leaf denies (permission or D clear) gets its page fault instead, or its retry
answer as in `Speculative stores`_, as the privileged architecture orders them. The G-stage permission and D checks come last.

This holds for every fault of that G-stage walk, including an access fault on one of its reads
(``RSN_PMP`` or ``RSN_BUS_ERROR``) and ``RSN_GPA_RANGE`` on the final GPA. An access fault does not
name its stage, so the walker marks a fault that it met after the VS leaf was decoded, and the L2
passes the mark on to the L1 miss queues. A walk with vsatp Bare has no VS leaf, and its faults are
never marked.

.. list-table:: Fault fields of the walk answer (zt_walk_rsp_t) and the L2 answer (zt_l2_rsp_t)
   :header-rows: 1
   :widths: 20 20 60

   * - Field
     - Type
     - Meaning
   * - ``fault``
     - zt_fault_t
     - the fault that ended the walk, ``exc`` ``EXC_NONE`` for a translation
   * - ``final_gpa_fault``
     - logic
     - ``fault`` was met in the G-stage walk of the final GPA. The entry then holds only the VS
       leaf's permissions and size.
   * - ``update_failures``
     - zt_update_failures_t
     - the failed A/D updates, see `Failed updates`_

``fault.gpa`` is defined only for a guest-page fault. For an explicit access it holds the page
base of the guest-physical address, with bits 11 to 0 zero, and the core adds ``va[11:0]``. For a
fault on a VS page-table read, or on the write of a VS leaf's update (``implicit`` 1), it holds the
full guest-physical address of that PTE.
An access fault reports ``gpa`` 0 and ``implicit`` 0.

A guest-physical address with any of bits 63 to 50 set does not fit in ``gpa``. Its fault, which is
always ``RSN_GPA_RANGE``, reports ``gpa`` 0 instead. For a range fault with ``gpa`` 0 you must write
0 to htval and not add ``va[11:0]``, as the privileged architecture allows. A range fault on an
address that fits never reports ``gpa`` 0, because page 0 is in range for both Sv39x4 and Sv48x4.

Hardware A/D update
-------------------

The cluster can set the A and D bits of leaf PTEs itself (Svadu), and the context's ADUE bits turn
this A/D update on for each stage as the table below gives. The walker sets the bits with an AXI5
AtomicCompare of the PTE on its own master (see `AXI atomics`_), so a PTE that another agent writes
in the meantime is never overwritten. Non-leaf PTEs are never written, and A and D are never cleared. With both ADUE bits
clear the cluster follows Svade, and every rule outside this section holds as written.

.. list-table:: Update enables
   :header-rows: 1
   :widths: 40 60

   * - Stage
     - A/D update is on when
   * - first stage of a walk with V=0
     - ``menv_adue`` is 1
   * - VS stage
     - ``menv_adue`` and ``henv_adue`` are both 1
   * - G stage, also for V=1 with vsatp Bare
     - ``menv_adue`` is 1

henvcfg.ADUE counts only while menvcfg.ADUE is set, because the privileged architecture reads it as
zero then. ``zt_update_on()`` in ``zt_pkg`` gives the enable of the stage that a check failed in.
In a stage with update on, no access is answered with ``RSN_A_CLEAR`` and no store with
``RSN_D_CLEAR``. The walk sets A, a non-speculative store gets D set, and a speculative store that
needs D is answered as in `Speculative stores`_.

Bits set by each access
~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 50 25 25

   * - Access
     - A
     - D
   * - load, HLVX, fetch
     - set when clear
     - never
   * - speculative store (``nonspec`` 0)
     - set when clear
     - never
   * - non-speculative store (``nonspec`` 1)
     - set when clear
     - set when clear
   * - ITLB next-page hint, prefetch
     - never
     - never

A walk can serve several misses, so it keeps the set of accesses that wait on it, each with its
class, privilege and, for a store, ``nonspec``. The set is taken from the MSHR's waiters when the
walk starts. A miss that joins the MSHR later, or a demand miss that promotes a prefetch MSHR, adds
its access while the walk has not yet decoded the leaf concerned.

An access takes part in the update of a leaf only if it passed every check of the earlier stages of
the walk and every check of that leaf other than A and D. These are checks 1 to 9 of `Fault order`_,
which every access of the walk shares, and the access's own permission check (R, W, X, U, SUM and
MXR). The leaf gets A when any access takes part and D when a non-speculative store takes part,
both in one atomic. A leaf that fails any of checks 1 to 9, such as a misaligned superpage, is never
written. An access that does not take part is answered from its own check of the leaf as read, and
a miss that joined after the leaf was decoded is handled as in `Late waiters`_. A leaf that maps
the page (the first-stage leaf, or the G-stage leaf of the final GPA) and keeps A clear, because no
access took part or its update failed, does not end the walk with a fault. The walk goes on with
the leaf as read, and its result fills neither the L2 nor an L1.

A walk with an empty set never writes. A leaf that would need an update ends a prefetch walk, or the
walk of an ITLB next-page hint, as a fault does, and the walk is dropped.

A 64 KiB page is updated in the PTE that its walk read, which is the PTE of the 4 KiB page that
missed. The entry made from it serves all 16 pages, so an access to another of them can leave that
page's own PTE clear. You must take A and D of a 64 KiB page as set when they are set in any of its
16 PTEs.

A global entry serves every ASID, so a lookup can be answered from an entry made from the global
leaf of another address space's tables. The A and D bits are then set in that leaf only, and the
lookup's own tables can still hold them clear.

Nested walks
~~~~~~~~~~~~

In a nested walk the rule is applied to each leaf in walk order, with the enable of that leaf's
stage.

1. Each read of a VS page-table entry is a read through the G-stage leaf that maps its table, so
   that leaf gets A when the walk's set is not empty.
2. An update of the VS leaf is a write to the guest-physical address of that PTE, which the G
   stage translates as a store. The G-stage leaf of the VS leaf's table must allow W, and it gets
   D before the VS leaf's atomic is sent. A load can therefore set D in that G-stage leaf, as the
   privileged architecture allows.
3. The VS leaf is updated before its final GPA is translated.
4. The G-stage leaf of the final GPA gets A for the accesses that the VS leaf grants as it stands
   after its update, and D when a non-speculative store is among them. A store to a VS page without
   W, or a speculative store that found D clear in the VS leaf, sets nothing in that G-stage leaf.
   Every access is still answered from the walk's result with its own check, so a speculative
   store that shares the walk with a non-speculative store whose updates set D in both leaves
   gets the translation.

The walk keeps the address and value of the G-stage leaf that it read last. When that leaf maps
the VS leaf's table, its D update needs no second G-stage walk. A G-stage leaf cache hit is used
only when the leaf needs no update for the walk, so an entry with D clear never serves the write of
step 2. Otherwise the G stage is walked to the leaf, so that the atomic compares against the PTE as
read, and that walk takes the place of the reads that the hit saved.

A walk reads at most 24 PTEs and sends at most 7 atomics. Both bounds are reached by a nested Sv48
over Sv48x4 walk over tables with every A and D bit clear, which sends 3 atomics for the G-stage
leaves of the upper three VS tables, 2 for the G-stage leaf of the VS leaf's table (A for the read
and D for the write), 1 for the VS leaf and 1 for the G-stage leaf of the final GPA. Each compare
mismatch adds one read and at most one atomic to these bounds.

Speculative stores
~~~~~~~~~~~~~~~~~~

A speculative store (``nonspec`` 0) is a write that may set A but never D, because the LSU may still
cancel it. When it needs D set in a stage with update on, it is answered "retry once
non-speculative", which is ``RSP_NONSPEC`` on a lookup that hits, or a miss response with
``nonspec`` 1. You present the store again with ``nonspec`` 1 once it is certain to commit, and that
lookup sets D through a walk. A store that the LSU cancels is not presented again.

A store that hits a DTLB entry and fails only on D clear is answered as below. The stage is the
first one whose check fails, with the first stage checked before the G stage as in
`Permission check`_.

.. list-table::
   :header-rows: 1
   :widths: 22 28 50

   * - Store
     - D clear in a stage with
     - Answer
   * - non-speculative
     - update on
     - ``RSP_MISS``, and the walk sets D
   * - speculative
     - update on
     - ``RSP_NONSPEC``
   * - either
     - update off
     - ``RSP_MISS``, and the walk faults with ``RSN_D_CLEAR`` if D is still clear

The L2 applies the same rule to a store that it serves. A non-speculative store that finds D clear
in an L2 entry is walked, and a speculative store that fails only on D clear in a stage with update
on is answered with the entry, so that its miss response has ``nonspec`` 1. A speculative store
that is walked gets the translation when the result grants it, and a miss response with ``nonspec``
1 when the result fails it only on D clear in a stage with update on.

Misses and merges
~~~~~~~~~~~~~~~~~

Misses merge, in the DTLB miss queue and in the L2 MSHRs, only when their ADUE bits give the same
enable for every stage. While ``menv_adue`` is 1 they also need equal SUM and MXR bits (``sum``,
``mxr``, ``vsum`` and ``vmxr``), because these decide which accesses take part in an update and a
walk has one context. A speculative and a non-speculative store to one page take two DTLB
miss-queue entries with two tags while ``menv_adue`` is 1, and share one MSHR and one walk in the
L2. With ``menv_adue`` 0 the flag is not part of the key, and stores merge as before.

Late waiters
~~~~~~~~~~~~

A miss that joins an MSHR after its walk decoded a leaf takes no part in that leaf's update. When
the walk result arrives, the L2 checks each waiter against it with the waiter's own access and
privilege, and it keeps a waiter, without answering it, when all of the following hold:

- the walk ended without a fault that applies to every access,
- the waiter's access is not among the accesses whose update failed,
- its check fails only on A clear, or on D clear for a non-speculative store, in a stage with
  update on.

A fault of the G-stage walk of the final GPA does not apply to every access (see `Fault order`_).
A waiter whose check of the VS leaf fails only on A clear, or on D clear for a non-speculative
store, in a stage with update on is therefore kept, and it takes the fault of the final GPA from
the walk sent again, after that walk has updated the VS leaf.

The L2 also keeps every waiter whose own check of the result fails, for any reason and with update
on or off, when a walk-cache hit took part in the walk (see `Walker and walk caches`_). The check
uses the waiter's own SUM and MXR bits. A waiter whose update failed takes that failure's fault
without a second walk, as in `Failed updates`_, and a next-page hint is never kept.

The L2 answers the other waiters and then sends the walk again with the kept waiters' accesses. The
walk sent again ignores every walk-cache hit and starts with one kill counted, so one more kill
makes it protected (see `Forward progress`_). Because it carries the kept waiters' accesses from its
start and has no cache hit, its result never keeps them again. If a fence has covered the MSHR since
it was allocated, the walk sent again fills nothing and answers only its waiters, as a restarted
walk does. With update off a waiter is kept only for a walk-cache hit. Every miss still gets exactly
one miss response.

A miss that finds the MSHR already answered, before its fill has landed, is answered from the
stored result. It walks in an MSHR of its own instead when its access could set a bit that the
result lacks, as above, or when a walk-cache hit took part and its check of the result fails. With
update off that check takes SUM and MXR as 0, because the MSHR can hold a result for misses whose
SUM and MXR differ.

A demand miss that promotes a prefetch walk after the walk met a leaf that needed an update, and a
fetch that waits on an ITLB hint whose walk met such a leaf, get the translation in the same way,
from a walk sent again for them. The end of a walk with an empty set is not a fault that applies to
every access.

A fetch that merges into the ITLB's hint entry takes the hint's tag and sends no request of its
own, so the ITLB tells the L2 of it. When the merge comes after the hint's request has left the
miss queue, the ITLB raises the bit of the hint's tag in the signal below, and the L2 takes the
waiter of that tag as the fetch from then on. A request that still waits at the L2 port loses its
``hint`` flag instead.

.. list-table::
   :header-rows: 1
   :widths: 22 18 60

   * - Signal
     - Direction
     - Meaning
   * - ``itlb_l2_merge`` [1:0]
     - ITLB to L2
     - One bit per ITLB miss-queue tag. The bit of the hint's tag is 1 for one cycle, in the
       cycle of the fetch's ``RSP_MISS``.

The L2 checks the waiters of a walk result two cycles before its answer reaches the ITLB, so a
fetch that merges in the last three cycles before the answer is not kept. The ITLB therefore sends
a merged hint that is answered with ``RSN_A_CLEAR`` in a stage with update on again, as a demand
miss. That request takes a walk of its own and counts as an L2 demand miss.

Failed updates
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Failure
     - Fault
   * - The PMP/PMA check of the atomic denies the write.
     - ``EXC_ACCESS``, ``RSN_PMP``
   * - R or B of the atomic is answered SLVERR or DECERR.
     - ``EXC_ACCESS``, ``RSN_BUS_ERROR``
   * - The G-stage leaf of the VS leaf's table does not allow W.
     - ``EXC_GUEST_PAGE``, ``RSN_PERMISSION``, ``implicit`` 1, and ``gpa`` the full guest-physical
       address of the VS leaf PTE
   * - The G-stage walk that the write of a VS leaf's update needs meets a fault.
     - the fault of that walk, with ``implicit`` 1 and the same ``gpa`` for a guest-page fault

A fault of a failed update goes only to the accesses that needed that update, with the cause of
each access's own type, so a load whose A update was denied takes a load access fault. An access
stops at the first failed update it needed. The other accesses of the walk go on with the PTE as
read, so a load that shares a walk with a store whose D update failed gets its translation. A
speculative store needs the A update of a leaf with A clear as a load does, so it takes that
update's fault when it fails, and is never answered retry once non-speculative for it. When
every access of the walk needed the failed update, the walk ends there. These faults are reported
in miss responses, never at once on a lookup.

The walk answer (``zt_walk_rsp_t``) and the L2 answer (``zt_l2_rsp_t``) carry the failed updates
in ``update_failures``, a list of ``UPDATE_FAILURES`` entries (2, in ``zt_pkg``). The walker writes
each failed update into the first unused entry, so the entries are in walk order. An entry with an
empty access set is unused. A dropped walk answers with every entry unused, and a walk that
restarts empties its list.

.. list-table:: zt_update_failure_t
   :header-rows: 1
   :widths: 20 20 60

   * - Field
     - Type
     - Meaning
   * - ``access``
     - zt_access_set_t
     - the accesses that needed the update, each with its privilege and, for a store, ``nonspec``
   * - ``fault``
     - zt_fault_t
     - the fault of the failure, as in the table above

An access needs at most one failed update, because an access whose update failed takes part in no
later update of the walk. The sets of the entries are therefore disjoint. Each waiter on the walk,
in the L2 and in an L1 miss queue, is answered as follows:

- A waiter whose access, privilege and, for a store, ``nonspec`` are in the set of an entry takes
  that entry's ``fault`` in place of the walk's fault and of its own check of the result, with the
  cause of its own type (``zt_cause``). The L2 never keeps such a waiter to walk again.
- Any other waiter is answered from the walk's fault and its own check of the result, as if no
  update had failed.

A walk has at most two failed updates. A failed update of a G-stage leaf that maps a VS page table
was needed by every access still in the walk, so the walk ends with its fault. A failed A update
of the VS leaf was needed by every access that the leaf grants, and the G-stage leaf of the final
GPA is updated only for accesses that the VS leaf grants with A set, so no later update can fail.
The G-stage leaf of the final GPA, or the leaf of a walk with one stage, is the last leaf of its
walk. Only a failed D update of the VS leaf, which the non-speculative stores needed, is therefore
followed by a second failed update, that of the G-stage leaf of the final GPA.

For example, at V=1 a load and a non-speculative store, both in S-mode, share a walk. The VS leaf
has A set and D clear, and the G-stage leaf of the VS leaf's table does not allow W, so entry 0
holds the store with ``EXC_GUEST_PAGE``, ``RSN_PERMISSION``, ``implicit`` 1 and the guest-physical
address of the VS leaf PTE. The G-stage leaf of the final GPA has A clear and the PMP/PMA check
denies its write, so entry 1 holds the load with ``EXC_ACCESS`` and ``RSN_PMP``. The store takes a
store guest-page fault (cause 23) and the load a load access fault (cause 5).

Changing ADUE
~~~~~~~~~~~~~

A write to menvcfg.ADUE or henvcfg.ADUE needs no fence. A miss in flight finishes with the bits it
was looked up with, and later lookups use the new bits and open their own miss-queue entries.
Entries held in the TLBs stay valid, because every entry has A set. A store that hits an entry with
D clear is answered by the new bits as in `Speculative stores`_, so with the update turned off it
is walked and faults if D is still clear.

L2 TLB
------

The L2 TLB holds the final translations of 4 KiB, 64 KiB, 2 MiB and 1 GiB pages for both L1s.
Its 4 KiB array has 256 sets of 8 ways. Its superpage array has 4 ways of 64 entries, and each way
holds one page size and has its own index.

.. list-table::
   :header-rows: 1
   :widths: 34 22 22

   * - Ways
     - Page size
     - Index
   * - 4 KiB array, ways 0 to 7
     - 4 KiB
     - VA[19:12]
   * - superpage ways 0 and 1
     - 2 MiB
     - VA[26:21]
   * - superpage way 2
     - 64 KiB
     - VA[21:16]
   * - superpage way 3
     - 1 GiB
     - VA[35:30]

A page is held at most once in a set. A fractured entry, whose G leaf is smaller than its VS leaf,
is never held, and neither is a 512 GiB page. A lookup reads both arrays in one pass. A fill clears
the other entries of its context that cover the address of its miss, so entries of different sizes
overlap only at other addresses, as after a remap to another page size without a fence. When
several ways hit, the smallest page answers: a 4 KiB hit first, then way 2, then ways 0 and 1, then
way 3.

The page size of a miss is not known before its walk, so misses to two 4 KiB pages of one 64 KiB
page take two MSHRs and make two walks. Both fills write way 2 at the same index, and the second
overwrites the first.

Each L2 slot (L0) serves one of the following, in this order of priority:

1. the write of a fill decided in the previous cycle,
2. the read of the next fill in the fill queue,
3. a fence probe or sweep step, alternating one to one with L1 misses while both wait,
4. an L1 miss, the DTLB and the ITLB taking turns,
5. a prefetch probe.

A lookup taken in cycle t is answered in cycle t+4, and the L2 takes one lookup a cycle while no
fill and no fence step wants the slot.

Replacement
~~~~~~~~~~~

Replacement state is kept in flops, per set, as a tree pseudo-LRU.

.. list-table::
   :header-rows: 1
   :widths: 22 38 40

   * - Ways
     - State
     - Victim
   * - 4 KiB, 8 ways
     - 7 tree bits for each of the 256 sets
     - the way the tree points to
   * - 2 MiB, ways 0 and 1
     - 1 bit for each of the 64 indexes
     - the way the bit points to
   * - 64 KiB, way 2
     - none
     - the only way of its index
   * - 1 GiB, way 3
     - none
     - the only way of its index

A hit of a lookup from an L1, and every fill, points the state of its set away from the way it used.
Prefetch probes and fence steps leave the state alone. A fill takes, in order, the way that already
holds its page, the lowest free way, and then the victim. A 4 KiB fill never takes a way that
another fill has written with another page since its own read, and a 2 MiB fill avoids such a way
while the other 2 MiB way is left. A 64 KiB or 1 GiB fill replaces the entry at its index.
A prefetched entry that is still unused is not preferred as a victim, and a prefetch fill updates the
state like a demand fill. A page-stride stream uses a prefetched page only a few fills after it is
written, and the prefetch targets depend on the page surviving that long. Replacement state is reset
by ``core_rst_n`` and is not changed by fences or flashes.

Fill rate
~~~~~~~~~

A fill takes two slots: one to read its set and one, four cycles later, to write its way. Fills are
read back to back, so a burst of walk results is written as four reads followed by four writes, one
fill every 2 cycles on average. Walk results that arrive faster wait in the fill queue, which holds
up to 16. The way choice of a fill takes account of the writes decided in the three cycles before
it, which its read could not see. Because fills go ahead of fence steps and lookups and every fill
comes from an MSHR, a burst of fills ends once the MSHRs are answered, so fence steps and lookups
are never held off for more than 32 slots at a time.

Prefetch
~~~~~~~~

The prefetch port (``pref_l2_req``, ``l2_pref_ready``) takes a probe only in a slot that nothing
else wants. A probe that hits, or finds an open MSHR for its page, ends there. A probe hits on any
entry that covers its 4 KiB page, so a probe inside a held 64 KiB page makes no walk.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Case
     - Behaviour
   * - Probe misses
     - The probe takes an MSHR if fewer than 6 MSHRs hold prefetches, counting probes still in the
       pipeline, and an MSHR is left for every lookup in flight. Otherwise it waits at the port.
       The walk is requested in the prefetch class, behind every waiting demand walk.
   * - Walk result
     - It is written to the L2 only, with the prefetched-unused bit set. No L1 gets an answer. A
       fault, a no-fill result or a killed walk frees the MSHR without a trace.
   * - Demand miss merges
     - The MSHR becomes a demand MSHR. If its walk has been accepted, ``l2_ptw_promote`` carries the
       MSHR index in the next cycle, and otherwise the walk is requested as a demand walk. From then
       on the MSHR answers its waiters with the translation or the fault, like any demand miss.
   * - Fence start
     - A covered prefetch MSHR whose walk has not been requested is freed in the start cycle. One
       whose walk is requested or running ends with a no-fill result and is dropped. A probe in
       the pipeline at the start takes no MSHR.

Six is the 16 MSHRs less the 8 DTLB and 2 ITLB miss-queue entries, so every L1 miss always finds or
merges into an MSHR. ``l2_pref_train`` is registered and carries at most one report a cycle. Its
``vpn``, ``virt``, ``vmid`` and ``asid`` fields name the page of the lookup.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Bits set
     - Event
   * - ``demand_miss``
     - A lookup from an L1 missed and took a new MSHR. A lookup that merges reports nothing, and
       neither does an ITLB next-page hint.
   * - ``pref_hit``, ``useful``
     - The first hit of a lookup from an L1 on a prefetched-unused entry. The bit is cleared, so later
       hits on that entry report nothing. A next-page hint that hits such an entry clears the bit
       without a report, so the entry counts as neither useful nor useless.
   * - ``useless``
     - A prefetched-unused entry was overwritten by a fill, cleared as a copy of a newer fill, or
       invalidated by a fence step or flash. Entries dropped in one cycle give one report, and the
       page fields do not name the dropped entry. It may come in the same report as another event.

Walker and walk caches
----------------------

Each slice walks page tables with up to ``WALK_CTX`` walks at once, one per walker context. The
contexts share one step pipeline that takes one step a cycle. A step looks up the walk caches,
forms the next PTE address, and passes it to the PMP/PMA check and then to the AR arbiter, which
serves demand walks before prefetch walks. Each R beat and its ID are registered in the walker and
decoded in the next cycle, one a cycle, and a decoded beat takes the step pipeline ahead of any
waiting context.

The walk caches are three fully associative arrays of flops in each slice.

.. list-table::
   :header-rows: 1
   :widths: 20 9 41 30

   * - Cache
     - Entries
     - Key
     - Holds
   * - First-stage non-leaf
     - 64
     - V, VMID (V=1 only), ASID (not compared when the entry is global), ``g_bare``, first-stage
       mode, level of the pointer PTE, VPN bits above the index of the next table
     - next table PPN (a guest-physical page in a nested walk), and whether a pointer on the
       path was global
   * - G-stage non-leaf
     - 32
     - VMID, hgatp mode, level of the pointer PTE, GPA bits above the index of the next table
     - next table PPN
   * - G-stage leaf
     - 128
     - VMID, hgatp mode, GPA page and leaf size (64 KiB included)
     - host PPN of the leaf's base, G-stage permissions (R, W, X, U, G, A, D) and PBMT

``g_bare`` follows the entry tags of the TLBs. It is 1 for a walk with V=0 and for a walk with
hgatp Bare, and 0 for a nested walk, because the same vsatp root names host pages in the first
case and guest pages in the second. Walks with satp in Sv39 or Sv48 use the first-stage cache as
well. No entry holds a root PPN, so when you give an ASID or VMID other page tables you must fence
it, as the privileged architecture requires, or later walks can follow the old tables.

Lookups
~~~~~~~

A walk looks up the first-stage cache with its VPN when it starts and when it restarts after a
kill. It reads the table below the deepest hit, or the root table when nothing hits, so a hit at
level 1 leaves only the leaf to read. In a nested walk the address of each VS page-table entry,
and after the VS leaf the final GPA, are looked up in both G-stage caches in one step.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - G-stage answer
     - Next step
   * - leaf hit
     - no G-stage read. A VS page-table entry is read at once, and a final GPA ends the walk.
   * - non-leaf hit, no leaf hit
     - the G-stage walk starts below the deepest hit
   * - miss
     - the G-stage walk starts at the hgatp root

A walk with V=1 and vsatp Bare looks up its GPA in the same way, so a G-stage leaf hit answers it
without any read. A leaf hit is checked as if its PTE had been read. Its PBMT must be valid under
menvcfg.PBMTE, or the hit counts as a miss and the PTE is read. The G-stage leaf of a VS page table
must allow a U-mode read, or the walk ends with ``EXC_GUEST_PAGE``, ``RSN_PERMISSION`` and
``implicit`` 1, as it does after a read. A leaf hit whose leaf would need an A/D update for the walk
counts as a miss too (see `Nested walks`_).

A walk that meets any fault after a walk-cache hit took part in it is walked again from the top,
with every cache hit ignored, and only the second walk's result is returned. The second walk fills
the caches as usual, so the stale entry is replaced. A walk that ends without a fault sets
``cached`` in its answer (``zt_walk_rsp_t``) when a cache hit took part in it. The permission and
D checks of each access are made from the answer by the L2 and the L1 miss queues, so the L2 keeps
every miss whose own check of such an answer fails and sends the walk again for it with
``resent`` 1 (see `Late waiters`_). A walk with ``resent`` 1 ignores every cache hit, also after a
kill restarts it, and answers with ``cached`` 0. A fault is therefore always found in PTEs that the
walk read from memory, even when software has changed a pointer and not yet fenced it. A TLB entry
written from an answer with ``cached`` 1 is checked on later hits as any entry is.

A failed update (see `Failed updates`_) does not count as such a fault, because its fault is found
in a PTE or an answer that the walk itself read or wrote, and the walk goes on with the PTE as read.
The one exception is a fault that the G-stage walk for the write of a VS leaf meets after a G-stage
pointer hit within that G-stage walk. It ends the walk, which is then walked again from the top as
above.

Fills and replacement
~~~~~~~~~~~~~~~~~~~~~

A walk writes a cache entry for each PTE it reads that passes the checks in `Fault order`_:
first-stage pointers into the first-stage cache, G-stage pointers into the G-stage non-leaf cache,
and G-stage leaves into the G-stage leaf cache. First-stage leaves are held only in the TLBs, and no
fault is ever held. A G-stage leaf is held even when its permissions fail the access that read it,
because permissions are checked on every use. A 64 KiB G leaf is held once, with its size, and
answers for all 16 of its 4 KiB pages. The non-leaf caches never hold a PTE with N set, because N in
a pointer is a reserved-bits fault. A walk that is marked no-fill writes nothing, and neither does a
walk that a fence has killed, even when the kill arrives in the cycle that the PTE's R beat reaches
the walker or in either of the two cycles after it.

A fill takes the place of any entry that a lookup with the fill's key would hit at the same level,
so a key is held at most once. A G-stage leaf fill compares at its own size, so a 64 KiB leaf
replaces the 4 KiB leaves inside it and a 4 KiB leaf replaces the 64 KiB leaf around it. A global
first-stage fill replaces the entries of every ASID with its key. Otherwise a fill goes to an
invalid entry, or to the tree pseudo-LRU victim, which is updated by hits and fills.

Invalidation
~~~~~~~~~~~~

The walk caches are invalidated by the fence unit's start signal, in the cycle of the fence start
(step 1 in `Fences`_). A lookup in the next cycle no longer hits a covered entry.

.. list-table::
   :header-rows: 1
   :widths: 18 32 20 30

   * - Kind
     - First-stage non-leaf
     - G-stage non-leaf
     - G-stage leaf
   * - SFENCE.VMA
     - entries with V=0, filtered by ASID
     - none
     - none
   * - HFENCE.VVMA
     - entries with V=1 of ``fence.vmid``, filtered by ASID
     - none
     - none
   * - HFENCE.GVMA
     - none
     - entries of ``fence.vmid``, or all without ``has_vmid``
     - entries of ``fence.vmid``, or all without ``has_vmid``, and with ``has_addr`` only the
       leaves whose page, at the leaf's own size, contains the GPA of ``fence.addr``
   * - FLUSH_ALL
     - all
     - all
     - all

An ASID filter never covers a global entry. The address of SFENCE.VMA and HFENCE.VVMA is not
compared, so an address fence invalidates every non-leaf entry that its other filters cover. The
privileged architecture lets an address fence keep non-leaf entries, and invalidating them is
allowed. The walker does so to keep the invalidation a context compare of one cycle. HFENCE.GVMA
leaves the first-stage cache alone, because its entries hold guest-physical pointers that no
G-stage change alters. A fill written in the cycle of the fence start is kept. A fence that covers
the fill's walk kills it and so cancels the fill, and an address fence that leaves the walk running
orders only leaf PTEs, which the walk caches never hold.

After a wake from RET or OFF, the fence unit sends a FLUSH_ALL start, which empties all three
caches in one cycle. A slice reset also empties them.

Walker timing
~~~~~~~~~~~~~

Each read adds 7 cycles to the memory latency, from the R beat of one read at the AXI port of the
slice to the AR of the next read of the same walk at that port (ptw_latency).

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Cycle
     - Step of one read
   * - 0
     - the R beat of the previous read reaches the walker, and the walker registers it with its ID
   * - 1
     - the beat is decoded, or for the first read the walk is in its first cycle after it was
       accepted, and the step compares its key with every entry of the caches it needs
   * - 2
     - the deepest hit is chosen and the next PTE address is formed
   * - 3
     - the address is presented on the PMP/PMA check port
   * - 4
     - the check answers and the read enters the AR arbiter
   * - 5
     - AR is valid at the walker, and the AXI guard forwards it one cycle later

The beat is registered before the walker selects its context, because the path from the R channel
through the context select and the PTE decode into the context registers does not fit in one cycle
at 320 MHz. A decoded beat forms its keys from the registered beat and its context and takes the
compare ports at once. A step that ends in another lookup, such as the G-stage lookup that follows
a first-stage hit in a nested walk, returns to the step arbiter and takes two more cycles. A walk
that ends with a leaf from memory answers the L2 three cycles after the cycle in which its last R
beat reaches the walker (ptw_beat_kill), and one ending with a G-stage leaf hit answers one cycle
later than that.

The step arbiter picks each step one cycle ahead and registers its lookup keys, because the path
from the contexts through the arbiter and the context select into the compare does not fit in one
cycle either. It picks among the walks that will wait for a step in the next cycle: the walks
waiting now, a walk being accepted, a walk that restarts, and a nested walk whose first-stage
lookup ends and goes on to the G stage. A walk that waits for a step after a fault that a
walk-cache hit led to is picked one cycle later than the others. A walk that a kill has marked
since its pick is not granted, and no other waiting walk takes its cycle. The compare applies the
valid bits of its own cycle, so a fence that invalidates entries between the pick and the compare
leaves no hit on them.

Fences
------

A fence invalidates the entries its kind and filters cover. Coverage is decided by one function
for every structure.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Kind
     - Covers
   * - SFENCE.VMA
     - entries with V=0, filtered by ASID and address
   * - HFENCE.VVMA
     - entries with V=1 of ``fence.vmid``, filtered by ASID and address
   * - HFENCE.GVMA
     - every combined entry of ``fence.vmid``, or of every VMID without ``has_vmid``, and the
       G-stage caches, by guest-physical address when ``has_addr`` is 1
   * - FLUSH_ALL
     - every entry (cluster use only)

A fence with an ASID filter never covers a global entry, as the privileged architecture requires
for SFENCE.VMA with rs2 not x0. The address filter compares at the page size of
the VS leaf, so a combined entry split into smaller pages dies with its leaf. An HFENCE.GVMA with an
address still invalidates every combined entry of the VMID, because combined entries are not indexed
by guest-physical address. The L2 clears every V=1 entry for any HFENCE.GVMA, which is more than the
fence requires.

A fence is executed in five steps.

1. Start. Every walk that the fence covers is killed (see `Walk kills`_). A killed walk restarts
   from its root and answers only the misses already waiting on it. A walk killed with an atomic
   out restarts once that atomic's R and B are both in. Covered misses in the L1 miss
   queues, the L2 pipeline and the MSHRs take no more merges and write no TLB or walk cache when they
   complete. Covered fills waiting to be written are dropped, and the walk caches are invalidated as
   in `Invalidation`_.
2. L2. An address fence probes, in one pass, the 4 KiB set of the address and its index in each
   superpage way (VA[21:16] in way 2), so a 64 KiB entry is found from any of its 4 KiB pages. A
   fence with an ASID or VMID filter and no address sweeps the 256 sets, one set per L2 slot,
   alternating with demand lookups, and the four superpage ways with the first 64 of them. An
   unfiltered fence clears every valid bit in one cycle.
3. Drain. The fence waits until every L2 lookup that read the valid bits before the last clear, and
   every walk answer issued before it, has been delivered to the L1s.
4. L1. The DTLB and ITLB invalidate every covered entry in one cycle. Each entry is compared at
   the size of its VS leaf (its own size when the first stage is Bare), so a fractured 64 KiB or
   4 KiB entry under a 2 MiB or 64 KiB VS leaf is removed by an address in any piece of that leaf.
5. Done. The core gets ``fence_core_done``, or for a fence delivered by the hub, the hub gets the
   slice's acknowledgment.

Lookups continue during a fence, and they can return a translation that the fence covers until
step 5. After the done pulse of a local fence, no lookup in that slice returns a translation that
the fence covers, and after the done pulse of a broadcast fence at its issuer, no lookup in any
slice does. A miss that was waiting when the
fence started is answered normally, with a translation that may come from the page tables before or
after the fence, and that translation is not kept. A sweep takes up to about 512 cycles under full
demand load. Measured fence times are given in `Measured figures`_.

Walk kills
~~~~~~~~~~

A fence kills a walk when it covers the walk's context (V, VMID and ASID, with the kinds of the
table above) and, for an SFENCE.VMA or HFENCE.VVMA with an address, when the walk's VA lies in the
fenced page at the largest page size that the walk can still produce. That size is the size of
the VS leaf (the only leaf of a single-stage walk) once the walk has read it. Before that it
follows the level that the walk's first stage, or its only stage, has reached, and it is never below
64 KiB, because a 64 KiB leaf is known only once it is read.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Walk
     - Largest page size it can still produce
   * - Accepted, restarted, or reading a PTE of the first stage (or of its only stage) at level L
     - 64 KiB at level 0, and the page size of level L above it (2 MiB, 1 GiB, 512 GiB at level 3)
   * - Nested, translating a VS PTE address through the G stage
     - the same, for the VS level being read
   * - Nested, translating the final GPA
     - the size of the VS leaf
   * - Single-stage, answered from its leaf
     - the size of the leaf

The combined size never counts. A nested walk that has read a 2 MiB VS leaf is covered at 2 MiB
while it translates the final GPA, even when the G leaf turns out to be 64 KiB or 4 KiB, so a fence
of any page of the VS leaf kills it.

A walk-cache hit lowers the level at which the walk starts, and a restart raises it to the root
again. An HFENCE.GVMA kills every V=1 walk of the VMIDs it covers, with or without an address,
because combined entries and nested walks are not indexed by guest-physical address. An ASID
filter compares the walk's ASID even when its path turns out global.

Covered MSHRs, L2 lookups in flight and open L1 miss-queue entries follow the same rule. None of
them knows how far its walk has gone, so each compares the address at the page size of the root
level of its mode: 1 GiB for Sv39 and Sv39x4, 512 GiB for Sv48 and Sv48x4 (the G stage's mode when
vsatp is Bare). A walk's page always lies inside that region, so a fence that kills a walk also
covers the MSHR and miss-queue entries that wait on it.

An MSHR keeps this compare after its walk result has arrived. The root size is never smaller than
the VS leaf of the result, and the combined size of the result is never used, so an MSHR that holds
a fractured 64 KiB result under a 2 MiB VS leaf is covered by a fence at any address in that leaf.

Forward progress
~~~~~~~~~~~~~~~~

A demand walk that fences have killed twice is protected. A fence that would kill a protected walk
waits before its start step until that walk has answered every miss waiting on it. A protected
walk, like every restarted walk, answers only those misses and writes no walk cache, L2 or L1
entry. A fence that waits kills nothing in the meantime, so no walk becomes protected while it
waits. The walker decides the wait one cycle before the start, so a protected walk that restarts
from its root in that cycle can come to match at the start. It is left running without a kill,
because it reads its tables after the start and fills nothing.

Each covering fence marks the MSHR and the miss-queue entries no-merge, so a miss that was waiting
when its walk was first killed waits at most three walks (the first, and two restarts) plus the
fences between them, however often fences arrive. A walk that the L2 sends again for kept waiters
(see `Late waiters`_) counts as a restart, so this bound holds for a kept miss too. A miss made
later gets a walk of its own. A fence is delayed by at most the rest of one walk, whose reads and
atomics are bounded in `Nested walks`_. In these bounds a walk includes its second pass without the walk caches after a
fault that a walk-cache hit led to. Prefetch walks are never protected, because a fence drops
them. Replayed fences never wait, because a waking slice has no walk. An HFENCE.GVMA to a VMID
whose guests walk can wait for their protected walks, since it kills every walk of the VMID
whatever its address.

A fence applies to a walk accepted in the same cycle as its start. The walker registers each R beat
and decodes it in the next cycle. A fence that starts in the cycle a beat reaches the walker kills
the walk as if its read were still out, so the walk restarts from its root once the beat is in and
never uses that beat. A walk whose last beat is decoded in the cycle of the fence start keeps its
result for the misses waiting on it, but the result is not stored. A walk result that meets a
covering clear in the L2, or a covering invalidate in an L1, in the same cycle is not written, and
its waiting lookups still get their miss response.

Replayed fences
~~~~~~~~~~~~~~~

The hub replays a core's sleep queue into its slice on the port that carries delivered fences,
with ``fence.replay`` 1 and at most one fence a cycle. A replayed fence skips steps 1 to 3, because
a slice that has just woken has empty walk caches, no valid L2 entry and no walk in flight. The
fence unit runs replayed fences in a pipeline that takes one every cycle and never stalls.

.. list-table::
   :header-rows: 1
   :widths: 70 30

   * - From a replayed fence on the slice's fence port to
     - Cycles
   * - the L1 invalidate by filter (step 4)
     - 2
   * - its ``slice_hub_ack`` pulse (step 5)
     - 3

Each replayed fence gets exactly one acknowledgment, in the order of arrival, so a burst of N
fences sent back to back is acknowledged N + 2 cycles after the first fence arrives. A replayed
``FENCE_FLUSH_ALL`` is the overflow marker, and it invalidates every L1 entry. Replayed fences
count in the fence-executed event like any other fence.

A replayed fence leaves the L2, the walk caches and the walks alone, so you must send replayed
fences to a slice only after its wake pulse (see `Wake invalidation`_), at the earliest in the
cycle in which the pulse is on the slice port, and before it takes a lookup. A replayed fence can
reach the L1s before or after the wake flush, with the same result. The cluster meets this by replaying only while the core is in REPLAY, when
the core's lookup and fence ports are closed. Replayed fences meet other fences in the slice as
follows.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Outcome
   * - A local fence in the fence unit while replayed fences arrive
     - Replayed fences take the L1 port first. The local fence waits at its start or at its L1
       step while a replayed fence is due at the L1, so a burst delays it by up to its length.
       The order between them is free.
   * - A delivered fence (``replay`` 0) in any cycle after replayed fences
     - It runs all five steps and is acknowledged after every replayed fence sent before it.
   * - A replayed fence while a delivered fence is unacknowledged
     - Not allowed. The hub delivers no fence to a core in REPLAY and leaves REPLAY only when every
       replayed fence is acknowledged, so it never sends one.
   * - A wake from OFF whose L1 flush falls in the cycle of a replayed fence's invalidate
     - The flush covers the replayed fence, which is acknowledged in its own cycle.

Wake invalidation
~~~~~~~~~~~~~~~~~

After a slice has left reset, the power agent sends it one wake pulse on ``pwr_slice_ctl``. The
slice registers it at its edge, and the fence unit invalidates the structures below in one cycle,
two cycles after the pulse is on the slice port. The invalidation does not rely on the reset having
cleared anything.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Pulse
     - Invalidated
   * - ``wake_ret``
     - every L2 valid bit (``L2F_FLASH_ALL`` on the L2 fence port) and the three walk caches (a
       ``FENCE_FLUSH_ALL`` start on the walker's fence port). The L1s keep their entries.
   * - ``wake_off``
     - the same, and every L1 entry (an unfiltered L1 invalidate)

The invalidation takes effect at the end of its cycle, so a lookup that the slice takes in the
cycle the pulse is on its port, or in the two cycles after, can still hit an entry that the
invalidation removes. The slice therefore reports ``woken`` (see `Slice status`_) once the
invalidation has taken effect in every array, and the power agent keeps the core's lookup and fence
ports closed until that report of the current wake has reached it. The power agent must send the
pulse only after the retention freeze of the reset has dropped, because a frozen L1 ignores the
flush. It also sends no pulse once the core's ports have closed for a reset (see `Resets`_) until
that reset has ended. The ports close as ``core_rst_n`` falls, at any time in the cycle, and the
power agent sees the close through a two-stage synchronizer, so it can still send a pulse in the
cycle of the close and in the one or two cycles after it. The freeze rises six cycles after the
ports close, so such a pulse is on the slice port, registered and flushed before the freeze. A
wake that was due meanwhile is sent two cycles after the clamp drops at the end of the reset. The
slice raises its own ready signals in the first cycle after its reset and invalidates nothing
before a wake pulse asks for it. A wake pulse that finds the fence unit executing a fence
is held until that fence is done, and ``woken`` waits with it. This cannot happen after a reset.

Slice status
~~~~~~~~~~~~

The power agent drives ``pwr_slice_ctl`` and the slice answers on ``slice_pwr_status``. Both are
registered at both ends. Every drain and every wake that the power agent starts carries a new value
of the request bit ``seq``, and the slice echoes the ``seq`` it last received in every report. A
report of ``closed`` or ``woken`` answers the current request only when its ``seq`` equals the
power agent's, so a report of an earlier drain or wake that is still in the registers is never
taken for the current one. The power agent starts a drain only when the report echoes its
current ``seq``, so that at most one request is unanswered and one bit is enough.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Field of ``pwr_slice_ctl``
     - Meaning
   * - ``drain``
     - The core is not AWAKE. The slice cancels queued prefetch work and releases its prefetch
       MSHRs while it is set.
   * - ``wake_ret``, ``wake_off``
     - One-cycle wake pulse (see `Wake invalidation`_).
   * - ``seq``
     - Request bit. It changes in the first cycle of every drain and with every wake pulse.

The five fields of the report leave the slice through one register, so that a broadcast
accepted in the cycle the drain request reaches the slice, or earlier, is reported no later than
``closed``. Cycles are counted from the cycle in which the signal named is on the slice's port.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Field of ``slice_pwr_status``
     - Meaning and timing
   * - ``closed``
     - The slice has seen ``drain``. It rises 2 cycles after ``drain`` rises and falls 2 cycles
       after it falls. The cluster closes the core's ports in the cycle in which ``drain`` rises
       on the slice port, so ``idle`` and ``bcast_pending`` in the same report include every
       transfer taken before the close. Queued prefetch work is cancelled and prefetch MSHRs are
       released from 1 cycle after ``drain`` rises.
   * - ``woken``
     - The invalidation of the last wake pulse has taken effect in every array. It is 0 from 2
       cycles after the pulse and rises 3 cycles after the pulse when the fence unit is idle, and
       later when the pulse waits for a fence. It is 0 after a slice reset until the first wake.
   * - ``seq``
     - The ``seq`` of ``pwr_slice_ctl`` in the cycle the report was built, 2 cycles after it is
       on the slice port.
   * - ``idle``
     - The DTLB and ITLB miss queues, the L2 MSHRs and fill queue, the walker contexts and the
       fence unit are empty, no atomic of the walker is out, and no fence is buffered, executing, replaying or waiting for sync
       done. It is 0 from 2 cycles after a local fence is taken and is 1 again in the cycle after
       that fence's done pulse when nothing else is in progress.
   * - ``bcast_pending``
     - A broadcast was taken on the core's fence port and its sync done has not arrived. It rises
       2 cycles after the broadcast is taken and falls 2 cycles after sync done.

The counter bank's ``perf_slice_pref_cfg`` is registered at the slice edge for the prefetcher.

Prefetcher
----------

Each slice has a stride prefetcher that fills only its own L2 TLB. It learns page strides from the
L2's demand misses and asks the L2 to probe the pages ahead of each stream. A probe that misses takes
an MSHR and a walk like a demand miss, within the limits below, and its result is written only to
the L2 with the entry marked prefetched and unused. A prefetch never faults, because a faulting
prefetch walk is dropped, and it never fills an L1.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Resource
     - Rule for prefetches
   * - L2 slot
     - A probe takes an L2 slot only when no fill, fence step or L1 miss wants it.
   * - MSHR
     - Prefetches hold at most 6 of the 16 MSHRs, so every L1 miss finds one.
   * - Walker context
     - A prefetch walk starts only while at least three contexts are free, so two stay free for
       demand walks. With ``WALK_CTX`` = 2 the prefetcher trains but sends no probe, because a probe
       that missed would hold its MSHR with no walk to answer it.
   * - AXI read port
     - Demand walks are served before prefetch walks.

A demand miss that merges into a prefetch MSHR promotes it to a demand miss. From then on it
returns its result or fault to the L1, fills the L1, restarts when a fence kills its walk and is not
cancelled as a prefetch.

Streams
~~~~~~~

The prefetcher keeps eight streams, one for each translation context (V, VMID and ASID) it has seen
recently. It trains on two events that the L2 reports: a demand miss that opens an MSHR, and the
first demand hit on an entry that is still marked prefetched and unused. A demand miss of a context
without a stream opens one in the lowest free slot, or else in the slot that a round-robin pointer
names, which then moves to the next slot.

A stream holds the last VPN it trained on, a signed stride of 16 bits (in 4 KiB pages), a
confidence from 0 to 3, the next VPN to prefetch and the number of pages prefetched ahead of the
last VPN. For an event at VPN v, with d = v - last:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Event
     - Effect
   * - d equals k times a nonzero stride, with k from 1 to one more than the count ahead, on a
       demand miss or with confidence above 0
     - Confidence rises by one up to 3 and last becomes v. If k is at most the count ahead, the
       count ahead drops by k. Otherwise nothing is ahead and the next VPN becomes v + stride.
   * - any other demand miss with d not 0
     - Confidence drops by one, or if it is already 0 the stride becomes d (0 when d does not fit in
       16 bits). Last becomes v, nothing is ahead, and the next VPN becomes v + stride.
   * - anything else
     - No change.

The L2 reports no event for a demand miss that merges into a prefetch MSHR, so a stream accepts an
event a few strides past its last VPN rather than retraining on the gap.

Strides count 4 KiB pages whatever the page size. A demand stream over 64 KiB pages misses in the L2
once per page, so its stream trains at a stride of 16 or a multiple of it and prefetches the base of
each following page. The prefetch walks fill way 2 of the L2 like demand walks.

Training takes two cycles. In the cycle the L2 reports an event, the prefetcher finds the stream of
its context and computes d. In the next cycle it applies the rules above and updates the stream.
Events are applied in the order they are reported, also when two events of one stream are reported
in consecutive cycles.

A stream prefetches while its confidence is above 0 and fewer pages than the degree of the current
level are ahead. Each prefetch is for the next VPN, which then moves on by the stride. One prefetch
is prepared a cycle, round-robin over the streams, and it waits in a register until the L2 takes
it. The next VPN plus the stride is held in a register of the stream, which is formed over the two
cycles after the next VPN or the stride changes: the low 16 bits and their carry in the first, the
high bits in the second. The stream prepares no prefetch in those two cycles, so one stream
prepares at most one prefetch every three cycles. The first prefetch of an event that sets the next
VPN is offered five cycles after the L2 reports the event, and that of an event that only lowers
the count ahead three cycles after. Only streams of the context that the core presented in
the previous cycle are served (the ASID of ``satp`` for V=0, the ASID of ``vsatp`` and the VMID of
``hgatp`` for V=1), and the prefetch carries that translation context, so after a context switch
the streams of the old context can prepare one more prefetch. A page stream needs three demand misses before its first prefetch, and it then
stays the degree ahead of the demand stream because every first hit on a prefetched page advances
it.

Throttle
~~~~~~~~

The prefetcher runs at one of four levels, which set the degree. The level is 0 after a slice
reset.

.. list-table::
   :header-rows: 1
   :widths: 20 20

   * - Level
     - Degree
   * - 0
     - 0 (no prefetches)
   * - 1
     - 1
   * - 2
     - 2
   * - 3
     - 4

The level is chosen at the end of each interval of ``INTERVAL`` cycles from two measures of that
interval, with the thresholds of the core's counter bank (`Counter banks`_).

- Occupancy. The prefetcher counts the walker's outstanding reads from the slice's AR and R
  handshakes. Atomics are not counted, and the R beat of an atomic does not lower the count. A
  cycle with at least ``READS_HIGH`` reads outstanding is busy, and the walker is busy
  when more than ``INTERVAL`` / 2 (rounded down) cycles of the interval were busy.
- Accuracy. The L2 reports a useful prefetch for every demand hit on a prefetched entry that was
  still unused, and a useless one for every such entry that is evicted or invalidated. Each useful
  report adds 256 - ``ACCURACY_HIGH`` to a score and each useless report subtracts ``ACCURACY_HIGH``,
  with the threshold in force in that cycle. The accuracy reaches the high threshold when the score
  is at least 0, which with fixed thresholds means useful / (useful + useless) at least
  ``ACCURACY_HIGH`` / 256. A second score does the same for ``ACCURACY_LOW``.

At the end of the interval the level drops by one if the walker was busy or the accuracy was below
the low threshold. Otherwise it rises by one if the interval had no report at all or the accuracy
reached the high threshold. Otherwise it stays. The level never leaves the range 0 to 3. The slice
reports its level on ``zt_event_t.throttle`` every cycle, and the counter bank counts the cycles at
each level. With ``PREF_ENABLE`` at 0 the level is 0 and the interval starts again when the bit is
set.

Cancellation
~~~~~~~~~~~~

A fence start (step 1 of `Fences`_) drops every stream whose context the fence covers, by the
context rule of walk kills and whatever the fence's address. In the start cycle the waiting
prefetch is not offered to the L2 if the fence covers its context, and it is discarded. No stream
prepares a prefetch in the start cycle, whatever its context, so the next prefetch of a stream that
the fence leaves comes a cycle later. A training event of a covered context is ignored if the fence
starts in the cycle the L2 reports the event or in the next cycle. A flush-all fence drops every
stream, and a slice reset empties them. While the power agent drains the slice, and while
``PREF_ENABLE`` is 0, no prefetch is offered and every stream is dropped. A training event is also
ignored if either of its two cycles falls in such a time. Prefetches already taken by the L2 are
cancelled there by the fence rules of the L2 and the walker, and by a drain (see `Power states`_).
A drain frees a prefetch MSHR whose walk has not been sent at once. A sent walk is killed in the
walker through ``l2_ptw_kill``, which names the released MSHRs, and the walk answers with the drop
marker that frees its MSHR. A prefetch probe that reaches L3 during a drain takes no MSHR.

Shootdown protocol
------------------

Broadcast fences
~~~~~~~~~~~~~~~~

A core sends a broadcast fence with ``fence.broadcast`` 1. Its slice sets a broadcast-pending flag
and passes the fence to the hub. The hub serves the broadcasts of all cores one at a time, in
round-robin order, and this service order is the global order. At the start of service the hub
samples the state of every core once.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Core state
     - Hub action
   * - AWAKE, DRAINING
     - deliver the fence to the slice and wait for its acknowledgment
   * - ASLEEP_RET, REPLAY
     - append the fence to the core's sleep queue and count it as acknowledged
   * - ASLEEP_OFF
     - count it as acknowledged

Each slice has at most one delivered fence unacknowledged and executes it with the five steps, in
turn with its local fences. When every acknowledgment is in, the hub sends sync done to the issuer,
whose slice clears its pending flag and pulses ``fence_core_done``. A broadcast waits in the hub for
every broadcast served before it, and a broadcast behind a sweep waits for that sweep.

A broadcast whose issuer enters ASLEEP_RET or ASLEEP_OFF is dropped if it is still waiting, and
finished without a sync done if it is in service. A core in REPLAY keeps its request. Only a slice
reset can take a core out of AWAKE or DRAINING with a delivered fence unacknowledged, and the hub
then moves that fence to the core's sleep queue (see `Slice reset without a handshake`_).

The hub and the fence unit add the following delays.

.. list-table::
   :header-rows: 1
   :widths: 70 30

   * - From
     - Cycles
   * - A broadcast reaching the idle hub to the delivery at each slice
     - 2
   * - The delivery registered in the slice to its fence start, with no protected walk covered
     - 2
   * - The drain accepted to the L1 invalidate
     - 2 or more
   * - The L1 invalidate to the done pulse or the acknowledgment
     - 1
   * - The last acknowledgment to sync done leaving the hub
     - 1
   * - The end of one broadcast to the start of the next in the hub
     - 1 idle cycle

Power states
~~~~~~~~~~~~

Each core has a power agent in the always-on region that holds the core's state. The hub reads
that state, and the core's lookup and fence ports are open only in AWAKE.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - State
     - Meaning
   * - AWAKE
     - Lookups and fences are served, and delivered broadcasts are executed.
   * - DRAINING
     - A RET or OFF request is in progress. The ports are closed, queued prefetch work is cancelled
       and delivered broadcasts are still executed.
   * - ASLEEP_RET
     - Asleep with the L1 entries kept. The slice's outputs are clamped, and broadcasts are queued
       for it.
   * - ASLEEP_OFF
     - Asleep with every entry lost. The slice's outputs are clamped, and broadcasts are
       acknowledged for it without being kept.
   * - REPLAY
     - Woken from RET. The hub replays the core's sleep queue into the slice, and new broadcasts
       are queued behind it.

The power agent answers each request as follows. A request is taken two cycles after ``req``
rises, when it leaves the synchronizer.

.. list-table::
   :header-rows: 1
   :widths: 18 10 72

   * - State
     - Request
     - Outcome
   * - AWAKE
     - RET, OFF
     - The core enters DRAINING once the slice's report echoes the current request bit (see
       `Slice status`_).
   * - DRAINING
     - the same
     - Deny and return to AWAKE when the slice's closed report of this drain has its
       broadcast-pending flag set. Accept and enter ASLEEP_RET or ASLEEP_OFF when the closed report
       of this drain shows the slice idle and no broadcast pending while the hub has no broadcast
       in service and the AXI guard has no atomic out.
   * - ASLEEP_RET
     - RUN
     - Wait until the slice's resets are released, enter REPLAY, and accept in the first AWAKE
       cycle.
   * - ASLEEP_OFF
     - RUN
     - Wait until the slice's resets are released, invalidate every TLB and walk cache, and accept
       in the first AWAKE cycle.
   * - REPLAY
     - RUN
     - Accept in the first AWAKE cycle. This arises when a slice reset without a handshake has
       started the wake.
   * - AWAKE
     - RUN
     - Deny.
   * - ASLEEP_RET, ASLEEP_OFF, REPLAY
     - RET, OFF
     - Deny.

No request can arrive in DRAINING, because the controller holds the request that put the core
there until it is answered. If the controller drops ``req`` before the answer, which breaks the
handshake, the core returns to AWAKE and no answer is given.

The slice sees ``drain`` from the power agent whenever the core is not AWAKE. It reports closed,
idle and its broadcast-pending flag through the same registers, so that no report of closed
arrives ahead of the flag. Idle means that its miss queues, MSHRs, walker contexts, fill queue and
fence unit are empty, no atomic is out and no delivered fence is unacknowledged. A walker context
stays busy until both the R and the B of its atomic are in, so a drain waits for atomics as it does
for reads. The ports close in the first
DRAINING cycle, so a broadcast taken in the last AWAKE cycle is covered by the pending flag when
closed is reported. The power agent decides on the slice's reports of the current request only,
told apart by the request bit (see `Slice status`_), and never on a count of cycles.

In DRAINING the slice cancels its queued prefetches and releases every prefetch MSHR that no
demand miss waits on, killing its walk. The release is decided at L3 together with the merges, so
a demand miss that merges into a prefetch MSHR in the cycle of the release keeps that MSHR as a
demand one, and a miss that arrives later opens its own MSHR. A prefetch whose walk result has
already reached the L2 is not released and is written or dropped as usual.

A RUN request is answered after the controller has released the slice's resets, that is after
the reset sequence of `Resets`_ has ended. From ASLEEP_RET the power agent sends the slice a wake
pulse on which it clears its L2 valid bits and walk caches in one cycle, without relying on a reset
having cleared them, and the core enters REPLAY. From ASLEEP_OFF the queue and its marker have been
discarded, and the wake pulse makes the slice invalidate its L1s, L2 and walk caches, so the TLBs
are empty even when ``core_ret_rst_n`` stayed high through OFF. The core stays ASLEEP_OFF until
the slice reports ``woken`` for that pulse and then becomes AWAKE. The clamp on the slice's outputs
is released when the wake starts, so that the wake report and the acknowledgments of the replay
reach the power agent and the hub.

Every change of state is a commit. The hub starts no broadcast in a cycle in which any core's
power agent commits. A core does not become AWAKE while a broadcast that it issued before a slice
reset is still in service.

.. list-table:: Power agent timing
   :header-rows: 1
   :widths: 70 30

   * - From
     - Cycles
   * - ``req`` rising to the first cycle in which the power agent acts on it
     - 2
   * - A commit to the first cycle in the new state, and to the ports opening or closing
     - 1
   * - A drain or wake pulse on the slice port to its report at the power agent, slice idle
     - 3 (closed), 4 (woken)
   * - RUN rising, resets released, to the first lookup taken after a wake from OFF or from RET
       with an empty queue
     - 8
   * - RUN rising, resets released, to the first lookup taken with N fences queued, where R is
       the cycles from a replayed fence leaving the hub to its acknowledgment reaching the hub
     - N + R + 4, and at least 8

Sleep queue and replay
~~~~~~~~~~~~~~~~~~~~~~

Each core's sleep queue holds ``SQ_DEPTH`` fences in flops, in the order in which the hub served
them. A broadcast served while the core is ASLEEP_RET or REPLAY is appended and acknowledged at
once. One served while the core is ASLEEP_OFF is acknowledged at once and not kept, and the queue
and marker of a core in ASLEEP_OFF are discarded. A broadcast never wakes a sleeping core.

An append to a full queue empties it and sets the core's flush-all marker. While the marker is set
no fence is stored, because the marker covers it. Each overflow is counted in the ``OVERFLOWS``
field of ``CORE_STATUS`` (see `Registers`_) and is signalled to the core's counter bank. A fence
replayed in the cycle of an append frees its place first.

In REPLAY the hub sends the marker first, as a ``FENCE_FLUSH_ALL`` fence, and then the queue in
order, one fence a cycle, on the slice's port for delivered fences. Every replayed fence carries
``replay`` 1, and the slice acknowledges each one in order. Fences that arrive during replay are
appended and replayed after the others. Replayed fences skip steps 1 to 3 of `Fences`_ and are
pipelined at one a cycle, because the woken slice has no walk in flight and empty L2 and walk
caches.

The core leaves REPLAY and its lookups open when, in the queue's next state, the queue is empty,
the marker is clear and every replayed fence is acknowledged, and once the slice has reported
``woken`` for its wake pulse. Leaving REPLAY is a commit, so no broadcast starts in that cycle, and a broadcast
that starts in any earlier cycle is appended and replayed first. A full queue of 16 fences must
replay within 64 cycles, counted from the cycle in which the RUN request reaches the power agent to
the cycle in which the first lookup is taken.

Slice reset without a handshake
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A slice can be reset without a power handshake. When the clamp of the reset sequence rises, the
power agent treats the core as ASLEEP_RET, and as ASLEEP_OFF when ``core_ret_rst_n`` is asserted
too, at once or later in the same reset. The hub acts on the reset in the cycle the clamp rises, as
follows.

* A fence delivered to the core and not yet acknowledged is appended to its sleep queue and counted
  as acknowledged. A slice whose acknowledgment was lost to the reset therefore executes that fence
  a second time, which does no harm. An acknowledgment that reaches the hub in the cycle the clamp
  rises still counts, and the fence is not queued again.
* If the reset cuts a replay short while replayed fences are unacknowledged, the queue collapses to
  the flush-all marker, as on overflow.
* A broadcast from the core that has not started service is dropped, wherever it is (in the slice,
  at the edge of the always-on region or in the hub), and it cannot start in that cycle.
* A broadcast from the core already in service is finished, but its sync done is never sent. The
  core does not become AWAKE until that broadcast has finished.
* A sleep request that was waiting or draining is denied. A RUN request that was raised is kept and
  accepted when the core becomes AWAKE.

When the reset ends, the core wakes without a request, replaying as after RET from ASLEEP_RET and
as from OFF from ASLEEP_OFF. A new broadcast from the core after the reset is served normally.

Protocol model results
~~~~~~~~~~~~~~~~~~~~~~

Two Murphi models of the hub protocol are checked by ``make model``, outside CI. ``model/hub_msg.m``
works at the level of messages, with two cores, three fences, a sleep queue of two, two sleep
requests and one slice reset. ``model/hub_cycle.m`` works cycle by cycle, with the registers between
slice and hub, the report registers of the power agent and the start interlock, with two cores, two
fences (fence 0 issued by core 0 and fence 1 by core 1), a queue of two, two power events and one
reset of core 0. Both check that after a broadcast's last acknowledgment no awake core can hit a
translation it covers, that lookups stay closed until replay drains, that sleep is never accepted
with a broadcast pending, that every broadcast completes or is dropped by its issuer's reset, and
that a message no state expects never arrives. The message model also checks the global order and
that no fence is executed twice except as described above, and it checks for deadlock.

The models leave out the fence steps inside a slice, local fences, lookups and walks. The cycle
model was cut down to run within five minutes. It cannot overflow a queue or fold a fence into a set
marker at its size (the message model does both), it resets only core 0 and only with RET kind, and
it raises clamp and slice reset in the same cycle, which is harsher than the reset sequence in
`Resets`_. It starts requests by fixed priority instead of round robin.

Both models also hold a core out of AWAKE while a broadcast that it issued before a reset is in
service, and the message model lets a core in a slice reset change from ASLEEP_RET to ASLEEP_OFF
when the retention reset comes later in that reset. The cycle model cannot reach the hold on a wake
from OFF, because it resets only with RET kind. The cycle model numbers every drain and wake with
the request bit of `Slice status`_, carries it through the slice and edge registers, and starts a
drain only on the echo of the last request. It leaves out the ``woken`` report, so its cores leave
ASLEEP_OFF and REPLAY without waiting for the wake invalidation, which it does not model. The
message model has no report registers. The hub acts on a start in the start cycle itself, where the cycle model takes one more
cycle, and it counts the state change at a slice reset as a commit, which the cycle model does not.
The last ``make model`` run took 48 s for the message model and 71 s for the cycle model. After
the request bit was added, the cycle model alone was checked with the same rumur options and one
verifier thread: 1,359,379 states in 222 s, no error, every cover hit. The message model did not
change and was not run again.

The rules below were decided by the models. The tests named are unit tests (``make test``), and
tests at the top level are written separately from the RTL.

.. list-table::
   :header-rows: 1
   :widths: 34 28 38

   * - Case found
     - Rule
     - Test
   * - A reset during replay lost fences that had been sent but not acknowledged. Keeping the queue
       behind a new marker replayed older fences after newer ones.
     - The queue collapses to the marker.
     - pwr_reset_replay (dv/unit/pwr) resets the slice in each of the 6 cycles after the first
       replayed fence. A flush-all is replayed, and no lookup after the wake sees a completed fence.
   * - The hub dropped a request on reset while its start logic read the same request, so sync done
       reached the reset slice.
     - A request of a core in reset cannot start.
     - pwr_reset_start resets core 0 at 8 offsets after its broadcast is taken, and hub_orphan
       (dv/unit/hub) resets it with its broadcast queued and in service. No sync done reaches the
       reset slice.
   * - After a deny, a new sleep request read the previous drain's closed report and accepted with a
       broadcast accepted in the first DRAINING cycle.
     - Reports carry the request bit, and a drain starts only on the echo of the last request.
     - pwr_deny_retry raises a second RET request 1 to 4 cycles after a deny while the core
       presents a broadcast, and the power agent checker asserts that sleep is never accepted with
       the pending flag reported.
   * - A start sampled REPLAY in the cycle the core left REPLAY, and its fence was appended to the
       queue of an awake core (DR-13).
     - The start interlock, and the end of replay decided on the queue's next state.
     - pwr_replay_end starts a broadcast at each of 48 offsets from the RUN request, which span the
       end of replay. The checkers assert the interlock and that REPLAY is left only on the hub's
       report.
   * - Sleep accepted with a broadcast still in the registers to the hub (DR-4).
     - Deny while the pending flag is set.
     - pwr_deny_pending: a RET request 0 to 4 cycles after a broadcast is taken is denied each time.
   * - An acknowledgment lost to a reset.
     - Requeue, and allow the second execution.
     - pwr_reset_ack resets the slice at 16 offsets around its acknowledgment of a delivered
       fence, and the issuer gets exactly one done each time. hub_asleep checks the requeue.
   * - A closed report that reached the power agent one register ahead of the pending flag let
       sleep be accepted with a broadcast taken in the first DRAINING cycle.
     - The slice reports closed, idle and pending through the same registers.
     - The cluster closes the ports in the first DRAINING cycle, so no broadcast is taken there.
       pwr_deny_pending covers broadcasts taken up to 4 cycles before the request. The slice's
       register order is not tested by these unit tests.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Case
     - Outcome
   * - One page on several DTLB ports in one cycle
     - Each port gets its own answer in the next cycle. Misses with the same key share one miss-queue
       entry and tag, and misses that differ in access class or privilege share one walk in the L2.
   * - A lookup of page P in the cycle P's walk result reaches the L1
     - The lookup hits in the next cycle, unless the answer is a fault or a fence made it no-fill. It
       never merges into the answered entry, and it never gets the tag that is being freed.
   * - A lookup of a page whose walk result is queued in the L2
     - The lookup is answered from the result, without a second walk, unless the result lacks a
       bit that the lookup may set with A/D update on.
   * - A demand miss and a prefetch probe of one page
     - They share one MSHR and one walk. The demand miss gets the translation or the fault.
   * - A prefetch probe and a covering fence start in one cycle
     - The probe takes no MSHR and makes no walk.
   * - A lookup racing a fence before done
     - The order is free. The lookup may return the old or the new translation.
   * - A lookup after a fence's done
     - It never returns a translation the fence covers.
   * - Two broadcasts from different cores
     - They are served one after the other in the hub's round-robin order, every core executes them
       in that order, and each issuer gets its done after its own broadcast.
   * - A local fence and a delivered broadcast in one slice
     - The fence unit serves them in turn. The order between them is free.
   * - Replayed fences with a local or delivered fence in one slice
     - See `Replayed fences`_. Replayed fences go first at the L1 port and are acknowledged in
       arrival order.
   * - A broadcast racing a slice reset
     - See `Slice reset without a handshake`_. A core in reset counts as acknowledged, and the
       issuer's own broadcast is dropped or finished without a done.
   * - A sleep request racing a broadcast from the same core
     - The request is denied.
   * - A broadcast starting in the cycle a replaying core would become AWAKE
     - The core stays in REPLAY that cycle, and the fence is appended and replayed before lookups
       open.
   * - A broadcast during a wake from OFF
     - It is acknowledged at once for the waking core, whose TLBs are empty and whose ports are
       still closed.
   * - A slice reset during replay
     - Replayed fences not yet acknowledged are replaced by the flush-all marker.
   * - A CSR write with a miss in flight
     - The miss finishes with the old context and answers its waiting lookups. Later lookups use
       the new context and open their own miss-queue entries.
   * - Two cores updating one PTE
     - Each walker reads the PTE and sends its own atomic, and the memory performs them in some
       order. The later atomic finds another old value, counts a mismatch, reads the PTE again and
       sends a second atomic only for a bit that the first did not set. A walker whose read comes
       after the other's atomic sees the bits set and sends none. Both cores get the translation,
       and the PTE ends with every bit that either needed.
   * - A load and a store to one page sharing a walk
     - One atomic sets what the leaf lacks, A for both and D for a non-speculative store, and both
       get the translation. A speculative store gets a miss response with ``nonspec`` 1 when D stays
       clear. A failed D update faults the store only.
   * - A speculative and a non-speculative store to one page
     - With update on they take two DTLB miss-queue entries and share one walk. When both wait
       before the leaf is decoded, one atomic sets A and D and both get the translation. Otherwise
       the speculative store can get ``nonspec`` 1, and the non-speculative store is kept and walked
       again, which sets D.
   * - A store that joins a walk after it started
     - Before the leaf concerned is decoded, its access joins the update. After that, a
       non-speculative store, or any store that finds A clear, is kept and walked again (see
       `Late waiters`_), and a speculative store that finds only D clear gets ``nonspec`` 1.
   * - A demand miss that promotes a prefetch walk, or a fetch that merges into an ITLB hint,
       after the walk decoded a leaf that needs an update
     - The miss gets the translation from a walk sent again (see `Late waiters`_).
   * - A fetch that merges into an ITLB hint in the three cycles before the hint's answer
     - The L2 has not kept the fetch. An ``RSN_A_CLEAR`` answer in a stage with update on sends the
       entry again as a demand miss, and the fetch gets the translation from that walk.
   * - A fence that kills a walk with an atomic out
     - The atomic finishes, and the walk restarts from its root once its R and B are in and reads
       the PTE again. Bits that the atomic wrote stay set, as the privileged architecture allows.
       The fence does not wait for the atomic, which can reach memory after the fence's done, but
       its compare keeps it from changing a PTE that software wrote before the fence.
   * - A drain with an atomic out
     - The slice is not idle until the atomic's R and B are in, so the sleep is accepted after it.
   * - A slice reset with an atomic out
     - The guard keeps presenting an atomic it holds whole until it is accepted, and then discards
       its R and B. The PTE may have been updated, and the miss is lost with the reset like every
       other. The atomic's ID stays blocked until both are in.
   * - A write of menvcfg.ADUE or henvcfg.ADUE with misses in flight
     - See `Changing ADUE`_. Each miss is walked and answered with the bits it was looked up with.
   * - AXI IDs after a slice reset
     - An ID is not reused until its earlier read or atomic has finished, and the R and B beats of
       pre-reset transactions are discarded.
   * - A register access during a slice reset
     - It completes normally.
   * - A prefetch waiting for the L2 in the cycle a fence starts
     - It is withdrawn if the fence covers its context, and offered as usual otherwise.
   * - A training event in the cycle a fence starts
     - It is ignored if the fence covers its context.
   * - A demand miss that merges into a prefetch MSHR in the cycle a drain releases it
     - The merge wins, and the MSHR is kept as a demand one and answers the miss. A miss at L3 after
       the release opens its own MSHR.
   * - A demand miss and a prefetch probe for the same page
     - The miss takes the L2 slot first. If the probe later finds the MSHR, it adds nothing, and a
       miss that finds the prefetch MSHR promotes it.
   * - A counter read in a cycle in which the counter counts
     - The read returns the value before that cycle's event.
   * - A clear in a cycle in which counters count
     - Every counter is 0 after the clear, and the events of that cycle are lost.
   * - A counter write in a cycle in which the counter counts
     - A write of ``COUNTER_LO`` loads the written value and the event counts on top of it. A write
       of ``COUNTER_HI`` changes no counter, so the event counts as usual.

Resets
------

Every reset input is active low and passes through a synchronizer. No port accepts a transfer while
the logic behind it is in reset: lookup and fence ports hold ready low, and the clamp holds the
slice's outputs into the always-on region and the PMP port at 0.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Reset
     - Effect of this reset alone
   * - ``rst_n``
     - Resets the whole cluster, every slice and its retention flops included. Every core starts
       in ASLEEP_OFF and wakes as from OFF, without a request, once its slice has left reset. The
       lookup ports open when the core is AWAKE.
   * - ``core_rst_n[c]``
     - Resets slice c except its retention flops (L1 entries, valid bits and replacement state).
       Outstanding misses, walks and the fence in flight are lost without a response, so you must
       reset the core together with its slice. The hub and the other slices keep running and treat
       the core as in `Slice reset without a handshake`_, unless the core was already asleep after
       an accepted request.
   * - ``core_ret_rst_n[c]``
     - Has no effect unless ``core_rst_n[c]`` is also asserted. During a slice reset it also resets
       the retention flops. A core that is asleep in RET after an accepted request becomes
       ASLEEP_OFF, and its wake is then one from OFF. Its queued fences are dropped by the time
       the reset ends, because that wake invalidates every TLB and walk cache, and
       ``CORE_STATUS`` can count them until then.

A slice reset is sequenced from the always-on region, and both of its edges are synchronized. A
reset pulse of any width is caught. The core's lookup and fence ports of that slice close at once
when ``core_rst_n`` falls (ready drops and requests are ignored), so no request is taken by a slice
that is about to be reset. The clamp rises and every retention write is frozen six cycles after
``core_rst_n`` falls, which leaves the power agent time to see the closed ports (see
`Wake invalidation`_). The slice reset follows three cycles after the clamp, and with it the
retention reset if ``core_ret_rst_n`` was asserted at any time since ``core_rst_n`` fell. Release
runs in reverse. The slice resets are released five cycles after ``core_rst_n`` rises, and the
clamp, the freeze and the port gate drop three cycles later. Because the freeze comes first, no
retention flop is caught part-way through a write.

A pulse of ``core_rst_n`` that comes after the slice resets have been released, while the clamp is
still up, is held until the release has ended. The slice reset then runs again without dropping
the clamp, the freeze or the port gate, so the hub and the power agent see a single reset. It
follows three cycles after the end of the release, with the retention reset if ``core_ret_rst_n``
was asserted in the meantime. A pulse that comes earlier in the sequence falls before or inside
the slice reset in service and needs no second one.

After ``rst_n`` the slices leave reset in the same way. The core's ports open only when its
power agent has made it AWAKE, after the wake invalidation or the replay, so a lookup presented in
the first cycle after a reset is not taken until ready rises.

.. include:: registers.inc.rst

Measured figures
----------------

Every figure below was measured by ``make test``, and the test that measures it is named in the
table. A target is the specification's limit for that figure.

.. list-table::
   :header-rows: 1
   :widths: 40 16 14 30

   * - Figure
     - Measured
     - Target
     - Test (list)
   * - DTLB hits with every port busy, at 16, 48 and 64 entries
     - 3.00 a cycle
     - 3 a cycle
     - dtlb_three_hits (dv/unit/dtlb), dtlb_hit_rate (dv/tb)
   * - L2 hit latency, one lookup a cycle
     - 4 cycles
     - none set
     - hit_latency (dv/unit/l2tlb)
   * - L2 fill writes for 8 walk results arriving on 8 cycles in a row, spread sets and one full set
     - 8 fills over 11 cycles in both
     - none set
     - fill_rate (dv/unit/l2tlb)
   * - Walker cycles added to each read, 8 walks in flight
     - 7
     - 7
     - ptw_latency (dv/unit/ptw)
   * - Demand walks per 100 cycles, nested Sv48 over Sv48x4, random 4 KiB guest pages over
       256 MiB backed by 2 MiB G-stage pages, 40-cycle memory, warm walk caches, 8 walks open
     - 9.95
     - 8
     - ptw_throughput (dv/unit/ptw)
   * - The same with 12 more cycles between an answer and the next walk in its slot
     - 8.83
     - 8
     - ptw_throughput_path12 (dv/unit/ptw)
   * - Reads per walk in the same two runs
     - 1.51 and 1.51
     - none set
     - ptw_throughput, ptw_throughput_path12 (dv/unit/ptw)
   * - The first of these runs with the guest memory backed by 64 KiB G-stage pages, and its reads
       per walk
     - 4.97 walks per 100 cycles, 3.23 reads per walk
     - none set (the target of 8 is for 2 MiB G-stage pages)
     - ptw_throughput_g64k (dv/unit/ptw)
   * - Demand walks per 100 cycles per slice in the cluster, nested Sv39 over Sv39x4, random
       4 KiB guest pages over 256 MiB backed by 64 KiB G-stage pages
     - 4.48 on the slowest of four slices, 3.16 to 3.36 reads per walk
     - none set (the target of 8 is for 2 MiB G-stage pages)
     - walk_throughput_napot (dv/tb/tests)
   * - Demand walks per 100 cycles per slice with every A and D bit clear and both ADUE bits set,
       otherwise as the walker target (slowest of four slices)
     - 4.73, with 1.68 to 1.74 reads per walk
     - none set (the target of 8 is measured with A and D set)
     - walk_throughput_adue (dv/tb/tests)
   * - Reads and atomics of the worst nested Sv48 over Sv48x4 walk with every A and D bit clear
     - 24 reads and 7 atomics
     - 24 reads and 7 atomics at most
     - dir_svadu_worst (dv/tb/tests), ptw_ad_worst (dv/unit/ptw)
   * - Reads of a cold nested Sv48 over Sv48x4 walk whose tables share no G-stage path
     - 24
     - 24
     - ptw_cold_worst (dv/unit/ptw)
   * - Single-address broadcast, four cores awake
     - 21 cycles
     - 40 cycles
     - bcast_latency (dv/tb)
   * - Single-address broadcast while three cores walk in the fenced page's region, worst of 32
     - 140 cycles
     - 40 cycles, plus the rest of one protected walk (`Forward progress`_)
     - bcast_protected_latency (dv/tb/tests)
   * - Single-address broadcast in the hub unit test, 4-cycle L2 drain
     - 19 cycles
     - 40 cycles
     - shootdown_latency (dv/unit/hub)
   * - Full sleep queue of 16, RUN at the power agent to the first lookup, in the power unit
       testbench with a replay round trip of 4 and of 7 cycles
     - 24 and 27 cycles
     - 64 cycles
     - pwr_latency and pwr_latency_slow (dv/unit/pwr)
   * - Sleep queue of 32 at 8 cores, the same measurement
     - 40 cycles
     - none set
     - pwr_latency_sq32_c8 (dv/unit/pwr)
   * - Full sleep queue in the cluster, RUN at the power port to the first lookup, at queue depth
       16 (4 cores), 4 (8 cores) and 32 (2 cores)
     - 29, 17 and 45 cycles
     - 64 cycles at depth 16
     - replay_latency, replay_latency_large and replay_latency_pair (dv/tb)
   * - RUN at the power agent to the first lookup with an empty queue, and after a wake from OFF,
       in the power unit testbench
     - 8 cycles
     - none set
     - pwr_latency (dv/unit/pwr)
   * - Address fence, unfiltered fence and ASID sweep under full demand hits
     - 20, 15 and 306 cycles
     - none set
     - dir_fence_under_hits (dv/tb/tests)
   * - Single-address HFENCE.GVMA
     - 18 cycles
     - none set
     - dir_gvma_latency (dv/tb/tests)
   * - Walks completed during a burst of broadcasts, and without one
     - 493 and 496 per 1,000 cycles
     - none set
     - dir_bcast_burst (dv/tb/tests)
   * - 16 replayed fences back to back, first fence on the fence unit's port to its last
       acknowledgment
     - 18 cycles
     - none set for the unit (the 64-cycle replay target covers the whole cluster)
     - fence_replay_16 (dv/unit/fence), and slice_pwr at the slice ports

A cold 4-read Sv48 walk takes 31 cycles beyond the memory latency of its reads (ptw_latency). The
throughput figures come from the walker testbench, which feeds the walker directly and answers
each read 40 cycles after AR. The second run stands for the rest of the miss path by keeping a
slot busy for 12 cycles after each answer. None of the runs includes the L1 and L2 TLBs of a
slice. In the run over 64 KiB G-stage pages, the 256 MiB of random guest pages lie far beyond the
8 MiB that the G-stage leaf cache covers, so most walks also read one or two G-stage PTEs.

