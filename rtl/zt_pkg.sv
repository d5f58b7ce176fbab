// Zaragoza-TLB shared definitions

package zt_pkg;

  // Address and identifier widths
  localparam int unsigned VA_W = 64;
  localparam int unsigned PA_W = 56;
  localparam int unsigned GPA_W = 50;
  localparam int unsigned PPN_W = 44;
  localparam int unsigned VPN_W = 38;
  localparam int unsigned OFFSET_W = 12;
  localparam int unsigned ASID_W = 16;
  localparam int unsigned VMID_W = 14;
  localparam int unsigned PTE_W = 64;

  // Structure sizes
  localparam int unsigned DTLB_PORTS = 3;
  localparam int unsigned DTLB_MQ_DEPTH = 8;
  localparam int unsigned ITLB_ENTRIES = 32;
  localparam int unsigned ITLB_MQ_DEPTH = 2;
  localparam int unsigned MQ_TAG_W = 3;
  localparam int unsigned L2_MSHRS = 16;
  localparam int unsigned MSHR_W = 4;
  localparam int unsigned L2_PREF_MSHRS = 6;
  localparam int unsigned L2_SETS = 256;
  localparam int unsigned L2_WAYS = 8;
  localparam int unsigned L2_SP_SETS = 64;
  localparam int unsigned L2_SP_WAYS = 4;
  localparam int unsigned L2_WIDTH = 128;
  localparam int unsigned L2_SP_WIDTH = 256;
  localparam int unsigned AXI_ID_W = 3;
  localparam int unsigned AXI_DATA_W = 64;
  localparam int unsigned APB_ADDR_W = 16;
  localparam int unsigned APB_DATA_W = 32;
  localparam int unsigned PERF_W = 48;
  localparam int unsigned MISMATCH_COUNT_W = 2;

  // Failed A/D updates one walk can carry. Only a failed D update of the VS leaf leaves accesses
  // that can still fail an update, at the G-stage leaf of the final GPA.
  localparam int unsigned UPDATE_FAILURES = 2;

  // Parameter defaults and ranges
  localparam int unsigned CORES_DEFAULT = 4;
  localparam int unsigned CORES_MIN = 1;
  localparam int unsigned CORES_MAX = 8;
  localparam int unsigned DTLB_ENTRIES_DEFAULT = 48;
  localparam int unsigned DTLB_ENTRIES_MIN = 16;
  localparam int unsigned DTLB_ENTRIES_MAX = 64;
  localparam int unsigned WALK_CTX_DEFAULT = 8;
  localparam int unsigned WALK_CTX_MIN = 2;
  localparam int unsigned WALK_CTX_MAX = 8;
  localparam int unsigned SQ_DEPTH_DEFAULT = 16;
  localparam int unsigned SQ_DEPTH_MIN = 4;
  localparam int unsigned SQ_DEPTH_MAX = 32;

  typedef logic [VPN_W-1:0] zt_vpn_t;
  typedef logic [PPN_W-1:0] zt_ppn_t;
  typedef logic [ASID_W-1:0] zt_asid_t;
  typedef logic [VMID_W-1:0] zt_vmid_t;
  typedef logic [MQ_TAG_W-1:0] zt_mq_tag_t;
  typedef logic [MSHR_W-1:0] zt_mshr_id_t;

  // Translation modes (satp, vsatp and hgatp MODE encodings)
  localparam logic [3:0] MODE_BARE = 4'd0;
  localparam logic [3:0] MODE_SV39 = 4'd8;
  localparam logic [3:0] MODE_SV48 = 4'd9;

  typedef struct packed {
    logic [3:0] mode;
    zt_asid_t asid;
    zt_ppn_t ppn;
  } zt_satp_t;

  typedef struct packed {
    logic [3:0] mode;
    logic [1:0] zero;
    zt_vmid_t vmid;
    zt_ppn_t ppn;
  } zt_hgatp_t;

  // Translation context as presented by the core
  typedef struct packed {
    zt_satp_t satp;
    zt_satp_t vsatp;
    zt_hgatp_t hgatp;
    logic sum;
    logic mxr;
    logic vsum;
    logic vmxr;
    logic menv_pbmte;
    logic henv_pbmte;
    logic menv_adue;
    logic henv_adue;
  } zt_ctx_t;

  typedef enum logic [1:0] {
    ACC_LOAD = 2'd0,
    ACC_STORE = 2'd1,
    ACC_HLVX = 2'd2,
    ACC_FETCH = 2'd3
  } zt_access_e;

  // Accesses that wait on one walk, one bit per kind and privilege (bit 1 S-mode, bit 0 U-mode).
  // store_spec is a store the LSU may still cancel, and may set A but never D.
  typedef struct packed {
    logic [1:0] load;
    logic [1:0] hlvx;
    logic [1:0] fetch;
    logic [1:0] store_spec;
    logic [1:0] store;
  } zt_access_set_t;

  typedef enum logic [1:0] {
    PRIV_U = 2'd0,
    PRIV_S = 2'd1,
    PRIV_RSVD = 2'd2,
    PRIV_M = 2'd3
  } zt_priv_e;

  // Page sizes in increasing order, so sizes compare by value; a size is not a level
  typedef enum logic [2:0] {
    SIZE_4K = 3'd0,
    SIZE_64K = 3'd1,
    SIZE_2M = 3'd2,
    SIZE_1G = 3'd3,
    SIZE_512G = 3'd4
  } zt_size_e;

  // Per piece of a VPN, whether two VPNs agree there: VPN[3:0], VPN[8:4], then one piece per
  // level above level 0
  localparam int unsigned VPN_PIECES = 5;
  typedef logic [VPN_PIECES-1:0] zt_vpn_equal_t;

  typedef enum logic [1:0] {
    EXC_NONE = 2'd0,
    EXC_PAGE = 2'd1,
    EXC_GUEST_PAGE = 2'd2,
    EXC_ACCESS = 2'd3
  } zt_exc_e;

  typedef enum logic [3:0] {
    RSN_NONE = 4'd0,
    RSN_INVALID = 4'd1,
    RSN_RESERVED_ENC = 4'd2,
    RSN_RESERVED_BITS = 4'd3,
    RSN_NONLEAF_LAST = 4'd4,
    RSN_PERMISSION = 4'd5,
    RSN_A_CLEAR = 4'd6,
    RSN_D_CLEAR = 4'd7,
    RSN_MISALIGNED = 4'd8,
    RSN_PBMT = 4'd9,
    RSN_NONCANONICAL = 4'd10,
    RSN_GPA_RANGE = 4'd11,
    RSN_PMP = 4'd12,
    RSN_BUS_ERROR = 4'd13
  } zt_reason_e;

  // Fault report; gpa is the PTE address for an implicit access, else the page base
  typedef struct packed {
    zt_exc_e exc;
    zt_reason_e reason;
    logic [GPA_W-1:0] gpa;
    logic implicit;
  } zt_fault_t;

  typedef struct packed {
    zt_exc_e exc;
    zt_reason_e reason;
  } zt_check_t;

  // One failed update: the accesses that needed it and their fault. An empty set marks an
  // unused entry, and a walk fills the entries in order.
  typedef struct packed {
    zt_access_set_t access;
    zt_fault_t fault;
  } zt_update_failure_t;

  typedef zt_update_failure_t [UPDATE_FAILURES-1:0] zt_update_failures_t;

  // PTE permission bits in PTE order (D A G U X W R)
  typedef struct packed {
    logic d;
    logic a;
    logic g;
    logic u;
    logic x;
    logic w;
    logic r;
  } zt_perm_t;

  // Entry tag; vpn holds VA[49:12] (GPA[49:12] when the first stage is Bare)
  typedef struct packed {
    logic virt;
    zt_vmid_t vmid;
    zt_asid_t asid;
    logic glob;
    logic s1_bare;
    logic g_bare;
    zt_vpn_t vpn;
    zt_size_e size;
  } zt_etag_t;

  // Final translation: host PPN of the page, both stages' permissions, effective PBMT
  typedef struct packed {
    zt_ppn_t ppn;
    zt_size_e vs_size;
    zt_perm_t perm_vs;
    zt_perm_t perm_g;
    logic [1:0] pbmt;
  } zt_leaf_t;

  typedef struct packed {
    zt_etag_t tag;
    zt_leaf_t leaf;
  } zt_entry_t;

  // Lookup port (DTLB and ITLB)
  typedef struct packed {
    logic valid;
    logic [VA_W-1:0] va;
    zt_access_e access;
    logic virt;
    zt_priv_e priv;
    logic nonspec;
  } zt_lookup_req_t;

  // RSP_NONSPEC asks the LSU to present the store again once it is non-speculative
  typedef enum logic [2:0] {
    RSP_HIT = 3'd0,
    RSP_FAULT = 3'd1,
    RSP_MISS = 3'd2,
    RSP_RETRY = 3'd3,
    RSP_NONSPEC = 3'd4
  } zt_rsp_kind_e;

  typedef struct packed {
    logic valid;
    zt_rsp_kind_e kind;
    logic [PA_W-1:0] pa;
    logic [1:0] pbmt;
    zt_mq_tag_t tag;
    zt_fault_t fault;
  } zt_lookup_rsp_t;

  // Miss response: the 4 KiB page of the miss, a fault, or retry once non-speculative
  typedef struct packed {
    logic valid;
    zt_mq_tag_t tag;
    zt_ppn_t ppn;
    logic [1:0] pbmt;
    zt_fault_t fault;
    logic nonspec;
  } zt_miss_rsp_t;

  // L1 miss to the L2
  typedef struct packed {
    logic valid;
    zt_mq_tag_t tag;
    zt_vpn_t vpn;
    zt_access_e access;
    zt_priv_e priv;
    logic virt;
    zt_ctx_t ctx;
    logic hint;
    logic nofill;
    logic nonspec;
  } zt_l2_req_t;

  // L2 answer to an L1; waiters is a mask of miss-queue tags. A waiter whose access is in the set
  // of an update failure takes that failure's fault instead of the entry. final_gpa_fault marks
  // a fault met in the G-stage walk of the final GPA, which only the accesses that the VS leaf
  // allows take.
  typedef struct packed {
    logic valid;
    logic [DTLB_MQ_DEPTH-1:0] waiters;
    zt_entry_t entry;
    logic [GPA_W-1:0] gpa;
    zt_fault_t fault;
    logic final_gpa_fault;
    logic nofill;
    zt_update_failures_t update_failures;
  } zt_l2_rsp_t;

  // Prefetch probe and training
  typedef struct packed {
    logic valid;
    zt_vpn_t vpn;
    logic virt;
    zt_ctx_t ctx;
  } zt_pref_req_t;

  typedef struct packed {
    logic valid;
    logic demand_miss;
    logic pref_hit;
    zt_vpn_t vpn;
    logic virt;
    zt_vmid_t vmid;
    zt_asid_t asid;
    logic useful;
    logic useless;
  } zt_pref_train_t;

  // Walks; a walk sent again (resent) counts one kill and ignores every walk-cache hit
  typedef struct packed {
    logic valid;
    zt_mshr_id_t mshr;
    zt_vpn_t vpn;
    logic virt;
    zt_ctx_t ctx;
    logic prefetch;
    logic nofill;
    zt_access_set_t access;
    logic resent;
  } zt_walk_req_t;

  // Promotion of a prefetch walk to a demand walk (promote), or a merge that adds its access
  typedef struct packed {
    logic valid;
    zt_mshr_id_t mshr;
    logic promote;
    zt_access_set_t access;
  } zt_walk_promote_t;

  // A waiter whose access is in the set of an update failure takes that failure's fault.
  // final_gpa_fault is as in the L2 answer.
  // cached marks a walk that a walk-cache hit took part in.
  typedef struct packed {
    logic valid;
    zt_mshr_id_t mshr;
    zt_entry_t entry;
    logic [GPA_W-1:0] gpa;
    zt_fault_t fault;
    logic final_gpa_fault;
    logic nofill;
    zt_update_failures_t update_failures;
    logic cached;
  } zt_walk_rsp_t;

  // Fences
  typedef enum logic [1:0] {
    FENCE_SFENCE_VMA = 2'd0,
    FENCE_HFENCE_VVMA = 2'd1,
    FENCE_HFENCE_GVMA = 2'd2,
    FENCE_FLUSH_ALL = 2'd3
  } zt_fence_kind_e;

  // addr is a VA, or a GPA for HFENCE.GVMA; HFENCE.VVMA always filters by vmid
  typedef struct packed {
    zt_fence_kind_e kind;
    logic has_addr;
    logic [VA_W-1:0] addr;
    logic has_asid;
    zt_asid_t asid;
    logic has_vmid;
    zt_vmid_t vmid;
    logic broadcast;
    logic replay;
  } zt_fence_t;

  typedef struct packed {
    logic valid;
    zt_fence_t fence;
  } zt_fence_req_t;

  typedef struct packed {
    logic start;
    logic inval;
    zt_fence_t fence;
  } zt_l1_fence_t;

  typedef enum logic [2:0] {
    L2F_START = 3'd0,
    L2F_PROBE = 3'd1,
    L2F_SWEEP = 3'd2,
    L2F_FLASH_ALL = 3'd3,
    L2F_FLASH_VIRT = 3'd4,
    L2F_DRAIN = 3'd5
  } zt_l2_fence_op_e;

  typedef struct packed {
    logic valid;
    zt_l2_fence_op_e op;
    logic [7:0] index;
    zt_fence_t fence;
  } zt_l2_fence_req_t;

  // L2 TLB pipeline slot, fill write and replacement widths
  localparam int unsigned L2_SET_W = $clog2(L2_SETS);
  localparam int unsigned L2_SP_SET_W = $clog2(L2_SP_SETS);
  localparam int unsigned L2_WAY_W = $clog2(L2_WAYS);
  localparam int unsigned L2_SP_WAY_1G = L2_SP_WAYS - 1;
  localparam int unsigned L2_SP_WAY_64K = L2_SP_WAYS - 2;

  typedef enum logic [2:0] {
    L2OP_LOOKUP = 3'd0,
    L2OP_PREF   = 3'd1,
    L2OP_FILL   = 3'd2,
    L2OP_PROBE  = 3'd3,
    L2OP_SWEEP  = 3'd4
  } zt_l2_op_e;

  typedef struct packed {
    logic valid;
    zt_l2_op_e kind;
    logic itlb;
    logic hint;
    zt_mq_tag_t tag;
    zt_access_e access;
    zt_priv_e priv;
    logic nofill;
    logic sp_read;
    logic virt;
    zt_vpn_t vpn;
    zt_vmid_t vmid;
    zt_asid_t asid;
    logic s1_bare;
    logic g_bare;
    zt_ctx_t ctx;
    zt_mshr_id_t mshr;
    logic [L2_SET_W-1:0] set;
    logic [L2_SP_SET_W-1:0] set_2m;
    logic [L2_SP_SET_W-1:0] set_1g;
    zt_fence_t fence;
    logic [L2_SP_SET_W-1:0] set_64k;
    logic nonspec;
  } zt_l2_op_t;

  // Fill write; sp selects the superpage array (64 KiB pages in way 2, 1 GiB pages in way 3)
  typedef struct packed {
    logic valid;
    logic sp;
    logic [L2_WAY_W-1:0] way;
    logic [L2_SET_W-1:0] set;
    logic [L2_SP_SET_W-1:0] set_2m;
    logic [L2_SP_SET_W-1:0] set_1g;
    zt_entry_t entry;
    logic pref;
    logic [L2_WAYS-1:0] dup;
    logic [L2_SP_WAYS-1:0] dup_sp;
    zt_mshr_id_t mshr;
    logic [L2_SP_SET_W-1:0] set_64k;
  } zt_l2_write_t;

  // AXI4 read channels
  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    logic [PA_W-1:0] addr;
    logic [7:0] len;
    logic [2:0] size;
    logic [1:0] burst;
    logic [2:0] prot;
  } zt_axi_ar_t;

  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    logic [AXI_DATA_W-1:0] data;
    logic [1:0] resp;
    logic last;
  } zt_axi_r_t;

  // AXI5 write channels, used only for AtomicCompare of one PTE: 16 outbound bytes in two
  // beats (compare value first, then swap value), AWSIZE 8 bytes, AWLEN 1, AWBURST INCR when
  // the PTE address is 16-byte aligned and WRAP otherwise. The old value returns on R.
  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    logic [PA_W-1:0] addr;
    logic [7:0] len;
    logic [2:0] size;
    logic [1:0] burst;
    logic [2:0] prot;
    logic [5:0] atop;
  } zt_axi_aw_t;

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_DATA_W/8-1:0] strb;
    logic last;
  } zt_axi_w_t;

  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    logic [1:0] resp;
  } zt_axi_b_t;

  localparam logic [5:0] AXI_ATOP_COMPARE = 6'b110001;
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;
  localparam logic [1:0] AXI_BURST_WRAP = 2'b10;

  localparam logic [1:0] AXI_RESP_OKAY = 2'b00;
  localparam logic [1:0] AXI_RESP_EXOKAY = 2'b01;
  localparam logic [1:0] AXI_RESP_SLVERR = 2'b10;
  localparam logic [1:0] AXI_RESP_DECERR = 2'b11;

  // PMP/PMA check of walker reads
  // write is set for the check ahead of an atomic
  typedef struct packed {
    logic valid;
    logic [PA_W-1:0] addr;
    logic write;
  } zt_pmp_req_t;

  typedef struct packed {
    logic valid;
    logic allow;
  } zt_pmp_rsp_t;

  // Power handshake and core states
  typedef enum logic [1:0] {
    PWR_RUN = 2'd0,
    PWR_RET = 2'd1,
    PWR_OFF = 2'd2
  } zt_pwr_state_e;

  typedef struct packed {
    logic req;
    zt_pwr_state_e state;
  } zt_pwr_req_t;

  typedef struct packed {
    logic accept;
    logic deny;
  } zt_pwr_rsp_t;

  typedef enum logic [2:0] {
    CS_AWAKE = 3'd0,
    CS_DRAINING = 3'd1,
    CS_ASLEEP_RET = 3'd2,
    CS_ASLEEP_OFF = 3'd3,
    CS_REPLAY = 3'd4
  } zt_core_state_e;

  // Power agent to slice, registered at both ends. seq changes with every drain and every wake.
  typedef struct packed {
    logic drain;
    logic wake_ret;
    logic wake_off;
    logic seq;
  } zt_pwr_slice_t;

  // Slice to power agent, registered at both ends. seq echoes the request that closed and woken
  // answer.
  typedef struct packed {
    logic closed;
    logic woken;
    logic seq;
    logic idle;
    logic bcast_pending;
  } zt_slice_pwr_t;

  // APB4
  typedef struct packed {
    logic psel;
    logic penable;
    logic pwrite;
    logic [APB_ADDR_W-1:0] paddr;
    logic [APB_DATA_W-1:0] pwdata;
    logic [APB_DATA_W/8-1:0] pstrb;
    logic [2:0] pprot;
  } zt_apb_req_t;

  typedef struct packed {
    logic [APB_DATA_W-1:0] prdata;
    logic pready;
    logic pslverr;
  } zt_apb_rsp_t;

  // Prefetcher settings held in a core's counter bank
  typedef struct packed {
    logic enable;
    logic [15:0] interval;
    logic [7:0] accuracy_high;
    logic [7:0] accuracy_low;
    logic [7:0] reads_high;
  } zt_pref_cfg_t;

  // Hub access to one core's counter bank; the bank answers in the next cycle
  typedef struct packed {
    logic valid;
    logic write;
    logic [7:0] offset;
    logic [APB_DATA_W-1:0] wdata;
    logic [APB_DATA_W/8-1:0] strb;
  } zt_bank_req_t;

  typedef struct packed {
    logic valid;
    logic [APB_DATA_W-1:0] rdata;
    logic err;
  } zt_bank_rsp_t;

  // Counter event pulses from a slice
  typedef struct packed {
    logic l1d_miss;
    logic l1i_miss;
    logic l2_miss;
    logic demand_walk;
    logic prefetch_walk;
    logic demand_read;
    logic prefetch_read;
    logic fence_done;
    logic walk_killed;
    logic [1:0] throttle;
    logic atomic;
    logic [MISMATCH_COUNT_W-1:0] atomic_mismatch;
  } zt_event_t;

  // Size of a page in 4 KiB pages, as a VPN mask of the bits above the page
  function automatic zt_vpn_t zt_size_mask(input zt_size_e size);
    unique case (size)
      SIZE_4K: zt_size_mask = '1;
      SIZE_64K: zt_size_mask = {{(VPN_W - 4) {1'b1}}, 4'd0};
      SIZE_2M: zt_size_mask = {{(VPN_W - 9) {1'b1}}, 9'd0};
      SIZE_1G: zt_size_mask = {{(VPN_W - 18) {1'b1}}, 18'd0};
      default: zt_size_mask = {{(VPN_W - 27) {1'b1}}, 27'd0};
    endcase
  endfunction

  // Page size of a leaf at one level of a table (level 0 holds 4 KiB pages)
  function automatic zt_size_e zt_level_size(input logic [1:0] level);
    unique case (level)
      2'd0: return SIZE_4K;
      2'd1: return SIZE_2M;
      2'd2: return SIZE_1G;
      default: return SIZE_512G;
    endcase
  endfunction

  function automatic zt_vpn_t zt_va_vpn(input logic [VA_W-1:0] va);
    zt_va_vpn = va[VPN_W+OFFSET_W-1:OFFSET_W];
  endfunction

  // Resolved translation regime of one access
  typedef struct packed {
    logic bare;
    logic s1_bare;
    logic g_bare;
    logic [3:0] s1_mode;
    logic [3:0] g_mode;
  } zt_regime_t;

  function automatic zt_regime_t zt_regime(input zt_ctx_t ctx, input logic virt,
                                           input zt_priv_e priv);
    zt_regime_t regime;
    regime.s1_mode = virt ? ctx.vsatp.mode : ctx.satp.mode;
    regime.g_mode = virt ? ctx.hgatp.mode : MODE_BARE;
    regime.s1_bare = (regime.s1_mode == MODE_BARE) || (priv == PRIV_M);
    regime.g_bare = (regime.g_mode == MODE_BARE) || (priv == PRIV_M);
    regime.bare = regime.s1_bare && regime.g_bare;
    return regime;
  endfunction

  // VA sign extension for Sv39 and Sv48
  function automatic logic zt_va_canonical(input logic [VA_W-1:0] va, input logic [3:0] mode);
    if (mode == MODE_SV39) return (&va[VA_W-1:38]) || !(|va[VA_W-1:38]);
    if (mode == MODE_SV48) return (&va[VA_W-1:47]) || !(|va[VA_W-1:47]);
    return 1'b1;
  endfunction

  // Guest-physical range for Sv39x4 and Sv48x4
  function automatic logic zt_gpa_in_range(input logic [VA_W-1:0] gpa, input logic [3:0] mode);
    if (mode == MODE_SV39) return !(|gpa[VA_W-1:41]);
    if (mode == MODE_SV48) return !(|gpa[VA_W-1:50]);
    return 1'b1;
  endfunction

  // Report a GPA that does not fit fault.gpa as 0, so that the core writes htval 0
  function automatic logic [GPA_W-1:0] zt_fault_gpa(input logic [VA_W-1:0] gpa);
    return (|gpa[VA_W-1:GPA_W]) ? '0 : gpa[GPA_W-1:0];
  endfunction

  // PTE PBMT field: 3 is reserved, and a nonzero value needs PBMTE
  function automatic logic zt_pbmt_ok(input logic [1:0] pbmt, input logic pbmte);
    return (pbmt != 2'd3) && (pbmte || (pbmt == 2'd0));
  endfunction

  // Effective PBMT of a two-stage translation: a nonzero VS-stage value wins
  function automatic logic [1:0] zt_pbmt_combine(input logic [1:0] vs_pbmt,
                                                 input logic [1:0] g_pbmt);
    return (vs_pbmt != 2'd0) ? vs_pbmt : g_pbmt;
  endfunction

  // Permission check of one access against a leaf, first stage before G stage.
  // s1_bare and g_bare skip a stage. A clear is checked although fills need it set.
  function automatic zt_check_t zt_perm_check(input zt_leaf_t leaf, input logic virt,
                                              input logic s1_bare, input logic g_bare,
                                              input zt_access_e access, input zt_priv_e priv,
                                              input zt_ctx_t ctx);
    zt_check_t result;
    logic sum;
    logic mxr;
    logic allowed;
    result.exc = EXC_NONE;
    result.reason = RSN_NONE;

    // check the first stage
    if (!s1_bare) begin
      sum = virt ? ctx.vsum : ctx.sum;
      mxr = virt ? (ctx.vmxr || ctx.mxr) : ctx.mxr;
      unique case (access)
        ACC_FETCH: allowed = leaf.perm_vs.x;
        ACC_HLVX: allowed = leaf.perm_vs.x;
        ACC_STORE: allowed = leaf.perm_vs.w;
        default: allowed = leaf.perm_vs.r || (mxr && leaf.perm_vs.x);
      endcase
      if (priv == PRIV_U && !leaf.perm_vs.u) allowed = 1'b0;
      if (priv == PRIV_S && leaf.perm_vs.u && (access == ACC_FETCH || !sum)) allowed = 1'b0;
      if (!allowed) begin
        result.exc = EXC_PAGE;
        result.reason = RSN_PERMISSION;
        return result;
      end
      if (!leaf.perm_vs.a) begin
        result.exc = EXC_PAGE;
        result.reason = RSN_A_CLEAR;
        return result;
      end
      if (access == ACC_STORE && !leaf.perm_vs.d) begin
        result.exc = EXC_PAGE;
        result.reason = RSN_D_CLEAR;
        return result;
      end
    end

    // check the G stage, where every access counts as a user access
    if (virt && !g_bare) begin
      unique case (access)
        ACC_FETCH: allowed = leaf.perm_g.x;
        ACC_HLVX: allowed = leaf.perm_g.x;
        ACC_STORE: allowed = leaf.perm_g.w;
        default: allowed = leaf.perm_g.r || (ctx.mxr && leaf.perm_g.x);
      endcase
      if (!leaf.perm_g.u) allowed = 1'b0;
      if (!allowed) begin
        result.exc = EXC_GUEST_PAGE;
        result.reason = RSN_PERMISSION;
        return result;
      end
      if (!leaf.perm_g.a) begin
        result.exc = EXC_GUEST_PAGE;
        result.reason = RSN_A_CLEAR;
        return result;
      end
      if (access == ACC_STORE && !leaf.perm_g.d) begin
        result.exc = EXC_GUEST_PAGE;
        result.reason = RSN_D_CLEAR;
        return result;
      end
    end
    return result;
  endfunction

  // A hit that fails only in a way a fresh walk can report with its GPA, or with
  // D now set, is sent down the miss path instead of faulting
  function automatic logic zt_check_rewalk(input zt_check_t check);
    return (check.exc == EXC_GUEST_PAGE) || (check.reason == RSN_D_CLEAR);
  endfunction

  // A walk fault on the final GPA, which a first-stage fault on the leaf overrides. The walker
  // marks it, because an access fault there looks like one on any other read.
  function automatic logic zt_final_gpa_fault(input zt_l2_rsp_t rsp);
    return rsp.final_gpa_fault && (rsp.fault.exc != EXC_NONE);
  endfunction

  // Hardware A/D update of the stage that a check failed in (a G-stage failure is a guest-page
  // fault). henvcfg.ADUE reads zero while menvcfg.ADUE is clear.
  function automatic logic zt_update_on(input zt_ctx_t ctx, input logic virt, input zt_exc_e exc);
    if (exc == EXC_GUEST_PAGE) return ctx.menv_adue;
    return virt ? (ctx.menv_adue && ctx.henv_adue) : ctx.menv_adue;
  endfunction

  // Access set holding one access
  function automatic zt_access_set_t zt_access_one(input zt_access_e access, input zt_priv_e priv,
                                                   input logic nonspec);
    zt_access_set_t set;
    logic [1:0] bit_priv;
    set = '0;
    bit_priv = (priv == PRIV_U) ? 2'b01 : 2'b10;
    unique case (access)
      ACC_LOAD: set.load = bit_priv;
      ACC_HLVX: set.hlvx = bit_priv;
      ACC_FETCH: set.fetch = bit_priv;
      default: begin
        if (nonspec) set.store = bit_priv;
        else set.store_spec = bit_priv;
      end
    endcase
    return set;
  endfunction

  function automatic logic zt_access_in(input zt_access_set_t set, input zt_access_e access,
                                        input zt_priv_e priv, input logic nonspec);
    return |(set & zt_access_one(access, priv, nonspec));
  endfunction

  // Accesses of every failed update of a walk
  function automatic zt_access_set_t zt_failed_accesses(input zt_update_failures_t failures);
    zt_access_set_t set;
    set = '0;
    for (int i = 0; i < UPDATE_FAILURES; i++) set |= failures[i].access;
    return set;
  endfunction

  // Fault of the failed update that an access needed, zero when it needed none
  function automatic zt_fault_t zt_failure_fault(input zt_update_failures_t failures,
                                                 input zt_access_e access, input zt_priv_e priv,
                                                 input logic nonspec);
    zt_fault_t fault;
    fault = '0;
    for (int i = UPDATE_FAILURES - 1; i >= 0; i--) begin
      if (zt_access_in(failures[i].access, access, priv, nonspec)) fault = failures[i].fault;
    end
    return fault;
  endfunction

  // Miss-queue answer of one waiting entry, checked for its own access; nonspec asks a
  // speculative store to come back non-speculative
  typedef struct packed {
    zt_ppn_t ppn;
    logic [1:0] pbmt;
    zt_fault_t fault;
    logic nonspec;
  } zt_mq_answer_t;

  function automatic zt_mq_answer_t zt_mq_answer(input zt_l2_rsp_t rsp, input zt_vpn_t vpn,
                                                 input logic virt, input zt_access_e access,
                                                 input zt_priv_e priv, input logic nonspec,
                                                 input zt_ctx_t ctx);
    zt_mq_answer_t answer;
    zt_check_t check;
    zt_check_t s1_check;
    zt_ppn_t mask;
    s1_check = zt_perm_check(rsp.entry.leaf, virt, rsp.entry.tag.s1_bare, 1'b1, access, priv, ctx);
    check = zt_perm_check(rsp.entry.leaf, virt, rsp.entry.tag.s1_bare, rsp.entry.tag.g_bare, access,
                          priv, ctx);
    mask = {{(PPN_W - VPN_W) {1'b1}}, zt_size_mask(rsp.entry.tag.size)};
    answer.ppn = (rsp.entry.leaf.ppn & mask) | ({{(PPN_W - VPN_W) {1'b0}}, vpn} & ~mask);
    answer.pbmt = rsp.entry.leaf.pbmt;
    answer.fault = '0;
    answer.nonspec = 1'b0;

    // report a first-stage fault on the leaf ahead of a G-stage fault on the final GPA
    if (zt_final_gpa_fault(rsp) && (s1_check.exc != EXC_NONE)) begin
      answer.fault.exc = s1_check.exc;
      answer.fault.reason = s1_check.reason;
    end else if (rsp.fault.exc != EXC_NONE) begin
      answer.fault = rsp.fault;
    end else if (check.exc != EXC_NONE) begin
      answer.fault.exc = check.exc;
      answer.fault.reason = check.reason;
      if (check.exc == EXC_GUEST_PAGE) answer.fault.gpa = rsp.gpa;
    end

    // a failed update faults only the accesses that needed it
    if (zt_access_in(zt_failed_accesses(rsp.update_failures), access, priv, nonspec)) begin
      answer.fault = zt_failure_fault(rsp.update_failures, access, priv, nonspec);
    end

    // a speculative store that meets D clear with update on comes back non-speculative
    if ((access == ACC_STORE) && !nonspec && (answer.fault.reason == RSN_D_CLEAR) &&
        (answer.fault.exc != EXC_ACCESS) && zt_update_on(ctx, virt, answer.fault.exc)) begin
      answer.fault = '0;
      answer.nonspec = 1'b1;
    end
    if (answer.fault.exc != EXC_NONE || answer.nonspec) begin
      answer.ppn  = '0;
      answer.pbmt = '0;
    end
    return answer;
  endfunction

  // RISC-V exception cause of a fault
  function automatic logic [4:0] zt_cause(input zt_exc_e exc, input zt_access_e access);
    unique case (exc)
      EXC_PAGE: return (access == ACC_FETCH) ? 5'd12 : (access == ACC_STORE) ? 5'd15 : 5'd13;
      EXC_GUEST_PAGE: return (access == ACC_FETCH) ? 5'd20 : (access == ACC_STORE) ? 5'd23 : 5'd21;
      EXC_ACCESS: return (access == ACC_FETCH) ? 5'd1 : (access == ACC_STORE) ? 5'd7 : 5'd5;
      default: return 5'd0;
    endcase
  endfunction

  // Fence coverage of a held entry; addresses match at the first-stage leaf size, and
  // an ASID filter never covers a global entry
  function automatic logic zt_fence_hits_entry(input zt_fence_t fence, input zt_etag_t tag,
                                               input zt_size_e vs_size);
    logic asid_ok;
    logic addr_ok;
    zt_vpn_t mask;
    mask = zt_size_mask(vs_size);
    asid_ok = !fence.has_asid || (!tag.glob && (tag.asid == fence.asid));
    addr_ok = !fence.has_addr || ((tag.vpn & mask) == (zt_va_vpn(fence.addr) & mask));
    unique case (fence.kind)
      FENCE_SFENCE_VMA: return !tag.virt && asid_ok && addr_ok;
      FENCE_HFENCE_VVMA: return tag.virt && (tag.vmid == fence.vmid) && asid_ok && addr_ok;
      FENCE_HFENCE_GVMA: return tag.virt && (!fence.has_vmid || (tag.vmid == fence.vmid));
      default: return 1'b1;
    endcase
  endfunction

  // Fence coverage by context alone; addresses are not compared
  function automatic logic zt_fence_hits_ctx(input zt_fence_t fence, input logic virt,
                                             input zt_vmid_t vmid, input zt_asid_t asid);
    logic asid_ok;
    asid_ok = !fence.has_asid || (asid == fence.asid);
    unique case (fence.kind)
      FENCE_SFENCE_VMA: return !virt && asid_ok;
      FENCE_HFENCE_VVMA: return virt && (vmid == fence.vmid) && asid_ok;
      FENCE_HFENCE_GVMA: return virt && (!fence.has_vmid || (vmid == fence.vmid));
      default: return 1'b1;
    endcase
  endfunction

  // Page size of the root level of a mode
  function automatic zt_size_e zt_root_size(input logic [3:0] mode);
    return (mode == MODE_SV48) ? SIZE_512G : SIZE_1G;
  endfunction

  // Root page size of a request: its first stage, or the G stage when vsatp is Bare
  function automatic zt_size_e zt_ctx_root_size(input zt_ctx_t ctx, input logic virt);
    if (!virt) return zt_root_size(ctx.satp.mode);
    if (ctx.vsatp.mode == MODE_BARE) return zt_root_size(ctx.hgatp.mode);
    return zt_root_size(ctx.vsatp.mode);
  endfunction

  // Only SFENCE.VMA and HFENCE.VVMA filter walks and misses by address
  function automatic logic zt_fence_va_filter(input zt_fence_t fence);
    return fence.has_addr && ((fence.kind == FENCE_SFENCE_VMA) || (fence.kind == FENCE_HFENCE_VVMA));
  endfunction

  // Per piece, whether two VPNs agree (the last piece takes every bit above level 2)
  function automatic zt_vpn_equal_t zt_vpn_levels_equal(input zt_vpn_t first, input zt_vpn_t second);
    zt_vpn_equal_t equal;
    equal[0] = (first[3:0] == second[3:0]);
    equal[1] = (first[8:4] == second[8:4]);
    equal[2] = (first[17:9] == second[17:9]);
    equal[3] = (first[26:18] == second[26:18]);
    equal[4] = (first[VPN_W-1:27] == second[VPN_W-1:27]);
    return equal;
  endfunction

  // Whether a page of the given size holds both VPNs, from their per-piece compare
  function automatic logic zt_levels_same_page(input zt_vpn_equal_t equal, input zt_size_e size);
    unique case (size)
      SIZE_4K: return &equal;
      SIZE_64K: return &equal[4:1];
      SIZE_2M: return &equal[4:2];
      SIZE_1G: return &equal[4:3];
      default: return equal[4];
    endcase
  endfunction

  // Fence coverage of a walk or miss: its context, and for an address fence its VA inside the
  // fenced page at the largest page size the walk can still produce
  function automatic logic zt_fence_hits_walk(input zt_fence_t fence, input logic virt,
                                              input zt_vmid_t vmid, input zt_asid_t asid,
                                              input zt_vpn_t vpn, input zt_size_e reach);
    zt_vpn_equal_t equal;
    equal = zt_vpn_levels_equal(vpn, zt_va_vpn(fence.addr));
    return zt_fence_hits_ctx(fence, virt, vmid, asid) &&
        (!zt_fence_va_filter(fence) || zt_levels_same_page(equal, reach));
  endfunction

  // Context identifiers of a request
  function automatic zt_asid_t zt_ctx_asid(input zt_ctx_t ctx, input logic virt);
    return virt ? ctx.vsatp.asid : ctx.satp.asid;
  endfunction

  function automatic zt_vmid_t zt_ctx_vmid(input zt_ctx_t ctx, input logic virt);
    return virt ? ctx.hgatp.vmid : '0;
  endfunction

  // Lookup match of a held entry against the current context
  function automatic logic zt_entry_match(input zt_etag_t tag, input zt_vpn_t vpn,
                                          input logic virt, input zt_vmid_t vmid,
                                          input zt_asid_t asid, input zt_regime_t regime);
    zt_vpn_t mask;
    mask = zt_size_mask(tag.size);
    return (tag.virt == virt) && (!virt || (tag.vmid == vmid)) &&
        (tag.s1_bare == regime.s1_bare) && (tag.g_bare == (regime.g_bare || !virt)) &&
        (tag.glob || (tag.asid == asid)) && ((tag.vpn & mask) == (vpn & mask));
  endfunction

endpackage
