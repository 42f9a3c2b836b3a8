// Unit testbench of cpt_page_walker with cpt_axi_read

module tb_page_walker;
  import cpt_pkg::*;
  import tb_page_walker_pkg::*;

  localparam int CLOCK_PERIOD = 10;
  localparam longint unsigned WATCHDOG_CYCLES = 400_000;

  logic clk = 1'b0;
  // Both resets start released and are asserted at time 1, so that every
  // asynchronous reset sees an edge
  logic rst_n = 1'b1;
  logic link_rst_n = 1'b1;

  // Context levels as set by the tests, and the snapshot the unit reads
  context_t lookup_snapshot;
  snapshot_t unit_snapshot;

  assign unit_snapshot = context_snapshot(lookup_snapshot);
  logic lookup_walker_req_valid;
  logic walker_lookup_req_ready;
  walk_req_t lookup_walker_req;
  logic walker_lookup_ans_valid;
  logic [NUM_SLOTS-1:0] walker_lookup_ans_slots;
  walk_result_t walker_lookup_ans;
  logic walker_lookup_idle;
  logic walker_ptlb_fill_valid;
  logic ptlb_walker_fill_ready;
  fill_t walker_ptlb_fill;
  logic walker_axi_req_valid;
  logic axi_walker_req_ready;
  logic [WALK_W-1:0] walker_axi_req_walk;
  logic [PA_W-1:0] walker_axi_req_addr;
  logic axi_walker_resp_valid;
  logic [WALK_W-1:0] axi_walker_resp_walk;
  logic [AXI_DATA_W-1:0] axi_walker_resp_data;
  logic axi_walker_resp_err;
  logic [NUM_WALKS-1:0] walker_axi_active;
  logic sd_walker_bump;
  cmd_t sd_walker_cmd;
  logic walker_rwalk_trigger_valid;
  fill_t walker_rwalk_trigger;
  logic [1:0] ctx_cur_valid;
  logic [1:0][CTX_W-1:0] ctx_cur_idx;
  logic ctx_evict_valid;
  logic [CTX_W-1:0] ctx_evict_idx;
  logic sd_walker_wc_inv_valid;
  logic [NUM_CTX-1:0] sd_walker_wc_inv_ctx;
  logic rwalk_axi_req_valid;
  logic axi_rwalk_req_ready;
  logic [PA_W-1:0] rwalk_axi_req_addr;
  logic axi_rwalk_beat_valid;
  logic [AXI_DATA_W-1:0] axi_rwalk_beat_data;
  logic axi_rwalk_beat_last;
  logic axi_rwalk_beat_err;
  logic axi_arvalid;
  logic axi_arready;
  logic [AXI_ID_W-1:0] axi_arid;
  logic [AXI_ADDR_W-1:0] axi_araddr;
  logic [AXI_LEN_W-1:0] axi_arlen;
  logic [2:0] axi_arsize;
  logic [1:0] axi_arburst;
  logic [2:0] axi_arprot;
  logic [3:0] axi_arcache;
  logic axi_rvalid;
  logic axi_rready;
  logic [AXI_ID_W-1:0] axi_rid;
  logic [AXI_DATA_W-1:0] axi_rdata;
  logic [1:0] axi_rresp;
  logic axi_rlast;

  always #(CLOCK_PERIOD / 2) clk = !clk;

  cpt_page_walker u_walker (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .lookup_snapshot           (unit_snapshot),
      .lookup_walker_req_valid   (lookup_walker_req_valid),
      .walker_lookup_req_ready   (walker_lookup_req_ready),
      .lookup_walker_req         (lookup_walker_req),
      .walker_lookup_ans_valid   (walker_lookup_ans_valid),
      .walker_lookup_ans_slots   (walker_lookup_ans_slots),
      .walker_lookup_ans         (walker_lookup_ans),
      .walker_lookup_idle        (walker_lookup_idle),
      .walker_ptlb_fill_valid    (walker_ptlb_fill_valid),
      .ptlb_walker_fill_ready    (ptlb_walker_fill_ready),
      .walker_ptlb_fill          (walker_ptlb_fill),
      .walker_axi_req_valid      (walker_axi_req_valid),
      .axi_walker_req_ready      (axi_walker_req_ready),
      .walker_axi_req_walk       (walker_axi_req_walk),
      .walker_axi_req_addr       (walker_axi_req_addr),
      .axi_walker_resp_valid     (axi_walker_resp_valid),
      .axi_walker_resp_walk      (axi_walker_resp_walk),
      .axi_walker_resp_data      (axi_walker_resp_data),
      .axi_walker_resp_err       (axi_walker_resp_err),
      .walker_axi_active         (walker_axi_active),
      .sd_walker_bump            (sd_walker_bump),
      .sd_walker_cmd             (sd_walker_cmd),
      .walker_rwalk_trigger_valid(walker_rwalk_trigger_valid),
      .walker_rwalk_trigger      (walker_rwalk_trigger),
      .ctx_cur_valid             (ctx_cur_valid),
      .ctx_cur_idx               (ctx_cur_idx),
      .ctx_evict_valid           (ctx_evict_valid),
      .ctx_evict_idx             (ctx_evict_idx),
      .sd_walker_wc_inv_valid    (sd_walker_wc_inv_valid),
      .sd_walker_wc_inv_ctx      (sd_walker_wc_inv_ctx)
  );

  // Current contexts, low while a test keeps the walk caches out of use
  localparam logic [CTX_W-1:0] CTX_S = 3'd5;
  localparam logic [CTX_W-1:0] CTX_V = 3'd2;

  assign ctx_cur_idx = {CTX_V, CTX_S};

  cpt_axi_read u_axi_read (
      .clk                  (clk),
      .rst_n                (rst_n),
      .link_rst_n           (link_rst_n),
      .walker_axi_req_valid (walker_axi_req_valid),
      .axi_walker_req_ready (axi_walker_req_ready),
      .walker_axi_req_walk  (walker_axi_req_walk),
      .walker_axi_req_addr  (walker_axi_req_addr),
      .axi_walker_resp_valid(axi_walker_resp_valid),
      .axi_walker_resp_walk (axi_walker_resp_walk),
      .axi_walker_resp_data (axi_walker_resp_data),
      .axi_walker_resp_err  (axi_walker_resp_err),
      .walker_axi_active    (walker_axi_active),
      .rwalk_axi_req_valid  (rwalk_axi_req_valid),
      .axi_rwalk_req_ready  (axi_rwalk_req_ready),
      .rwalk_axi_req_addr   (rwalk_axi_req_addr),
      .axi_rwalk_beat_valid (axi_rwalk_beat_valid),
      .axi_rwalk_beat_data  (axi_rwalk_beat_data),
      .axi_rwalk_beat_last  (axi_rwalk_beat_last),
      .axi_rwalk_beat_err   (axi_rwalk_beat_err),
      .axi_arvalid          (axi_arvalid),
      .axi_arready          (axi_arready),
      .axi_arid             (axi_arid),
      .axi_araddr           (axi_araddr),
      .axi_arlen            (axi_arlen),
      .axi_arsize           (axi_arsize),
      .axi_arburst          (axi_arburst),
      .axi_arprot           (axi_arprot),
      .axi_arcache          (axi_arcache),
      .axi_rvalid           (axi_rvalid),
      .axi_rready           (axi_rready),
      .axi_rid              (axi_rid),
      .axi_rdata            (axi_rdata),
      .axi_rresp            (axi_rresp),
      .axi_rlast            (axi_rlast)
  );

  tb_axi_memory u_memory (
      .clk        (clk),
      .link_rst_n (link_rst_n),
      .axi_arvalid(axi_arvalid),
      .axi_arready(axi_arready),
      .axi_arid   (axi_arid),
      .axi_araddr (axi_araddr),
      .axi_arlen  (axi_arlen),
      .axi_rvalid (axi_rvalid),
      .axi_rready (axi_rready),
      .axi_rid    (axi_rid),
      .axi_rdata  (axi_rdata),
      .axi_rresp  (axi_rresp),
      .axi_rlast  (axi_rlast)
  );

  longint unsigned cycle = 0;
  bit trace = 0;

  // Checks
  int unsigned errors = 0;
  int unsigned checks = 0;

  function automatic void check(input bit condition, input string what);
    checks++;
    if (!condition) begin
      errors++;
      $error("check failed at cycle %0d: %s", cycle, what);
    end
  endfunction

  // Front-end slots as the walker sees them
  typedef struct {
    xlate_e xlate;
    logic [PN_W-1:0] page;
  } miss_t;

  miss_t miss_queue[$];
  bit slot_busy[NUM_SLOTS];
  bit slot_sent[NUM_SLOTS];
  miss_t slot_miss[NUM_SLOTS];
  int unsigned answers = 0;
  int unsigned answer_slot_count = 0;
  int unsigned joined_answers = 0;
  longint unsigned last_answer_cycle = 0;
  logic [NUM_SLOTS-1:0] last_answer_slots;
  miss_t last_answer_miss;

  // Expected fills, in answer order; the queue may drop any of them
  fill_t fill_expect[$];
  int unsigned fills = 0;
  int unsigned split_fills = 0;
  int unsigned fill_drops = 0;
  int unsigned fill_ready_percent = 100;
  fill_t last_fill;

  // Epoch bumps
  bit bump_pending = 0;
  cmd_t bump_cmd_next;
  longint unsigned bump_on_read_addr = 0;
  longint unsigned bump_write_addr = 0;
  bit [63:0] bump_write_data;
  int unsigned bumps = 0;
  longint unsigned last_bump_cycle = 0;
  logic [EPOCH_W-1:0] epoch_model = '0;

  // AXI observation
  longint unsigned id_addr[NUM_AXI_IDS];
  bit id_orphan[NUM_AXI_IDS];
  bit held_ar;
  logic [AXI_ID_W-1:0] held_ar_id;
  longint unsigned leaf_beat_cycle = 0;
  longint unsigned watch_leaf_addr = 0;
  longint unsigned miss_on_read_addr = 0;
  miss_t miss_on_read;

  // Range-walker requests
  longint unsigned range_queue[$];
  longint unsigned range_inflight[$];
  int unsigned range_beat = 0;
  int unsigned range_bursts = 0;

  // Expected walk outcome, from the reference walk on the current memory
  int unsigned kind_count[string];

  function automatic void expect_walk(input miss_t miss, output walk_result_t result,
                                      output bit fill_valid, output fill_t fill);
    ref_full_t walk;
    bit [43:0] root;
    bit virt = miss.xlate != XLATE_S;
    result = '0;
    fill = '0;
    root = virt ? lookup_snapshot.vsatp.ppn : lookup_snapshot.satp.ppn;
    walk = ref_walk(miss.xlate, miss.page, root, lookup_snapshot.hgatp.ppn);
    result.fault_early = walk.fault_early;
    result.fault_late = walk.fault_late;
    result.ppn = walk.ppn;
    result.size = page_size_e'(walk.size);
    result.perm_s1 = pte_perm_t'(walk.perm_s1);
    result.perm_g = pte_perm_t'(walk.perm_g);
    result.gpa_page = walk.gpa_page;
    result.implicit_access = walk.implicit_access;
    fill_valid = walk.fill && walk.fault_early == RESULT_OK && walk.fault_late == RESULT_OK;
    unique case (miss.xlate)
      XLATE_S:  fill.stage = STAGE_S;
      XLATE_VS: fill.stage = STAGE_VS;
      XLATE_G:  fill.stage = STAGE_G;
      default:  fill.stage = STAGE_VSG;
    endcase
    fill.asid = virt ? lookup_snapshot.vsatp.asid : lookup_snapshot.satp.asid;
    fill.vmid = virt ? lookup_snapshot.hgatp.vmid : '0;
    fill.page = miss.page & ~((38'd1 << (9 * walk.size)) - 1);
    fill.size = page_size_e'(walk.size);
    fill.leaf_size = page_size_e'(miss.xlate == XLATE_G ? walk.g_level : walk.s1_level);
    // A 512 GiB leaf is cached as the 1 GiB piece holding the page
    fill.ppn = walk.ppn & ~((44'd1 << (9 * walk.size)) - 1);
    fill.perm_s1 = pte_perm_t'(walk.perm_s1);
    fill.perm_g = pte_perm_t'(walk.perm_g);
  endfunction

  function automatic string kind_name(input xlate_e xlate, input walk_result_t r);
    string name = $sformatf("%s %s/%s", xlate.name(), r.fault_early.name(), r.fault_late.name());
    if (r.implicit_access) name = {name, " implicit"};
    if (r.fault_early == RESULT_OK && r.fault_late == RESULT_OK) begin
      name = {name, $sformatf(" size %0d", r.size)};
    end
    return name;
  endfunction

  function automatic bit result_matches(input xlate_e xlate, input walk_result_t got,
                                        input walk_result_t want);
    bit guest_fault = got.fault_early == RESULT_GUEST_PAGE_FAULT ||
        (got.fault_early == RESULT_OK && got.fault_late == RESULT_GUEST_PAGE_FAULT);
    if (got.fault_early != want.fault_early || got.fault_late != want.fault_late) return 0;
    if (guest_fault && (got.gpa_page != want.gpa_page ||
                        got.implicit_access != want.implicit_access)) begin
      return 0;
    end
    if (!guest_fault && got.implicit_access) return 0;
    if (want.fault_early != RESULT_OK) return 1;
    if (got.perm_s1 != want.perm_s1) return 0;
    if (want.fault_late != RESULT_OK) return 1;
    if (xlate inside {XLATE_G, XLATE_VSG} && got.gpa_page != want.gpa_page) return 0;
    if (xlate inside {XLATE_S, XLATE_VS} && got.gpa_page != '0) return 0;
    return got.ppn == want.ppn && got.size == want.size && got.perm_g == want.perm_g;
  endfunction

  function automatic int free_slot();
    for (int s = 0; s < NUM_SLOTS; s++) if (!slot_busy[s]) return s;
    return -1;
  endfunction

  function automatic bit front_end_quiet();
    if (miss_queue.size() != 0 || lookup_walker_req_valid) return 0;
    for (int s = 0; s < NUM_SLOTS; s++) if (slot_busy[s]) return 0;
    return 1;
  endfunction

  // Cycle process: drives the walker's inputs and checks its outputs
  always @(posedge clk) begin
    cycle++;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: no end after %0d cycles", WATCHDOG_CYCLES);
    end

    if (trace) begin
      if (lookup_walker_req_valid && walker_lookup_req_ready)
        $display(
            "%0d: miss slot %0d %s page %h",
            cycle,
            lookup_walker_req.slot,
            lookup_walker_req.xlate.name(),
            lookup_walker_req.page
        );
      if (axi_arvalid && axi_arready)
        $display("%0d: AR id %0d addr %h len %0d", cycle, axi_arid, axi_araddr, axi_arlen);
      if (axi_rvalid && axi_rready)
        $display(
            "%0d: R id %0d data %h resp %0d last %0d",
            cycle,
            axi_rid,
            axi_rdata,
            axi_rresp,
            axi_rlast
        );
      if (walker_lookup_ans_valid)
        $display(
            "%0d: answer slots %b %s ppn %h",
            cycle,
            walker_lookup_ans_slots,
            walker_lookup_ans.fault_early.name(),
            walker_lookup_ans.ppn
        );
      if (walker_ptlb_fill_valid && ptlb_walker_fill_ready)
        $display(
            "%0d: fill page %h ppn %h epoch %0d",
            cycle,
            walker_ptlb_fill.page,
            walker_ptlb_fill.ppn,
            walker_ptlb_fill.epoch
        );
      if (sd_walker_bump) $display("%0d: bump %s", cycle, sd_walker_cmd.op.name());
    end

    if (!rst_n) begin
      lookup_walker_req_valid <= 1'b0;
      sd_walker_bump <= 1'b0;
      rwalk_axi_req_valid <= 1'b0;
      ptlb_walker_fill_ready <= 1'b0;
    end else begin
      // AXI observation
      if (axi_arvalid && axi_arready) begin
        if (held_ar && axi_arid == held_ar_id) begin
          // The address held through the core reset: its data is owed now
          id_orphan[axi_arid] = 1;
          held_ar = 0;
        end else begin
          check(!id_orphan[axi_arid], $sformatf("ID %0d reused before its owed RLAST", axi_arid));
          check(!(held_ar && axi_arid == held_ar_id), "ID of the held address reused");
        end
        id_addr[axi_arid] = longint'(axi_araddr);
      end
      if (axi_rvalid && axi_rready) begin
        if (axi_rlast) id_orphan[axi_rid] = 0;
        if (id_addr[axi_rid] == watch_leaf_addr) leaf_beat_cycle = cycle;
        // A miss presented in the cycle that this beat reaches the walker
        if (miss_on_read_addr != 0 && id_addr[axi_rid] == miss_on_read_addr) begin
          miss_queue.push_front(miss_on_read);
          miss_on_read_addr = 0;
        end
      end

      // Answers
      if (walker_lookup_ans_valid) begin
        automatic int attached = 0;
        check(walker_lookup_ans_slots != '0, "answer with no slot");
        for (int s = 0; s < NUM_SLOTS; s++) begin
          if (walker_lookup_ans_slots[s]) begin
            automatic walk_result_t expected;
            automatic bit fill_valid;
            automatic fill_t fill;
            attached++;
            check(slot_busy[s] && slot_sent[s], $sformatf(
                  "answer for slot %0d, which has no miss", s));
            expect_walk(slot_miss[s], expected, fill_valid, fill);
            check(result_matches(slot_miss[s].xlate, walker_lookup_ans, expected), $sformatf(
                  "slot %0d %s page %h: %p, expected %p",
                  s,
                  slot_miss[s].xlate.name(),
                  slot_miss[s].page,
                  walker_lookup_ans,
                  expected
                  ));
            if (attached == 1) kind_count[kind_name(slot_miss[s].xlate, expected)]++;
            if (attached == 1 && fill_valid) fill_expect.push_back(fill);
            last_answer_miss = slot_miss[s];
            slot_busy[s] = 0;
            slot_sent[s] = 0;
            answer_slot_count++;
          end
        end
        answers++;
        if (attached > 1) joined_answers++;
        last_answer_cycle = cycle;
        last_answer_slots = walker_lookup_ans_slots;
      end

      // Fills
      if (walker_ptlb_fill_valid && ptlb_walker_fill_ready) begin
        automatic bit found = 0;
        check(walker_ptlb_fill.epoch == epoch_model && !sd_walker_bump,
              "fill written with a stale epoch");
        check(walker_rwalk_trigger_valid && walker_rwalk_trigger == walker_ptlb_fill,
              "range-walker trigger does not follow the fill");
        while (fill_expect.size() != 0 && !found) begin
          automatic fill_t expected = fill_expect.pop_front();
          expected.epoch = walker_ptlb_fill.epoch;
          if (expected == walker_ptlb_fill) found = 1;
          else fill_drops++;
        end
        check(found, $sformatf(
              "fill page %h ppn %h matches no answered walk",
              walker_ptlb_fill.page,
              walker_ptlb_fill.ppn
              ));
        last_fill = walker_ptlb_fill;
        fills++;
        if (walker_ptlb_fill.stage == STAGE_VSG && walker_ptlb_fill.size < walker_ptlb_fill.leaf_size) begin
          split_fills++;
        end
      end else begin
        check(!walker_rwalk_trigger_valid, "range-walker trigger without a fill");
      end
      ptlb_walker_fill_ready <= chance(fill_ready_percent);

      // Epoch
      check(u_walker.epoch_q == epoch_model, "walker epoch differs from the count of bumps");
      if (sd_walker_bump) epoch_model++;

      // Misses to the walker
      if (lookup_walker_req_valid && walker_lookup_req_ready) begin
        slot_sent[lookup_walker_req.slot] = 1;
        lookup_walker_req_valid <= 1'b0;
      end
      if (!(lookup_walker_req_valid && !walker_lookup_req_ready) && miss_queue.size() != 0 &&
          free_slot() >= 0) begin
        automatic int s = free_slot();
        automatic miss_t miss = miss_queue.pop_front();
        slot_busy[s] = 1;
        slot_miss[s] = miss;
        lookup_walker_req_valid <= 1'b1;
        lookup_walker_req.slot  <= SLOT_W'(s);
        lookup_walker_req.xlate <= miss.xlate;
        lookup_walker_req.page  <= miss.page;
      end

      // Bumps, on request or on the R beat of a watched read
      sd_walker_bump <= 1'b0;
      if (bump_pending || (bump_on_read_addr != 0 && axi_rvalid && axi_rready &&
                           id_addr[axi_rid] == bump_on_read_addr)) begin
        sd_walker_bump <= 1'b1;
        sd_walker_cmd  <= bump_cmd_next;
        bump_pending = 0;
        bump_on_read_addr = 0;
        if (bump_write_addr != 0) begin
          mem_write(bump_write_addr, bump_write_data);
          bump_write_addr = 0;
        end
        bumps++;
        last_bump_cycle = cycle + 1;
      end

      // Range-walker bursts, the next one asked for as soon as the last is taken
      if (rwalk_axi_req_valid && axi_rwalk_req_ready) begin
        range_inflight.push_back(longint'(rwalk_axi_req_addr));
        rwalk_axi_req_valid <= 1'b0;
      end
      if (axi_rwalk_beat_valid) begin
        check(range_inflight.size() != 0, "range beat without a burst");
        if (range_inflight.size() != 0) begin
          automatic longint unsigned addr = range_inflight[0] + 8 * range_beat;
          check(axi_rwalk_beat_data == mem_read(addr) && axi_rwalk_beat_err == mem_error(addr
                ) && axi_rwalk_beat_last == (range_beat == 7), $sformatf(
                "range beat %0d of %h", range_beat, range_inflight[0]));
        end
        range_beat++;
        if (axi_rwalk_beat_last) begin
          void'(range_inflight.pop_front());
          range_beat = 0;
          range_bursts++;
        end
      end
      if (!(rwalk_axi_req_valid && !axi_rwalk_req_ready) && range_queue.size() != 0) begin
        rwalk_axi_req_valid <= 1'b1;
        rwalk_axi_req_addr  <= PA_W'(range_queue.pop_front());
      end
    end
  end

  // Test steps

  task automatic idle_cycles(input int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic wait_quiet();
    do
      @(posedge clk);
    while (!(front_end_quiet() && range_inflight.size() == 0 && !rwalk_axi_req_valid &&
             range_queue.size() == 0 && walker_lookup_idle && !bump_pending));
    idle_cycles(2);
    fill_drops += fill_expect.size();
    fill_expect.delete();
  endtask

  task automatic send(input xlate_e xlate, input logic [PN_W-1:0] page);
    miss_queue.push_back('{xlate: xlate, page: page});
  endtask

  // Returns at the clock edge that ends the bump cycle
  task automatic bump_now(input cmd_t cmd);
    bump_cmd_next = cmd;
    bump_pending  = 1;
    do @(posedge clk); while (!sd_walker_bump);
  endtask

  function automatic int owed_reads();
    int n = 0;
    for (int id = 0; id < NUM_AXI_IDS; id++) n += u_memory.pending[id];
    return n;
  endfunction

  function automatic bit any_orphan();
    for (int id = 0; id < NUM_AXI_IDS; id++) if (id_orphan[id]) return 1;
    return 0;
  endfunction

  function automatic cmd_t make_cmd(input cmd_op_e op, input bit stage_vs, input bit asid_all,
                                    input logic [ASID_W-1:0] asid, input bit vmid_all,
                                    input logic [VMID_W-1:0] vmid, input logic [PN_W-1:0] first,
                                    input logic [PN_W-1:0] last);
    cmd_t cmd;
    cmd.op = op;
    cmd.stage_vs = stage_vs;
    cmd.asid_all = asid_all;
    cmd.vmid_all = vmid_all;
    cmd.asid = asid;
    cmd.vmid = vmid;
    cmd.first_page = first;
    cmd.last_page = last;
    return cmd;
  endfunction

  task automatic memory_fast();
    u_memory.latency_min = 1;
    u_memory.latency_max = 6;
    u_memory.ar_ready_percent = 80;
    u_memory.r_gap_percent = 10;
  endtask

  task automatic memory_slow(input int unsigned latency);
    u_memory.latency_min = latency;
    u_memory.latency_max = latency;
    u_memory.ar_ready_percent = 100;
    u_memory.r_gap_percent = 0;
  endtask

  // Page numbers used by the tests, one 512 GiB region per test group
  function automatic logic [PN_W-1:0] page_in(input int region, input logic [26:0] low);
    return {2'b00, 9'(region), 27'(low)};
  endfunction

  function automatic bit [7:0] leaf_flags(input bit accessed);
    bit [7:0] flags = 8'(1 << FLAG_V);
    int kind = rand_below(4);
    flags[FLAG_R] = kind != 3;
    flags[FLAG_W] = kind == 1;
    flags[FLAG_X] = kind >= 2;
    flags[FLAG_U] = rand_below(2) == 1;
    flags[FLAG_G] = rand_below(2) == 1;
    flags[FLAG_D] = rand_below(2) == 1;
    flags[FLAG_A] = accessed;
    return flags;
  endfunction

  function automatic bit [43:0] random_ppn(input int level);
    bit [43:0] ppn = 44'(rand64());
    ppn[43:40] = 4'h0;
    if (level > 0) ppn &= ~((44'd1 << (9 * level)) - 1);
    return ppn;
  endfunction

  function automatic logic [PN_W-1:0] random_page(input int region);
    return page_in(region, 27'(rand64()));
  endfunction

  bit [43:0] root_s;
  bit [43:0] root_vs;

  typedef struct {
    xlate_e xlate;
    cmd_t   cmd;
    bit     covers;
  } cover_case_t;

  task automatic set_context();
    root_s = new_table();
    root_vs = new_table();
    lookup_snapshot = '0;
    lookup_snapshot.satp.mode = MODE_SV48;
    lookup_snapshot.satp.asid = 16'h002a;
    lookup_snapshot.satp.ppn = root_s;
    lookup_snapshot.vsatp.mode = MODE_SV48;
    lookup_snapshot.vsatp.asid = 16'h0017;
    lookup_snapshot.vsatp.ppn = root_vs;
    lookup_snapshot.hgatp.mode = MODE_BARE;
    lookup_snapshot.hgatp.vmid = 14'd3;
  endtask

  // Every leaf level, with A set and clear
  task automatic test_leaf_levels();
    int unsigned fills_before = fills;
    int expected_fills = 0;
    $display("test: leaf levels");
    memory_fast();
    for (int level = 0; level < LEVELS; level++) begin
      for (int accessed = 0; accessed < 2; accessed++) begin
        logic [PN_W-1:0] page = random_page(1 + 2 * level + accessed);
        longint unsigned leaf_addr;
        map_page(root_s, page[35:0], level, make_pte(random_ppn(level), leaf_flags(accessed != 0)));
        leaf_addr = pte_addr_at(root_s, page[35:0], level);
        watch_leaf_addr = leaf_addr;
        send(XLATE_S, page);
        wait_quiet();
        check(u_memory.count_reads_at(leaf_addr) == 1, "leaf read once");
        // The answer leaves in the cycle after the leaf's R beat; the bump
        // tests below rely on this to meet the answer in its own cycle.
        check(last_answer_cycle == leaf_beat_cycle + 1, $sformatf(
              "answer %0d cycles after the leaf beat", last_answer_cycle - leaf_beat_cycle));
        expected_fills += accessed;
      end
    end
    watch_leaf_addr = 0;
    check(fills - fills_before == expected_fills, "one fill per leaf with A set");
  endtask

  // Access-independent faults
  task automatic test_faults();
    int unsigned fills_before = fills;
    int region = 10;
    $display("test: faults");
    memory_fast();
    for (int level = 0; level < LEVELS; level++) begin
      logic [PN_W-1:0] page;
      bit [63:0] bad[$];
      // V clear, W without R, each reserved bit, misaligned superpage
      bad.push_back(64'd0);
      bad.push_back(make_pte(random_ppn(level), 8'hc2));
      bad.push_back(make_pte(random_ppn(level), 8'hc5));
      bad.push_back(make_pte(random_ppn(level), 8'hcd));
      for (int bit_index = 54; bit_index < 64; bit_index++) begin
        bad.push_back(make_pte(random_ppn(level), 8'hc3) | (64'd1 << bit_index));
      end
      if (level > 0) begin
        bad.push_back(make_pte(random_ppn(level) | (44'd1 << (9 * level - 1)), 8'hc3));
        bad.push_back(make_pte(random_ppn(level) | 44'd1, 8'hcf));
      end else begin
        // A pointer at level 0
        bad.push_back(make_pte(random_ppn(0), 8'h01));
      end
      foreach (bad[i]) begin
        page = page_in(region, 27'(rand64()));
        region++;
        map_page(root_s, page[35:0], level, bad[i]);
        check(ref_sv48(root_s, page[35:0]).kind == REF_PAGE_FAULT, $sformatf(
              "table built for leaf fault %0d at level %0d", i, level));
        send(XLATE_S, page);
      end
      // Pointers with D, A, U or a reserved bit, above an otherwise good leaf
      if (level > 0) begin
        bit [63:0] taint[$];
        taint.push_back(64'd1 << FLAG_D);
        taint.push_back(64'd1 << FLAG_A);
        taint.push_back(64'd1 << FLAG_U);
        taint.push_back(64'd1 << 63);
        taint.push_back(64'd1 << 61);
        taint.push_back(64'd1 << 54);
        foreach (taint[i]) begin
          longint unsigned addr;
          page = page_in(region, 27'(rand64()));
          region++;
          map_page(root_s, page[35:0], level - 1, make_pte(random_ppn(level - 1), 8'hc3));
          addr = pte_addr_at(root_s, page[35:0], level);
          mem_write(addr, mem_read(addr) | taint[i]);
          check(ref_sv48(root_s, page[35:0]).kind == REF_PAGE_FAULT, $sformatf(
                "table built for pointer fault %0d at level %0d", i, level));
          send(XLATE_S, page);
        end
      end
      wait_quiet();
    end
    check(fills == fills_before, "faulting walks do not fill");
  endtask

  // AXI errors on the middle reads and on the leaf
  task automatic test_axi_error();
    int unsigned fills_before = fills;
    $display("test: AXI errors");
    memory_fast();
    for (int level = 3; level >= 0; level--) begin
      logic [PN_W-1:0] page = random_page(9);
      longint unsigned addr;
      map_page(root_s, page[35:0], 0, make_pte(random_ppn(0), 8'hc3));
      addr = pte_addr_at(root_s, page[35:0], level);
      error_word[addr>>3] = 1;
      u_memory.decerr = level[0];
      send(XLATE_S, page);
      wait_quiet();
      check(u_memory.count_reads_at(pte_addr_at(root_s, page[35:0], 0)) == ((level == 0) ? 1 : 0),
            "walk stops at the error");
      error_word.delete(addr >> 3);
    end
    u_memory.decerr = 0;
    check(fills == fills_before, "walks with an AXI error do not fill");
  endtask

  // A second miss on the same page joins the running walk
  task automatic test_join();
    logic [PN_W-1:0] page = random_page(120);
    logic [PN_W-1:0] other = random_page(121);
    int unsigned joined_before = joined_answers;
    int unsigned fills_before = fills;
    $display("test: joins");
    memory_slow(15);
    map_page(root_s, page[35:0], 0, make_pte(random_ppn(0), 8'hc3));
    map_page(root_vs, page[35:0], 1, make_pte(random_ppn(1), 8'hc7));
    map_page(root_s, other[35:0], 2, make_pte(random_ppn(2), 8'hcb));
    send(XLATE_S, page);
    send(XLATE_VS, page);
    send(XLATE_S, other);
    idle_cycles(20);
    send(XLATE_S, page);
    send(XLATE_S, other);
    wait_quiet();
    check(joined_answers - joined_before == 2, "two answers carry a joined slot");
    check(u_memory.count_reads_at(pte_addr_at(root_s, page[35:0], 0)) == 1,
          "joined page read once");
    check(u_memory.count_reads_at(pte_addr_at(root_vs, page[35:0], 1)) == 1,
          "other regime walks on its own");
    check(fills - fills_before == 3, "one fill per walk");
    u_memory.ar_log.delete();

    // A miss in the cycle its walk answers waits and starts a new walk; a miss
    // in the cycle of a middle step waits and then joins
    for (int level = 0; level < 2; level++) begin
      int unsigned answers_before = answers;
      longint unsigned addr = pte_addr_at(root_s, page[35:0], level);
      miss_on_read = '{xlate: XLATE_S, page: page};
      miss_on_read_addr = addr;
      send(XLATE_S, page);
      wait_quiet();
      check(miss_on_read_addr == 0, "miss sent on the watched beat");
      check(answers - answers_before == 2 - level, $sformatf("%0d answers", answers - answers_before
            ));
      check(u_memory.count_reads_at(pte_addr_at(root_s, page[35:0], 0)) == 2 - level, "leaf reads");
      u_memory.ar_log.delete();
    end
  endtask

  // Four walks run, a fifth miss waits with ready low
  task automatic test_four_walks();
    logic [PN_W-1:0] pages[5];
    int accepted = 0;
    $display("test: four walks and a waiting miss");
    memory_fast();
    u_memory.hold_r = 1;
    for (int i = 0; i < 5; i++) begin
      pages[i] = random_page(130 + i);
      map_page(root_s, pages[i][35:0], i % 4, make_pte(random_ppn(i % 4), 8'hc3));
      send(XLATE_S, pages[i]);
    end
    idle_cycles(40);
    for (int s = 0; s < NUM_SLOTS; s++) accepted += slot_sent[s];
    check(accepted == 4, $sformatf("%0d misses accepted while four walks run", accepted));
    check(walker_axi_active == '1, "four walks active");
    check(lookup_walker_req_valid && !walker_lookup_req_ready, "fifth miss waits");
    u_memory.hold_r = 0;
    wait_quiet();
  endtask

  // A full fill queue drops the next fill
  task automatic test_fill_full();
    logic [PN_W-1:0] first = random_page(140);
    logic [PN_W-1:0] second = random_page(141);
    fill_t expected_first;
    int unsigned fills_before = fills;
    $display("test: full fill queue");
    memory_fast();
    fill_ready_percent = 0;
    map_page(root_s, first[35:0], 0, make_pte(random_ppn(0), 8'hc3));
    map_page(root_s, second[35:0], 1, make_pte(random_ppn(1), 8'hc3));
    send(XLATE_S, first);
    do @(posedge clk); while (!front_end_quiet());
    expected_first = fill_expect[0];
    send(XLATE_S, second);
    do @(posedge clk); while (!front_end_quiet());
    idle_cycles(3);
    check(walker_ptlb_fill_valid && walker_ptlb_fill.page == expected_first.page,
          "first fill still offered");
    check(!walker_lookup_idle, "walker not idle with a queued fill");
    fill_ready_percent = 100;
    wait_quiet();
    check(fills - fills_before == 1 && last_fill.page == expected_first.page,
          "second fill dropped");
  endtask

  // A queued fill goes stale at a bump and is withdrawn
  task automatic test_stale_fill();
    logic [PN_W-1:0] page = random_page(142);
    int unsigned fills_before = fills;
    $display("test: stale fill");
    memory_fast();
    fill_ready_percent = 0;
    map_page(root_s, page[35:0], 0, make_pte(random_ppn(0), 8'hc3));
    send(XLATE_S, page);
    do @(posedge clk); while (!front_end_quiet());
    idle_cycles(2);
    check(walker_ptlb_fill_valid, "fill offered before the bump");
    // A command for another ASID covers nothing but still bumps the epoch
    bump_now(make_cmd(OP_INV_ASID, 0, 0, 16'h0999, 0, '0, '0, '0));
    check(!walker_ptlb_fill_valid, "fill withdrawn in the bump cycle");
    @(posedge clk);
    check(!walker_ptlb_fill_valid, "stale fill not offered again");
    fill_ready_percent = 100;
    wait_quiet();
    check(fills == fills_before, "stale fill never written");
  endtask

  // A bump that marks a walk in its answer's cycle restarts it, and the
  // restarted walk answers from the new table with the new epoch
  task automatic test_bump_at_answer();
    $display("test: bump at the answer");
    for (int offset = 0; offset < 3; offset++) begin
      logic [PN_W-1:0] page = random_page(150 + offset);
      bit [63:0] old_leaf = make_pte(random_ppn(0), 8'hc3);
      bit [63:0] new_leaf = make_pte(random_ppn(0), 8'hc7);
      longint unsigned leaf_addr;
      longint unsigned root_addr;
      int unsigned fills_before = fills;
      memory_slow(6);
      map_page(root_s, page[35:0], 0, old_leaf);
      leaf_addr = pte_addr_at(root_s, page[35:0], 0);
      root_addr = pte_addr_at(root_s, page[35:0], 3);
      bump_cmd_next = make_cmd(OP_INV_RANGE, 0, 0, lookup_snapshot.satp.asid, 0, '0, page, page);
      bump_write_data = new_leaf;
      if (offset == 0) begin
        // Bump in the cycle after the leaf's R beat: the answer's own cycle
        bump_write_addr   = leaf_addr;
        bump_on_read_addr = leaf_addr;
        send(XLATE_S, page);
        wait_quiet();
        check(last_answer_cycle > last_bump_cycle, "no answer before or at the bump");
        check(u_memory.count_reads_at(root_addr) == 2, "walk restarted");
        check(last_fill.ppn == pte_ppn(new_leaf) && last_fill.epoch == epoch_model,
              "fill from the restarted walk");
      end else if (offset == 1) begin
        // Bump while the root read is outstanding
        send(XLATE_S, page);
        do @(posedge clk); while (u_memory.count_reads_at(root_addr) == 0);
        bump_write_addr = leaf_addr;
        bump_now(bump_cmd_next);
        wait_quiet();
        check(u_memory.count_reads_at(root_addr) == 2, "marked walk restarted");
      end else begin
        // Bump the cycle after the answer: the walk is gone, nothing restarts
        send(XLATE_S, page);
        do @(posedge clk); while (fills == fills_before);
        bump_write_addr = leaf_addr;
        bump_now(bump_cmd_next);
        wait_quiet();
        check(u_memory.count_reads_at(root_addr) == 1, "answered walk not restarted");
      end
      check(fills - fills_before == 1, "one fill");
      u_memory.ar_log.delete();
    end
  endtask

  // Which commands cover a running walk: span widened to 512 GiB, stage,
  // ASID and VMID
  task automatic test_coverage();
    cover_case_t cases[$];
    logic [PN_W-1:0] page = page_in(160, 27'h123_4567);
    logic [PN_W-1:0] same_region = page_in(160, 27'h7ff_ffff);
    logic [PN_W-1:0] next_region = page_in(161, 27'h0);
    logic [ASID_W-1:0] asid_s = lookup_snapshot.satp.asid;
    logic [ASID_W-1:0] asid_vs = lookup_snapshot.vsatp.asid;
    logic [VMID_W-1:0] vmid = lookup_snapshot.hgatp.vmid;
    $display("test: coverage of running walks");
    map_page(root_s, page[35:0], 0, make_pte(random_ppn(0), 8'hc3));
    map_page(root_vs, page[35:0], 0, make_pte(random_ppn(0), 8'hc3));
    cases.push_back('{XLATE_S,
                    make_cmd(OP_INV_RANGE, 0, 0, asid_s, 0, '0, same_region, same_region), 1});
    cases.push_back('{XLATE_S,
                    make_cmd(OP_INV_RANGE, 0, 0, asid_s, 0, '0, page_in(160, 0), page_in(160, 0)), 1
                    });
    cases.push_back('{XLATE_S,
                    make_cmd(OP_INV_RANGE, 0, 0, asid_s, 0, '0, next_region, next_region), 0});
    cases.push_back(
        '{XLATE_S,
        make_cmd(OP_INV_RANGE, 0, 0, asid_s, 0, '0, page_in(159, 0), page_in(159, 27'h7ff_ffff)), 0
        });
    cases.push_back('{XLATE_S,
                    make_cmd(OP_INV_RANGE, 0, 0, asid_s, 0, '0, page_in(159, 5), next_region), 1});
    cases.push_back('{XLATE_S, make_cmd(OP_INV_RANGE, 0, 0, asid_s + 1'b1, 0, '0, page, page), 0});
    cases.push_back('{XLATE_S, make_cmd(OP_INV_RANGE, 0, 1, '0, 0, '0, page, page), 1});
    cases.push_back('{XLATE_S, make_cmd(OP_INV_RANGE, 1, 0, asid_s, 0, vmid, page, page), 0});
    cases.push_back('{XLATE_S, make_cmd(OP_INV_ASID, 0, 0, asid_s, 0, '0, '0, '0), 1});
    cases.push_back('{XLATE_S, make_cmd(OP_INV_ASID, 0, 0, asid_s ^ 16'h8000, 0, '0, '0, '0), 0});
    cases.push_back('{XLATE_S, make_cmd(OP_INV_GPA, 0, 0, '0, 1, '0, '0, '1), 0});
    cases.push_back('{XLATE_S, make_cmd(OP_INV_VMID, 0, 0, '0, 1, '0, '0, '0), 0});
    cases.push_back('{XLATE_S, make_cmd(OP_INV_ALL, 0, 0, '0, 0, '0, '0, '0), 1});
    cases.push_back('{XLATE_S, make_cmd(OP_NONE, 0, 1, '0, 1, '0, '0, '1), 0});
    cases.push_back('{XLATE_VS,
                    make_cmd(OP_INV_RANGE, 1, 0, asid_vs, 0, vmid, same_region, same_region), 1});
    cases.push_back('{XLATE_VS, make_cmd(OP_INV_RANGE, 1, 0, asid_vs, 0, vmid + 1'b1, page, page), 0
                    });
    cases.push_back('{XLATE_VS, make_cmd(OP_INV_RANGE, 1, 0, asid_vs, 1, '0, page, page), 1});
    cases.push_back('{XLATE_VS, make_cmd(OP_INV_RANGE, 0, 0, asid_vs, 0, vmid, page, page), 0});
    cases.push_back('{XLATE_VS,
                    make_cmd(OP_INV_GPA, 0, 0, '0, 0, vmid, page_in(200, 0), page_in(200, 0)), 1});
    cases.push_back('{XLATE_VS, make_cmd(OP_INV_VMID, 0, 0, '0, 0, vmid + 1'b1, '0, '0), 0});
    cases.push_back('{XLATE_VS, make_cmd(OP_INV_VMID, 0, 0, '0, 0, vmid, '0, '0), 1});
    cases.push_back('{XLATE_VS, make_cmd(OP_INV_ASID, 1, 1, '0, 0, vmid, '0, '0), 1});
    foreach (cases[i]) begin
      bit [43:0] root = (cases[i].xlate == XLATE_S) ? root_s : root_vs;
      longint unsigned root_addr = pte_addr_at(root, page[35:0], 3);
      memory_slow(12);
      u_memory.ar_log.delete();
      send(cases[i].xlate, page);
      do @(posedge clk); while (u_memory.count_reads_at(root_addr) == 0);
      idle_cycles(2);
      bump_now(cases[i].cmd);
      wait_quiet();
      check(u_memory.count_reads_at(root_addr) == (cases[i].covers ? 2 : 1), $sformatf(
            "coverage case %0d (%s, %s): %0d root reads",
            i,
            cases[i].xlate.name(),
            cases[i].cmd.op.name(),
            u_memory.count_reads_at(
                root_addr
            )
            ));
    end
    u_memory.ar_log.delete();
  endtask

  // Regimes other than S: VS as Sv48 on vsatp, nested ones not built yet
  task automatic test_regimes();
    logic [PN_W-1:0] page = random_page(170);
    $display("test: VS, G and VS+G regimes");
    memory_fast();
    map_page(root_vs, page[35:0], 2, make_pte(random_ppn(2), 8'hc3));
    send(XLATE_VS, page);
    send(XLATE_G, page);
    send(XLATE_VSG, page);
    wait_quiet();
    check(last_fill.stage == STAGE_VS && last_fill.vmid == lookup_snapshot.hgatp.vmid, "VS fill");
  endtask

  // Core reset with reads outstanding while the link stays up
  task automatic core_reset();
    #(CLOCK_PERIOD / 3);
    rst_n = 1'b0;
    for (int id = 0; id < NUM_AXI_IDS; id++) begin
      if (u_memory.pending[id]) id_orphan[id] = 1;
    end
    if (axi_arvalid) begin
      held_ar = 1;
      held_ar_id = axi_arid;
    end
    miss_queue.delete();
    fill_expect.delete();
    for (int s = 0; s < NUM_SLOTS; s++) begin
      slot_busy[s] = 0;
      slot_sent[s] = 0;
    end
    range_queue.delete();
    range_inflight.delete();
    range_beat = 0;
    bump_pending = 0;
    bump_on_read_addr = 0;
    epoch_model = '0;
    idle_cycles(4);
    rst_n <= 1'b1;
  endtask

  task automatic test_core_reset();
    $display("test: core reset with reads outstanding");
    for (int walks = 1; walks <= 4; walks += 3) begin
      logic [PN_W-1:0] after = random_page(181);
      int orphans = 0;
      memory_slow(60);
      for (int i = 0; i < walks; i++) begin
        logic [PN_W-1:0] page = random_page(182 + i);
        map_page(root_s, page[35:0], 0, make_pte(random_ppn(0), 8'hc3));
        send(XLATE_S, page);
      end
      map_page(root_s, after[35:0], 0, make_pte(random_ppn(0), 8'hc7));
      do @(posedge clk); while (owed_reads() < walks);
      idle_cycles(5);
      core_reset();
      for (int id = 0; id < NUM_AXI_IDS; id++) orphans += id_orphan[id];
      check(orphans == walks, $sformatf("%0d reads owed at the reset", orphans));
      // The first miss is presented in the first cycle after reset. Its reads
      // take 20 cycles each, so the owed beats (60) arrive during its walk.
      memory_slow(20);
      send(XLATE_S, after);
      wait_quiet();
      do @(posedge clk); while (any_orphan());
    end
    u_memory.ar_log.delete();
  endtask

  // Core reset while an address waits on AR: it stays valid, is taken after
  // the reset, and its ID is not handed to a new walk before its data is in
  task automatic test_core_reset_held_ar();
    logic [PN_W-1:0] first = random_page(191);
    logic [PN_W-1:0] after = random_page(192);
    $display("test: core reset with an address held on AR");
    memory_slow(10);
    u_memory.ar_ready_percent = 0;
    map_page(root_s, first[35:0], 0, make_pte(random_ppn(0), 8'hc3));
    map_page(root_s, after[35:0], 0, make_pte(random_ppn(0), 8'hc7));
    send(XLATE_S, first);
    do @(posedge clk); while (!axi_arvalid);
    idle_cycles(3);
    core_reset();
    check(held_ar, "an address was held on AR at the reset");
    send(XLATE_S, after);
    idle_cycles(6);
    u_memory.ar_ready_percent = 100;
    wait_quiet();
    do @(posedge clk); while (any_orphan() || held_ar);
    u_memory.ar_log.delete();
  endtask

  // Both resets together clear the owed reads
  task automatic test_full_reset();
    logic [PN_W-1:0] page = random_page(190);
    $display("test: core and link reset together");
    memory_slow(40);
    map_page(root_s, page[35:0], 0, make_pte(random_ppn(0), 8'hc3));
    send(XLATE_S, page);
    do @(posedge clk); while (owed_reads() == 0);
    idle_cycles(3);
    link_rst_n = 1'b0;
    core_reset();
    for (int id = 0; id < NUM_AXI_IDS; id++) id_orphan[id] = 0;
    link_rst_n <= 1'b1;
    memory_fast();
    send(XLATE_S, page);
    wait_quiet();
    u_memory.ar_log.delete();
  endtask

  // Range-walker bursts at lower priority on the shared ID pool
  task automatic test_range_bursts();
    longint unsigned node;
    int unsigned bursts_before = range_bursts;
    $display("test: range-walker bursts");
    memory_fast();
    for (int i = 0; i < 12; i++) begin
      node = 64'h2_0000_0000 + 64 * i;
      for (int beat = 0; beat < 8; beat++) mem_write(node + 8 * beat, rand64());
      if (i % 4 == 3) error_word[(node+64'(8*(i%8)))>>3] = 1;
      range_queue.push_back(node);
      send(XLATE_S, random_page(210 + i));
    end
    wait_quiet();
    check(range_bursts - bursts_before == 12, "every burst delivered");
    // No range read while four walks are active
    u_memory.hold_r = 1;
    for (int i = 0; i < 4; i++) send(XLATE_S, random_page(230 + i));
    do @(posedge clk); while (walker_axi_active != '1);
    range_queue.push_back(64'h2_0000_1000);
    idle_cycles(30);
    check(rwalk_axi_req_valid && !axi_rwalk_req_ready, "range read waits for a walk slot");
    u_memory.hold_r = 0;
    wait_quiet();
    u_memory.ar_log.delete();
  endtask

  // Random traffic
  task automatic test_random(input int count);
    logic [PN_W-1:0] pool[$];
    $display("test: random traffic, %0d misses", count);
    for (int i = 0; i < 48; i++) begin
      logic [PN_W-1:0] page = random_page(300 + rand_below(6));
      int level = rand_below(4);
      bit [63:0] leaf = make_pte(random_ppn(level), leaf_flags(rand_below(4) != 0));
      if (rand_below(8) == 0) leaf[FLAG_V] = 0;
      if (rand_below(10) == 0) leaf[10+rand_below(9*level+1)] = level != 0;
      map_page(root_s, page[35:0], level, leaf);
      map_page(root_vs, page[35:0], 3 - level, make_pte(random_ppn(3 - level), 8'hc3));
      if (rand_below(12) == 0) error_word[pte_addr_at(root_s, page[35:0], rand_below(4))>>3] = 1;
      pool.push_back(page);
    end
    for (int i = 0; i < count; i++) begin
      if (i % 50 == 0) begin
        u_memory.latency_min = 1 + rand_below(4);
        u_memory.latency_max = u_memory.latency_min + rand_below(30);
        u_memory.ar_ready_percent = 30 + rand_below(71);
        u_memory.r_gap_percent = rand_below(50);
        fill_ready_percent = 20 + rand_below(81);
      end
      send(rand_below(5) == 0 ? XLATE_VS : XLATE_S, pool[rand_below(pool.size())]);
      if (rand_below(20) == 0) range_queue.push_back(64'h3_0000_0000 + 64 * rand_below(64));
      if (rand_below(25) == 0) begin
        cmd_op_e op = cmd_op_e'(rand_below(6));
        logic [PN_W-1:0] first = pool[rand_below(pool.size())];
        bump_cmd_next = make_cmd(
            op,
            rand_below(
                2
            ),
            rand_below(
                2
            ),
            lookup_snapshot.satp.asid,
            0,
            lookup_snapshot.hgatp.vmid,
            first,
            first
        );
        bump_pending = 1;
      end
      idle_cycles(rand_below(4));
    end
    wait_quiet();
    error_word.delete();
  endtask

  // Nested walks

  bit [43:0] g_root;
  bit [37:0] vs_root_gpa;

  // GPA page at the base of a 512 GiB guest region
  function automatic bit [37:0] guest_region(input int region);
    return {11'(region), 27'd0};
  endfunction

  task automatic set_nested_context();
    bit [37:0] next_gpa = guest_region(1);
    g_root = new_g_root();
    vs_root_gpa = next_gpa;
    guest_table_at(g_root, vs_root_gpa);
    lookup_snapshot.vsatp.ppn  = 44'(vs_root_gpa);
    lookup_snapshot.hgatp.mode = MODE_SV48;
    // The low two bits of hgatp.PPN are ignored for the 16 KiB root
    lookup_snapshot.hgatp.ppn  = g_root | 44'd2;
  endtask

  task automatic wc_invalidate(input logic [NUM_CTX-1:0] contexts);
    @(negedge clk);
    sd_walker_wc_inv_valid = 1'b1;
    sd_walker_wc_inv_ctx   = contexts;
    @(negedge clk);
    sd_walker_wc_inv_valid = 1'b0;
    sd_walker_wc_inv_ctx   = '0;
  endtask

  task automatic ctx_evict(input logic [CTX_W-1:0] index);
    @(negedge clk);
    ctx_evict_valid = 1'b1;
    ctx_evict_idx   = index;
    @(negedge clk);
    ctx_evict_valid = 1'b0;
  endtask

  // AXI reads of one walk, run alone
  task automatic walk_alone(input xlate_e xlate, input logic [PN_W-1:0] page,
                            output int unsigned reads);
    int unsigned reads_at_start = u_memory.ar_count;
    send(xlate, page);
    wait_quiet();
    reads = u_memory.ar_count - reads_at_start;
  endtask

  // Maps a VS+G page with its own guest regions for tables and data
  function automatic void map_nested(
      input logic [PN_W-1:0] page, input int region, input int s1_level, input int g_level,
      output longint unsigned vs_gpa_of[4], output bit [37:0] data_gpa);
    bit [37:0] next_gpa = guest_region(region);
    bit [63:0] leaf;
    bit [37:0] data_base = guest_region(region + 1);
    // The final GPA keeps the page's offset inside the VS superpage, so the G
    // leaf is placed around that GPA
    data_gpa = data_base | 38'(rand64() & ((64'd1 << 27) - 1));
    data_gpa = (data_gpa & ~((38'd1 << (9 * s1_level)) - 1)) |
        (page & ((38'd1 << (9 * s1_level)) - 1));
    leaf = make_pte(44'(data_gpa) & ~((44'd1 << (9 * s1_level)) - 1), leaf_flags(1));
    leaf[FLAG_R] = 1;
    vs_map(g_root, vs_root_gpa, page[35:0], s1_level, leaf, next_gpa, vs_gpa_of);
    g_map(g_root, data_gpa, g_level, make_pte(random_ppn(g_level), 8'hd7 | 8'(rand_below(2) << 3)));
  endfunction

  task automatic test_nested_reads();
    logic [PN_W-1:0] page = random_page(400);
    logic [PN_W-1:0] s_page = random_page(401);
    longint unsigned vs_gpa_of[4];
    bit [37:0] data_gpa;
    int unsigned reads;
    int unsigned cold;
    $display("test: nested read counts and walk caches");
    memory_fast();
    set_nested_context();
    map_nested(page, 10, 0, 0, vs_gpa_of, data_gpa);
    map_page(root_s, s_page[35:0], 0, make_pte(random_ppn(0), 8'hc3));

    // Without caches: 24 reads nested, 4 for the G stage alone
    ctx_cur_valid = '0;
    walk_alone(XLATE_VSG, page, reads);
    check(reads == 24, $sformatf("nested walk without caches: %0d reads", reads));
    walk_alone(XLATE_G, data_gpa, reads);
    check(reads == 4, $sformatf("G-stage walk without caches: %0d reads", reads));

    // A repeated walk hits both caches. A cold walk already reuses the G-stage
    // pointers of its first VS table for the two below it, which share a region.
    ctx_cur_valid = 2'b11;
    wc_invalidate('1);
    walk_alone(XLATE_VSG, page, cold);
    walk_alone(XLATE_VSG, page, reads);
    $display("nested walk: %0d reads cold, %0d warm", cold, reads);
    check(cold < 24 && reads < cold, $sformatf("warm nested walk: %0d reads", reads));
    walk_alone(XLATE_S, s_page, reads);
    walk_alone(XLATE_S, s_page, reads);
    check(reads < 4, $sformatf("warm S walk: %0d reads", reads));

    // Invalidation by context clears both caches of that context only
    wc_invalidate(NUM_CTX'(1) << CTX_V);
    walk_alone(XLATE_VSG, page, reads);
    check(reads == cold, $sformatf("nested walk after invalidation: %0d reads", reads));
    walk_alone(XLATE_S, s_page, reads);
    check(reads < 4, $sformatf("S walk after a V=1 invalidation: %0d reads", reads));

    // So does an eviction of the context index
    walk_alone(XLATE_VSG, page, reads);
    ctx_evict(CTX_V);
    walk_alone(XLATE_VSG, page, reads);
    check(reads == cold, $sformatf("nested walk after eviction: %0d reads", reads));

    // A current context that is not valid keeps the caches out of use
    ctx_cur_valid = 2'b01;
    walk_alone(XLATE_VSG, page, reads);
    check(reads == 24, $sformatf("nested walk without a context: %0d reads", reads));
    ctx_cur_valid = 2'b11;

    // A VS root beyond the 50-bit guest space ends at the start
    lookup_snapshot.vsatp.ppn = 44'(vs_root_gpa) | (44'd1 << 41);
    walk_alone(XLATE_VSG, page, reads);
    check(reads == 0, "VS root beyond the guest space read memory");
    lookup_snapshot.vsatp.ppn = 44'(vs_root_gpa);
  endtask

  // Corrupts one PTE into an access-independent fault, or clears a G leaf's
  // U, R or A bit, which only implicit reads check
  function automatic bit [63:0] corrupt(input bit [63:0] pte, input int level);
    bit is_leaf = pte[FLAG_R] || pte[FLAG_X];
    unique case (rand_below(
        4
    ))
      0: pte[FLAG_V] = 0;
      1: pte[54+rand_below(10)] = 1;
      2: begin
        if (is_leaf) pte[FLAG_U] = 0;
        else pte[FLAG_U+2*rand_below(2)] = 1;
      end
      default: begin
        if (is_leaf && rand_below(2) == 0) pte[FLAG_A] = 0;
        else if (is_leaf) {pte[FLAG_R], pte[FLAG_X]} = 2'b01;
        else if (level == 0) pte[FLAG_V] = 0;
        else pte[FLAG_D] = 1;
      end
    endcase
    return pte;
  endfunction

  task automatic test_nested_random(input int count);
    miss_t pool  [$];
    string wanted[$];
    $display("test: nested walks, %0d misses", count);
    ctx_cur_valid = 2'b11;
    for (int p = 0; p < 60; p++) begin
      int region = 20 + 2 * p;
      int s1_level = rand_below(4);
      int g_level = rand_below(4);
      int fault = p % 8;
      bit axi_error = (p / 8) % 2 == (p % 2);
      longint unsigned vs_gpa_of[4];
      bit [37:0] data_gpa;
      logic [PN_W-1:0] page = random_page(420 + p);
      if (p % 5 == 4) begin
        // G stage alone
        data_gpa = guest_region(region) | 38'(rand64() & ((64'd1 << 27) - 1));
        g_map(g_root, data_gpa, g_level, make_pte(random_ppn(g_level), 8'hd7));
        if (fault >= 5) begin
          int level = g_level + rand_below(4 - g_level);
          longint unsigned addr = g_pte_addr_at(g_root, data_gpa, level);
          if (fault == 7) error_word[addr>>3] = 1;
          else mem_write(addr, corrupt(mem_read(addr), level));
        end
        pool.push_back('{xlate: XLATE_G, page: data_gpa});
        continue;
      end
      // Clean pages take leaf levels of differing sizes, then equal sizes
      if (fault == 0) begin
        s1_level = (p / 8) % 4;
        g_level  = (p / 8 < 4) ? 3 - s1_level : s1_level;
      end
      if (fault inside {1, 2}) s1_level = rand_below(3);
      if (fault == 5) s1_level = rand_below(2);
      map_nested(page, region, s1_level, g_level, vs_gpa_of, data_gpa);
      unique case (fault)
        1, 2: begin
          // G-stage fault on the implicit read of a VS table below the root
          if (s1_level < 3) begin
            int table_level = s1_level + rand_below(3 - s1_level);
            bit [37:0] table_gpa = 38'(vs_gpa_of[table_level] >> 12);
            int level = rand_below(4);
            longint unsigned addr = g_pte_addr_at(g_root, table_gpa, level);
            if (fault == 2 && axi_error) error_word[addr>>3] = 1;
            else mem_write(addr, corrupt(mem_read(addr), level));
          end
        end
        3: begin
          // G-stage fault on the final GPA
          int level = g_level + rand_below(4 - g_level);
          longint unsigned addr = g_pte_addr_at(g_root, data_gpa, level);
          if (axi_error) error_word[addr>>3] = 1;
          else mem_write(addr, corrupt(mem_read(addr), level));
        end
        4: begin
          // Final GPA beyond the 50-bit guest space
          longint unsigned addr = guest_addr_to_host(vs_gpa_of[s1_level]);
          mem_write(addr, mem_read(addr) | (64'd1 << (PPN_LSB + 40)));
        end
        5: begin
          // VS table pointer beyond the 50-bit guest space
          if (s1_level < 2) begin
            longint unsigned addr = guest_addr_to_host(vs_gpa_of[s1_level+1]);
            mem_write(addr, mem_read(addr) | (64'd1 << (PPN_LSB + 39)));
          end
        end
        6: begin
          // VS leaf fault
          longint unsigned addr = guest_addr_to_host(vs_gpa_of[s1_level]);
          mem_write(addr, corrupt(mem_read(addr), s1_level));
        end
        default: ;
      endcase
      pool.push_back('{xlate: XLATE_VSG, page: page});
    end
    wc_invalidate('1);

    for (int i = 0; i < count; i++) begin
      miss_t miss = pool[rand_below(pool.size())];
      if (i % 50 == 0) begin
        u_memory.latency_min = 1 + rand_below(4);
        u_memory.latency_max = u_memory.latency_min + rand_below(30);
        u_memory.ar_ready_percent = 30 + rand_below(71);
        u_memory.r_gap_percent = rand_below(50);
        fill_ready_percent = 20 + rand_below(81);
      end
      send(miss.xlate, miss.page);
      if (rand_below(40) == 0) begin
        bump_cmd_next = make_cmd(OP_INV_GPA, 0, 1, '0, 0, lookup_snapshot.hgatp.vmid, '0, '1);
        bump_pending  = 1;
      end
      idle_cycles(rand_below(6));
    end
    wait_quiet();
    error_word.delete();

    wanted = '{
        "XLATE_VSG RESULT_GUEST_PAGE_FAULT/RESULT_OK implicit",
        "XLATE_VSG RESULT_OK/RESULT_GUEST_PAGE_FAULT",
        "XLATE_VSG RESULT_OK/RESULT_ACCESS_FAULT",
        "XLATE_VSG RESULT_ACCESS_FAULT/RESULT_OK",
        "XLATE_VSG RESULT_PAGE_FAULT/RESULT_OK",
        "XLATE_VSG RESULT_OK/RESULT_OK size 0",
        "XLATE_VSG RESULT_OK/RESULT_OK size 1",
        "XLATE_VSG RESULT_OK/RESULT_OK size 2",
        "XLATE_G RESULT_GUEST_PAGE_FAULT/RESULT_OK",
        "XLATE_G RESULT_OK/RESULT_OK size 0",
        "XLATE_G RESULT_OK/RESULT_OK size 2"
    };
    foreach (kind_count[name]) $display("  %0d answers: %s", kind_count[name], name);
    foreach (wanted[k]) begin
      check(kind_count.exists(wanted[k]), $sformatf("no answer of kind %s", wanted[k]));
    end
    check(split_fills != 0, "no combined fill smaller than its VS leaf");
  endtask

  // Random accesses in a 1 GiB guest region with 4 KiB pages at both stages
  task automatic test_read_average();
    logic [PN_W-1:0] pages[$];
    bit [37:0] next_gpa = guest_region(900);
    bit [37:0] data_base = guest_region(901);
    int unsigned before_reads;
    int unsigned before_answers;
    real average;
    $display("test: reads per nested walk, random accesses in 1 GiB");
    memory_fast();
    ctx_cur_valid = 2'b11;
    for (int i = 0; i < 800; i++) begin
      logic [PN_W-1:0] page = page_in(600, 27'(rand64() & ((64'd1 << 18) - 1)));
      bit [37:0] data_gpa = data_base | 38'(rand64() & ((64'd1 << 18) - 1));
      longint unsigned vs_gpa_of[4];
      vs_map(g_root, vs_root_gpa, page[35:0], 0, make_pte(44'(data_gpa), 8'hd7), next_gpa,
             vs_gpa_of);
      g_map(g_root, data_gpa, 0, make_pte(random_ppn(0), 8'hd7));
      pages.push_back(page);
    end
    wc_invalidate('1);
    for (int i = 0; i < 100; i++) send(XLATE_VSG, pages[rand_below(pages.size())]);
    wait_quiet();
    before_reads   = u_memory.ar_count;
    before_answers = answers;
    for (int i = 0; i < 600; i++) begin
      send(XLATE_VSG, pages[rand_below(pages.size())]);
      idle_cycles(rand_below(3));
    end
    wait_quiet();
    average = real'(u_memory.ar_count - before_reads) / real'(answers - before_answers);
    $display("reads per nested walk: %0.2f over %0d walks (target 8 or fewer)", average,
             answers - before_answers);
    check(average <= 8.0, $sformatf("%0.2f reads per nested walk", average));
  endtask

  int unsigned seed = 1;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    trace = $test$plusargs("trace");
    rng_seed(seed);
    $display("tb_page_walker: seed %0d", seed);
    lookup_walker_req_valid = 1'b0;
    lookup_walker_req = '0;
    ptlb_walker_fill_ready = 1'b0;
    sd_walker_bump = 1'b0;
    sd_walker_cmd = '0;
    rwalk_axi_req_valid = 1'b0;
    rwalk_axi_req_addr = '0;
    ctx_cur_valid = '0;
    ctx_evict_valid = 1'b0;
    ctx_evict_idx = '0;
    sd_walker_wc_inv_valid = 1'b0;
    sd_walker_wc_inv_ctx = '0;
    #1;
    rst_n = 1'b0;
    link_rst_n = 1'b0;
    set_context();
    idle_cycles(3);
    link_rst_n <= 1'b1;
    rst_n <= 1'b1;
    idle_cycles(2);

    test_leaf_levels();
    test_faults();
    test_axi_error();
    test_join();
    test_four_walks();
    test_fill_full();
    test_stale_fill();
    test_bump_at_answer();
    test_coverage();
    test_regimes();
    test_range_bursts();
    test_core_reset();
    test_core_reset_held_ar();
    test_full_reset();
    test_random(600);
    test_nested_reads();
    test_nested_random(1500);
    test_read_average();

    check(u_memory.protocol_errors == 0, "memory saw no protocol error");
    $display(
        "tb_page_walker: %0d checks, %0d answers, %0d fills, %0d dropped, %0d bumps, %0d bursts",
        checks, answers, fills, fill_drops, bumps, range_bursts);
    if (errors != 0) begin
      $fatal(1, "TEST FAILED: %0d of %0d checks failed", errors, checks);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
