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
     - AXI4 AR handshake of the walker reads
   * - ``ptw_mem_ar``
     - out
     - zt_axi_ar_t [CORES]
     - AR payload
   * - ``mem_ptw_rvalid``, ``ptw_mem_rready``
     - in, out
     - logic [CORES]
     - AXI4 R handshake
   * - ``mem_ptw_r``
     - in
     - zt_axi_r_t [CORES]
     - R payload
   * - ``ptw_pmp_req``
     - out
     - zt_pmp_req_t [CORES]
     - PMP/PMA check of each walker read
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

``access`` for the DTLB is load or HLVX on ports 0 and 1 and store on port 2, and for the ITLB it
is always ``ACC_FETCH``. An HLV or HSV instruction presents ``virt`` 1 and its effective privilege.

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
     - ``RSP_HIT`` 0, ``RSP_FAULT`` 1, ``RSP_MISS`` 2, ``RSP_RETRY`` 3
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
     - guest-physical address of a guest-page fault, see `Faults`_
   * - ``implicit``
     - logic
     - the guest-page fault happened on a VS-stage page-table read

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

.. list-table:: Other port types
   :header-rows: 1
   :widths: 20 25 55

   * - Type
     - Fields
     - Meaning
   * - zt_pmp_req_t
     - ``valid``, ``addr`` [55:0]
     - a walker read of 8 bytes at ``addr`` to be checked
   * - zt_pmp_rsp_t
     - ``valid``, ``allow``
     - ``allow`` 1 lets the read go out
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
one cycle later on the response port with ``valid`` 1 and one of four kinds.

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
     - No miss-queue entry was free. You must present the lookup again later.

The ports stay ready in normal operation. Ready is low while the slice is in reset and until it has
invalidated its L1s after the reset, and it will also be low while a core drains for sleep or
replays its sleep queue. The three DTLB ports are looked up in the same cycle and do not depend on
each other. Hits update the pseudo-LRU state in port order. When a fetch hits in the last 64 bytes
of its page, the ITLB may also ask the L2 for the next page. That request never answers at the
port. A fault on it is dropped, and the same page is not asked for again until the next fence
starts.

A miss merges into an open miss-queue entry with the same key (4 KiB page, translation context,
access class and privilege), including an entry opened in the same cycle by another port. The DTLB
has 8 entries and the ITLB one demand entry. Each entry is answered by exactly one miss response,
which answers every lookup that named its tag. Miss responses come at most one per cycle on each
miss response port and are never back-pressured, so your core must always take them. The miss
response for a tag always comes after every lookup response that named that tag.

For a translation the miss response carries the host PPN of the 4 KiB page that holds the missing
VA and the effective PBMT, so the physical address is ``{ppn, va[11:0]}``. For a fault it carries
the fault report for the access class of the entry.

The L1 stores a translation one cycle before it sends the miss response, so a lookup of that page
taken in the cycle of the miss response already hits. The L2 writes walk results one at a time, at
most one every 5 cycles, and a result reaches the L1 no sooner than 5 cycles after its walk ends.
A lookup of a page whose result has reached the L2 but is not yet written there is answered from
that result, without a second walk.

Translation context
~~~~~~~~~~~~~~~~~~~

``core_tlb_ctx`` is sampled with every lookup. A miss carries the context it was looked up with to
the end of its walk, so a CSR write while a miss is in flight never mixes two contexts in one walk.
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

AXI4 read master
~~~~~~~~~~~~~~~~

Each slice reads page-table entries through its own AXI4 read master, with the AR and R channels
only. Every read is a single 64-bit beat with RLAST set. The ID is the walker context, so IDs 0 to
``WALK_CTX`` - 1 are used and each ID has at most one read outstanding. The memory can return reads
of different IDs in any order. ``ptw_mem_rready`` is always 1, and every R beat is taken in the cycle
it is presented. An R beat with SLVERR or DECERR ends its walk with an access fault (reason
``RSN_BUS_ERROR``). ARPROT is 001 (privileged, secure, data), and your memory must accept any
ARBURST value.

