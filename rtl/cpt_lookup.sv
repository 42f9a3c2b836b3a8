// Lookup front end
//
// We take at most one request per cycle from the ITLB and DTLB ports (round-robin)
// into a free slot of the slot table and look it up over three stages: key
// register, TLB answer, response register. Stage 2 writes the hit, the
// lookup-time fault or the bare identity answer into its slot, or the miss that
// waits there for the walker. The slot table answers the ports.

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
    output logic      lookup_snapshot_load,
    input  logic      walker_lookup_idle,
    input  logic      rwalk_lookup_idle,

    output logic                                         lookup_tlb_valid_s1,
    output lookup_key_t                                  lookup_tlb_key_s1,
    output logic        [            PN_W-1:0]           lookup_tlb_page_s2,
    output logic        [RANGE_KEY_COPIES-1:0][PN_W-1:0] lookup_rtlb_page_s1,
    input  logic                                         ptlb_lookup_hit_s2,
    input  hit_t                                         ptlb_lookup_hit_data_s2,
    input  logic                                         ptlb_lookup_block,
    input  logic                                         rtlb_lookup_hit_s2,
    input  hit_t                                         rtlb_lookup_hit_data_s2,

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

  localparam int unsigned ADDR_HIGH_W = PPN_W - VPN_W;

  // Registered part of the lookup key
  typedef struct packed {
    stage_e          stage;
    logic [PN_W-1:0] page;
  } key_reg_t;

  // Slot table
  logic [NUM_SLOTS-1:0] slot_free;
  logic [NUM_PORTS-1:0] port_blocked;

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
  (* keep *) logic [RANGE_KEY_COPIES-1:0][PN_W-1:0] rtlb_page_s1_q;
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

  // Port arbitration
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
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

  // Translation regime and key
  assign sv48_s  = snapshot_q.satp.sv48;
  assign sv48_vs = snapshot_q.vsatp.sv48;
  assign sv48_g  = snapshot_q.hgatp.sv48;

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
  //
  // The range TLB's 64 comparators read their own copies of the key page, one
  // for each eight entries, which takes them off the key register's fan-out. The copies load exactly as the key page does. Keep them, or
  // synthesis joins them back into the key register.
  always_ff @(posedge clk) begin
    slot_s1_q <= slot_s0;
    port_s1_q <= port_s0;
    early_result_s1_q <= early_result_s0;
    key_s1_q <= key_s0;
    rtlb_page_s1_q <= {RANGE_KEY_COPIES{key_s0.page}};
    if (sd_lookup_key_load) begin
      key_s1_q.page  <= sd_lookup_key_page;
      rtlb_page_s1_q <= {RANGE_KEY_COPIES{sd_lookup_key_page}};
    end
    xlate_s1_q <= xlate_s0;
    check_s1_q <= check_s0;
    addr_high_s1_q <= request_s0.va_page[PPN_W-1:VPN_W];
  end

  assign lookup_tlb_valid_s1 = tlb_valid_s1_q;
  assign lookup_rtlb_page_s1 = rtlb_page_s1_q;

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
  assign hit_s2 = rtlb_lookup_hit_s2 || ptlb_lookup_hit_s2;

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
      permission_request(
          check_s2_q)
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
  assign payload_s2 = miss_s2 ? SLOT_PAYLOAD_W'(miss_data_s2) : slot_payload_t'(answer_data_s2);

  cpt_lookup_slots u_slots (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .slot_free              (slot_free),
      .port_blocked           (port_blocked),
      .alloc_slot             (slot_s0),
      .accept_s0              (accept_s0),
      .port_s0                (port_s0),
      .tag_s0                 (request_s0.tag),
      .valid_s2               (valid_s2_q),
      .slot_s2                (slot_s2_q),
      .port_s2                (port_s2_q),
      .miss_s2                (miss_s2),
      .answer_s2              (answer_s2),
      .payload_s2             (payload_s2),
      .l1_resp_valid          (l1_resp_valid),
      .l1_resp_ready          (l1_resp_ready),
      .l1_resp                (l1_resp),
      .lookup_walker_req_valid(lookup_walker_req_valid),
      .walker_lookup_req_ready(walker_lookup_req_ready),
      .lookup_walker_req      (lookup_walker_req),
      .walker_lookup_ans_valid(walker_lookup_ans_valid),
      .walker_lookup_ans_slots(walker_lookup_ans_slots),
      .walker_lookup_ans      (walker_lookup_ans),
      .lookup_sd_resp_pending (lookup_sd_resp_pending)
  );

  // Shootdown status
  assign lookup_sd_idle = pipeline_empty;

endmodule
