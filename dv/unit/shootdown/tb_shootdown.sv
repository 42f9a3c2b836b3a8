// Shootdown engine unit testbench

module tb_shootdown;
  import cpt_pkg::*;

  localparam int unsigned CYCLE_LIMIT = 400_000;
  localparam int unsigned RANDOM_CYCLES = 60_000;
  localparam int unsigned SD_CYCLE_BOUND = 300;
  localparam int unsigned TERA_PAGE_BITS = 27;
  localparam logic [PN_W-1:0] VA_TOP_PAGE = (PN_W'(1) << VPN_W) - PN_W'(1);
  localparam logic [PN_W-1:0] GPA_TOP_PAGE = '1;

  // Stand-in timing of the page TLB, the L1s and the response port
  localparam int unsigned CLEAR_LATENCY = 2;
  localparam int unsigned PROBE_EXTRA = 2;
  localparam int unsigned SCAN_LATENCY = 258;
  localparam int unsigned RESP_STALL_MAX = 20;
  localparam int unsigned ACK_DELAY_MAX = 12;

  // Cycles from the end of the drain to the L1 invalidate
  localparam int unsigned L1_RAISE_SLACK = 4;

  typedef enum int {
    SLOT_FREE,
    SLOT_PIPE,
    SLOT_WAIT,
    SLOT_PEND
  } slot_state_e;

  typedef struct packed {
    logic              valid;
    logic              virt;
    logic [ASID_W-1:0] asid;
    logic [VMID_W-1:0] vmid;
  } table_entry_t;

  logic                       clk;
  logic                       rst_n;
  context_t                   ctx;
  logic                       fence_valid;
  logic                       fence_ready;
  fence_req_t                 fence_req;
  logic                       fence_done;
  logic                       ring_sd_cmd_valid;
  logic                       sd_ring_cmd_ready;
  cmd_t                       ring_sd_cmd;
  logic                       sd_ring_done;
  logic                       sd_lookup_hold;
  logic                       lookup_sd_idle;
  logic       [NUM_SLOTS-1:0] lookup_sd_resp_pending;
  logic                       sd_walker_bump;
  cmd_t                       sd_walker_cmd;
  logic                       sd_walker_wc_inv_valid;
  logic       [  NUM_CTX-1:0] sd_walker_wc_inv_ctx;
  cmd_t                       sd_ctx_cmd;
  logic       [  NUM_CTX-1:0] ctx_sd_match;
  logic       [  NUM_CTX-1:0] ctx_sd_vm_match;
  logic                       sd_ptlb_inv_valid;
  logic                       ptlb_sd_inv_ready;
  ptlb_inv_t                  sd_ptlb_inv;
  logic                       ptlb_sd_inv_done;
  logic                       ptlb_sd_split_possible;
  logic                       sd_rtlb_inv_valid;
  cmd_t                       sd_rtlb_inv_cmd;
  logic       [  NUM_CTX-1:0] sd_rtlb_ctx_match;
  logic       [  NUM_CTX-1:0] sd_rtlb_ctx_vm_match;
  logic                       rtlb_sd_inv_done;
  logic                       rtlb_apply_q;
  logic                       sd_lookup_key_load;
  logic       [     PN_W-1:0] sd_lookup_key_page;
  logic                       l1_inv_valid;
  cmd_t                       l1_inv;
  logic                       itlb_inv_ack;
  logic                       dtlb_inv_ack;

  cpt_shootdown dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .ctx                   (ctx),
      .fence_valid           (fence_valid),
      .fence_ready           (fence_ready),
      .fence_req             (fence_req),
      .fence_done            (fence_done),
      .ring_sd_cmd_valid     (ring_sd_cmd_valid),
      .sd_ring_cmd_ready     (sd_ring_cmd_ready),
      .ring_sd_cmd           (ring_sd_cmd),
      .sd_ring_done          (sd_ring_done),
      .sd_lookup_hold        (sd_lookup_hold),
      .lookup_sd_idle        (lookup_sd_idle),
      .lookup_sd_resp_pending(lookup_sd_resp_pending),
      .sd_walker_bump        (sd_walker_bump),
      .sd_walker_cmd         (sd_walker_cmd),
      .sd_walker_wc_inv_valid(sd_walker_wc_inv_valid),
      .sd_walker_wc_inv_ctx  (sd_walker_wc_inv_ctx),
      .sd_ctx_cmd            (sd_ctx_cmd),
      .ctx_sd_match          (ctx_sd_match),
      .ctx_sd_vm_match       (ctx_sd_vm_match),
      .sd_ptlb_inv_valid     (sd_ptlb_inv_valid),
      .ptlb_sd_inv_ready     (ptlb_sd_inv_ready),
      .sd_ptlb_inv           (sd_ptlb_inv),
      .ptlb_sd_inv_done      (ptlb_sd_inv_done),
      .ptlb_sd_split_possible(ptlb_sd_split_possible),
      .sd_lookup_key_load    (sd_lookup_key_load),
      .sd_lookup_key_page    (sd_lookup_key_page),
      .sd_rtlb_inv_valid     (sd_rtlb_inv_valid),
      .sd_rtlb_inv_cmd       (sd_rtlb_inv_cmd),
      .sd_rtlb_ctx_match     (sd_rtlb_ctx_match),
      .sd_rtlb_ctx_vm_match  (sd_rtlb_ctx_vm_match),
      .rtlb_sd_inv_done      (rtlb_sd_inv_done),
      .l1_inv_valid          (l1_inv_valid),
      .l1_inv                (l1_inv),
      .itlb_inv_ack          (itlb_inv_ack),
      .dtlb_inv_ack          (dtlb_inv_ack)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  // Checks and watchdog
  int unsigned cycle_count;
  int unsigned check_count;

  function automatic void fail(input string what);
    $fatal(1, "cycle %0d: %s", cycle_count, what);
  endfunction

  function automatic void check(input logic ok, input string what);
    check_count++;
    if (ok !== 1'b1) fail(what);
  endfunction

  always @(posedge clk) begin
    cycle_count <= cycle_count + 1;
    if (cycle_count > CYCLE_LIMIT) begin
      $fatal(1, "watchdog: no end after %0d cycles", CYCLE_LIMIT);
    end
  end

  // Expected commands, written from the fence mapping table
  function automatic cmd_t expect_fence(input fence_req_t fence, input logic [VMID_W-1:0] vmid);
    cmd_t        cmd;
    logic [63:0] gpa;
    cmd = '0;
    if (int'(fence.kind) == 3) begin
      // Reserved kind: everything
      cmd.op = OP_INV_ALL;
    end else if (fence.kind == FENCE_HFENCE_GVMA) begin
      cmd.op = fence.rs1_zero ? OP_INV_VMID : OP_INV_GPA;
      cmd.vmid_all = fence.rs2_zero;
      if (!fence.rs2_zero) cmd.vmid = fence.rs2[VMID_W-1:0];
      if (!fence.rs1_zero) begin
        gpa = fence.rs1 << 2;
        cmd.first_page = gpa[49:12];
        cmd.last_page = gpa[49:12];
      end
    end else begin
      cmd.op = fence.rs1_zero ? OP_INV_ASID : OP_INV_RANGE;
      cmd.stage_vs = fence.kind == FENCE_HFENCE_VVMA;
      if (cmd.stage_vs) cmd.vmid = vmid;
      cmd.asid_all = fence.rs2_zero;
      if (!fence.rs2_zero) cmd.asid = fence.rs2;
      if (!fence.rs1_zero) begin
        cmd.first_page = {2'b00, fence.rs1[47:12]};
        cmd.last_page  = {2'b00, fence.rs1[47:12]};
      end
    end
    return cmd;
  endfunction

  function automatic cmd_t expect_ring(input cmd_t cmd);
    cmd_t applied;
    applied = cmd;
    if (int'(cmd.op) >= 6) applied.op = OP_INV_ALL;
    return applied;
  endfunction

  function automatic cmd_t widen(input cmd_t cmd);
    cmd_t wide;
    wide = cmd;
    if (cmd.op == OP_INV_RANGE || cmd.op == OP_INV_ASID) begin
      wide.first_page = (cmd.first_page >> TERA_PAGE_BITS) << TERA_PAGE_BITS;
      wide.last_page  = cmd.last_page | ((PN_W'(1) << TERA_PAGE_BITS) - PN_W'(1));
    end
    return wide;
  endfunction

  // A fence fixes only the fields that its mapping names. Fields that a
  // command does not use are not compared, but a whole-space command must
  // carry a span that covers the whole space.
  function automatic logic same_cmd(input cmd_t want, input cmd_t got, input logic exact);
    logic names_asid;
    logic names_vmid;
    logic names_span;
    if (exact) return got == want;
    names_asid = (want.op inside {OP_INV_RANGE, OP_INV_ASID}) && !want.asid_all;
    names_vmid = ((want.op inside {OP_INV_RANGE, OP_INV_ASID}) && want.stage_vs) ||
        ((want.op inside {OP_INV_GPA, OP_INV_VMID}) && !want.vmid_all);
    names_span = want.op inside {OP_INV_RANGE, OP_INV_GPA};
    if (got.op != want.op || got.stage_vs != want.stage_vs || got.asid_all != want.asid_all ||
        got.vmid_all != want.vmid_all) begin
      return 1'b0;
    end
    if (names_asid && got.asid != want.asid) return 1'b0;
    if (names_vmid && got.vmid != want.vmid) return 1'b0;
    if (names_span && (got.first_page != want.first_page || got.last_page != want.last_page)) begin
      return 1'b0;
    end
    if (want.op == OP_INV_ASID && (got.first_page != '0 || got.last_page < VA_TOP_PAGE)) begin
      return 1'b0;
    end
    if (want.op == OP_INV_VMID && (got.first_page != '0 || got.last_page != GPA_TOP_PAGE)) begin
      return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic ptlb_inv_mode_e expect_mode(input cmd_t cmd, input logic split);
    logic [PN_W-1:0] pages_minus_one;
    pages_minus_one = cmd.last_page - cmd.first_page;
    if (cmd.op == OP_INV_ALL) return PTLB_INV_CLEAR;
    if (cmd.op == OP_INV_RANGE && cmd.last_page >= cmd.first_page && pages_minus_one <= 15 &&
        !(cmd.stage_vs && split)) begin
      return PTLB_INV_PROBE;
    end
    return PTLB_INV_SCAN;
  endfunction

  // Context table stand-in
  table_entry_t [NUM_CTX-1:0] table_q;

  function automatic logic [2*NUM_CTX-1:0] table_masks(input cmd_t cmd,
                                                       input table_entry_t [NUM_CTX-1:0] entries);
    logic [NUM_CTX-1:0] match;
    logic [NUM_CTX-1:0] vm_match;
    for (int i = 0; i < NUM_CTX; i++) begin
      logic vmid_hit;
      logic asid_hit;
      vmid_hit = cmd.vmid_all || entries[i].vmid == cmd.vmid;
      asid_hit = cmd.asid_all || entries[i].asid == cmd.asid;
      case (cmd.op)
        OP_INV_RANGE, OP_INV_ASID: begin
          vm_match[i] = entries[i].valid &&
              (cmd.stage_vs ? entries[i].virt && vmid_hit : !entries[i].virt);
          match[i] = vm_match[i] && asid_hit;
        end
        OP_INV_GPA, OP_INV_VMID: begin
          vm_match[i] = entries[i].valid && entries[i].virt && vmid_hit;
          match[i] = vm_match[i];
        end
        default: begin
          vm_match[i] = entries[i].valid;
          match[i] = entries[i].valid;
        end
      endcase
    end
    return {match, vm_match};
  endfunction

  assign {ctx_sd_match, ctx_sd_vm_match} = table_masks(sd_ctx_cmd, table_q);

  function automatic logic [NUM_CTX-1:0] expect_wc(input cmd_t cmd, input logic [NUM_CTX-1:0] match,
                                                   input logic [NUM_CTX-1:0] vm_match);
    if (cmd.op == OP_INV_ALL) return '1;
    if ((cmd.op inside {OP_INV_RANGE, OP_INV_ASID}) && !cmd.asid_all) return match;
    return vm_match;
  endfunction

  // Knobs of the directed and random phases
  bit                          random_sources;
  bit                          random_traffic;
  bit                          random_resets;
  bit                          prompt_acks;
  bit          [NUM_SLOTS-1:0] resp_stall;
  bit          [NUM_SLOTS-1:0] poke_pending;
  bit          [NUM_SLOTS-1:0] poke_waiting;

  fence_req_t                  fence_queue    [        $];
  cmd_t                        ring_queue     [        $];

  // Front end stand-in with two stages, eight slots, fills and walk answers
  slot_state_e                 slot_state     [NUM_SLOTS];
  int unsigned                 slot_stall     [NUM_SLOTS];
  logic                        s1_q;
  logic                        s2_q;
  int unsigned                 s1_slot;
  int unsigned                 s2_slot;
  logic                        fill_q;
  logic                        fill_active;

  // A fill in the bump cycle is withdrawn by the walker, as the bump wins
  assign fill_active = fill_q && !sd_walker_bump;
  assign lookup_sd_idle = !s1_q && !s2_q && !fill_active;

  always_comb begin
    for (int i = 0; i < NUM_SLOTS; i++) begin
      lookup_sd_resp_pending[i] = slot_state[i] == SLOT_PEND;
    end
  end

  // L1 stand-ins. Each acknowledges once, a drawn number of cycles after the
  // invalidate rises, where zero is the rising cycle itself.
  int unsigned l1_count_q;
  int unsigned itlb_delay_q;
  int unsigned dtlb_delay_q;
  logic        itlb_acked_q;
  logic        dtlb_acked_q;

  assign itlb_inv_ack = l1_inv_valid && !itlb_acked_q && (l1_count_q == itlb_delay_q);
  assign dtlb_inv_ack = l1_inv_valid && !dtlb_acked_q && (l1_count_q == dtlb_delay_q);

  // Page TLB stand-in
  logic                           ptlb_arm_q;
  int unsigned                    ptlb_wait_q;
  int unsigned                    ptlb_count_q;

  // Monitor state of the command in the engine
  logic                           cur_open;
  logic                           cur_fence;
  logic                           cur_exact;
  cmd_t                           cur_cmd;
  int unsigned                    cur_accept;
  logic                           cur_bumped;
  int unsigned                    cur_bump_cycle;
  logic                           cur_split;
  logic           [  NUM_CTX-1:0] cur_match;
  logic           [  NUM_CTX-1:0] cur_vm_match;
  logic                           cur_wc_seen;
  logic                           cur_rtlb_sent;
  logic                           cur_rtlb_done;
  logic                           cur_ptlb_sent;
  logic                           cur_ptlb_done;
  ptlb_inv_mode_e                 cur_mode;
  logic                           cur_l1_raised;
  logic                           cur_l1_done;
  int unsigned                    cur_itlb_acks;
  int unsigned                    cur_dtlb_acks;
  logic           [NUM_SLOTS-1:0] pre_bump_left;
  int unsigned                    drained_cycle;
  logic                           drained;
  logic                           l1_must_drop;
  logic                           ptlb_waiting;
  ptlb_inv_t                      ptlb_waiting_payload;
  logic                           idle_hist            [2];
  logic                           hold_hist            [2];
  logic                           last_fence;
  logic                           last_known;
  int unsigned                    done_cycle;
  logic                           waiting_at_done;
  int unsigned                    last_cycles;
  logic           [   VMID_W-1:0] vmid_prev;

  // Counts
  int unsigned                    count_done;
  int unsigned                    count_fence_done;
  int unsigned                    count_ring_done;
  int unsigned                    count_mode           [3];
  int unsigned                    count_op             [8];
  int unsigned                    count_alternate;
  int unsigned                    count_back_to_back;
  int unsigned                    count_drain_delay;
  int unsigned                    count_post_bump;
  int unsigned                    count_reset_in_cmd;
  int unsigned                    count_acks_together;
  int unsigned                    count_vvma_ctx;

  // Stand-ins, sources and monitor share one clocked process. Inputs of the
  // engine are written with nonblocking assignments after the monitor has
  // looked at this cycle.
  always @(posedge clk) begin
    logic fence_accept;
    logic ring_accept;
    logic [NUM_SLOTS-1:0] resp_accept;
    logic l1_both;

    if (!rst_n) begin
      check(
          !fence_ready && !sd_ring_cmd_ready && !fence_done && !sd_ring_done && !sd_lookup_hold &&
                !sd_walker_bump && !sd_walker_wc_inv_valid && !sd_ptlb_inv_valid &&
                !sd_rtlb_inv_valid && !l1_inv_valid || cycle_count < 2,
          "outputs quiet in reset");
      if (cur_open) count_reset_in_cmd++;
      cur_open = 1'b0;
      last_known = 1'b0;
      waiting_at_done = 1'b0;
      l1_must_drop = 1'b0;
      ptlb_waiting = 1'b0;
      idle_hist = '{1'b0, 1'b0};
      hold_hist = '{1'b0, 1'b0};
      fence_valid <= 1'b0;
      ring_sd_cmd_valid <= 1'b0;
      for (int i = 0; i < NUM_SLOTS; i++) slot_state[i] <= SLOT_FREE;
      s1_q <= 1'b0;
      s2_q <= 1'b0;
      fill_q <= 1'b0;
      ptlb_arm_q <= 1'b0;
      ptlb_sd_inv_ready <= 1'b0;
      ptlb_sd_inv_done <= 1'b0;
      ptlb_count_q <= 0;
      rtlb_sd_inv_done <= 1'b0;
      rtlb_apply_q <= 1'b0;
      l1_count_q <= 0;
      itlb_acked_q <= 1'b0;
      dtlb_acked_q <= 1'b0;
    end else begin
      fence_accept = fence_valid && fence_ready;
      ring_accept  = ring_sd_cmd_valid && sd_ring_cmd_ready;

      // Responses the L1 takes this cycle
      for (int i = 0; i < NUM_SLOTS; i++) begin
        resp_accept[i] = slot_state[i] == SLOT_PEND && !resp_stall[i] &&
            ($urandom_range(2) == 0 || slot_stall[i] >= RESP_STALL_MAX);
      end

      // Acceptance, one command at a time, alternating
      check(!(fence_accept && ring_accept), "one source accepted per cycle");
      if (fence_accept || ring_accept) begin
        check(!cur_open, "accept only with no command open");
        if (fence_valid && ring_sd_cmd_valid && last_known) begin
          check(fence_accept != last_fence, "sources alternate when both are ready");
          count_alternate++;
        end
        if (waiting_at_done) begin
          check(cycle_count - done_cycle <= 2, "next command accepted right after done");
          count_back_to_back++;
        end
        waiting_at_done = 1'b0;
        last_fence = fence_accept;
        last_known = 1'b1;
        cur_open = 1'b1;
        cur_fence = fence_accept;
        cur_exact = ring_accept;
        cur_cmd = fence_accept ? expect_fence(fence_req, ctx.hgatp.vmid) : expect_ring(ring_sd_cmd);
        if (fence_accept && fence_req.kind == FENCE_HFENCE_VVMA && ctx.hgatp.vmid != vmid_prev) begin
          count_vvma_ctx++;
        end
        cur_accept = cycle_count;
        cur_bumped = 1'b0;
        cur_wc_seen = 1'b0;
        cur_rtlb_sent = 1'b0;
        cur_rtlb_done = 1'b0;
        cur_ptlb_sent = 1'b0;
        cur_ptlb_done = 1'b0;
        cur_l1_raised = 1'b0;
        cur_l1_done = 1'b0;
        cur_itlb_acks = 0;
        cur_dtlb_acks = 0;
        drained = 1'b0;
        count_op[fence_accept?cur_cmd.op : ring_sd_cmd.op]++;
      end else if (cur_open && cycle_count > cur_accept) begin
        check(sd_lookup_hold, "front end held through the command");
        check(cycle_count - cur_accept <= SD_CYCLE_BOUND, "command within its cycle bound");
      end

      // Step 1 and the bump
      if (sd_walker_bump) begin
        check(cur_open && !cur_bumped, "one bump per command");
        check(same_cmd(cur_cmd, sd_walker_cmd, cur_exact), "walker command");
        check(!s1_q && !s2_q && idle_hist[0] && idle_hist[1] && hold_hist[0] && hold_hist[1],
              "bump after two drained cycles under the hold");
        cur_bumped = 1'b1;
        cur_bump_cycle = cycle_count;
        cur_split = ptlb_sd_split_possible;
        {cur_match, cur_vm_match} = table_masks(cur_cmd, table_q);
        pre_bump_left = lookup_sd_resp_pending & ~resp_accept;
        if (pre_bump_left == '0) begin
          drained = 1'b1;
          drained_cycle = cycle_count;
        end
      end
      idle_hist[1] = idle_hist[0];
      idle_hist[0] = !s1_q && !s2_q && !fill_active;
      hold_hist[1] = hold_hist[0];
      hold_hist[0] = sd_lookup_hold;

      // Step 3
      if (sd_walker_wc_inv_valid) begin
        check(cur_open && cur_bumped && cycle_count > cur_bump_cycle && !cur_wc_seen,
              "one walk-cache invalidation after the bump");
        check(sd_walker_wc_inv_ctx == expect_wc(cur_cmd, cur_match, cur_vm_match), $sformatf(
              "walk-cache contexts %h", sd_walker_wc_inv_ctx));
        cur_wc_seen = 1'b1;
      end
      if (sd_rtlb_inv_valid) begin
        check(cur_open && cur_bumped && cycle_count > cur_bump_cycle && !cur_rtlb_sent,
              "one range TLB match after the bump");
        check(same_cmd(cur_cmd, sd_rtlb_inv_cmd, cur_exact), "range TLB command");
        check(sd_rtlb_ctx_match == cur_match && sd_rtlb_ctx_vm_match == cur_vm_match,
              "range TLB context masks");
        cur_rtlb_sent = 1'b1;
      end
      if (rtlb_sd_inv_done && cur_open && cur_rtlb_sent) cur_rtlb_done = 1'b1;

      // The key register carries the last page at the bump, then the first
      check(sd_lookup_key_load === (sd_walker_bump || sd_rtlb_inv_valid), "key load cycles");
      if (sd_walker_bump) begin
        check(sd_lookup_key_page === sd_walker_cmd.last_page, "last page into the key");
      end
      if (sd_rtlb_inv_valid) begin
        check(sd_lookup_key_page === sd_rtlb_inv_cmd.first_page, "first page into the key");
      end
      if (sd_lookup_key_load) begin
        check(!s1_q && !s2_q && sd_lookup_hold, "key loaded only into a drained, held front end");
      end

      if (ptlb_waiting) begin
        check(sd_ptlb_inv_valid && sd_ptlb_inv == ptlb_waiting_payload,
              "page TLB request held until ready");
      end
      ptlb_waiting = sd_ptlb_inv_valid && !ptlb_sd_inv_ready;
      ptlb_waiting_payload = sd_ptlb_inv;
      if (sd_ptlb_inv_valid && ptlb_sd_inv_ready) begin
        check(cur_open && cur_bumped && cycle_count > cur_bump_cycle && !cur_ptlb_sent,
              "one page TLB command after the bump");
        cur_mode = expect_mode(cur_cmd, cur_split);
        check(sd_ptlb_inv.mode == cur_mode, $sformatf(
              "page TLB mode %0d, expected %0d for op %0d", sd_ptlb_inv.mode, cur_mode, cur_cmd.op
              ));
        check(same_cmd(cur_cmd, sd_ptlb_inv.cmd, cur_exact), "page TLB command");
        check(sd_ptlb_inv.ctx_match == cur_match && sd_ptlb_inv.ctx_vm_match == cur_vm_match,
              "page TLB context masks");
        count_mode[cur_mode]++;
        cur_ptlb_sent = 1'b1;
      end
      if (ptlb_sd_inv_done && cur_open && cur_ptlb_sent) cur_ptlb_done = 1'b1;

      // Step 4
      if (l1_must_drop) check(!l1_inv_valid, "L1 invalidate dropped after both acknowledges");
      l1_must_drop = 1'b0;
      if (cur_open && cur_bumped && !drained && pre_bump_left == '0) begin
        drained = 1'b1;
        drained_cycle = cycle_count;
      end
      if (l1_inv_valid) begin
        check(cur_open && cur_bumped, "L1 invalidate inside a command");
        check(same_cmd(widen(cur_cmd), l1_inv, cur_exact), $sformatf(
              "L1 invalidate %h, expected %h", l1_inv, widen(cur_cmd)));
        if (!cur_l1_raised) begin
          check(pre_bump_left == '0, "L1 invalidate after every pre-bump response was accepted");
          if (cycle_count > cur_bump_cycle + 1) count_drain_delay++;
        end
        cur_l1_raised = 1'b1;
        if (itlb_inv_ack) cur_itlb_acks++;
        if (dtlb_inv_ack) cur_dtlb_acks++;
        if (itlb_inv_ack && dtlb_inv_ack) count_acks_together++;
        l1_both = cur_itlb_acks > 0 && cur_dtlb_acks > 0;
        if (l1_both) begin
          cur_l1_done  = 1'b1;
          l1_must_drop = 1'b1;
        end
      end else begin
        check(!(itlb_inv_ack || dtlb_inv_ack), "acknowledge only while valid");
        check(!cur_open || !cur_l1_raised || cur_l1_done,
              "L1 invalidate held until both acknowledge");
        if (cur_open && drained && !cur_l1_raised) begin
          check(cycle_count <= drained_cycle + L1_RAISE_SLACK, "L1 invalidate raised once drained");
        end
      end
      pre_bump_left &= ~resp_accept;

      // Step 5
      if (fence_done || sd_ring_done) begin
        check(!(fence_done && sd_ring_done), "one done at a time");
        check(cur_open, "done only for an accepted command");
        check(fence_done == cur_fence, "done on the source of the command");
        check(cur_wc_seen && cur_rtlb_done && cur_ptlb_done && cur_l1_done,
              "done after every part");
        check(cur_itlb_acks == 1 && cur_dtlb_acks == 1, "each L1 acknowledged exactly once");
        last_cycles = cycle_count - cur_accept;
        check(last_cycles <= SD_CYCLE_BOUND, $sformatf("%0d cycles from start to done", last_cycles
              ));
        cur_open = 1'b0;
        done_cycle = cycle_count;
        waiting_at_done = fence_valid || ring_sd_cmd_valid;
        count_done++;
        if (fence_done) count_fence_done++;
        else count_ring_done++;
      end
      vmid_prev = ctx.hgatp.vmid;

      // Fence source
      if (fence_accept || !fence_valid) begin
        if (fence_queue.size() > 0) begin
          fence_valid <= 1'b1;
          fence_req   <= fence_queue.pop_front();
        end else if (random_sources && $urandom_range(40) == 0) begin
          fence_valid <= 1'b1;
          fence_req   <= random_fence();
        end else begin
          fence_valid <= 1'b0;
        end
      end

      // Ring node stand-in
      if (ring_accept || !ring_sd_cmd_valid) begin
        if (ring_queue.size() > 0) begin
          ring_sd_cmd_valid <= 1'b1;
          ring_sd_cmd <= ring_queue.pop_front();
        end else if (random_sources && $urandom_range(40) == 0) begin
          ring_sd_cmd_valid <= 1'b1;
          ring_sd_cmd <= random_cmd();
        end else begin
          ring_sd_cmd_valid <= 1'b0;
        end
      end

      // Front end slots, pipeline, fills and walk answers
      for (int i = 0; i < NUM_SLOTS; i++) begin
        slot_stall[i] <= (slot_state[i] == SLOT_PEND) ? slot_stall[i] + 1 : 0;
        if (resp_accept[i]) begin
          slot_state[i] <= SLOT_FREE;
        end else if (poke_pending[i]) begin
          slot_state[i] <= SLOT_PEND;
          if (cur_bumped && cur_open) count_post_bump++;
        end else if (poke_waiting[i] && slot_state[i] == SLOT_FREE) begin
          slot_state[i] <= SLOT_WAIT;
        end else if (slot_state[i] == SLOT_WAIT && random_traffic && $urandom_range(15) == 0) begin
          slot_state[i] <= SLOT_PEND;
          if (cur_bumped && cur_open) count_post_bump++;
        end
      end
      if (s2_q) begin
        slot_state[s2_slot] <= ($urandom_range(3) != 0) ? SLOT_PEND : SLOT_WAIT;
      end
      s2_q <= s1_q;
      s2_slot <= s1_slot;
      s1_q <= 1'b0;
      if (!sd_lookup_hold && random_traffic && $urandom_range(2) == 0) begin
        int unsigned first;
        first = $urandom_range(NUM_SLOTS - 1);
        for (int k = 0; k < NUM_SLOTS; k++) begin
          int unsigned slot;
          slot = (first + k) % NUM_SLOTS;
          if (slot_state[slot] == SLOT_FREE && !poke_pending[slot] && !poke_waiting[slot]) begin
            s1_q <= 1'b1;
            s1_slot <= slot;
            slot_state[slot] <= SLOT_PIPE;
            break;
          end
        end
      end
      fill_q <= random_traffic && $urandom_range(5) == 0;

      // Page TLB stand-in, ready a few cycles after valid and done after the
      // latency of its mode
      ptlb_sd_inv_ready <= 1'b0;
      ptlb_sd_inv_done <= 1'b0;
      if (sd_ptlb_inv_valid && ptlb_sd_inv_ready) begin
        int unsigned latency;
        unique case (sd_ptlb_inv.mode)
          PTLB_INV_CLEAR: latency = CLEAR_LATENCY;
          PTLB_INV_PROBE:
          latency = int'(sd_ptlb_inv.cmd.last_page - sd_ptlb_inv.cmd.first_page) + 1 + PROBE_EXTRA;
          default: latency = SCAN_LATENCY;
        endcase
        ptlb_count_q <= latency - 1;
      end else if (sd_ptlb_inv_valid && !ptlb_arm_q) begin
        int unsigned wait_cycles;
        wait_cycles = prompt_acks ? 0 : $urandom_range(2);
        if (wait_cycles == 0) begin
          ptlb_sd_inv_ready <= 1'b1;
        end else begin
          ptlb_arm_q  <= 1'b1;
          ptlb_wait_q <= wait_cycles - 1;
        end
      end else if (ptlb_arm_q) begin
        if (ptlb_wait_q == 0) begin
          ptlb_sd_inv_ready <= 1'b1;
          ptlb_arm_q <= 1'b0;
        end else begin
          ptlb_wait_q <= ptlb_wait_q - 1;
        end
      end
      if (ptlb_count_q > 0) begin
        ptlb_count_q <= ptlb_count_q - 1;
        if (ptlb_count_q == 1) ptlb_sd_inv_done <= 1'b1;
      end

      // Range TLB stand-in: compare, apply, done
      rtlb_apply_q <= sd_rtlb_inv_valid;
      rtlb_sd_inv_done <= rtlb_apply_q;

      // L1 stand-ins
      if (l1_inv_valid) begin
        l1_count_q   <= l1_count_q + 1;
        itlb_acked_q <= itlb_acked_q || itlb_inv_ack;
        dtlb_acked_q <= dtlb_acked_q || dtlb_inv_ack;
      end else begin
        l1_count_q   <= 0;
        itlb_acked_q <= 1'b0;
        dtlb_acked_q <= 1'b0;
        itlb_delay_q <= prompt_acks ? 0 : $urandom_range(ACK_DELAY_MAX);
        dtlb_delay_q <= prompt_acks ? 0 : $urandom_range(ACK_DELAY_MAX);
      end

      // Context levels, and the context table, which changes only between commands
      if (random_sources) begin
        ctx.hgatp.vmid <= VMID_W'($urandom);
        if (!sd_lookup_hold && !cur_open && !fence_accept && !ring_accept && $urandom_range(7) == 0) begin
          table_q <= random_table();
          ptlb_sd_split_possible <= 1'($urandom);
        end
      end
    end
  end

  // Random stimulus
  function automatic logic [VMID_W-1:0] pick_vmid();
    return ($urandom_range(1) == 0) ? VMID_W'($urandom_range(3)) : VMID_W'($urandom);
  endfunction

  function automatic logic [ASID_W-1:0] pick_asid();
    return ($urandom_range(1) == 0) ? ASID_W'($urandom_range(3)) : ASID_W'($urandom);
  endfunction

  function automatic table_entry_t [NUM_CTX-1:0] random_table();
    table_entry_t [NUM_CTX-1:0] entries;
    for (int i = 0; i < NUM_CTX; i++) begin
      entries[i].valid = $urandom_range(3) != 0;
      entries[i].virt  = 1'($urandom);
      entries[i].asid  = pick_asid();
      entries[i].vmid  = pick_vmid();
    end
    return entries;
  endfunction

  function automatic logic [PN_W-1:0] random_page();
    unique case ($urandom_range(
        3
    ))
      0: return PN_W'($urandom_range(255));
      1: return (PN_W'(1) << TERA_PAGE_BITS) - PN_W'($urandom_range(20));
      2: return {$urandom, 6'($urandom)};
      default: return VA_TOP_PAGE - PN_W'($urandom_range(40));
    endcase
  endfunction

  function automatic fence_req_t random_fence();
    fence_req_t fence;
    logic [63:0] va;
    fence.kind = fence_kind_e'($urandom_range(2));
    va = {$urandom, $urandom};
    if ($urandom_range(1) == 0) va = {{17{va[47]}}, va[46:0]};
    fence.rs1_zero = $urandom_range(2) == 0;
    fence.rs1 = fence.rs1_zero ? '0 : va;
    fence.rs2_zero = $urandom_range(2) == 0;
    fence.rs2 = fence.rs2_zero ? '0 : pick_asid();
    return fence;
  endfunction

  function automatic cmd_t random_cmd();
    cmd_t cmd;
    int unsigned span;
    cmd = '0;
    cmd.op = cmd_op_e'($urandom_range(7, 1));
    cmd.stage_vs = 1'($urandom);
    cmd.asid_all = $urandom_range(3) == 0;
    cmd.vmid_all = $urandom_range(3) == 0;
    cmd.asid = pick_asid();
    cmd.vmid = pick_vmid();
    cmd.first_page = random_page();
    unique case ($urandom_range(
        4
    ))
      0: span = 0;
      1: span = 15;
      2: span = 16;
      3: span = $urandom_range(14);
      default: span = $urandom;
    endcase
    cmd.last_page = (GPA_TOP_PAGE - cmd.first_page < PN_W'(span)) ? GPA_TOP_PAGE :
        cmd.first_page + PN_W'(span);
    return cmd;
  endfunction

  // Directed helpers. Stimulus changes at the falling edge, so that exactly
  // one rising edge sees a poke.
  task automatic wait_quiet();
    while (cur_open || fence_valid || ring_sd_cmd_valid || fence_queue.size() > 0 ||
           ring_queue.size() > 0) begin
      @(negedge clk);
    end
    @(negedge clk);
  endtask

  task automatic run_fence(input fence_req_t fence);
    @(negedge clk);
    fence_queue.push_back(fence);
    wait_quiet();
  endtask

  task automatic run_ring(input cmd_t cmd);
    @(negedge clk);
    ring_queue.push_back(cmd);
    wait_quiet();
  endtask

  function automatic fence_req_t make_fence(input fence_kind_e kind, input logic rs1_zero,
                                            input logic [63:0] rs1, input logic rs2_zero,
                                            input logic [15:0] rs2);
    fence_req_t fence;
    fence.kind = kind;
    fence.rs1_zero = rs1_zero;
    fence.rs1 = rs1_zero ? '0 : rs1;
    fence.rs2_zero = rs2_zero;
    fence.rs2 = rs2_zero ? '0 : rs2;
    return fence;
  endfunction

  function automatic cmd_t make_cmd(input cmd_op_e op, input logic stage_vs,
                                    input logic [PN_W-1:0] first_page, input int unsigned pages);
    cmd_t cmd;
    cmd = '0;
    cmd.op = op;
    cmd.stage_vs = stage_vs;
    cmd.asid = 16'h002a;
    cmd.vmid = 14'd3;
    cmd.first_page = first_page;
    cmd.last_page = first_page + PN_W'(pages - 1);
    return cmd;
  endfunction

  task automatic set_split(input logic split);
    @(negedge clk);
    ptlb_sd_split_possible = split;
  endtask

  task automatic wait_bump();
    while (!(cur_open && cur_bumped)) @(negedge clk);
  endtask

  // Main sequence
  int unsigned seed;

  initial begin
    int unsigned mode_before[3];
    int unsigned cycles_probe;
    int unsigned cycles_scan;
    int unsigned cycles_clear;
    fence_req_t fence;
    logic [63:0] va;
    logic [63:0] gpa;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_shootdown: seed %0d", seed);

    cur_open = 1'b0;
    cur_bumped = 1'b0;
    pre_bump_left = '0;
    last_known = 1'b0;
    waiting_at_done = 1'b0;
    count_done = 0;
    count_fence_done = 0;
    count_ring_done = 0;
    count_mode = '{0, 0, 0};
    count_op = '{0, 0, 0, 0, 0, 0, 0, 0};
    count_alternate = 0;
    count_back_to_back = 0;
    count_drain_delay = 0;
    count_post_bump = 0;
    count_reset_in_cmd = 0;
    count_acks_together = 0;
    count_vvma_ctx = 0;
    cycle_count = 0;
    check_count = 0;

    rst_n = 1'b0;
    ctx = '0;
    ctx.hgatp.vmid = 14'd7;
    fence_valid = 1'b0;
    fence_req = '0;
    ring_sd_cmd_valid = 1'b0;
    ring_sd_cmd = '0;
    ptlb_sd_split_possible = 1'b0;
    table_q = random_table();
    random_sources = 1'b0;
    random_traffic = 1'b0;
    random_resets = 1'b0;
    prompt_acks = 1'b1;
    resp_stall = '0;
    poke_pending = '0;
    poke_waiting = '0;
    for (int i = 0; i < NUM_SLOTS; i++) begin
      slot_state[i] = SLOT_FREE;
      slot_stall[i] = 0;
    end
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    // Start to done with prompt L1 acknowledges and an idle front end
    run_fence(make_fence(FENCE_SFENCE_VMA, 1'b0, 64'h0000_1234_5678_9000, 1'b1, '0));
    check(cur_mode == PTLB_INV_PROBE, "one-page SFENCE.VMA probes");
    cycles_probe = last_cycles;
    run_fence(make_fence(FENCE_SFENCE_VMA, 1'b1, '0, 1'b0, 16'h0042));
    check(cur_mode == PTLB_INV_SCAN, "SFENCE.VMA with rs1 x0 scans");
    cycles_scan = last_cycles;
    run_ring(make_cmd(OP_INV_ALL, 1'b0, '0, 1));
    check(cur_mode == PTLB_INV_CLEAR, "INV_ALL clears");
    cycles_clear = last_cycles;
    $display("SHOOTDOWN cycles probe=%0d scan=%0d clear=%0d", cycles_probe, cycles_scan,
             cycles_clear);
    check(
        cycles_probe <= SD_CYCLE_BOUND && cycles_scan <= SD_CYCLE_BOUND &&
              cycles_clear <= SD_CYCLE_BOUND,
        "measured cycles within the bound");

    // Every fence kind with every rs1 and rs2 combination
    prompt_acks = 1'b0;
    for (int kind = 0; kind < 3; kind++) begin
      for (int combo = 0; combo < 4; combo++) begin
        va = {{17{1'b1}}, 47'h5a5a_1234_5000} + 64'(combo) * 64'h1000;
        gpa = 64'h0003_f123_4567_8000 + 64'(combo) * 64'h1000;
        fence = make_fence(
            fence_kind_e'(kind),
            combo[0],
            (kind == 2) ? gpa >> 2 : va,
            combo[1],
            16'h1c00 + 16'(combo)
        );
        run_fence(fence);
        check(same_cmd(expect_fence(fence, ctx.hgatp.vmid), dut.cmd_q, 1'b0), $sformatf(
              "fence kind %0d combination %0d", kind, combo));
      end
    end

    // The reserved fence kind is applied as INV_ALL
    run_fence(make_fence(fence_kind_e'(3), 1'b0, 64'h1000, 1'b0, 16'h0007));
    check(dut.cmd_q.op == OP_INV_ALL, "reserved fence kind applied as INV_ALL");

    // HFENCE.GVMA takes the GPA page from rs1 bits 47:10
    run_fence(make_fence(FENCE_HFENCE_GVMA, 1'b0, 64'h0003_ffff_ffff_f000 >> 2, 1'b0, 16'h0005));
    check(
        dut.cmd_q.op == OP_INV_GPA && dut.cmd_q.first_page == 38'h3f_ffff_ffff &&
              dut.cmd_q.last_page == 38'h3f_ffff_ffff && dut.cmd_q.vmid == 14'd5,
        "HFENCE.GVMA page is GPA bits 49:12");

    // HFENCE.VVMA takes the VMID on ctx in its accept cycle. A ring command
    // keeps the engine busy while the VMID changes every cycle.
    for (int round = 0; round < 4; round++) begin
      @(negedge clk);
      ring_queue.push_back(make_cmd(OP_INV_ASID, 1'b0, '0, 1));
      fence_queue.push_back(make_fence(
                            FENCE_HFENCE_VVMA, 1'b0, 64'h0000_7fff_0000_1000, 1'b0, 16'h0077));
      while (fence_queue.size() > 0 || fence_valid) begin
        @(negedge clk);
        ctx.hgatp.vmid = VMID_W'($urandom);
      end
      wait_quiet();
    end

    // Probe, scan or clear for every kind, with the split flag off and on
    for (int split = 0; split < 2; split++) begin
      set_split(1'(split));
      run_ring(make_cmd(OP_INV_RANGE, 1'b0, 38'h12345, 1));
      check(cur_mode == PTLB_INV_PROBE, "S one page probes");
      run_ring(make_cmd(OP_INV_RANGE, 1'b0, 38'h12345, 16));
      check(cur_mode == PTLB_INV_PROBE, "S sixteen pages probe");
      run_ring(make_cmd(OP_INV_RANGE, 1'b0, 38'h12345, 17));
      check(cur_mode == PTLB_INV_SCAN, "S seventeen pages scan");
      run_ring(make_cmd(OP_INV_RANGE, 1'b1, 38'h12345, 1));
      check(cur_mode == ((split != 0) ? PTLB_INV_SCAN : PTLB_INV_PROBE), "VS one page");
      run_ring(make_cmd(OP_INV_RANGE, 1'b1, 38'h12345, 16));
      check(cur_mode == ((split != 0) ? PTLB_INV_SCAN : PTLB_INV_PROBE), "VS sixteen pages");
      run_ring(make_cmd(OP_INV_ASID, 1'b0, '0, 1));
      check(cur_mode == PTLB_INV_SCAN, "INV_ASID scans");
      run_ring(make_cmd(OP_INV_GPA, 1'b0, 38'h4000, 1));
      check(cur_mode == PTLB_INV_SCAN, "INV_GPA of one page scans");
      run_ring(make_cmd(OP_INV_VMID, 1'b0, '0, 1));
      check(cur_mode == PTLB_INV_SCAN, "INV_VMID scans");
      run_ring(make_cmd(OP_INV_ALL, 1'b1, '0, 1));
      check(cur_mode == PTLB_INV_CLEAR, "INV_ALL clears");
      run_ring(make_cmd(cmd_op_e'(6), 1'b0, 38'h10, 1));
      check(cur_mode == PTLB_INV_CLEAR && dut.cmd_q.op == OP_INV_ALL,
            "opcode 6 applied as INV_ALL");
      run_ring(make_cmd(cmd_op_e'(7), 1'b0, 38'h10, 1));
      check(cur_mode == PTLB_INV_CLEAR && dut.cmd_q.op == OP_INV_ALL,
            "opcode 7 applied as INV_ALL");
    end
    set_split(1'b0);

    // The L1 span widens to 512 GiB boundaries for INV_RANGE and INV_ASID only
    run_ring(make_cmd(OP_INV_RANGE, 1'b0, (38'd1 << 27) - 38'd3, 6));
    check(dut.l1_inv.first_page == 38'd0 && dut.l1_inv.last_page == (38'd1 << 28) - 38'd1,
          "INV_RANGE across a 512 GiB boundary widens to both neighbours");
    run_ring(make_cmd(OP_INV_GPA, 1'b0, (38'd1 << 27) - 38'd3, 6));
    check(dut.l1_inv.first_page == (38'd1 << 27) - 38'd3, "INV_GPA is not widened");

    // A response waiting before the bump holds back the L1 invalidate
    @(negedge clk);
    resp_stall[3]   = 1'b1;
    poke_pending[3] = 1'b1;
    @(negedge clk);
    poke_pending[3] = 1'b0;
    fence_queue.push_back(make_fence(FENCE_SFENCE_VMA, 1'b0, 64'h4000, 1'b0, 16'h0001));
    wait_bump();
    repeat (24) begin
      @(negedge clk);
      check(!l1_inv_valid && lookup_sd_resp_pending[3], "L1 invalidate waits for slot 3");
    end
    resp_stall[3] = 1'b0;
    wait_quiet();
    check(!lookup_sd_resp_pending[3], "slot 3 accepted before done");

    // A response produced after the bump does not. Slot 3 holds the L1
    // invalidate back until slot 5 has become pending, so that only the
    // snapshot at the bump keeps slot 5 out of the wait.
    @(negedge clk);
    resp_stall[3]   = 1'b1;
    resp_stall[5]   = 1'b1;
    poke_pending[3] = 1'b1;
    poke_waiting[5] = 1'b1;
    @(negedge clk);
    poke_pending[3] = 1'b0;
    poke_waiting[5] = 1'b0;
    fence_queue.push_back(make_fence(FENCE_SFENCE_VMA, 1'b0, 64'h5000, 1'b0, 16'h0001));
    wait_bump();
    @(negedge clk);
    poke_pending[5] = 1'b1;
    @(negedge clk);
    poke_pending[5] = 1'b0;
    repeat (4) @(negedge clk);
    check(!l1_inv_valid && lookup_sd_resp_pending[5], "slot 5 pending after the bump");
    resp_stall[3] = 1'b0;
    wait_quiet();
    check(lookup_sd_resp_pending[5], "done while a post-bump response still waits");
    check(count_post_bump > 0, "post-bump response counted");
    resp_stall[5] = 1'b0;
    repeat (RESP_STALL_MAX + 4) @(negedge clk);

    // Fence and ring commands alternate, back to back
    for (int i = 0; i < 6; i++) begin
      fence_queue.push_back(make_fence(FENCE_SFENCE_VMA, 1'b0, 64'(i) << 12, 1'b1, '0));
      ring_queue.push_back(make_cmd(OP_INV_RANGE, 1'b1, 38'(i), 2));
    end
    wait_quiet();
    check(count_alternate >= 10 && count_back_to_back >= 10, "alternating back-to-back commands");

    // Reset in the middle of a scan and of step 1 gives no done pulse
    @(negedge clk);
    fence_queue.push_back(make_fence(FENCE_HFENCE_GVMA, 1'b1, '0, 1'b1, '0));
    wait_bump();
    repeat (40) @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (SCAN_LATENCY + 40) @(negedge clk);
    fence_queue.push_back(make_fence(FENCE_SFENCE_VMA, 1'b1, '0, 1'b1, '0));
    while (!cur_open) @(negedge clk);
    rst_n = 1'b0;
    @(negedge clk);
    rst_n = 1'b1;
    repeat (SCAN_LATENCY + 40) @(negedge clk);
    check(count_reset_in_cmd == 2, $sformatf(
          "two commands cut by reset, saw %0d", count_reset_in_cmd));
    run_fence(make_fence(FENCE_SFENCE_VMA, 1'b0, 64'h7000, 1'b1, '0));

    // Recovery from an unused state encoding: the engine must return to idle
    // without starting a command of its own. The encoding is forced for one
    // clock edge and then left for the engine to leave on its own.
    wait_quiet();
    force dut.state_q = type(dut.state_q)'(3'd5);
    @(negedge clk);
    release dut.state_q;
    repeat (8) begin
      @(negedge clk);
      check(!sd_lookup_hold && !sd_walker_bump && !l1_inv_valid && !sd_ptlb_inv_valid,
            "no command started after an unused state encoding");
    end
    run_fence(make_fence(FENCE_SFENCE_VMA, 1'b0, 64'h8000, 1'b1, '0));

    // Random phase
    mode_before = count_mode;
    random_sources = 1'b1;
    random_traffic = 1'b1;
    for (int unsigned c = 0; c < RANDOM_CYCLES; c++) begin
      @(negedge clk);
      if ($urandom_range(6000) == 0) begin
        rst_n = 1'b0;
        repeat ($urandom_range(3, 1)) @(negedge clk);
        rst_n = 1'b1;
      end
    end
    random_sources = 1'b0;
    wait_quiet();
    random_traffic = 1'b0;
    repeat (RESP_STALL_MAX + 4) @(negedge clk);

    check(
        count_mode[PTLB_INV_PROBE] - mode_before[PTLB_INV_PROBE] > 20 &&
              count_mode[PTLB_INV_SCAN] - mode_before[PTLB_INV_SCAN] > 20 &&
              count_mode[PTLB_INV_CLEAR] - mode_before[PTLB_INV_CLEAR] > 20,
        "random commands reached every page TLB mode");
    for (int op = 1; op < 8; op++) begin
      check(count_op[op] > 5, $sformatf("commands of opcode %0d reached", op));
    end
    check(count_drain_delay > 20, "L1 invalidates delayed by the response drain");
    check(count_post_bump > 20, "responses produced after the bump");
    check(count_acks_together > 5, "acknowledges in the same cycle");
    check(count_vvma_ctx >= 4, "HFENCE.VVMA with a VMID that changed at accept");
    check(count_fence_done > 50 && count_ring_done > 50, "both sources completed");

    $display("tb_shootdown: %0d commands, %0d checks in %0d cycles", count_done, check_count,
             cycle_count);
    $display("TEST PASSED");
    $finish;
  end

endmodule