The AR and R channels are driven by an AXI guard in the always-on region. The guard holds AR stable
until ARREADY, including through a slice reset, and it never issues a read on an ID whose earlier
read has not returned. R beats of reads issued before a slice reset are taken and discarded, and a
sticky status bit records that this happened (see `Registers`_). A beat that the guard has already
registered when the clamp rises is discarded in the same way. After a slice reset, a read whose ID
is still blocked by a pre-reset read holds up every later AR of that slice until the old read
returns.

PMP/PMA check
~~~~~~~~~~~~~

Before each walker read, the slice presents the read's physical address on ``ptw_pmp_req``. Every
cycle with ``valid`` 1 is one check, and your checker must answer in the next cycle with
``pmp_ptw_rsp.valid`` 1 and ``allow``. A denied read is never issued, and its walk ends with an
access fault (reason ``RSN_PMP``). The request is held at 0 while the slice is clamped or in
reset.

Power handshake
~~~~~~~~~~~~~~~

The power controller raises ``req`` with the requested state and holds both until the cluster
answers with ``accept`` or ``deny``. It then drops ``req``, and the cluster drops its answer in
reply. ``req`` passes through a two-flop synchronizer, because the controller may run on its own
clock, so the answer comes at least three cycles after ``req`` rises. The rules for accepting are
in `Power states`_. The power agent is not built yet, and every request is denied.

APB4 port
~~~~~~~~~

The register port is an APB4 completer on a 16-bit address space with 32-bit registers, and its
timing and map are given in `Registers`_. An access to an unmapped offset answers PSLVERR. The port
is in the always-on region, so registers can be accessed while any slice is in reset or asleep.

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
(Sv39x4) or bit 49 (Sv48x4), the lookup answers ``EXC_GUEST_PAGE`` with ``RSN_GPA_RANGE`` and
``fault.gpa`` holds the page base of that address. A final GPA of a VS walk out of range for hgatp
gives the same guest-page fault from the walk.

Entries and matching
~~~~~~~~~~~~~~~~~~~~

An entry holds a final translation, from a VA to a host physical page. For V=1 it combines the VS
stage and the G stage, and its page size is the smaller of the two leaf sizes. Page sizes are 4 KiB,
2 MiB, 1 GiB and 512 GiB. A 512 GiB page, and a combined entry whose G leaf is smaller than its VS
leaf, are held in the L1s only.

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

An entry is only created from PTEs whose A bit is set. A fill first invalidates every L1 entry of
the same context whose range overlaps the new entry, whatever the sizes, so one lookup never matches
two entries, and a translation arriving in the lookup's cycle takes the place of the stored entry.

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
permission is checked before D clear on a store. A clear A bit is a walk fault (see `Faults`_).

On an L1 or L2 hit, a fault other than a G-stage failure or a clear D bit answers ``RSP_FAULT`` at
once. A G-stage failure or D clear on a store is handled as a miss instead, and the walk decides.
The walk then reports the guest-page fault with its GPA, or finds D now set and fills the entry
again. Faults are never cached.

The cluster follows Svade. It never writes A or D, a clear A bit faults, and a store to a page with
D clear faults.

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
     - reserved PTE bits set, or D, A, U or PBMT set in a pointer PTE
   * - 4
     - ``RSN_NONLEAF_LAST``
     - a pointer PTE at the last level
   * - 5
     - ``RSN_PERMISSION``
     - R, W, X or U check failed
   * - 6
     - ``RSN_A_CLEAR``
     - A clear in the leaf
   * - 7
     - ``RSN_D_CLEAR``
     - D clear in the leaf on a store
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
     - page-table read denied by the PMP/PMA check
   * - 13
     - ``RSN_BUS_ERROR``
     - page-table read answered SLVERR or DECERR

The exception is set by the stage whose PTE or check failed. A fault in a first-stage PTE or check
is a page fault. A fault in a G-stage PTE or check is a guest-page fault, including one met while
translating the address of a VS page-table entry. A denied or failed read is an access fault in
either stage. The exception, and so the trap cause, follows the privileged architecture. The reason
is for diagnosis only.

Fault order
~~~~~~~~~~~

A walk does not depend on the access that asked for it, so one walk can answer a load and a store
to the same page. It reports the first fault it meets, in this order:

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
     - a bit of 60 to 54, or N, set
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
     - a leaf with A clear
     - ``RSN_A_CLEAR``

