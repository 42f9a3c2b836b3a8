// Unit testbench of the lookup front end with the context table

module tb_lookup;
  import cpt_pkg::*;

  localparam longint MAX_CYCLES = 200000;
  localparam longint REQUEST_TIMEOUT = 3000;
  localparam int unsigned POOL_MAX = 32;
  localparam int unsigned OVERRIDE_MAX = 16;
  localparam int unsigned HIT_W = $bits(hit_t);
  localparam int unsigned WALK_RESULT_W = $bits(walk_result_t);

  typedef enum int {
    TLB_HASH,
    TLB_ALL_HIT,
    TLB_ALL_MISS
  } tlb_mode_e;

  // Clock and reset
  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Front end ports
  logic         [       NUM_PORTS-1:0]              l1_req_valid;
  logic         [       NUM_PORTS-1:0]              l1_req_ready;
  l1_req_t      [       NUM_PORTS-1:0]              l1_req;
  logic         [       NUM_PORTS-1:0]              l1_resp_valid;
  logic         [       NUM_PORTS-1:0]              l1_resp_ready;
  l1_resp_t     [       NUM_PORTS-1:0]              l1_resp;
  context_t                                         ctx_in;
  snapshot_t                                        lookup_snapshot;
  logic                                             lookup_snapshot_load;
  logic                                             walker_lookup_idle;
  logic                                             rwalk_lookup_idle;
  logic                                             lookup_tlb_valid_s1;
  lookup_key_t                                      lookup_tlb_key_s1;
  logic         [            PN_W-1:0]              lookup_tlb_page_s2;
  logic         [RANGE_KEY_COPIES-1:0][   PN_W-1:0] lookup_rtlb_page_s1;
  logic                                             ptlb_lookup_hit_s2;
  hit_t                                             ptlb_lookup_hit_data_s2;
  logic                                             ptlb_lookup_block;
  logic                                             rtlb_lookup_hit_s2;
  hit_t                                             rtlb_lookup_hit_data_s2;
  logic                                             lookup_walker_req_valid;
  logic                                             walker_lookup_req_ready;
  walk_req_t                                        lookup_walker_req;
  logic                                             walker_lookup_ans_valid;
  logic         [       NUM_SLOTS-1:0]              walker_lookup_ans_slots;
  walk_result_t                                     walker_lookup_ans;
  logic                                             sd_lookup_hold;
  logic                                             sd_lookup_key_load;
  logic         [            PN_W-1:0]              sd_lookup_key_page;
  logic                                             lookup_sd_idle;
  logic         [       NUM_SLOTS-1:0]              lookup_sd_resp_pending;

  // Context table ports
  logic                                             alloc_valid;
  logic                                             alloc_virt;
  logic         [          ASID_W-1:0]              alloc_asid;
  logic         [          VMID_W-1:0]              alloc_vmid;
  logic         [           CTX_W-1:0]              ctx_alloc_idx;
  logic                                             ctx_evict_valid;
  logic         [           CTX_W-1:0]              ctx_evict_idx;
  logic         [                 1:0]              ctx_cur_valid;
  logic         [                 1:0][  CTX_W-1:0] ctx_cur_idx;
  logic         [                 1:0][NUM_CTX-1:0] ctx_cur_vm_mask;
  cmd_t                                             sd_ctx_cmd;
  logic         [         NUM_CTX-1:0]              ctx_sd_match;
  logic         [         NUM_CTX-1:0]              ctx_sd_vm_match;

  cpt_lookup u_lookup (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .l1_req_valid           (l1_req_valid),
      .l1_req_ready           (l1_req_ready),
      .l1_req                 (l1_req),
      .l1_resp_valid          (l1_resp_valid),
      .l1_resp_ready          (l1_resp_ready),
      .l1_resp                (l1_resp),
      .ctx_in                 (ctx_in),
      .lookup_snapshot        (lookup_snapshot),
      .lookup_snapshot_load   (lookup_snapshot_load),
      .walker_lookup_idle     (walker_lookup_idle),
      .rwalk_lookup_idle      (rwalk_lookup_idle),
      .lookup_tlb_valid_s1    (lookup_tlb_valid_s1),
      .lookup_tlb_key_s1      (lookup_tlb_key_s1),
      .lookup_tlb_page_s2     (lookup_tlb_page_s2),
      .lookup_rtlb_page_s1    (lookup_rtlb_page_s1),
      .ptlb_lookup_hit_s2     (ptlb_lookup_hit_s2),
      .ptlb_lookup_hit_data_s2(ptlb_lookup_hit_data_s2),
      .ptlb_lookup_block      (ptlb_lookup_block),
      .rtlb_lookup_hit_s2     (rtlb_lookup_hit_s2),
      .rtlb_lookup_hit_data_s2(rtlb_lookup_hit_data_s2),
      .lookup_walker_req_valid(lookup_walker_req_valid),
      .walker_lookup_req_ready(walker_lookup_req_ready),
      .lookup_walker_req      (lookup_walker_req),
      .walker_lookup_ans_valid(walker_lookup_ans_valid),
      .walker_lookup_ans_slots(walker_lookup_ans_slots),
      .walker_lookup_ans      (walker_lookup_ans),
      .sd_lookup_hold         (sd_lookup_hold),
      .sd_lookup_key_load     (sd_lookup_key_load),
      .sd_lookup_key_page     (sd_lookup_key_page),
      .lookup_sd_idle         (lookup_sd_idle),
      .lookup_sd_resp_pending (lookup_sd_resp_pending)
  );

  cpt_context_table u_context_table (
      .clk                 (clk),
      .rst_n               (rst_n),
      .lookup_snapshot     (lookup_snapshot),
      .lookup_snapshot_load(lookup_snapshot_load),
      .alloc_valid         (alloc_valid),
      .alloc_virt          (alloc_virt),
      .alloc_asid          (alloc_asid),
      .alloc_vmid          (alloc_vmid),
      .ctx_alloc_idx       (ctx_alloc_idx),
      .ctx_evict_valid     (ctx_evict_valid),
      .ctx_evict_idx       (ctx_evict_idx),
      .ctx_cur_valid       (ctx_cur_valid),
      .ctx_cur_idx         (ctx_cur_idx),
      .ctx_cur_vm_mask     (ctx_cur_vm_mask),
      .sd_ctx_cmd          (sd_ctx_cmd),
      .ctx_sd_match        (ctx_sd_match),
      .ctx_sd_vm_match     (ctx_sd_vm_match)
  );

  // Run bookkeeping
  longint cycle;
  int errors;
  logic [63:0] rng_state;

  task automatic fail(input string message);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, message);
    if (errors >= 20) begin
      $fatal(1, "too many errors");
    end
  endtask

  function automatic logic [63:0] mix64(input logic [63:0] value);
    logic [63:0] z;
    z = value + 64'h9e37_79b9_7f4a_7c15;
    z = (z ^ (z >> 30)) * 64'hbf58_476d_1ce4_e5b9;
    z = (z ^ (z >> 27)) * 64'h94d0_49bb_1331_11eb;
    return z ^ (z >> 31);
  endfunction

  function automatic int unsigned rand32();
    rng_state = mix64(rng_state);
    return rng_state[31:0];
  endfunction

  function automatic bit chance(input int percent);
    return int'(rand32() % 100) < percent;
  endfunction

  function automatic int unsigned rand_range(input int unsigned low, input int unsigned high);
    return low + rand32() % (high - low + 1);
  endfunction

  // Model of the contract

  function automatic xlate_e model_xlate(input context_t level, input logic virt);
    bit s_on;
    bit vs_on;
    bit g_on;
    s_on  = level.satp.mode == 4'd9;
    vs_on = level.vsatp.mode == 4'd9;
    g_on  = level.hgatp.mode == 4'd9;
    if (!virt) return s_on ? XLATE_S : XLATE_BARE;
    if (vs_on && g_on) return XLATE_VSG;
    if (vs_on) return XLATE_VS;
    if (g_on) return XLATE_G;
    return XLATE_BARE;
  endfunction

  // The context bits the block reads. Every mode but Sv48 translates as Bare,
  // and hgatp bits 59:58 and PPN[1:0] are never used.
  function automatic context_t model_read(input context_t level);
    context_t read;
    read = level;
    read.satp.mode = level.satp.mode == 4'd9 ? 4'd9 : 4'd0;
    read.vsatp.mode = level.vsatp.mode == 4'd9 ? 4'd9 : 4'd0;
    read.hgatp.mode = level.hgatp.mode == 4'd9 ? 4'd9 : 4'd0;
    read.hgatp.reserved = '0;
    read.hgatp.ppn[1:0] = '0;
    return read;
  endfunction

  function automatic bit snapshot_equal(input snapshot_t snapshot, input context_t level);
    return snapshot.satp.sv48 == (level.satp.mode == 4'd9) &&
        snapshot.satp.asid == level.satp.asid && snapshot.satp.ppn == level.satp.ppn &&
        snapshot.vsatp.sv48 == (level.vsatp.mode == 4'd9) &&
        snapshot.vsatp.asid == level.vsatp.asid && snapshot.vsatp.ppn == level.vsatp.ppn &&
        snapshot.hgatp.sv48 == (level.hgatp.mode == 4'd9) &&
        snapshot.hgatp.vmid == level.hgatp.vmid &&
        snapshot.hgatp.ppn_high == level.hgatp.ppn[43:2] &&
        snapshot.range_root_s == level.range_root_s &&
        snapshot.range_root_vs == level.range_root_vs &&
        snapshot.range_root_g == level.range_root_g;
  endfunction

  function automatic lookup_key_t model_key(input context_t level, input xlate_e xlate,
                                            input logic [VA_PAGE_W-1:0] va_page);
    lookup_key_t key;
    key = '0;
    key.page = {2'b00, va_page[35:0]};
    case (xlate)
      XLATE_S: begin
        key.stage = STAGE_S;
        key.asid  = level.satp.asid;
      end
      XLATE_VS: begin
        key.stage = STAGE_VS;
        key.asid  = level.vsatp.asid;
        key.vmid  = level.hgatp.vmid;
      end
      XLATE_VSG: begin
        key.stage = STAGE_VSG;
        key.asid  = level.vsatp.asid;
        key.vmid  = level.hgatp.vmid;
      end
      XLATE_G: begin
        key.stage = STAGE_G;
        key.vmid  = level.hgatp.vmid;
        key.page  = va_page[37:0];
      end
      default: key = '0;
    endcase
    return key;
  endfunction

  // Faults and answers found without the TLBs
  function automatic bit model_early(input xlate_e xlate, input logic [VA_PAGE_W-1:0] va_page,
                                     output result_e result);
    result = RESULT_OK;
    case (xlate)
      XLATE_S, XLATE_VS, XLATE_VSG: begin
        if (va_page[51:35] != '0 && va_page[51:35] != '1) begin
          result = RESULT_PAGE_FAULT;
          return 1;
        end
        return 0;
      end
      XLATE_G: begin
        if (va_page[51:38] != '0) begin
          result = RESULT_GUEST_PAGE_FAULT;
          return 1;
        end
        return 0;
      end
      default: begin
        if (va_page[51:44] != '0) result = RESULT_ACCESS_FAULT;
        return 1;
      end
    endcase
  endfunction

  function automatic bit model_stage1_allows(input pte_perm_t perm, input l1_req_t request);
    bit make_readable;
    make_readable = request.mxr || (request.virt && request.vmxr);
    if (!perm.a) return 0;
    if (request.access == ACCESS_LOAD && !(perm.r || (perm.x && make_readable))) return 0;
    if (request.access == ACCESS_STORE && !(perm.w && perm.d)) return 0;
    if (request.access == ACCESS_FETCH && !perm.x) return 0;
    if (request.priv == PRIV_U) return perm.u;
    if (perm.u) return request.access != ACCESS_FETCH && request.sum;
    return 1;
  endfunction

  // G-stage accesses all count as user accesses, and only the HS-level MXR applies
  function automatic bit model_gstage_allows(input pte_perm_t perm, input l1_req_t request);
    if (!perm.a || !perm.u) return 0;
    if (request.access == ACCESS_LOAD && !(perm.r || (perm.x && request.mxr))) return 0;
    if (request.access == ACCESS_STORE && !(perm.w && perm.d)) return 0;
    if (request.access == ACCESS_FETCH && !perm.x) return 0;
    return 1;
  endfunction

  function automatic result_e model_result(input xlate_e xlate, input result_e fault_early,
                                           input result_e fault_late, input pte_perm_t perm_s1,
                                           input pte_perm_t perm_g, input l1_req_t request);
    bit stage1;
    bit gstage;
    stage1 = xlate == XLATE_S || xlate == XLATE_VS || xlate == XLATE_VSG;
    gstage = xlate == XLATE_G || xlate == XLATE_VSG;
    if (fault_early != RESULT_OK) return fault_early;
    if (stage1 && !model_stage1_allows(perm_s1, request)) return RESULT_PAGE_FAULT;
    if (fault_late != RESULT_OK) return fault_late;
    if (gstage && !model_gstage_allows(perm_g, request)) return RESULT_GUEST_PAGE_FAULT;
    return RESULT_OK;
  endfunction

  function automatic l1_resp_t model_walk_response(input xlate_e xlate, input walk_result_t walk,
                                                   input l1_req_t request);
    l1_resp_t response;
    response = '0;
    response.tag = request.tag;
    response.result =
        model_result(xlate, walk.fault_early, walk.fault_late, walk.perm_s1, walk.perm_g, request);
    if (response.result == RESULT_OK) begin
      response.ppn = walk.ppn;
      response.size = walk.size;
      response.perm_s1 = walk.perm_s1;
      response.perm_g = walk.perm_g;
    end else if (response.result == RESULT_GUEST_PAGE_FAULT) begin
      response.gpa_page = walk.gpa_page;
      response.implicit_access = walk.implicit_access;
    end
    return response;
  endfunction

  // Stand-ins for the TLBs and the walker. Both answer from a hash of what they
  // are asked, so the expectation at accept time and the answer agree without
  // any table that changes under traffic.

  tlb_mode_e tlb_mode;
  logic [63:0] tlb_salt;
  logic [63:0] walk_salt;
  int override_count;
  lookup_key_t override_key[OVERRIDE_MAX];
  bit override_ptlb_hit[OVERRIDE_MAX];
  hit_t override_ptlb_data[OVERRIDE_MAX];
  int walk_override_count;
  xlate_e walk_override_xlate[OVERRIDE_MAX];
  logic [PN_W-1:0] walk_override_page[OVERRIDE_MAX];
  walk_result_t walk_override_result[OVERRIDE_MAX];

  function automatic pte_perm_t hash_perm(input logic [63:0] hash);
    pte_perm_t perm;
    perm.r = hash[0] | hash[7];
    perm.w = hash[1] | hash[8];
    perm.x = hash[2] | hash[9];
    perm.u = hash[3];
    perm.g = hash[4];
    perm.a = hash[5] | hash[10] | hash[11];
    perm.d = hash[6] | hash[12];
    return perm;
  endfunction

  function automatic void standin_tlb(input lookup_key_t key, output bit range_hit,
                                      output hit_t range_data, output bit page_hit,
                                      output hit_t page_data);
    logic [63:0] hash;
    logic [63:0] data_hash;
    hash = mix64(64'(key) ^ {key.stage, key.asid, key.vmid, 28'h0} ^ tlb_salt);
    data_hash = mix64(hash);
    range_hit = hash[2:0] == 3'd0;
    page_hit = hash[5:3] < 3'd4;
    range_data.ppn = hash[63:20];
    range_data.size = page_size_e'(data_hash[1:0]);
    // As in the TLBs, a stage that the entry does not have has zero leaf bits
    range_data.perm_s1 = key.stage == STAGE_G ? '0 : hash_perm(data_hash[20:8]);
    range_data.perm_g = key.stage inside {STAGE_G, STAGE_VSG} ? hash_perm(data_hash[40:28]) : '0;
    page_data.ppn = data_hash[63:20];
    page_data.size = page_size_e'(data_hash[3:2]);
    page_data.perm_s1 = key.stage == STAGE_G ? '0 : hash_perm(hash[30:18]);
    page_data.perm_g = key.stage inside {STAGE_G, STAGE_VSG} ? hash_perm(hash[50:38]) : '0;
    if (tlb_mode == TLB_ALL_HIT) begin
      range_hit = 0;
      page_hit = 1;
      page_data.perm_s1 = key.stage == STAGE_G ? '0 : '{
          d: 1,
          a: 1,
          g: 0,
          u: 1,
          x: 1,
          w: 1,
          r: 1
      };
      page_data.perm_g = key.stage inside {STAGE_G, STAGE_VSG} ?
      '{d: 1, a: 1, g: 0, u: 1, x: 1, w: 1, r: 1}
      : '0;
    end else if (tlb_mode == TLB_ALL_MISS) begin
      range_hit = 0;
      page_hit  = 0;
    end
    for (int i = 0; i < override_count; i++) begin
      if (override_key[i] == key) begin
        range_hit = 0;
        page_hit  = override_ptlb_hit[i];
        page_data = override_ptlb_data[i];
      end
    end
  endfunction

  function automatic walk_result_t standin_walk(input xlate_e xlate, input logic [PN_W-1:0] page,
                                                input context_t level);
    walk_result_t walk;
    logic [63:0] hash;
    logic [63:0] more;
    hash = mix64({23'h0, xlate, page} ^ {level.vsatp.asid, level.satp.asid, level.hgatp.vmid,
                                          18'h0} ^ walk_salt);
    more = mix64(hash);
    walk = '0;
    walk.fault_early = RESULT_OK;
    walk.fault_late = RESULT_OK;
    case (hash[3:0])
      4'd0: walk.fault_early = RESULT_PAGE_FAULT;
      4'd1: walk.fault_early = RESULT_ACCESS_FAULT;
      4'd2: if (xlate inside {XLATE_G, XLATE_VSG}) walk.fault_early = RESULT_GUEST_PAGE_FAULT;
      default: ;
    endcase
    if (xlate == XLATE_VSG && hash[7:4] == 4'd0) walk.fault_late = RESULT_GUEST_PAGE_FAULT;
    walk.ppn = more[43:0];
    walk.size = page_size_e'(hash[9:8] == 2'd3 ? 2'd0 : hash[9:8]);
    walk.perm_s1 = xlate == XLATE_G ? '0 : hash_perm(hash[30:18]);
    walk.perm_g = xlate inside {XLATE_G, XLATE_VSG} ? hash_perm(hash[50:38]) : '0;
    walk.gpa_page = {more[63:44], hash[63:46]};
    walk.implicit_access = hash[10];
    for (int i = 0; i < walk_override_count; i++) begin
      if (walk_override_xlate[i] == xlate && walk_override_page[i] == page) begin
        walk = walk_override_result[i];
      end
    end
    return walk;
  endfunction

  // Knobs, set by the test sequence between cycles

  int gen_rate[NUM_PORTS];
  int resp_ready_rate[NUM_PORTS];
  int virt_rate;
  int fault_rate;
  int hold_rate;
  int block_rate;
  int rwalk_busy_rate;
  bit rwalk_busy_force;
  int walker_ready_rate;
  int walk_latency_min;
  int walk_latency_max;
  bit walker_hold;
  int alloc_rate;
  context_t ctx_next;
  int pool_size;
  logic [PN_W-1:0] pool_page[POOL_MAX];
  l1_req_t directed_queue[NUM_PORTS][$];

  // Scoreboard state

  typedef struct {
    bit          valid;
    l1_req_t     req;
    xlate_e      xlate;
    lookup_key_t key;
    bit          lookup;
    bit          walk;
    l1_resp_t    wanted;
    longint      accepted;
    bit          free_at_s2;
    bit          handed;
    bit          answered;
    longint      answered_cycle;
    bit          seen;
    int          slot;
  } entry_t;

  typedef struct {
    bit                   active;
    xlate_e               xlate;
    logic [PN_W-1:0]      page;
    logic [NUM_SLOTS-1:0] slots;
    longint               due;
  } walk_t;

  entry_t book[NUM_PORTS][8];
  int slot_port[NUM_SLOTS];
  int slot_tag[NUM_SLOTS];
  bit slot_used[NUM_SLOTS];
  walk_t walks[4];
  bit drive_valid[NUM_PORTS];
  l1_req_t drive_req[NUM_PORTS];
  context_t ctx_prev;
  context_t snapshot_model;
  bit snapshot_valid_model;
  int rr_model;
  longint cycles_out_of_reset;
  bit accept_lookup_prev;
  lookup_key_t accept_key_prev;
  bit accept_prev;
  bit accept_prev2;
  bit load_prev;
  // The table recomputes its current contexts in the cycle after a load, and
  // its shootdown match is valid in every other cycle
  bit recompute_due;
  int count_sd_match_check;
  bit resp_hold_prev[NUM_PORTS];
  l1_resp_t resp_prev[NUM_PORTS];
  int last_join_size;
  longint walker_busy_until;

  // Context table mirror
  bit mirror_valid[NUM_CTX];
  logic [ASID_W+VMID_W:0] mirror_key[NUM_CTX];
  int mirror_rr;

  // Counts of what the run exercised
  int count_accept;
  int count_response;
  int count_range_hit;
  int count_page_hit;
  int count_hit_fault;
  int count_gstage_to_walker;
  int count_identity;
  int count_early_fault;
  int count_walk_response;
  int count_join;
  int count_late_response;
  int count_load;
  int count_reset;
  int count_alloc;
  int count_evict;
  int count_slots_full;
  int count_both_valid;
  int count_context_wait;
  int count_out_of_order;
  int count_held;
  int count_key_load;
  bit key_load_prev;
  logic [PN_W-1:0] key_load_page_prev;
  int count_first_cycle_request;
  int count_load_change;
  int count_revert_load;
  int count_revert_wait;
  int count_reset_change;
  result_e last_result[NUM_PORTS][8];
  int directed_tag[NUM_PORTS];

  function automatic entry_t empty_entry();
    entry_t entry;
    entry.valid = 0;
    entry.req = '0;
    entry.xlate = XLATE_BARE;
    entry.key = '0;
    entry.lookup = 0;
    entry.walk = 0;
    entry.wanted = '0;
    entry.accepted = 0;
    entry.free_at_s2 = 0;
    entry.handed = 0;
    entry.answered = 0;
    entry.answered_cycle = 0;
    entry.seen = 0;
    entry.slot = 0;
    return entry;
  endfunction

  function automatic int outstanding();
    int total;
    total = 0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int t = 0; t < 8; t++) begin
        if (book[p][t].valid) total++;
      end
    end
    return total;
  endfunction

  // The front end registers a walk answer before the slots check it, so the
  // slot holds its response two cycles after the answer. The shootdown counts
  // it as pending from the register on.
  function automatic bit produced(input entry_t entry, input longint now);
    if (!entry.valid) return 0;
    if (!entry.walk) return now >= entry.accepted + 3;
    return entry.answered && now >= entry.answered_cycle + 2;
  endfunction

  function automatic bit pending(input entry_t entry, input longint now);
    if (!entry.valid) return 0;
    if (!entry.walk) return now >= entry.accepted + 3;
    return entry.answered && now >= entry.answered_cycle + 1;
  endfunction

  function automatic logic [ASID_W+VMID_W:0] current_key(input int virt);
    if (virt == 0) return {1'b0, snapshot_model.satp.asid, VMID_W'(0)};
    return {1'b1, snapshot_model.vsatp.asid, snapshot_model.hgatp.vmid};
  endfunction

  function automatic bit mode_active(input int virt);
    if (virt == 0) return snapshot_model.satp.mode == MODE_SV48;
    return snapshot_model.vsatp.mode == MODE_SV48 || snapshot_model.hgatp.mode == MODE_SV48;
  endfunction

  task automatic clear_model();
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int t = 0; t < 8; t++) book[p][t].valid = 0;
      resp_hold_prev[p] = 0;
    end
    for (int i = 0; i < NUM_SLOTS; i++) slot_used[i] = 0;
    for (int w = 0; w < 4; w++) walks[w].active = 0;
    walker_busy_until = 0;
    for (int i = 0; i < NUM_CTX; i++) mirror_valid[i] = 0;
    mirror_rr = 0;
    snapshot_valid_model = 0;
    snapshot_model = '0;
    rr_model = 0;
    cycles_out_of_reset = 0;
    accept_lookup_prev = 0;
    accept_prev = 0;
    accept_prev2 = 0;
    load_prev = 0;
    key_load_prev = 0;
    recompute_due = 0;
  endtask

  // Request generation

  function automatic l1_req_t make_request(input int port);
    l1_req_t request;
    logic [PN_W-1:0] page;
    xlate_e xlate;
    request = '0;
    request.virt = chance(virt_rate);
    request.access = access_e'(rand32() % 3);
    request.priv = priv_e'(rand32() % 2);
    request.sum = chance(50);
    request.mxr = chance(30);
    request.vmxr = chance(30);
    page = pool_page[rand32()%pool_size];
    xlate = model_xlate(ctx_next, request.virt);
    case (xlate)
      XLATE_G: request.va_page = {14'h0, page};
      XLATE_BARE: request.va_page = {8'h0, 6'(rand32()), page};
      default: request.va_page = {{16{page[35]}}, page[35:0]};
    endcase
    if (chance(fault_rate)) begin
      int bit_index;
      bit_index = 35 + int'(rand32() % 17);
      request.va_page[bit_index] = !request.va_page[bit_index];
    end
    return request;
  endfunction

  function automatic int free_tag(input int port);
    int start;
    start = rand32() % 8;
    for (int k = 0; k < 8; k++) begin
      int tag;
      tag = (start + k) % 8;
      if (!book[port][tag].valid) return tag;
    end
    return -1;
  endfunction

  function automatic context_t random_context(input int s_mode, input int vs_mode,
                                              input int g_mode);
    context_t level;
    level = '0;
    level.satp.mode = s_mode == 1 ? 4'd9 : (s_mode == 2 ? 4'd8 : 4'd0);
    level.satp.asid = ASID_W'(rand32() % 4);
    level.satp.ppn = PPN_W'(rand32());
    level.vsatp.mode = vs_mode == 1 ? 4'd9 : (vs_mode == 2 ? 4'd10 : 4'd0);
    level.vsatp.asid = ASID_W'(rand32() % 4);
    level.hgatp.mode = g_mode == 1 ? 4'd9 : (g_mode == 2 ? 4'd8 : 4'd0);
    level.hgatp.vmid = VMID_W'(rand32() % 3);
    level.range_root_s = '{enable: 1'(rand32()), node: 50'(rand32())};
    return level;
  endfunction

  // Cycle monitor and drivers. Everything is sampled at the rising edge, before
  // the design's flops move, and the next cycle's inputs are driven with
  // nonblocking assignments.

  always @(posedge clk) begin : monitor
    bit accept_now;
    int accept_port;
    bit lookup_now;
    lookup_key_t key_now;
    bit blocked[NUM_PORTS];
    bit ready_expect[NUM_PORTS];
    bit open;
    bit load_expect;
    int pending_expect;

    cycle++;
    if (cycle > MAX_CYCLES) begin
      $fatal(1, "cycle watchdog: %0d cycles", cycle);
    end

    if (!rst_n) begin
      if (l1_req_ready != '0 || l1_resp_valid != '0 || lookup_walker_req_valid ||
          lookup_tlb_valid_s1 || lookup_snapshot_load) begin
        fail("ready or valid output high in reset");
      end
      clear_model();
      walker_lookup_ans_valid <= 1'b0;
      walker_lookup_idle <= 1'b1;
      walker_lookup_req_ready <= 1'b0;
      ptlb_lookup_hit_s2 <= 1'b0;
      rtlb_lookup_hit_s2 <= 1'b0;
      alloc_valid <= 1'b0;
      ctx_prev = ctx_in;
    end else begin
      accept_now = 0;
      accept_port = 0;
      lookup_now = 0;
      key_now = '0;

      // Response register contents and stability
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (resp_hold_prev[p] && (!l1_resp_valid[p] || l1_resp[p] !== resp_prev[p])) begin
          fail($sformatf("port %0d response changed while stalled", p));
        end
        if (l1_resp_valid[p]) begin
          entry_t entry;
          entry = book[p][l1_resp[p].tag];
          if (!entry.valid) begin
            fail($sformatf(
                 "port %0d response for tag %0d that is not outstanding", p, l1_resp[p].tag));
          end else if (!produced(entry, cycle)) begin
            fail($sformatf("port %0d tag %0d answered before its result existed", p, l1_resp[p].tag
                 ));
          end else begin
            book[p][l1_resp[p].tag].seen = 1;
          end
        end
      end

      // Timed answers: n+3 whenever the response register was free at n+2
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int t = 0; t < 8; t++) begin
          if (book[p][t].valid && !book[p][t].walk) begin
            if (cycle == book[p][t].accepted + 2) begin
              book[p][t].free_at_s2 = !l1_resp_valid[p] || l1_resp_ready[p];
            end
            if (cycle == book[p][t].accepted + 3) begin
              if (book[p][t].free_at_s2) begin
                if (!l1_resp_valid[p] || l1_resp[p] !== book[p][t].wanted) begin
                  fail($sformatf(
                       "port %0d tag %0d: no answer in n+3 (valid %0b tag %0d)",
                       p,
                       t,
                       l1_resp_valid[p],
                       l1_resp[p].tag
                       ));
                end
              end else begin
                count_late_response++;
              end
            end
          end
          if (book[p][t].valid && cycle > book[p][t].accepted + REQUEST_TIMEOUT) begin
            fail($sformatf("port %0d tag %0d never answered", p, t));
            book[p][t].valid = 0;
          end
        end
      end

      // Blocked ports, ready, round-robin and snapshot load against the model
      for (int p = 0; p < NUM_PORTS; p++) begin
        blocked[p] = 0;
        for (int t = 0; t < 8; t++) begin
          if (produced(book[p][t], cycle) && !book[p][t].seen) blocked[p] = 1;
        end
      end
      open = cycles_out_of_reset >= 1 && outstanding() < NUM_SLOTS && !sd_lookup_hold &&
          !ptlb_lookup_block && snapshot_valid_model && model_read(ctx_prev) == snapshot_model;
      for (int p = 0; p < NUM_PORTS; p++) begin
        int other;
        other = NUM_PORTS - 1 - p;
        ready_expect[p] = open && !blocked[p] &&
            (rr_model == p || !(l1_req_valid[other] && !blocked[other]));
        if (l1_req_ready[p] !== ready_expect[p]) begin
          fail($sformatf(
               "port %0d ready %0b, expected %0b (open %0b blocked %0b rr %0d)",
               p,
               l1_req_ready[p],
               ready_expect[p],
               open,
               blocked[p],
               rr_model
               ));
        end
      end
      if (outstanding() == NUM_SLOTS) count_slots_full++;
      if (l1_req_valid == '1 && open && !blocked[0] && !blocked[1]) count_both_valid++;
      if (snapshot_valid_model && model_read(
              ctx_prev
          ) != snapshot_model && outstanding() != 0) begin
        count_context_wait++;
      end
      if (l1_req_valid != '0 && (sd_lookup_hold || ptlb_lookup_block)) count_held++;
      if (cycles_out_of_reset == 0 && l1_req_valid != '0) count_first_cycle_request++;

      load_expect = cycles_out_of_reset >= 1 &&
          !(snapshot_valid_model && model_read(ctx_prev) == snapshot_model) && outstanding() == 0 &&
          walker_lookup_idle && rwalk_lookup_idle && !sd_lookup_hold;
      if (lookup_snapshot_load !== load_expect) begin
        fail($sformatf("snapshot load %0b, expected %0b", lookup_snapshot_load, load_expect));
      end
      if (snapshot_valid_model && !snapshot_equal(lookup_snapshot, snapshot_model)) begin
        fail("snapshot differs from the ctx of its load cycle");
      end

      // Stage 1 key
      if (lookup_tlb_valid_s1 !== accept_lookup_prev) begin
        fail($sformatf("stage-1 valid %0b, expected %0b", lookup_tlb_valid_s1, accept_lookup_prev));
      end else if (accept_lookup_prev && lookup_tlb_key_s1 !== accept_key_prev) begin
        fail("stage-1 key differs from the model");
      end
      if (key_load_prev) begin
        count_key_load++;
        if (lookup_tlb_key_s1.page !== key_load_page_prev) begin
          fail("stage-1 key page does not carry the shootdown's page");
        end
      end
      if (lookup_sd_idle !== !(accept_prev || accept_prev2)) begin
        fail("idle flag does not match the pipeline");
      end

      // Accept
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (l1_req_valid[p] && l1_req_ready[p]) begin
          entry_t entry;
          result_e early_result;
          bit range_hit;
          bit page_hit;
          hit_t range_data;
          hit_t page_data;
          hit_t hit;
          if (accept_now) fail("two requests accepted in one cycle");
          accept_now  = 1;
          accept_port = p;
          count_accept++;
          if (book[p][l1_req[p].tag].valid) fail("accepted a tag that is still outstanding");
          entry = empty_entry();
          entry.valid = 1;
          entry.req = l1_req[p];
          entry.accepted = cycle;
          // Translated with the ctx of the cycle before the accept
          entry.xlate = model_xlate(ctx_prev, l1_req[p].virt);
          entry.key = model_key(ctx_prev, entry.xlate, l1_req[p].va_page);
          entry.wanted = '0;
          entry.wanted.tag = l1_req[p].tag;
          if (model_early(entry.xlate, l1_req[p].va_page, early_result)) begin
            entry.wanted.result = early_result;
            if (early_result == RESULT_OK) begin
              entry.wanted.ppn = l1_req[p].va_page[43:0];
              count_identity++;
            end else begin
              count_early_fault++;
            end
            if (early_result == RESULT_GUEST_PAGE_FAULT) begin
              entry.wanted.gpa_page = l1_req[p].va_page[37:0];
            end
          end else begin
            entry.lookup = 1;
            lookup_now = 1;
            key_now = entry.key;
            standin_tlb(entry.key, range_hit, range_data, page_hit, page_data);
            if (range_hit || page_hit) begin
              hit = range_hit ? range_data : page_data;
              if (range_hit) hit.size = SIZE_4K;
              entry.wanted.result = model_result(entry.xlate, RESULT_OK, RESULT_OK, hit.perm_s1,
                                                 hit.perm_g, l1_req[p]);
              if (entry.wanted.result == RESULT_GUEST_PAGE_FAULT) begin
                entry.walk = 1;
                count_gstage_to_walker++;
              end else begin
                if (range_hit) count_range_hit++;
                else count_page_hit++;
                if (entry.wanted.result != RESULT_OK) count_hit_fault++;
                if (entry.wanted.result == RESULT_OK) begin
                  entry.wanted.ppn = hit.ppn;
                  entry.wanted.size = hit.size;
                  entry.wanted.perm_s1 = hit.perm_s1;
                  entry.wanted.perm_g = hit.perm_g;
                end
              end
            end else begin
              entry.walk = 1;
            end
            if (entry.walk) begin
              entry.wanted = model_walk_response(
                  entry.xlate, standin_walk(entry.xlate, entry.key.page, ctx_prev), l1_req[p]);
            end
          end
          book[p][l1_req[p].tag] = entry;
        end
      end
      if (accept_now) rr_model = 1 - accept_port;

      // Response handshakes
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (l1_resp_valid[p] && l1_resp_ready[p] && book[p][l1_resp[p].tag].valid) begin
          entry_t entry;
          entry = book[p][l1_resp[p].tag];
          if (l1_resp[p] !== entry.wanted) begin
            fail($sformatf(
                 "port %0d tag %0d: response %h, expected %h",
                 p,
                 l1_resp[p].tag,
                 l1_resp[p],
                 entry.wanted
                 ));
          end
          if (entry.walk) count_walk_response++;
          for (int t = 0; t < 8; t++) begin
            if (book[p][t].valid && book[p][t].accepted < entry.accepted) begin
              count_out_of_order++;
              break;
            end
          end
          count_response++;
          last_result[p][l1_resp[p].tag] = l1_resp[p].result;
          if (entry.walk && entry.handed) slot_used[entry.slot] = 0;
          book[p][l1_resp[p].tag].valid = 0;
        end
      end

      // Produced responses that the L1 has not taken yet
      pending_expect = 0;
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int t = 0; t < 8; t++) begin
          if (pending(book[p][t], cycle)) pending_expect++;
        end
        if (l1_resp_valid[p] && l1_resp_ready[p]) begin
          // counted above before the handshake cleared the entry
          pending_expect++;
        end
      end
      if ($countones(lookup_sd_resp_pending) != pending_expect) begin
        fail($sformatf(
             "%0d slots flagged with a pending response, expected %0d",
             $countones(
                 lookup_sd_resp_pending
             ),
             pending_expect
             ));
      end

      // Walker hand-off: always the oldest request that has missed
      begin
        int oldest_port;
        int oldest_tag;
        longint oldest_cycle;
        oldest_port  = -1;
        oldest_tag   = 0;
        oldest_cycle = 0;
        for (int p = 0; p < NUM_PORTS; p++) begin
          for (int t = 0; t < 8; t++) begin
            if (book[p][t].valid && book[p][t].walk && !book[p][t].handed &&
                cycle >= book[p][t].accepted + 3 &&
                (oldest_port < 0 || book[p][t].accepted < oldest_cycle)) begin
              oldest_port  = p;
              oldest_tag   = t;
              oldest_cycle = book[p][t].accepted;
            end
          end
        end
        if (lookup_walker_req_valid !== (oldest_port >= 0)) begin
          fail($sformatf(
               "walker request valid %0b, expected %0b", lookup_walker_req_valid, oldest_port >= 0
               ));
        end else if (oldest_port >= 0) begin
          entry_t entry;
          entry = book[oldest_port][oldest_tag];
          if (lookup_walker_req.xlate != entry.xlate || lookup_walker_req.page != entry.key.page) begin
            fail("walker request is not the oldest miss");
          end else if (walker_lookup_req_ready) begin
            int slot;
            int walk_index;
            slot = lookup_walker_req.slot;
            if (slot_used[slot]) fail("walker request reuses a slot that a walk holds");
            slot_used[slot] = 1;
            slot_port[slot] = oldest_port;
            slot_tag[slot] = oldest_tag;
            book[oldest_port][oldest_tag].handed = 1;
            book[oldest_port][oldest_tag].slot = slot;
            walk_index = -1;
            for (int w = 0; w < 4; w++) begin
              if (walks[w].active && walks[w].xlate == entry.xlate && walks[w].page == entry.key.page)
                walk_index = w;
            end
            if (walk_index >= 0) begin
              walks[walk_index].slots[slot] = 1'b1;
              count_join++;
            end else begin
              for (int w = 3; w >= 0; w--) begin
                if (!walks[w].active) walk_index = w;
              end
              if (walk_index < 0) begin
                fail("stand-in walker had no free walk");
              end else begin
                walks[walk_index].active = 1;
                walks[walk_index].xlate = entry.xlate;
                walks[walk_index].page = entry.key.page;
                walks[walk_index].slots = '0;
                walks[walk_index].slots[slot] = 1'b1;
                walks[walk_index].due = cycle + rand_range(walk_latency_min, walk_latency_max);
              end
            end
          end
        end
      end

      // Walker answers seen this cycle
      if (walker_lookup_ans_valid) begin
        for (int s = 0; s < NUM_SLOTS; s++) begin
          if (walker_lookup_ans_slots[s]) begin
            if (!slot_used[s]) begin
              fail("stand-in walker answered a slot it does not hold");
            end else begin
              book[slot_port[s]][slot_tag[s]].answered = 1;
              book[slot_port[s]][slot_tag[s]].answered_cycle = cycle;
            end
          end
        end
      end

      // Context table against its mirror
      begin
        int found;
        int victim;
        bit any_invalid;
        logic [ASID_W+VMID_W:0] alloc_key;
        bit own_alloc;
        alloc_key = {alloc_virt, alloc_asid, alloc_vmid};
        own_alloc = 0;
        if (!alloc_valid && !recompute_due) begin
          // Without a fill's allocation, the table allocates a missing current
          // context of an active mode itself, V=0 first, but not in the
          // recompute cycle after a load
          for (int v = 1; v >= 0; v--) begin
            bit present;
            present = 0;
            for (int i = 0; i < NUM_CTX; i++) begin
              if (mirror_valid[i] && mirror_key[i] == current_key(v)) present = 1;
            end
            if (mode_active(v) && !present) begin
              own_alloc = 1;
              alloc_key = current_key(v);
            end
          end
        end
        for (int i = 0; i < NUM_CTX; i++) begin
          bit vm_hit;
          bit match_expect;
          bit vm_expect;
          vm_expect = 0;
          match_expect = 0;
          vm_hit = sd_ctx_cmd.vmid_all || mirror_key[i][VMID_W-1:0] == sd_ctx_cmd.vmid;
          if (mirror_valid[i]) begin
            case (sd_ctx_cmd.op)
              OP_INV_RANGE, OP_INV_ASID: begin
                vm_expect = sd_ctx_cmd.stage_vs ? (mirror_key[i][ASID_W+VMID_W] && vm_hit) :
                    !mirror_key[i][ASID_W+VMID_W];
                match_expect = vm_expect && (sd_ctx_cmd.asid_all ||
                                             mirror_key[i][ASID_W+VMID_W-1:VMID_W] == sd_ctx_cmd.asid);
              end
              OP_INV_GPA, OP_INV_VMID: begin
                vm_expect = mirror_key[i][ASID_W+VMID_W] && vm_hit;
                match_expect = vm_expect;
              end
              OP_INV_ALL: begin
                vm_expect = 1;
                match_expect = 1;
              end
              default: ;
            endcase
          end
          if (!recompute_due &&
              (ctx_sd_match[i] !== match_expect || ctx_sd_vm_match[i] !== vm_expect)) begin
            fail($sformatf("shootdown context match of entry %0d", i));
          end
        end
        if (!recompute_due && sd_ctx_cmd.op inside {OP_INV_RANGE, OP_INV_ASID}) begin
          count_sd_match_check++;
        end
        if (!recompute_due) begin
          for (int v = 0; v < 2; v++) begin
            int index;
            logic [NUM_CTX-1:0] vm_mask;
            logic [ASID_W+VMID_W:0] wanted;
            wanted = current_key(v);
            index  = -1;
            for (int i = 0; i < NUM_CTX; i++) begin
              vm_mask[i] = mirror_valid[i] && mirror_key[i][ASID_W+VMID_W] == wanted[ASID_W+VMID_W] &&
                  mirror_key[i][VMID_W-1:0] == wanted[VMID_W-1:0];
              if (mirror_valid[i] && mirror_key[i] == wanted) index = i;
            end
            if (ctx_cur_valid[v] !== (index >= 0) ||
                (index >= 0 && ctx_cur_idx[v] !== CTX_W'(index)) ||
                ctx_cur_vm_mask[v] !== vm_mask) begin
              fail($sformatf(
                   "current context %0d: valid %0b index %0d mask %b",
                   v,
                   ctx_cur_valid[v],
                   ctx_cur_idx[v],
                   ctx_cur_vm_mask[v]
                   ));
            end
          end
        end
        if (alloc_valid || own_alloc) begin
          count_alloc++;
          found = -1;
          any_invalid = 0;
          for (int i = 0; i < NUM_CTX; i++) begin
            if (mirror_valid[i] && mirror_key[i] == alloc_key) found = i;
          end
          victim = -1;
          for (int i = NUM_CTX - 1; i >= 0; i--) begin
            if (!mirror_valid[i]) begin
              victim = i;
              any_invalid = 1;
            end
          end
          if (!any_invalid) begin
            for (int k = 0; k < NUM_CTX; k++) begin
              int index;
              index = (mirror_rr + k) % NUM_CTX;
              if (victim < 0 && mirror_key[index] != current_key(
                      0
                  ) && mirror_key[index] != current_key(
                      1
                  )) begin
                victim = index;
              end
            end
          end
          if (found >= 0) begin
            if (ctx_alloc_idx !== CTX_W'(found) || ctx_evict_valid) begin
              fail("allocation of a known context");
            end
          end else begin
            if (ctx_alloc_idx !== CTX_W'(victim) || ctx_evict_valid !== !any_invalid ||
                (!any_invalid && ctx_evict_idx !== CTX_W'(victim))) begin
              fail($sformatf(
                   "allocation: index %0d evict %0b/%0d, expected %0d evict %0b",
                   ctx_alloc_idx,
                   ctx_evict_valid,
                   ctx_evict_idx,
                   victim,
                   !any_invalid
                   ));
            end
            if (!any_invalid) begin
              mirror_rr = (victim + 1) % NUM_CTX;
              count_evict++;
            end
            mirror_valid[victim] = 1;
            mirror_key[victim]   = alloc_key;
          end
        end else if (ctx_evict_valid) begin
          fail("eviction without an allocation");
        end
      end

      // Snapshot model. A load takes ctx of its own cycle.
      if (lookup_snapshot_load && model_read(ctx_in) != model_read(ctx_prev)) count_load_change++;
      if (snapshot_valid_model && model_read(
              ctx_prev
          ) != snapshot_model && model_read(
              ctx_in
          ) == snapshot_model) begin
        if (lookup_snapshot_load) count_revert_load++;
        else count_revert_wait++;
      end
      if (cycles_out_of_reset <= 1 && ctx_in != ctx_prev) count_reset_change++;
      load_prev = lookup_snapshot_load;
      recompute_due = lookup_snapshot_load;
      if (lookup_snapshot_load) begin
        snapshot_model = model_read(ctx_in);
        snapshot_valid_model = 1;
        count_load++;
      end

      for (int p = 0; p < NUM_PORTS; p++) begin
        resp_hold_prev[p] = l1_resp_valid[p] && !l1_resp_ready[p];
        resp_prev[p] = l1_resp[p];
      end
      accept_prev2 = accept_prev;
      accept_prev = accept_now;
      accept_lookup_prev = lookup_now;
      accept_key_prev = key_now;
      key_load_prev = sd_lookup_key_load;
      key_load_page_prev = sd_lookup_key_page;
      ctx_prev = ctx_in;
      cycles_out_of_reset++;

      // Page and range TLB stand-in, answering in stage 2
      if (lookup_tlb_valid_s1) begin
        bit   range_hit;
        bit   page_hit;
        hit_t range_data;
        hit_t page_data;
        standin_tlb(lookup_tlb_key_s1, range_hit, range_data, page_hit, page_data);
        rtlb_lookup_hit_s2 <= range_hit;
        rtlb_lookup_hit_data_s2 <= range_data;
        ptlb_lookup_hit_s2 <= page_hit;
        ptlb_lookup_hit_data_s2 <= page_data;
      end else begin
        rtlb_lookup_hit_s2 <= 1'b0;
        ptlb_lookup_hit_s2 <= 1'b0;
        rtlb_lookup_hit_data_s2 <= hit_t'(HIT_W'({rand32(), rand32()}));
        ptlb_lookup_hit_data_s2 <= hit_t'(HIT_W'({rand32(), rand32()}));
      end

      // Walker stand-in: one answer per cycle, ready while a walk is free
      begin
        int chosen;
        bit any_free;
        chosen = -1;
        if (!walker_hold) begin
          for (int w = 3; w >= 0; w--) begin
            if (walks[w].active && walks[w].due <= cycle) chosen = w;
          end
        end
        if (chosen >= 0) begin
          walker_lookup_ans_valid <= 1'b1;
          walker_lookup_ans_slots <= walks[chosen].slots;
          walker_lookup_ans <= standin_walk(
              walks[chosen].xlate, walks[chosen].page, snapshot_model
          );
          last_join_size = $countones(walks[chosen].slots);
          walks[chosen].active = 0;
          // A queued fill keeps the walker busy for a while after its answer
          walker_busy_until = cycle + rand_range(0, 8);
        end else begin
          walker_lookup_ans_valid <= 1'b0;
          walker_lookup_ans_slots <= NUM_SLOTS'(rand32());
          walker_lookup_ans <= walk_result_t'(WALK_RESULT_W'({
            rand32(), rand32(), rand32(), rand32()
          }));
        end
        any_free = 0;
        for (int w = 0; w < 4; w++) begin
          if (!walks[w].active) any_free = 1;
        end
        walker_lookup_req_ready <= any_free && chance(walker_ready_rate);
        walker_lookup_idle <= chosen < 0 && cycle >= walker_busy_until && !walks[0].active &&
            !walks[1].active && !walks[2].active && !walks[3].active;
      end

      // Context table stimulus. A fill carries the current context of its V,
      // and none comes in the cycle after a snapshot load, because a load
      // needs an idle walker with an empty fill queue.
      begin
        bit virt;
        logic [ASID_W+VMID_W:0] key;
        virt = chance(50);
        key  = current_key(virt);
        alloc_valid <= chance(alloc_rate) && !lookup_snapshot_load;
        alloc_virt  <= virt;
        alloc_asid  <= key[ASID_W+VMID_W-1:VMID_W];
        alloc_vmid  <= key[VMID_W-1:0];
      end
      begin
        cmd_t command;
        command = '0;
        command.op = cmd_op_e'(rand32() % 6);
        command.stage_vs = chance(50);
        command.asid_all = chance(25);
        command.vmid_all = chance(25);
        command.asid = ASID_W'(rand32() % 4);
        command.vmid = VMID_W'(rand32() % 3);
        command.first_page = PN_W'(rand32());
        command.last_page = PN_W'(rand32());
        sd_ctx_cmd <= command;
      end
    end

    // L1 drivers. A request stays on the port until it is taken, also across reset.
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (drive_valid[p] && l1_req_valid[p] && l1_req_ready[p]) begin
        drive_valid[p] = 0;
      end
      if (!drive_valid[p]) begin
        int tag;
        tag = free_tag(p);
        if (tag >= 0 && directed_queue[p].size() > 0) begin
          drive_req[p] = directed_queue[p].pop_front();
          directed_tag[p] = tag;
          drive_req[p].tag = TAG_W'(tag);
          drive_valid[p] = 1;
        end else if (tag >= 0 && chance(gen_rate[p])) begin
          drive_req[p] = make_request(p);
          drive_req[p].tag = TAG_W'(tag);
          drive_valid[p] = 1;
        end
      end
      l1_req_valid[p] <= drive_valid[p];
      l1_req[p] <= drive_req[p];
      l1_resp_ready[p] <= chance(resp_ready_rate[p]);
    end
    // The shootdown loads the key page only while it holds the front end
    begin
      bit hold_next;
      hold_next = chance(hold_rate);
      sd_lookup_hold <= hold_next;
      sd_lookup_key_load <= hold_next && chance(50);
      sd_lookup_key_page <= {rand32(), rand32()};
    end
    ptlb_lookup_block <= chance(block_rate);
    rwalk_lookup_idle <= !rwalk_busy_force && !chance(rwalk_busy_rate);
    ctx_in <= ctx_next;
  end

  // Test sequence

  task automatic wait_cycles(input int count);
    repeat (count) @(negedge clk);
  endtask

  task automatic wait_drained(input int limit);
    int waited;
    waited = 0;
    while ((outstanding() != 0 || drive_valid[0] || drive_valid[1] ||
            directed_queue[0].size() != 0 || directed_queue[1].size() != 0) && waited < limit) begin
      @(negedge clk);
      waited++;
    end
    if (waited >= limit) fail("traffic did not drain");
  endtask

  task automatic quiet_knobs();
    gen_rate[0] = 0;
    gen_rate[1] = 0;
    resp_ready_rate[0] = 100;
    resp_ready_rate[1] = 100;
    fault_rate = 0;
    hold_rate = 0;
    block_rate = 0;
    rwalk_busy_rate = 0;
    rwalk_busy_force = 0;
    walker_ready_rate = 100;
    walk_latency_min = 2;
    walk_latency_max = 12;
    walker_hold = 0;
    alloc_rate = 0;
    tlb_mode = TLB_HASH;
    override_count = 0;
    walk_override_count = 0;
  endtask

  task automatic new_pool(input int size);
    logic [PN_W-1:0] base;
    base = PN_W'({rand32(), rand32()});
    pool_size = size;
    for (int i = 0; i < size; i++) begin
      pool_page[i] = chance(50) ? PN_W'({rand32(), rand32()}) : base + PN_W'(i);
    end
  endtask

  // Change the context inputs and wait for the snapshot to follow
  task automatic set_context(input context_t level);
    int waited;
    ctx_next = level;
    waited   = 0;
    @(negedge clk);
    @(negedge clk);
    while (!(snapshot_valid_model && snapshot_model == model_read(
        level
    )) && waited < 2000) begin
      @(negedge clk);
      waited++;
    end
    if (waited >= 2000) fail("snapshot never followed the context inputs");
  endtask

  task automatic test_throughput();
    int accepts_before;
    int late_before;
    longint start;
    quiet_knobs();
    set_context(random_context(1, 1, 1));
    tlb_mode  = TLB_ALL_HIT;
    virt_rate = 50;
    new_pool(32);
    late_before = count_late_response;
    gen_rate[0] = 100;
    gen_rate[1] = 100;
    wait_cycles(10);
    accepts_before = count_accept;
    start = cycle;
    wait_cycles(200);
    if (count_accept - accepts_before < 199) begin
      fail($sformatf("hit stream: %0d accepts in 200 cycles", count_accept - accepts_before));
    end
    if (count_late_response != late_before) fail("hit stream: a response missed n+3");
    gen_rate[0] = 0;
    gen_rate[1] = 0;
    wait_drained(500);
    $display("throughput: %0d accepts from cycle %0d", count_accept - accepts_before, start);
  endtask

  task automatic test_slot_limit();
    int full_before;
    quiet_knobs();
    tlb_mode = TLB_ALL_MISS;
    walker_hold = 1;
    new_pool(32);
    full_before = count_slots_full;
    gen_rate[0] = 100;
    gen_rate[1] = 100;
    wait_cycles(60);
    if (count_slots_full - full_before < 40) fail("slot limit of eight never held traffic back");
    gen_rate[0] = 0;
    gen_rate[1] = 0;
    walker_hold = 0;
    wait_drained(2000);
  endtask

  task automatic test_join_permissions();
    context_t level;
    l1_req_t load;
    l1_req_t store;
    walk_result_t walk;
    int responses_before;
    quiet_knobs();
    level = random_context(1, 0, 0);
    set_context(level);
    load = '0;
    load.va_page = 52'h0_0000_1234_5;
    load.access = ACCESS_LOAD;
    load.priv = PRIV_S;
    store = load;
    store.access = ACCESS_STORE;
    override_key[0] = model_key(level, XLATE_S, load.va_page);
    override_ptlb_hit[0] = 0;
    override_ptlb_data[0] = '0;
    override_count = 1;
    walk = '0;
    walk.ppn = 44'h123_4567_89ab;
    walk.perm_s1 = '{d: 1, a: 1, g: 0, u: 0, x: 0, w: 0, r: 1};
    walk_override_xlate[0] = XLATE_S;
    walk_override_page[0] = override_key[0].page;
    walk_override_result[0] = walk;
    walk_override_count = 1;
    walker_hold = 1;
    last_join_size = 0;
    responses_before = count_walk_response;
    directed_queue[0].push_back(load);
    directed_queue[1].push_back(store);
    wait_cycles(20);
    walker_hold = 0;
    wait_drained(500);
    if (last_join_size != 2) fail("load and store did not share one walk");
    if (last_result[0][directed_tag[0]] != RESULT_OK) fail("load on the read-only page faulted");
    if (last_result[1][directed_tag[1]] != RESULT_PAGE_FAULT) begin
      fail("store that joined the load's walk did not fault");
    end
    if (count_walk_response - responses_before != 2) fail("joined walk did not answer both");
  endtask

  task automatic test_identity_and_faults();
    int identity_before;
    int fault_before;
    quiet_knobs();
    identity_before = count_identity;
    fault_before = count_early_fault;
    // Bare at both stages
    set_context(random_context(0, 0, 0));
    virt_rate  = 50;
    fault_rate = 30;
    new_pool(16);
    gen_rate[0] = 60;
    gen_rate[1] = 60;
    wait_cycles(150);
    gen_rate[0] = 0;
    gen_rate[1] = 0;
    wait_drained(500);
    // G only, then VS and S with non-canonical addresses
    set_context(random_context(2, 2, 1));
    virt_rate = 100;
    wait_cycles(2);
    gen_rate[0] = 60;
    gen_rate[1] = 60;
    wait_cycles(150);
    gen_rate[0] = 0;
    gen_rate[1] = 0;
    wait_drained(1000);
    set_context(random_context(1, 1, 0));
    virt_rate   = 50;
    gen_rate[0] = 60;
    gen_rate[1] = 60;
    wait_cycles(150);
    gen_rate[0] = 0;
    gen_rate[1] = 0;
    wait_drained(1000);
    if (count_identity - identity_before < 20) fail("too few identity answers");
    if (count_early_fault - fault_before < 20) fail("too few lookup-time faults");
  endtask

  task automatic test_random(input int rounds, input bit with_reset);
    for (int round = 0; round < rounds; round++) begin
      quiet_knobs();
      gen_rate[0] = rand_range(10, 100);
      gen_rate[1] = rand_range(10, 100);
      resp_ready_rate[0] = rand_range(20, 100);
      resp_ready_rate[1] = rand_range(20, 100);
      virt_rate = rand_range(0, 100);
      fault_rate = rand_range(0, 15);
      hold_rate = rand_range(0, 25);
      block_rate = rand_range(0, 25);
      rwalk_busy_rate = rand_range(0, 40);
      walker_ready_rate = rand_range(30, 100);
      walk_latency_min = 1;
      walk_latency_max = rand_range(2, 60);
      alloc_rate = rand_range(0, 50);
      new_pool(rand_range(2, POOL_MAX));
      // The context changes under traffic, so the front end must drain first
      ctx_next = random_context(rand_range(0, 2), rand_range(0, 2), rand_range(0, 2));
      if (chance(30)) rwalk_busy_force = 1;
      wait_cycles(rand_range(5, 30));
      rwalk_busy_force = 0;
      wait_cycles(rand_range(100, 400));
      if (with_reset && chance(50)) begin
        // Reset in the middle of a cycle, release on an edge with requests waiting
        @(posedge clk);
        #2;
        rst_n = 1'b0;
        count_reset++;
        wait_cycles(rand_range(1, 4));
        gen_rate[0] = 100;
        gen_rate[1] = 100;
        @(posedge clk);
        rst_n <= 1'b1;
        wait_cycles(rand_range(50, 200));
      end
    end
    gen_rate[0] = 0;
    gen_rate[1] = 0;
    resp_ready_rate[0] = 100;
    resp_ready_rate[1] = 100;
    walker_ready_rate = 100;
    wait_drained(5000);
  endtask

  task automatic test_reset_first_cycle();
    int accepts_before;
    quiet_knobs();
    set_context(random_context(1, 1, 1));
    gen_rate[0] = 100;
    gen_rate[1] = 100;
    walk_latency_max = 40;
    wait_cycles(40);
    @(posedge clk);
    #3;
    rst_n = 1'b0;
    count_reset++;
    wait_cycles(3);
    accepts_before = count_accept;
    @(posedge clk);
    rst_n <= 1'b1;
    wait_cycles(20);
    if (count_accept == accepts_before) fail("no request taken after reset");
    gen_rate[0] = 0;
    gen_rate[1] = 0;
    wait_drained(2000);
  endtask

  // Loads and reverts of the context. Requests wait on both ports across each
  // change, so the model checks the cycles in which acceptance must stop.
  task automatic expect_snapshot(input context_t level, input int loads, input string name);
    if (count_load != loads)
      fail($sformatf("%s: %0d snapshot loads, expected %0d", name, count_load, loads));
    if (!snapshot_equal(lookup_snapshot, level))
      fail($sformatf("%s: snapshot is not the expected context", name));
  endtask

  task automatic test_context_edges();
    context_t base;
    context_t first;
    context_t second;
    int loads;
    quiet_knobs();
    base = random_context(1, 1, 1);
    first = base;
    first.satp.asid = base.satp.asid ^ ASID_W'(1);
    second = base;
    second.satp.asid = base.satp.asid ^ ASID_W'(2);
    set_context(base);
    virt_rate = 0;
    new_pool(8);
    wait_cycles(12);

    // Change in the cycle of the load. The range walker holds the load off
    // while ctx moves to first, and ctx moves on to second in the cycle it
    // lets go.
    rwalk_busy_force = 1;
    ctx_next = first;
    wait_cycles(4);
    for (int k = 0; k < 3; k++) begin
      directed_queue[0].push_back(make_request(0));
      directed_queue[1].push_back(make_request(1));
    end
    wait_cycles(4);
    loads = count_load;
    ctx_next = second;
    rwalk_busy_force = 0;
    wait_cycles(3);
    expect_snapshot(second, loads + 1, "change in the load cycle");
    wait_drained(500);
    expect_snapshot(second, loads + 1, "change in the load cycle");

    // One-cycle change while the range walker is busy: acceptance stops for a
    // cycle and resumes without a load
    rwalk_busy_force = 1;
    for (int k = 0; k < 3; k++) begin
      directed_queue[0].push_back(make_request(0));
      directed_queue[1].push_back(make_request(1));
    end
    wait_cycles(1);
    loads = count_load;
    ctx_next = first;
    wait_cycles(1);
    ctx_next = second;
    wait_cycles(4);
    rwalk_busy_force = 0;
    wait_drained(500);
    expect_snapshot(second, loads, "revert while busy");

    // One-cycle change while quiet: one load, which writes back the same
    // context. The requests arrive with the revert, so they wait for the load.
    wait_cycles(12);
    loads = count_load;
    ctx_next = base;
    wait_cycles(1);
    ctx_next = second;
    for (int k = 0; k < 3; k++) begin
      directed_queue[0].push_back(make_request(0));
      directed_queue[1].push_back(make_request(1));
    end
    wait_cycles(4);
    wait_drained(500);
    expect_snapshot(second, loads + 1, "revert while quiet");

    // Change in the first cycle out of reset, then again in the cycle of the
    // first load
    for (int change_twice = 0; change_twice < 2; change_twice++) begin
      @(posedge clk);
      #3;
      rst_n = 1'b0;
      count_reset++;
      wait_cycles(3);
      for (int k = 0; k < 2; k++) begin
        directed_queue[0].push_back(make_request(0));
        directed_queue[1].push_back(make_request(1));
      end
      ctx_next = change_twice ? first : base;
      wait_cycles(1);
      ctx_next = change_twice ? base : first;
      @(posedge clk);
      rst_n <= 1'b1;
      @(negedge clk);
      if (change_twice) ctx_next = second;
      loads = count_load;
      wait_cycles(3);
      expect_snapshot(change_twice ? second : first, loads + 1, "change at reset release");
      wait_drained(500);
    end
  endtask

  initial begin : test_sequence
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng_state = 64'(seed) ^ 64'h5eed_0000_c0de_0001;
    $display("tb_lookup seed %0d", seed);
    tlb_salt = {rand32(), rand32()};
    walk_salt = {rand32(), rand32()};
    errors = 0;
    cycle = 0;
    quiet_knobs();
    virt_rate = 0;
    new_pool(8);
    ctx_next = random_context(1, 1, 1);
    ctx_in = ctx_next;
    ctx_prev = ctx_next;
    snapshot_model = '0;
    clear_model();
    for (int p = 0; p < NUM_PORTS; p++) begin
      drive_valid[p] = 0;
      drive_req[p]   = '0;
    end
    l1_req_valid = '0;
    l1_req = '0;
    l1_resp_ready = '0;
    walker_lookup_idle = 1'b1;
    rwalk_lookup_idle = 1'b1;
    walker_lookup_req_ready = 1'b0;
    walker_lookup_ans_valid = 1'b0;
    walker_lookup_ans_slots = '0;
    walker_lookup_ans = '0;
    ptlb_lookup_hit_s2 = 1'b0;
    ptlb_lookup_hit_data_s2 = '0;
    rtlb_lookup_hit_s2 = 1'b0;
    rtlb_lookup_hit_data_s2 = '0;
    ptlb_lookup_block = 1'b0;
    sd_lookup_hold = 1'b0;
    sd_lookup_key_load = 1'b0;
    sd_lookup_key_page = '0;
    alloc_valid = 1'b0;
    alloc_virt = 1'b0;
    alloc_asid = '0;
    alloc_vmid = '0;
    sd_ctx_cmd = '0;
    // Reset falls after time 0 so that every flop sees the edge, also when the
    // simulator starts registers from random values
    rst_n = 1'b1;
    #1;
    rst_n = 1'b0;
    wait_cycles(4);
    // A request waits on a port from the first cycle out of reset
    directed_queue[0].push_back(make_request(0));
    @(posedge clk);
    rst_n <= 1'b1;

    wait_drained(200);
    test_throughput();
    test_slot_limit();
    test_join_permissions();
    test_identity_and_faults();
    test_reset_first_cycle();
    test_context_edges();
    test_random(20, 0);
    test_random(20, 1);

    $display("accepts %0d responses %0d range hits %0d page hits %0d hit faults %0d", count_accept,
             count_response, count_range_hit, count_page_hit, count_hit_fault);
    $display("G-stage denials to walker %0d identity %0d lookup faults %0d walk answers %0d",
             count_gstage_to_walker, count_identity, count_early_fault, count_walk_response);
    $display("joins %0d late responses %0d loads %0d resets %0d allocs %0d evictions %0d",
             count_join, count_late_response, count_load, count_reset, count_alloc, count_evict);
    $display("cycles with all slots busy %0d, with both ports contending %0d", count_slots_full,
             count_both_valid);
    $display("cycles with a context change waiting for traffic %0d", count_context_wait);
    $display("responses out of order %0d, cycles held %0d, requests in the first cycle %0d",
             count_out_of_order, count_held, count_first_cycle_request);
    $display("loads with a change in the load cycle %0d, reverts with a load %0d, without %0d",
             count_load_change, count_revert_load, count_revert_wait);
    $display("changes in the first two cycles out of reset %0d", count_reset_change);
    $display("shootdown pages through the key register %0d", count_key_load);
    $display("shootdown context matches checked %0d", count_sd_match_check);
    if (count_range_hit == 0 || count_page_hit == 0 || count_hit_fault == 0 ||
        count_gstage_to_walker == 0 || count_join == 0 || count_late_response == 0 ||
        count_evict == 0 || count_both_valid == 0 || count_context_wait == 0 ||
        count_out_of_order == 0 || count_held == 0 || count_first_cycle_request == 0 ||
        count_load_change == 0 || count_revert_load == 0 || count_revert_wait == 0 ||
        count_reset_change == 0 || count_key_load == 0 || count_sd_match_check == 0) begin
      fail("a feature of the front end was never exercised");
    end
    if (outstanding() != 0) fail("requests left outstanding at the end");
    if (u_lookup.u_lookup_checker.failures != 0 ||
        u_context_table.u_context_table_checker.failures != 0) begin
      fail("bound checker assertions failed");
    end
    if (errors != 0) begin
      $fatal(1, "TEST FAILED with %0d errors", errors);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
