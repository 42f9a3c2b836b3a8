// Lookup front end
//
// We take at most one request per cycle from the ITLB and DTLB ports (round-robin)
// into one of eight slots and look it up over three stages: key register, TLB
// answer, response register. Hits, lookup-time faults and bare identity answers
// leave in the third cycle when the port's response register is free, otherwise
// they wait in their slot. Misses wait in their slot, go to the walker oldest
// first, and every slot that a walk answers checks the result against its own
// request.

module cpt_lookup
  import cpt_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic     [NUM_PORTS-1:0] l1_req_valid,
    output logic     [NUM_PORTS-1:0] l1_req_ready,
    input  l1_req_t  [NUM_PORTS-1:0] l1_req,
    output logic     [NUM_PORTS-1:0] l1_resp_valid,
    input  logic     [NUM_PORTS-1:0] l1_resp_ready,
    output l1_resp_t [NUM_PORTS-1:0] l1_resp,

    input  context_t  ctx_in,
    output snapshot_t lookup_snapshot,
    output logic     lookup_snapshot_load,
    input  logic     walker_lookup_idle,
    input  logic     rwalk_lookup_idle,

    output logic        lookup_tlb_valid_s1,
    output lookup_key_t lookup_tlb_key_s1,
    output logic [PN_W-1:0] lookup_tlb_page_s2,
    input  logic        ptlb_lookup_hit_s2,
    input  hit_t        ptlb_lookup_hit_data_s2,
    input  logic        ptlb_lookup_block,
    input  logic        rtlb_lookup_hit_s2,
    input  hit_t        rtlb_lookup_hit_data_s2,

    output logic                         lookup_walker_req_valid,
    input  logic                         walker_lookup_req_ready,
    output walk_req_t                    lookup_walker_req,
    input  logic                         walker_lookup_ans_valid,
    input  logic         [NUM_SLOTS-1:0] walker_lookup_ans_slots,
    input  walk_result_t                 walker_lookup_ans,

    input  logic                 sd_lookup_hold,
    input  logic                 sd_lookup_key_load,
    input  logic [     PN_W-1:0] sd_lookup_key_page,
    output logic                 lookup_sd_idle,
    output logic [NUM_SLOTS-1:0] lookup_sd_resp_pending
);

  localparam int unsigned PORT_W = $clog2(NUM_PORTS);
  localparam int unsigned ADDR_HIGH_W = PPN_W - VPN_W;

  typedef enum logic [2:0] {
    SLOT_FREE = 3'd0,
    SLOT_PIPE = 3'd1,
    SLOT_MISS = 3'd2,
    SLOT_WALK = 3'd3,
    SLOT_RESP = 3'd4,
    SLOT_SEND = 3'd5
  } slot_state_e;

  // States that other slots and ports read, kept decoded in flops of their own
  typedef struct packed {
    logic free;
    logic miss;
    logic resp;
    logic send;
  } slot_class_t;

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

  // Registered part of the lookup key
  typedef struct packed {
    stage_e          stage;
    logic [PN_W-1:0] page;
  } key_reg_t;

  // A slot holds either its miss or its answer, never both
  localparam int unsigned PAYLOAD_W = $bits(slot_resp_t);
  typedef logic [PAYLOAD_W-1:0] slot_payload_t;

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

  function automatic l1_resp_t port_response(input logic [TAG_W-1:0] tag, input slot_resp_t answer);
    l1_resp_t response;
    logic     leaf_s1;
    logic     leaf_g;
    leaf_s1 = answer.perm_s1.x | answer.perm_s1.w | answer.perm_s1.r;
    leaf_g = answer.perm_g.x | answer.perm_g.w | answer.perm_g.r;
    response = '0;
    response.tag = tag;
    response.result = answer.result;
    if (answer.result == RESULT_GUEST_PAGE_FAULT) begin
      response.gpa_page = answer.ppn[PN_W-1:0];
      response.implicit_access = answer.ppn[PN_W];
    end else if (answer.result == RESULT_OK) begin
      response.ppn = answer.ppn;
      response.size = answer.size;
      response.perm_s1 = '{
          d: answer.perm_s1.d,
          a: leaf_s1,
          g: answer.perm_s1.g,
          u: answer.perm_s1.u,
          x: answer.perm_s1.x,
          w: answer.perm_s1.w,
          r: answer.perm_s1.r
      };
      response.perm_g = '{
          d: answer.perm_g.d,
          a: leaf_g,
          g: answer.perm_g.g,
          u: leaf_g,
          x: answer.perm_g.x,
          w: answer.perm_g.w,
          r: answer.perm_g.r
      };
    end
    return response;
  endfunction

  // Oldest candidate: no other candidate is older
  function automatic logic [NUM_SLOTS-1:0] oldest_slot(
      input logic [NUM_SLOTS-1:0] candidates, input logic [NUM_SLOTS-1:0][NUM_SLOTS-1:0] older);
    logic [NUM_SLOTS-1:0] oldest;
    for (int i = 0; i < NUM_SLOTS; i++) begin
      oldest[i] = candidates[i] && !(|(candidates & older[i]));
    end
    return oldest;
  endfunction

  // One-hot read of the slot payloads and tags
  function automatic slot_payload_t payload_pick(input logic [NUM_SLOTS-1:0] pick,
                                                 input slot_payload_t [NUM_SLOTS-1:0] payloads);
    slot_payload_t picked;
    picked = '0;
    for (int i = 0; i < NUM_SLOTS; i++) begin
      picked |= payloads[i] & {PAYLOAD_W{pick[i]}};
    end
    return picked;
  endfunction

  function automatic logic [TAG_W-1:0] tag_pick(input logic [NUM_SLOTS-1:0] pick,
                                                input logic [NUM_SLOTS-1:0][TAG_W-1:0] tags);
    logic [TAG_W-1:0] picked;
    picked = '0;
    for (int i = 0; i < NUM_SLOTS; i++) begin
      picked |= tags[i] & {TAG_W{pick[i]}};
    end
    return picked;
  endfunction

  function automatic slot_class_t slot_class(input slot_state_e state);
    slot_class_t decoded;
    decoded.free = state == SLOT_FREE;
    decoded.miss = state == SLOT_MISS;
    decoded.resp = state == SLOT_RESP;
    decoded.send = state == SLOT_SEND;
    return decoded;
  endfunction

  function automatic logic [SLOT_W-1:0] slot_index(input logic [NUM_SLOTS-1:0] onehot);
    logic [SLOT_W-1:0] index;
    index = '0;
    for (int i = 0; i < NUM_SLOTS; i++) begin
      if (onehot[i]) begin
        index |= SLOT_W'(i);
      end
    end
    return index;
  endfunction

  // Slot control
  slot_state_e [NUM_SLOTS-1:0] slot_state_q;
  slot_state_e [NUM_SLOTS-1:0] slot_state_d;
  slot_class_t [NUM_SLOTS-1:0] slot_class_q;
  slot_class_t [NUM_SLOTS-1:0] slot_class_d;
  logic [NUM_SLOTS-1:0][PORT_W-1:0] slot_port_q;
  logic [NUM_SLOTS-1:0][TAG_W-1:0] slot_tag_q;
  logic [NUM_SLOTS-1:0][NUM_SLOTS-1:0] slot_older;
  logic [NUM_SLOTS-1:0] slot_free;
  logic [NUM_SLOTS-1:0] slot_miss;
  logic [NUM_SLOTS-1:0] slot_waiting;
  logic [NUM_SLOTS-1:0] slot_alloc;
  logic [NUM_SLOTS-1:0] slot_to_walker;
  logic [NUM_SLOTS-1:0] slot_answered;
  logic [NUM_SLOTS-1:0] slot_write;
  logic [NUM_SLOTS-1:0] slot_alloc_pick;

  // Slot payloads
  slot_payload_t [NUM_SLOTS-1:0] slot_payload_q;
  slot_payload_t [NUM_SLOTS-1:0] slot_payload_d;
  slot_miss_t [NUM_SLOTS-1:0] slot_miss_q;

  // Context
  snapshot_t ctx_read;
  snapshot_t snapshot_q;
  logic snapshot_valid_q;
  logic ctx_changed_q;
  logic lookup_active_q;
  logic context_settled;
  logic pipeline_empty;

  // Arbitration and stage 0
  logic accept_open;
  logic [NUM_PORTS-1:0][NUM_SLOTS-1:0] port_slots;
  logic [NUM_PORTS-1:0] port_blocked;
  logic [NUM_PORTS-1:0] port_eligible;
  logic [NUM_PORTS-1:0] port_accept;
  logic [PORT_W-1:0] rr_priority_q;
  logic accept_s0;
  logic [PORT_W-1:0] port_s0;
  logic [SLOT_W-1:0] slot_s0;
  l1_req_t request_s0;
  xlate_e xlate_s0;
  key_reg_t key_s0;
  logic early_s0;
  result_e early_result_s0;
  slot_check_t check_s0;
  logic sv48_s;
  logic sv48_vs;
  logic sv48_g;
  logic canonical_s0;

  // Stage 1
  logic valid_s1_q;
  logic tlb_valid_s1_q;
  logic [SLOT_W-1:0] slot_s1_q;
  logic [PORT_W-1:0] port_s1_q;
  result_e early_result_s1_q;
  key_reg_t key_s1_q;
  xlate_e xlate_s1_q;
  slot_check_t check_s1_q;
  logic [ADDR_HIGH_W-1:0] addr_high_s1_q;

  // Stage 2
  logic valid_s2_q;
  logic tlb_valid_s2_q;
  logic [SLOT_W-1:0] slot_s2_q;
  logic [PORT_W-1:0] port_s2_q;
  result_e early_result_s2_q;
  xlate_e xlate_s2_q;
  slot_check_t check_s2_q;
  logic [PN_W-1:0] page_s2_q;
  logic [ADDR_HIGH_W-1:0] addr_high_s2_q;
  logic [PPN_W-1:0] addr_s2;
  hit_t hit_data_s2;
  logic hit_s2;
  result_e hit_result_s2;
  logic miss_s2;
  logic answer_s2;
  slot_resp_t answer_data_s2;
  slot_miss_t miss_data_s2;
  slot_payload_t payload_s2;

  // Walk answer, registered on arrival
  logic walk_answer_valid_q;
  logic [NUM_SLOTS-1:0] walk_answer_slots_q;
  walk_result_t walk_answer_q;
  slot_resp_t walk_answer_ok;
  result_e [NUM_SLOTS-1:0] slot_walk_result;
  slot_resp_t walk_answer_gpa;

  // Response registers
  logic [NUM_PORTS-1:0] resp_valid_q;
  logic [NUM_PORTS-1:0][NUM_SLOTS-1:0] resp_pick_q;
  logic [NUM_PORTS-1:0] resp_free;
  logic [NUM_PORTS-1:0] resp_done;
  logic [NUM_PORTS-1:0] resp_load_pipe;
  logic [NUM_PORTS-1:0] resp_load_slot;
  logic [NUM_PORTS-1:0][NUM_SLOTS-1:0] resp_oldest;
  logic [NUM_PORTS-1:0][NUM_SLOTS-1:0] resp_send;
  logic [NUM_PORTS-1:0][NUM_SLOTS-1:0] resp_release;

  // Walker hand-off
  logic [NUM_SLOTS-1:0] walker_oldest;
  logic [SLOT_W-1:0] walker_slot;

  // Slot classes. A slot named by the registered walk answer already holds a
  // response as far as a shootdown is concerned.
  always_comb begin
    for (int i = 0; i < NUM_SLOTS; i++) begin
      slot_free[i] = slot_class_q[i].free;
      slot_miss[i] = slot_class_q[i].miss;
      slot_waiting[i] = slot_class_q[i].resp;
      lookup_sd_resp_pending[i] = slot_class_q[i].resp || slot_class_q[i].send ||
          (walk_answer_valid_q && walk_answer_slots_q[i]);
    end
  end

  // Context snapshot. We keep only whether ctx differed from the snapshot in the
  // previous cycle. A load writes the snapshot from ctx in the load cycle itself,
  // so it also clears the flag, whatever ctx did in that cycle.
  assign ctx_read = context_snapshot(ctx_in);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_changed_q <= 1'b0;
    end else begin
      ctx_changed_q <= !lookup_snapshot_load && (ctx_read != snapshot_q);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_active_q <= 1'b0;
    end else begin
      lookup_active_q <= 1'b1;
    end
  end

  assign pipeline_empty = !valid_s1_q && !valid_s2_q;
  assign context_settled = snapshot_valid_q && !ctx_changed_q;
  // No load while a shootdown holds the front end, so that the context table's
  // recompute after a load never meets the shootdown's bump cycle
  assign lookup_snapshot_load = lookup_active_q && !context_settled && (&slot_free) &&
      pipeline_empty && walker_lookup_idle && rwalk_lookup_idle && !sd_lookup_hold;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snapshot_valid_q <= 1'b0;
    end else if (lookup_snapshot_load) begin
      snapshot_valid_q <= 1'b1;
    end
  end

  logic snapshot_clk;

  cpt_clock_gate u_snapshot_gate (
      .clk      (clk),
      .enable   (lookup_snapshot_load),
      .gated_clk(snapshot_clk)
  );

  always_ff @(posedge snapshot_clk or negedge rst_n) begin
    if (!rst_n) begin
      snapshot_q <= '0;
    end else begin
      snapshot_q <= ctx_read;
    end
  end

  assign lookup_snapshot = snapshot_q;

  // Port arbitration. A port with a response waiting in a slot takes no new
  // request until that response has left, because a stream of hits on the port
  // would otherwise keep the response register busy and starve the waiting one.
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int i = 0; i < NUM_SLOTS; i++) begin
        port_slots[p][i] = slot_port_q[i] == PORT_W'(p);
      end
      port_blocked[p]  = |(slot_waiting & port_slots[p]);
      port_eligible[p] = l1_req_valid[p] && !port_blocked[p];
    end
  end

  assign accept_open = lookup_active_q && (|slot_free) && !sd_lookup_hold && !ptlb_lookup_block &&
      context_settled;

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      l1_req_ready[p] = accept_open && !port_blocked[p] &&
          (rr_priority_q == PORT_W'(p) || !port_eligible[NUM_PORTS-1-p]);
    end
  end

  assign port_accept = l1_req_valid & l1_req_ready;
  assign accept_s0 = |port_accept;
  assign port_s0 = port_accept[1];
  assign request_s0 = l1_req[port_s0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rr_priority_q <= '0;
    end else if (accept_s0) begin
      rr_priority_q <= ~port_s0;
    end
  end

  // Free slot, lowest index first
  always_comb begin
    slot_alloc_pick = '0;
    for (int i = NUM_SLOTS - 1; i >= 0; i--) begin
      if (slot_free[i]) begin
        slot_alloc_pick = '0;
        slot_alloc_pick[i] = 1'b1;
      end
    end
  end

  assign slot_s0 = slot_index(slot_alloc_pick);
  assign slot_alloc = accept_s0 ? slot_alloc_pick : '0;

  // Translation regime and key
  assign sv48_s = snapshot_q.satp.sv48;
  assign sv48_vs = snapshot_q.vsatp.sv48;
  assign sv48_g = snapshot_q.hgatp.sv48;

  always_comb begin
    if (!request_s0.virt) begin
      xlate_s0 = sv48_s ? XLATE_S : XLATE_BARE;
    end else if (sv48_vs) begin
      xlate_s0 = sv48_g ? XLATE_VSG : XLATE_VS;
    end else begin
      xlate_s0 = sv48_g ? XLATE_G : XLATE_BARE;
    end
  end

  assign canonical_s0 = (&request_s0.va_page[VA_PAGE_W-1:VPN_W-1]) ||
      !(|request_s0.va_page[VA_PAGE_W-1:VPN_W-1]);

  // The key page is also the walker page, and with the address bits above the
  // VPN it gives the bare identity PPN and the GPA page of a lookup-time fault.
  always_comb begin
    key_s0 = '0;
    key_s0.page = PN_W'(request_s0.va_page[VPN_W-1:0]);
    early_s0 = 1'b0;
    early_result_s0 = RESULT_OK;
    unique case (xlate_s0)
      XLATE_S: begin
        key_s0.stage = STAGE_S;
        early_s0 = !canonical_s0;
        early_result_s0 = RESULT_PAGE_FAULT;
      end
      XLATE_VS, XLATE_VSG: begin
        key_s0.stage = xlate_s0 == XLATE_VS ? STAGE_VS : STAGE_VSG;
        early_s0 = !canonical_s0;
        early_result_s0 = RESULT_PAGE_FAULT;
      end
      XLATE_G: begin
        key_s0.stage = STAGE_G;
        key_s0.page = request_s0.va_page[PN_W-1:0];
        early_s0 = |request_s0.va_page[VA_PAGE_W-1:PN_W];
        early_result_s0 = RESULT_GUEST_PAGE_FAULT;
      end
      default: begin
        early_s0 = 1'b1;
        early_result_s0 = (|request_s0.va_page[VA_PAGE_W-1:PPN_W]) ? RESULT_ACCESS_FAULT : RESULT_OK;
      end
    endcase
  end

  always_comb begin
    check_s0.access = request_s0.access;
    check_s0.priv = request_s0.priv;
    check_s0.virt = request_s0.virt;
    check_s0.sum = request_s0.sum;
    check_s0.mxr = request_s0.mxr;
    check_s0.vmxr = request_s0.vmxr;
  end

  // Stage 1
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1_q <= 1'b0;
      tlb_valid_s1_q <= 1'b0;
    end else begin
      valid_s1_q <= accept_s0;
      tlb_valid_s1_q <= accept_s0 && !early_s0;
    end
  end

  // The key's page and stage drive the SRAM address and the flop-array
  // compares, so they come straight from flops. While the front end is held,
  // the shootdown passes its span through the key page, so that the range TLB
  // compares only the key.
  always_ff @(posedge clk) begin
    slot_s1_q <= slot_s0;
    port_s1_q <= port_s0;
    early_result_s1_q <= early_result_s0;
    key_s1_q <= key_s0;
    if (sd_lookup_key_load) begin
      key_s1_q.page <= sd_lookup_key_page;
    end
    xlate_s1_q <= xlate_s0;
    check_s1_q <= check_s0;
    addr_high_s1_q <= request_s0.va_page[PPN_W-1:VPN_W];
  end

  assign lookup_tlb_valid_s1 = tlb_valid_s1_q;

  // ASID and VMID go only into the page TLB's compare register. They are read
  // from the snapshot, which cannot change while a request is in the pipeline.
  always_comb begin
    lookup_tlb_key_s1 = '0;
    lookup_tlb_key_s1.stage = key_s1_q.stage;
    lookup_tlb_key_s1.page = key_s1_q.page;
    unique case (xlate_s1_q)
      XLATE_S: lookup_tlb_key_s1.asid = snapshot_q.satp.asid;
      XLATE_VS, XLATE_VSG: begin
        lookup_tlb_key_s1.asid = snapshot_q.vsatp.asid;
        lookup_tlb_key_s1.vmid = snapshot_q.hgatp.vmid;
      end
      XLATE_G: lookup_tlb_key_s1.vmid = snapshot_q.hgatp.vmid;
      default: ;
    endcase
  end

  // Stage 2
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2_q <= 1'b0;
      tlb_valid_s2_q <= 1'b0;
    end else begin
      valid_s2_q <= valid_s1_q;
      tlb_valid_s2_q <= tlb_valid_s1_q;
    end
  end

  always_ff @(posedge clk) begin
    slot_s2_q <= slot_s1_q;
    port_s2_q <= port_s1_q;
    early_result_s2_q <= early_result_s1_q;
    xlate_s2_q <= xlate_s1_q;
    check_s2_q <= check_s1_q;
    page_s2_q <= key_s1_q.page;
    addr_high_s2_q <= addr_high_s1_q;
  end

  assign lookup_tlb_page_s2 = page_s2_q;
  assign addr_s2 = {addr_high_s2_q, page_s2_q[VPN_W-1:0]};
  assign hit_s2  = rtlb_lookup_hit_s2 || ptlb_lookup_hit_s2;

  // Range hits first, reported as 4 KiB
  always_comb begin
    if (rtlb_lookup_hit_s2) begin
      hit_data_s2 = rtlb_lookup_hit_data_s2;
      hit_data_s2.size = SIZE_4K;
    end else begin
      hit_data_s2 = ptlb_lookup_hit_data_s2;
    end
  end

  assign hit_result_s2 = check_result(
      xlate_s2_q,
      RESULT_OK,
      RESULT_OK,
      hit_data_s2.perm_s1,
      hit_data_s2.perm_g,
      permission_request(check_s2_q)
  );

  // A G-stage denial on a hit needs the GPA, which only the walker has
  assign miss_s2 = tlb_valid_s2_q && (!hit_s2 || hit_result_s2 == RESULT_GUEST_PAGE_FAULT);
  assign answer_s2 = valid_s2_q && !miss_s2;

  // A bare answer and a lookup-time guest-page fault both take the address.
  // The fault's GPA page is the low part, and it is never implicit.
  always_comb begin
    answer_data_s2 = '0;
    if (tlb_valid_s2_q) begin
      answer_data_s2.result = hit_result_s2;
      answer_data_s2.ppn = hit_data_s2.ppn;
      answer_data_s2.size = hit_data_s2.size;
      answer_data_s2.perm_s1 = slot_perm_s1(hit_data_s2.perm_s1);
      answer_data_s2.perm_g = slot_perm_g(hit_data_s2.perm_g);
    end else begin
      answer_data_s2.result = early_result_s2_q;
      answer_data_s2.ppn = addr_s2;
      if (early_result_s2_q == RESULT_GUEST_PAGE_FAULT) begin
        answer_data_s2.ppn[PN_W] = 1'b0;
      end
    end
  end

  assign miss_data_s2.xlate = xlate_s2_q;
  assign miss_data_s2.page = page_s2_q;
  assign miss_data_s2.check = check_s2_q;
  assign payload_s2 = miss_s2 ? PAYLOAD_W'(miss_data_s2) : slot_payload_t'(answer_data_s2);

  // Response ports. A port's register names the slot whose answer it shows, and
  // the answer itself stays in the slot. The pipeline goes first, then the
  // oldest waiting slot.
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      resp_free[p] = !resp_valid_q[p] || l1_resp_ready[p];
      resp_done[p] = resp_valid_q[p] && l1_resp_ready[p];
      resp_oldest[p] = oldest_slot(slot_waiting & port_slots[p], slot_older);
      resp_load_pipe[p] = answer_s2 && port_s2_q == PORT_W'(p) && resp_free[p];
      resp_load_slot[p] = !(answer_s2 && port_s2_q == PORT_W'(p)) && resp_free[p] &&
          (|resp_oldest[p]);
      resp_send[p] = resp_load_slot[p] ? resp_oldest[p] : '0;
      resp_release[p] = resp_done[p] ? resp_pick_q[p] : '0;
    end
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_resp
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        resp_valid_q[p] <= 1'b0;
      end else begin
        resp_valid_q[p] <= resp_load_pipe[p] || resp_load_slot[p] || !resp_free[p];
      end
    end

    // The register names its slot one-hot, which makes the read an AND-OR
    always_ff @(posedge clk) begin
      if (resp_load_pipe[p]) begin
        resp_pick_q[p] <= NUM_SLOTS'(1) << slot_s2_q;
      end else if (resp_load_slot[p]) begin
        resp_pick_q[p] <= resp_oldest[p];
      end
    end

    assign l1_resp[p] = port_response(
        tag_pick(resp_pick_q[p], slot_tag_q), slot_resp_t'(payload_pick(resp_pick_q[p], slot_payload_q))
    );
  end

  assign l1_resp_valid = resp_valid_q;

  // Walker hand-off, oldest miss first. Slots reach SLOT_MISS in age order, so
  // the offered slot stays the oldest until the walker takes it.
  assign walker_oldest = oldest_slot(slot_miss, slot_older);
  assign walker_slot = slot_index(walker_oldest);
  assign lookup_walker_req_valid = |slot_miss;

  always_comb begin
    lookup_walker_req.slot = walker_slot;
    lookup_walker_req.xlate = slot_miss_q[walker_slot].xlate;
    lookup_walker_req.page = slot_miss_q[walker_slot].page;
  end

  assign slot_to_walker = (lookup_walker_req_valid && walker_lookup_req_ready) ? walker_oldest : '0;

  // Walk answer. The walker's answer comes straight from its step datapath, so
  // we register it before the eight slot checks. The translation is decoded
  // once, in two forms, and each attached slot only picks one by its own
  // permission check.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_answer_valid_q <= 1'b0;
    end else begin
      walk_answer_valid_q <= walker_lookup_ans_valid;
    end
  end

  logic walk_answer_clk;

  cpt_clock_gate u_walk_answer_gate (
      .clk      (clk),
      .enable   (walker_lookup_ans_valid),
      .gated_clk(walk_answer_clk)
  );

  always_ff @(posedge walk_answer_clk) begin
    walk_answer_slots_q <= walker_lookup_ans_slots;
    walk_answer_q <= walker_lookup_ans;
  end

  assign slot_answered = walk_answer_valid_q ? walk_answer_slots_q : '0;

  always_comb begin
    walk_answer_ok = '0;
    walk_answer_ok.ppn = walk_answer_q.ppn;
    walk_answer_ok.size = walk_answer_q.size;
    walk_answer_ok.perm_s1 = slot_perm_s1(walk_answer_q.perm_s1);
    walk_answer_ok.perm_g = slot_perm_g(walk_answer_q.perm_g);
    walk_answer_gpa = walk_answer_ok;
    walk_answer_gpa.ppn = PPN_W'({walk_answer_q.implicit_access, walk_answer_q.gpa_page});
  end

  // Slot state
  always_comb begin
    for (int i = 0; i < NUM_SLOTS; i++) begin
      logic at_s2;
      at_s2 = valid_s2_q && slot_s2_q == SLOT_W'(i);
      slot_state_d[i] = slot_state_q[i];
      slot_class_d[i] = slot_class_q[i];
      slot_write[i] = 1'b0;
      unique case (slot_state_q[i])
        SLOT_FREE: begin
          if (slot_alloc[i]) begin
            slot_state_d[i] = SLOT_PIPE;
            slot_class_d[i] = slot_class(SLOT_PIPE);
          end
        end
        SLOT_PIPE: begin
          if (at_s2) begin
            slot_write[i] = 1'b1;
            if (miss_s2) begin
              slot_state_d[i] = SLOT_MISS;
              slot_class_d[i] = slot_class(SLOT_MISS);
            end else begin
              slot_state_d[i] = resp_load_pipe[slot_port_q[i]] ? SLOT_SEND : SLOT_RESP;
              slot_class_d[i] = resp_load_pipe[slot_port_q[i]] ? slot_class(SLOT_SEND) :
                  slot_class(SLOT_RESP);
            end
          end
        end
        SLOT_MISS: begin
          if (slot_to_walker[i]) begin
            slot_state_d[i] = SLOT_WALK;
            slot_class_d[i] = slot_class(SLOT_WALK);
          end
        end
        SLOT_WALK: begin
          if (slot_answered[i]) begin
            slot_write[i] = 1'b1;
            slot_state_d[i] = SLOT_RESP;
            slot_class_d[i] = slot_class(SLOT_RESP);
          end
        end
        SLOT_RESP: begin
          if (resp_send[slot_port_q[i]][i]) begin
            slot_state_d[i] = SLOT_SEND;
            slot_class_d[i] = slot_class(SLOT_SEND);
          end
        end
        SLOT_SEND: begin
          if (resp_release[slot_port_q[i]][i]) begin
            slot_state_d[i] = SLOT_FREE;
            slot_class_d[i] = slot_class(SLOT_FREE);
          end
        end
        default: begin
          slot_state_d[i] = SLOT_FREE;
          slot_class_d[i] = slot_class(SLOT_FREE);
        end
      endcase

      // Each walking slot checks the answer against its own request
      slot_walk_result[i] = check_result(
          slot_miss_q[i].xlate,
          walk_answer_q.fault_early,
          walk_answer_q.fault_late,
          walk_answer_q.perm_s1,
          walk_answer_q.perm_g,
          permission_request(slot_miss_q[i].check)
      );
      if (slot_state_q[i] != SLOT_WALK) begin
        slot_payload_d[i] = payload_s2;
      end else if (slot_walk_result[i] == RESULT_GUEST_PAGE_FAULT) begin
        slot_payload_d[i] = slot_payload_t'(walk_answer_gpa);
        slot_payload_d[i][PAYLOAD_W-1-:$bits(result_e)] = slot_walk_result[i];
      end else begin
        slot_payload_d[i] = slot_payload_t'(walk_answer_ok);
        slot_payload_d[i][PAYLOAD_W-1-:$bits(result_e)] = slot_walk_result[i];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_state_q <= {NUM_SLOTS{SLOT_FREE}};
      slot_class_q <= {NUM_SLOTS{slot_class(SLOT_FREE)}};
    end else begin
      slot_state_q <= slot_state_d;
      slot_class_q <= slot_class_d;
    end
  end

  // Age, one flop per pair of slots: a new slot is younger than every busy
  // one. The order of a pair matters only while both are busy.
  for (genvar i = 0; i < NUM_SLOTS; i++) begin : g_age
    assign slot_older[i][i] = 1'b0;

    for (genvar j = i + 1; j < NUM_SLOTS; j++) begin : g_pair
      logic j_older_q;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          j_older_q <= 1'b0;
        end else if (slot_alloc[i]) begin
          j_older_q <= 1'b1;
        end else if (slot_alloc[j]) begin
          j_older_q <= 1'b0;
        end
      end

      assign slot_older[i][j] = j_older_q;
      assign slot_older[j][i] = !j_older_q;
    end
  end

  // Port and tag are read only while the slot is busy
  always_ff @(posedge clk) begin
    for (int i = 0; i < NUM_SLOTS; i++) begin
      if (slot_alloc[i]) begin
        slot_port_q[i] <= port_s0;
        slot_tag_q[i]  <= request_s0.tag;
      end
    end
  end

  for (genvar i = 0; i < NUM_SLOTS; i++) begin : g_slot
    logic payload_clk;
    slot_payload_t payload_q;

    cpt_clock_gate u_payload_gate (
        .clk      (clk),
        .enable   (slot_write[i]),
        .gated_clk(payload_clk)
    );

    always_ff @(posedge payload_clk) begin
      payload_q <= slot_payload_d[i];
    end

    assign slot_payload_q[i] = payload_q;
    assign slot_miss_q[i] = slot_miss_t'(payload_q[$bits(slot_miss_t)-1:0]);
  end

  // Shootdown status
  assign lookup_sd_idle = pipeline_empty;

endmodule