Checks 1 and 2 raise ``EXC_ACCESS`` in either stage. Checks 3 to 10 raise ``EXC_PAGE`` in a
first-stage PTE and ``EXC_GUEST_PAGE`` in a G-stage PTE. The G-stage leaf that maps a VS page table
must also allow a U-mode load (R and U). Neither sstatus.MXR nor vsstatus.MXR applies to these
implicit reads, because the privileged architecture limits MXR to explicit accesses. Otherwise the walk ends with ``EXC_GUEST_PAGE``, ``RSN_PERMISSION`` and
``implicit`` 1.

Each waiting access is then checked against the translation as in `Permission check`_. A fault in
the G-stage walk of the final GPA is reported only to the accesses that the VS leaf allows. An
access that the VS leaf denies (permission or D clear) gets its page fault instead, as the
privileged architecture orders them. The G-stage permission and D checks come last.

``fault.gpa`` is defined only for a guest-page fault. For an explicit access it holds the page
base of the guest-physical address, with bits 11 to 0 zero, and the core adds ``va[11:0]``. For a
fault on a VS page-table read (``implicit`` 1) it holds the full guest-physical address of that PTE.
An access fault reports ``gpa`` 0 and ``implicit`` 0.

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

1. Start. Every walk whose context the fence covers is killed. A killed walk restarts from its root
   and answers only the misses already waiting on it. Covered misses in the L1 miss queues, the L2
   pipeline and the MSHRs take no more merges and write no TLB or walk cache when they complete.
   Covered fills waiting to be written are dropped.
2. L2. An address fence probes the 4 KiB set and the superpage sets of the address. A fence with
   an ASID or VMID filter and no address sweeps the 256 sets, one set per L2 slot, alternating with
   demand lookups. An unfiltered fence clears every valid bit in one cycle.
3. Drain. The fence waits until every L2 lookup that read the valid bits before the last clear, and
   every walk answer issued before it, has been delivered to the L1s.
4. L1. The DTLB and ITLB invalidate every covered entry in one cycle.
5. Done. The core gets ``fence_core_done``, or for a fence delivered by the hub, the hub gets the
   slice's acknowledgment.

Lookups continue during a fence, and they can return a translation that the fence covers until
step 5. After the done pulse of a local fence, no lookup in that slice returns a translation that
the fence covers, and after the done pulse of a broadcast fence at its issuer, no lookup in any
slice does. A miss that was waiting when the
fence started is answered normally, with a translation that may come from the page tables before or
after the fence, and that translation is not kept. A sweep takes up to about 512 cycles under full
demand load. Measured fence times are given in `Measured figures`_.

A fence applies to a walk accepted in the same cycle as its start. A walk whose last read beat
arrives in the cycle of the fence start keeps its result for the misses waiting on it, but the
result is not stored. A walk result that meets a covering clear in the L2, or a covering
invalidate in an L1, in the same cycle is not written, and its waiting lookups still get their
miss response.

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
finished without a sync done if it is in service. A core in REPLAY keeps its request. A delivered
fence counts as acknowledged from the cycle its core is neither AWAKE nor DRAINING.

The hub and the fence unit add the following delays.

.. list-table::
   :header-rows: 1
   :widths: 70 30

   * - From
     - Cycles
   * - A broadcast reaching the idle hub to the delivery at each slice
     - 2
   * - The delivery registered in the slice to its fence start
     - 1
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

.. note::

   The sleep queues, replay and the power agent described in this section and the next are not
   built yet. Their rules were checked by the protocol models only (see `Protocol model results`_).
   The cluster now denies every power request, and it treats every slice reset as a wake from OFF.

A RET or OFF request to an AWAKE core puts it in DRAINING, and the slice closes its lookup and fence
ports. Once the slice reports its ports closed, the power agent denies the request and reopens the
ports if the broadcast-pending flag is set. Otherwise it waits until the slice is idle (no miss,
walk, fill or fence in progress and no delivered fence unacknowledged) and the hub has no broadcast
in service, and then accepts. The core becomes ASLEEP_RET or ASLEEP_OFF and its outputs are clamped.

The ports close a cycle or more after the request, so a broadcast can still be taken in the first
DRAINING cycles, and the pending flag covers it. The slice reports closed, idle and its pending flag
to the power agent through the same registers, so that no report of closed arrives ahead of the
flag. After a deny the power agent enters DRAINING again only when the report shows the ports open,
because the closed report of the earlier drain is still in those registers.

