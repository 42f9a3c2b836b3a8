// Copertino-TLB shared widths, types and checks

package cpt_pkg;

  // Address widths
  localparam int unsigned VA_PAGE_W = 52;  // VA[63:12] at the L1 ports
  localparam int unsigned VPN_W = 36;  // Sv48 VPN, VA[47:12]
  localparam int unsigned PN_W = 38;  // lookup page number, VPN or GPA[49:12]
  localparam int unsigned PPN_W = 44;
  localparam int unsigned PA_W = 56;
  localparam int unsigned PTE_W = 64;
  localparam int unsigned LEVELS = 4;
  localparam int unsigned LEVEL_W = 2;

  // Context widths
  localparam int unsigned ASID_W = 16;
  localparam int unsigned VMID_W = 14;
  localparam int unsigned NUM_CTX = 8;
  localparam int unsigned CTX_W = 3;

  // Request bookkeeping
  localparam int unsigned TAG_W = 3;
  localparam int unsigned NUM_PORTS = 2;
  localparam int unsigned PORT_W = 1;
  localparam int unsigned NUM_SLOTS = 8;
  localparam int unsigned SLOT_W = 3;
  localparam int unsigned NUM_WALKS = 4;
  localparam int unsigned WALK_W = 2;
  localparam int unsigned EPOCH_W = 16;

  // Page TLB geometry
  localparam int unsigned PTLB_WAYS = 4;
  localparam int unsigned PTLB_SETS = 256;
  localparam int unsigned PTLB_SET_W = 8;
  localparam int unsigned PTLB_ROW_W = 128;
  localparam int unsigned PTLB_TAG_W = 30;
  localparam int unsigned GIGA_ENTRIES = 8;
  localparam int unsigned PROBE_MAX_PAGES = 16;

  // Range TLB and walk caches
  localparam int unsigned RANGE_ENTRIES = 32;
  localparam int unsigned RANGE_IDX_W = 5;
  localparam int unsigned RANGE_KEY_COPIES = 4;  // key page registers, each for a block of entries
  localparam int unsigned WALK_CACHE_ENTRIES = 16;
  localparam int unsigned RANGE_DEPTH_MAX = 8;

  // AXI read master
  localparam int unsigned AXI_ID_W = 2;
  localparam int unsigned AXI_ADDR_W = 56;
  localparam int unsigned AXI_DATA_W = 64;
  localparam int unsigned AXI_LEN_W = 8;
  localparam int unsigned NUM_AXI_IDS = 4;

  // APB, ring and node
  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned APB_DATA_W = 32;
  localparam int unsigned FLIT_W = 64;
  localparam int unsigned NODE_W = 4;
  localparam int unsigned SEQ_W = 16;
  localparam int unsigned RING_TIME_W = 20;  // TIMEOUT and the ring node's timers
  localparam int unsigned CMD_QUEUE_DEPTH = 4;

  // satp and hgatp modes
  localparam logic [3:0] MODE_BARE = 4'd0;
  localparam logic [3:0] MODE_SV48 = 4'd9;  // Sv48 in satp and vsatp, Sv48x4 in hgatp

  // AXI response codes
  localparam logic [1:0] AXI_RESP_OKAY = 2'b00;
  localparam logic [1:0] AXI_RESP_EXOKAY = 2'b01;
  localparam logic [1:0] AXI_RESP_SLVERR = 2'b10;
  localparam logic [1:0] AXI_RESP_DECERR = 2'b11;

  typedef enum logic [1:0] {
    ACCESS_LOAD  = 2'd0,
    ACCESS_STORE = 2'd1,
    ACCESS_FETCH = 2'd2
  } access_e;

  typedef enum logic {
    PRIV_U = 1'b0,
    PRIV_S = 1'b1
  } priv_e;

  typedef enum logic [1:0] {
    RESULT_OK               = 2'd0,
    RESULT_PAGE_FAULT       = 2'd1,
    RESULT_GUEST_PAGE_FAULT = 2'd2,
    RESULT_ACCESS_FAULT     = 2'd3
  } result_e;

  typedef enum logic [1:0] {
    SIZE_4K   = 2'd0,
    SIZE_2M   = 2'd1,
    SIZE_1G   = 2'd2,
    SIZE_512G = 2'd3
  } page_size_e;

  // Stage of a cached translation
  typedef enum logic [1:0] {
    STAGE_S   = 2'd0,
    STAGE_VS  = 2'd1,
    STAGE_G   = 2'd2,
    STAGE_VSG = 2'd3
  } stage_e;

  // Translation regime of one request, from V and the three modes
  typedef enum logic [2:0] {
    XLATE_BARE = 3'd0,
    XLATE_S    = 3'd1,
    XLATE_VS   = 3'd2,
    XLATE_G    = 3'd3,
    XLATE_VSG  = 3'd4
  } xlate_e;

  // Leaf permission bits, in PTE bit order 7..1
  typedef struct packed {
    logic d;
    logic a;
    logic g;
    logic u;
    logic x;
    logic w;
    logic r;
  } pte_perm_t;

  typedef struct packed {
    logic             n;
    logic [1:0]       pbmt;
    logic [6:0]       reserved;
    logic [PPN_W-1:0] ppn;
    logic [1:0]       rsw;
    pte_perm_t        perm;
    logic             v;
  } pte_t;

  typedef struct packed {
    logic [3:0]        mode;
    logic [ASID_W-1:0] asid;
    logic [PPN_W-1:0]  ppn;
  } satp_t;

  typedef struct packed {
    logic [3:0]        mode;
    logic [1:0]        reserved;
    logic [VMID_W-1:0] vmid;
    logic [PPN_W-1:0]  ppn;
  } hgatp_t;

  // Range-table roots are 64-byte aligned node addresses
  typedef struct packed {
    logic            enable;
    logic [PA_W-7:0] node;
  } range_root_t;

  // Context levels, sampled into the snapshot
  typedef struct packed {
    satp_t       satp;
    satp_t       vsatp;
    hgatp_t      hgatp;
    range_root_t range_root_s;
    range_root_t range_root_vs;
    range_root_t range_root_g;
  } context_t;

  // The part of the context that the block reads, registered by the front end.
  // Every mode other than Sv48 (Sv48x4 in hgatp) translates as Bare, and the
  // Sv48x4 root is 16 KiB aligned, so hgatp.PPN[1:0] is never read.
  typedef struct packed {
    logic              sv48;
    logic [ASID_W-1:0] asid;
    logic [PPN_W-1:0]  ppn;
  } satp_snapshot_t;

  typedef struct packed {
    logic              sv48;
    logic [VMID_W-1:0] vmid;
    logic [PPN_W-3:0]  ppn_high;
  } hgatp_snapshot_t;

  typedef struct packed {
    satp_snapshot_t  satp;
    satp_snapshot_t  vsatp;
    hgatp_snapshot_t hgatp;
    range_root_t     range_root_s;
    range_root_t     range_root_vs;
    range_root_t     range_root_g;
  } snapshot_t;

  function automatic snapshot_t context_snapshot(input context_t level);
    snapshot_t snapshot;
    snapshot.satp = '{
        sv48: level.satp.mode == MODE_SV48,
        asid: level.satp.asid,
        ppn: level.satp.ppn
    };
    snapshot.vsatp = '{
        sv48: level.vsatp.mode == MODE_SV48,
        asid: level.vsatp.asid,
        ppn: level.vsatp.ppn
    };
    snapshot.hgatp = '{
        sv48: level.hgatp.mode == MODE_SV48,
        vmid: level.hgatp.vmid,
        ppn_high: level.hgatp.ppn[PPN_W-1:2]
    };
    snapshot.range_root_s = level.range_root_s;
    snapshot.range_root_vs = level.range_root_vs;
    snapshot.range_root_g = level.range_root_g;
    return snapshot;
  endfunction

  // L1 request and response payloads
  typedef struct packed {
    logic [TAG_W-1:0]     tag;
    logic [VA_PAGE_W-1:0] va_page;
    access_e access;
    priv_e                priv;
    logic                 virt;
    logic                 sum;
    logic                 mxr;
    logic                 vmxr;
  } l1_req_t;

  typedef struct packed {
    logic [TAG_W-1:0] tag;
    result_e          result;
    logic [PPN_W-1:0] ppn;
    page_size_e       size;
    pte_perm_t        perm_s1;
    pte_perm_t        perm_g;
    logic [PN_W-1:0]  gpa_page;
    logic             implicit_access;
  } l1_resp_t;

  // Fence port
  typedef enum logic [1:0] {
    FENCE_SFENCE_VMA  = 2'd0,
    FENCE_HFENCE_VVMA = 2'd1,
    FENCE_HFENCE_GVMA = 2'd2
  } fence_kind_e;

  typedef struct packed {
    fence_kind_e       kind;
    logic [63:0]       rs1;
    logic              rs1_zero;
    logic [ASID_W-1:0] rs2;
    logic              rs2_zero;
  } fence_req_t;

  // Shootdown commands, also the APB opcode and the ring header opcode
  typedef enum logic [2:0] {
    OP_NONE      = 3'd0,
    OP_INV_RANGE = 3'd1,
    OP_INV_ASID  = 3'd2,
    OP_INV_GPA   = 3'd3,
    OP_INV_VMID  = 3'd4,
    OP_INV_ALL   = 3'd5
  } cmd_op_e;

  // stage_vs selects VS (1) or S (0) for INV_RANGE and INV_ASID
  typedef struct packed {
    cmd_op_e           op;
    logic              stage_vs;
    logic              asid_all;
    logic              vmid_all;
    logic [ASID_W-1:0] asid;
    logic [VMID_W-1:0] vmid;
    logic [PN_W-1:0]   first_page;
    logic [PN_W-1:0]   last_page;
  } cmd_t;

  // Lookup key, built by the front end in stage 1
  typedef struct packed {
    stage_e            stage;
    logic [ASID_W-1:0] asid;
    logic [VMID_W-1:0] vmid;
    logic [PN_W-1:0]   page;
  } lookup_key_t;

  // One TLB hit as the page or range TLB returns it in stage 2
  typedef struct packed {
    logic [PPN_W-1:0] ppn;
    page_size_e       size;
    pte_perm_t        perm_s1;
    pte_perm_t        perm_g;
  } hit_t;

  // Page TLB way payload (124 of the 128 bits of a row)
  typedef struct packed {
    logic [PTLB_TAG_W-1:0] tag;
    stage_e                stage;
    logic [ASID_W-1:0]     asid;
    logic [VMID_W-1:0]     vmid;
    page_size_e            size;
    page_size_e            leaf_size;
    logic [PPN_W-1:0]      ppn;
    pte_perm_t             perm_s1;
    pte_perm_t             perm_g;
  } ptlb_entry_t;

  // 1 GiB array entry (flops)
  typedef struct packed {
    logic              valid;
    stage_e            stage;
    logic [CTX_W-1:0]  ctx;
    logic [PN_W-19:0]  page;
    page_size_e        leaf_size;
    logic [PPN_W-19:0] ppn;
    pte_perm_t         perm_s1;
    pte_perm_t         perm_g;
  } giga_entry_t;

  // Range TLB entry (flops), limit inclusive
  typedef struct packed {
    logic             valid;
    stage_e           stage;
    logic [CTX_W-1:0] ctx;
    logic [VPN_W-1:0] base;
    logic [VPN_W-1:0] limit;
    logic [PPN_W-1:0] offset;
    pte_perm_t        perm_s1;
    pte_perm_t        perm_g;
  } range_entry_t;

  // Page-TLB or 1 GiB fill from the walker
  typedef struct packed {
    stage_e             stage;
    logic [ASID_W-1:0]  asid;
    logic [VMID_W-1:0]  vmid;
    logic [PN_W-1:0]    page;
    page_size_e         size;
    page_size_e         leaf_size;
    logic [PPN_W-1:0]   ppn;
    pte_perm_t          perm_s1;
    pte_perm_t          perm_g;
    logic [EPOCH_W-1:0] epoch;
  } fill_t;

  // Miss handed from the front end to the walker
  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    xlate_e            xlate;
    logic [PN_W-1:0]   page;
  } walk_req_t;

  // Outcome of one walk, before each attached slot's own permission check.
  // fault_early is a fault found before the stage-1 leaf (or the whole walk
  // for XLATE_G); fault_late is a G-stage fault on the final GPA, which ranks
  // below the stage-1 leaf's permission check.
  typedef struct packed {
    result_e          fault_early;
    result_e          fault_late;
    logic [PPN_W-1:0] ppn;
    page_size_e       size;
    pte_perm_t        perm_s1;
    pte_perm_t        perm_g;
    logic [PN_W-1:0]  gpa_page;
    logic             implicit_access;
  } walk_result_t;

  // Page-TLB invalidation from the shootdown engine
  typedef enum logic [1:0] {
    PTLB_INV_PROBE = 2'd0,
    PTLB_INV_SCAN  = 2'd1,
    PTLB_INV_CLEAR = 2'd2
  } ptlb_inv_mode_e;

  typedef struct packed {
    ptlb_inv_mode_e     mode;
    cmd_t               cmd;
    logic [NUM_CTX-1:0] ctx_match;
    logic [NUM_CTX-1:0] ctx_vm_match;
  } ptlb_inv_t;

  // Stage-1 permission check of a leaf. A and D follow Svade.
  function automatic logic stage1_denied(input pte_perm_t perm, input access_e access,
                                         input priv_e priv, input logic sum, input logic mxr_any);
    logic readable;
    readable = perm.r | (perm.x & mxr_any);
    stage1_denied = 1'b0;
    case (access)
      ACCESS_LOAD:  if (!readable) stage1_denied = 1'b1;
      ACCESS_STORE: if (!perm.w || !perm.d) stage1_denied = 1'b1;
      default:      if (!perm.x) stage1_denied = 1'b1;
    endcase
    if (!perm.a) stage1_denied = 1'b1;
    if (priv == PRIV_U && !perm.u) stage1_denied = 1'b1;
    if (priv == PRIV_S && perm.u && (access == ACCESS_FETCH || !sum)) stage1_denied = 1'b1;
  endfunction

  // G-stage permission check of a leaf; every access counts as U-mode
  function automatic logic gstage_denied(input pte_perm_t perm, input access_e access,
                                         input logic mxr);
    logic readable;
    readable = perm.r | (perm.x & mxr);
    gstage_denied = 1'b0;
    case (access)
      ACCESS_LOAD:  if (!readable) gstage_denied = 1'b1;
      ACCESS_STORE: if (!perm.w || !perm.d) gstage_denied = 1'b1;
      default:      if (!perm.x) gstage_denied = 1'b1;
    endcase
    if (!perm.a || !perm.u) gstage_denied = 1'b1;
  endfunction

  function automatic logic xlate_has_stage1(input xlate_e xlate);
    return xlate inside {XLATE_S, XLATE_VS, XLATE_VSG};
  endfunction

  function automatic logic xlate_has_gstage(input xlate_e xlate);
    return xlate inside {XLATE_G, XLATE_VSG};
  endfunction

  // Result of one request against a walk outcome or a TLB hit
  function automatic result_e check_result(input xlate_e xlate, input result_e fault_early,
                                           input result_e fault_late, input pte_perm_t perm_s1,
                                           input pte_perm_t perm_g, input l1_req_t req);
    check_result = RESULT_OK;
    if (fault_early != RESULT_OK) begin
      check_result = fault_early;
    end else if (xlate_has_stage1(
            xlate
        ) && stage1_denied(
            perm_s1, req.access, req.priv, req.sum, req.mxr | (req.virt & req.vmxr)
        )) begin
      check_result = RESULT_PAGE_FAULT;
    end else if (fault_late != RESULT_OK) begin
      check_result = fault_late;
    end else if (xlate_has_gstage(xlate) && gstage_denied(perm_g, req.access, req.mxr)) begin
      check_result = RESULT_GUEST_PAGE_FAULT;
    end
  endfunction

  // Lookup slot records, written by the front end's pipeline and kept in its
  // slot table

  // Request fields for the permission check
  typedef struct packed {
    access_e access;
    priv_e   priv;
    logic    virt;
    logic    sum;
    logic    mxr;
    logic    vmxr;
  } slot_check_t;

  // A miss waiting for its walk. page is the walker page: the VPN, or the GPA
  // page for XLATE_G.
  typedef struct packed {
    xlate_e          xlate;
    logic [PN_W-1:0] page;
    slot_check_t     check;
  } slot_miss_t;

  // Leaf bits kept in a slot. A translation passes its check only with A set
  // at each of its stages, U set at the G stage and one of R, W and X set, and
  // a stage it does not have reports zero, so the port rebuilds A of both
  // stages and U of the G stage from R, W and X.
  typedef struct packed {
    logic d;
    logic g;
    logic u;
    logic x;
    logic w;
    logic r;
  } slot_perm_s1_t;

  typedef struct packed {
    logic d;
    logic g;
    logic x;
    logic w;
    logic r;
  } slot_perm_g_t;

  // Finished answer. On a guest-page fault ppn holds the GPA page with the
  // implicit-access flag above it, and the other fields of a fault are
  // cleared only at the port.
  typedef struct packed {
    result_e          result;
    logic [PPN_W-1:0] ppn;
    page_size_e       size;
    slot_perm_s1_t    perm_s1;
    slot_perm_g_t     perm_g;
  } slot_resp_t;

  // A slot holds either its miss or its answer, never both
  localparam int unsigned SLOT_PAYLOAD_W = $bits(slot_resp_t);
  typedef logic [SLOT_PAYLOAD_W-1:0] slot_payload_t;

  function automatic l1_req_t permission_request(input slot_check_t fields);
    l1_req_t request;
    request = '0;
    request.access = fields.access;
    request.priv = fields.priv;
    request.virt = fields.virt;
    request.sum = fields.sum;
    request.mxr = fields.mxr;
    request.vmxr = fields.vmxr;
    return request;
  endfunction

  // The bits that the port rebuilds are dropped here
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic slot_perm_s1_t slot_perm_s1(input pte_perm_t perm);
    return '{d: perm.d, g: perm.g, u: perm.u, x: perm.x, w: perm.w, r: perm.r};
  endfunction

  function automatic slot_perm_g_t slot_perm_g(input pte_perm_t perm);
    return '{d: perm.d, g: perm.g, x: perm.x, w: perm.w, r: perm.r};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