A RUN request is answered after the controller has released the slice's resets. From ASLEEP_OFF
the queue and its marker are discarded, the slice invalidates its L1s, L2 and walk caches without
relying on a reset having cleared them, and the core becomes AWAKE. From ASLEEP_RET the slice first
invalidates its L2 and walk caches, and the core enters REPLAY. Requests that make no sense in the
current state (RUN while AWAKE, a sleep request while DRAINING or REPLAY) are denied.

The hub starts no broadcast in a cycle in which any core's power agent commits a change of state.
Every change in the table of core states above is such a commit, and so is leaving REPLAY.

Sleep queue and replay
~~~~~~~~~~~~~~~~~~~~~~

Each core's sleep queue holds ``SQ_DEPTH`` fences. An append to a full queue empties it and sets
the core's flush-all marker. While the marker is set no fence is stored, and the overflow is
counted. In REPLAY the hub sends the marker as a FLUSH_ALL fence and then the queue, in order, one
per cycle, and sending the marker clears it. Fences that arrive during replay are appended. The core
leaves REPLAY and its lookups open when the queue is empty and the marker clear in the queue's next
state, every replayed fence is acknowledged, and no append is pending from a broadcast that sampled
the core in REPLAY. Replayed fences skip steps 1 to 3, because the woken slice has no walk in flight
and empty L2 and walk caches. A full queue of 16 replays within 64 cycles.

Slice reset without a handshake
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A slice can be reset without a power handshake. The power agent then treats the core as ASLEEP_RET,
or as ASLEEP_OFF when ``core_ret_rst_n`` is asserted too. The hub acts on the reset in the same
cycle as follows.

* A fence delivered to the core and not yet acknowledged is appended to its sleep queue and counted
  as acknowledged. A slice whose acknowledgment was lost to the reset therefore executes that fence
  a second time, which does no harm.
* If the reset cuts a replay short while replayed fences are unacknowledged, the queue collapses to
  the flush-all marker, as on overflow.
* A broadcast from the core that has not started service is dropped, wherever it is (in the slice,
  at the edge of the always-on region or in the hub), and it cannot start in that cycle.
* A broadcast from the core already in service is finished, but its sync done is never sent.
* An acknowledgment pulse that arrives with the reset is ignored.
* A sleep request that was draining is denied.

When the reset ends, the core replays as after RET, or wakes as from OFF. A new broadcast from the
core after the reset is served normally. Until the sleep queues exist, the hub counts a core in
reset as ASLEEP_OFF, so it acknowledges at once, and every slice reset ends with an invalidation of
the L1s.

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

The rules below were decided by the models. Each is also a directed test for the units when they
are built.

.. list-table::
   :header-rows: 1
   :widths: 34 33 33

   * - Case found
     - Rule
     - Test
   * - A reset during replay lost fences that had been sent but not acknowledged. Keeping the queue
       behind a new marker replayed older fences after newer ones.
     - The queue collapses to the marker.
     - Reset the slice in each of the 4 cycles after the first replayed fence. No stale hit after
       the wake, and a flush-all is replayed first.
   * - The hub dropped a request on reset while its start logic read the same request, so sync done
       reached the reset slice.
     - A request of a core in reset cannot start.
     - Reset core 0 in the cycle its request would start. No done on core 0 after the reset.
   * - After a deny, a new sleep request read the previous drain's closed report and accepted with a
       broadcast accepted in the first DRAINING cycle.
     - Enter DRAINING only when the closed report reads 0.
     - Deny, then a new RET request 1 to 4 cycles later with a broadcast in the first DRAINING
       cycle. Deny again.
   * - A start sampled REPLAY in the cycle the core left REPLAY, and its fence was appended to the
       queue of an awake core (DR-13).
     - The start interlock, and the end of replay decided on the queue's next state.
     - Start a broadcast at every offset from 4 cycles before to 4 after the end of replay.
   * - Sleep accepted with a broadcast still in the registers to the hub (DR-4).
     - Deny while the pending flag is set.
     - RET request 0 to 4 cycles after a broadcast is accepted. Deny.
   * - An acknowledgment lost to a reset.
     - Requeue, and allow the second execution.
     - Reset in the cycle after an acknowledgment. One done at the issuer.
   * - A closed report that reached the power agent one register ahead of the pending flag let
       sleep be accepted with a broadcast taken in the first DRAINING cycle.
     - The slice reports closed, idle and pending through the same registers.
     - RET request with a broadcast presented in each of the first 3 DRAINING cycles. Deny.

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
   * - A lookup racing a fence before done
     - The order is free. The lookup may return the old or the new translation.
   * - A lookup after a fence's done
     - It never returns a translation the fence covers.
   * - Two broadcasts from different cores
     - They are served one after the other in the hub's round-robin order, every core executes them
       in that order, and each issuer gets its done after its own broadcast.
   * - A local fence and a delivered broadcast in one slice
     - The fence unit serves them in turn. The order between them is free.
   * - A broadcast racing a slice reset
     - See `Slice reset without a handshake`_. A core in reset counts as acknowledged, and the
       issuer's own broadcast is dropped or finished without a done.
   * - A sleep request racing a broadcast from the same core
     - The request is denied (modelled only).
   * - A CSR write with a miss in flight
     - The miss finishes with the old context and answers its waiting lookups. Later lookups use
       the new context and open their own miss-queue entries.
   * - AXI IDs after a slice reset
     - An ID is not reused until its earlier read has returned, and R beats of pre-reset reads are
       discarded.
   * - A register access during a slice reset
     - It completes normally.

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
     - Resets the whole cluster, every slice and its retention flops included. The L1s are empty
       after it, every core is AWAKE, and the lookup ports open once each slice has invalidated its
       L1s.
   * - ``core_rst_n[c]``
     - Resets slice c except its retention flops (L1 entries, valid bits and replacement state).
       Outstanding misses, walks and the fence in flight are lost without a response, so you must
       reset the core together with its slice. The hub and the other slices keep running and treat
       the core as in `Slice reset without a handshake`_.
   * - ``core_ret_rst_n[c]``
     - Has no effect unless ``core_rst_n[c]`` is also asserted. During a slice reset it also resets
       the retention flops.

A slice reset is sequenced from the always-on region, and both of its edges are synchronized. A
reset pulse of any width is caught. The core's lookup and fence ports of that slice close at once
when ``core_rst_n`` falls (ready drops and requests are ignored), so no request is taken by a slice
that is about to be reset. The clamp rises and every retention write is frozen three cycles after
``core_rst_n`` falls. The slice reset, and the retention reset if ``core_ret_rst_n`` was also
asserted, follow three cycles after the clamp. Release runs in reverse. The slice resets are
released five cycles after ``core_rst_n`` rises, and the clamp, the freeze and the port gate drop
three cycles later. Because the freeze comes first, no retention flop is caught part-way through a
write. After ``rst_n`` the slices leave reset in the same way. A slice that has left reset
invalidates its L1s once and only then raises ready on its lookup ports, so a lookup presented in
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
   * - Walker cycles added to each read, 8 walks in flight
     - 5
     - none set
     - ptw_latency (dv/unit/ptw)
   * - Single-address broadcast, four cores awake
     - 20 cycles
     - 40 cycles
     - bcast_latency (dv/tb)
   * - Single-address broadcast in the hub unit test, 4-cycle L2 drain
     - 18 cycles
     - 40 cycles
     - shootdown_latency (dv/unit/hub)
   * - Address fence, unfiltered fence and ASID sweep under full demand hits
     - 20, 15 and 306 cycles
     - none set
     - dir_fence_under_hits (dv/tb/tests)
   * - Single-address HFENCE.GVMA
     - 17 cycles
     - none set
     - dir_gvma_latency (dv/tb/tests)
   * - Walks completed during a burst of broadcasts, and without one
     - 182 and 192 per 1,000 cycles
     - none set
     - dir_bcast_burst (dv/tb/tests)

A 4-read Sv48 walk takes 23 cycles beyond the memory latency, 5 before the first AR and 3 after
the last R beat. The walker target of 8 demand walks per 100 cycles assumes warm walk caches, which
are not built, and it has not been measured.

Features not built yet
----------------------

The following parts are specified above but not built. Their rules stay as written.

* The walk caches. Every walk reads every level from memory.
* The sleep queues, replay and the power agent. Every power request is denied, and a slice reset
  ends as a wake from OFF.
* The prefetcher.
* The counter banks, which answer PSLVERR.
