// Cycle-by-cycle replays of the pipeline model's cases (included in tb_top)
//
// Each replay drives the ports at the cycles of its case in dv/tests/cases/.
// The walk caches are warmed first, so the walk reads only its leaf, and the
// case's cycle of that read ("issue AR", cycle 5) is placed on the cycle the
// RTL issues it, measured once per test. Earlier requests keep their own
// cycles. The RTL pipeline is deeper than the model's, so the internal event
// of a case (a bump meeting a queued fill, a join, a mark) is reached by
// sweeping one stimulus over a window, and the monitor below counts the
// iterations in which the coincidence really happened. A replay fails if none
// did.

  typedef enum int {
    REPLAY_BUMP_VS_FILL,
    REPLAY_JOIN_ANSWERING_WALK,
    REPLAY_MARK_VS_ANSWER,
    REPLAY_PRE_BUMP_RESPONSE
  } replay_case_e;

  localparam int unsigned REPLAY_ASID = 16'h52;
  localparam int unsigned REPLAY_READY_CAP = 48;
  localparam int unsigned REPLAY_SLOW_READ = 8;

  replay_case_e    replay_case;
  bit              replay_active = 0;
  int unsigned     replay_iteration = 0;
  longint unsigned replay_vpn;
  logic [PN_W-1:0] replay_page;
  logic [VA_PAGE_W-1:0] replay_va_page;
  longint unsigned replay_leaf;
  longint unsigned replay_t0;
  int              replay_ar_delay;
  longint          replay_ar_at;
  bit              replay_leaf_back;
  longint          replay_leaf_at;
  longint          replay_bump_at;
  longint          replay_inv_at;
  longint          replay_done_at;
  longint          replay_ack_at;
  int unsigned     replay_leaf_reads_at_bump;
  int unsigned     replay_leaf_reads_at_hit;
  int unsigned     replay_responses;
  int unsigned     replay_old_responses;
  longint          replay_old_at;
  bit              replay_hit;
  longint          replay_hit_at;
  int              replay_waiting_tag;
  int unsigned     replay_hits;
  longint unsigned replay_others[$];

  // Cycle k of the case, with cycle 1 the one in which the first request is
  // presented and cycle 5 the leaf read
  task automatic replay_at(int k);
    longint target;
    target = longint'(replay_t0) + (k <= 3 ? longint'(k) : longint'(replay_ar_delay + k - 5));
    while (longint'(cycle) < target) @(negedge clk);
  endtask

  function automatic bit replay_walk_is_page(int walk);
    return u_dut.u_page_walker.walk_key_q[walk].page == replay_page;
  endfunction

  // Monitor
  always @(posedge clk) begin
    int tag;
    int reads;
    int walk;
    bit fresh;
    l1_resp_t expected;

    if (replay_active && rst_n) begin

      // Leaf read, command steps
      if (axi_arvalid === 1'b1 && axi_arready === 1'b1 && longint'(axi_araddr) == replay_leaf &&
          replay_ar_at < 0) begin
        replay_ar_at = longint'(cycle);
      end
      if (axi_rvalid === 1'b1 && axi_rready === 1'b1 &&
          u_axi.owed_address[int'(axi_rid)] == replay_leaf && !replay_leaf_back) begin
        replay_leaf_back = 1;
        replay_leaf_at = longint'(cycle);
      end
      if (u_dut.u_shootdown.sd_walker_bump === 1'b1 && replay_bump_at < 0) begin
        replay_bump_at = longint'(cycle);
        replay_leaf_reads_at_bump = u_axi.reads_of(replay_leaf);
      end
      if (l1_inv_valid === 1'b1 && replay_inv_at < 0) replay_inv_at = longint'(cycle);
      if (itlb_inv_ack === 1'b1 || dtlb_inv_ack === 1'b1) replay_ack_at = longint'(cycle);
      if (fence_done === 1'b1) replay_done_at = longint'(cycle);

      // Responses for the page, against the model's translation of memory as it is now
      if (itlb_resp_valid === 1'b1 && itlb_resp_ready === 1'b1 &&
          u_itlb.sent[int'(itlb_resp.tag)].va_page == replay_va_page) begin
        tag = int'(itlb_resp.tag);
        expected = model_expect(u_itlb.accept_context[tag], u_itlb.sent[tag], reads);
        fresh = itlb_resp === expected;
        replay_responses++;
        if (!fresh) begin
          replay_old_responses++;
          replay_old_at = longint'(cycle);
        end
        if (!fresh && replay_inv_at >= 0) begin
          fail($sformatf("replay %s: response with the old PTE in cycle %0d, after the L1 invalidate was raised in cycle %0d",
                         replay_case.name(), cycle - replay_t0, replay_inv_at - longint'(replay_t0)));
        end
      end

      // Page-TLB or range fills after the bump come only from a walk that read the leaf again
      if (replay_bump_at >= 0 && longint'(cycle) > replay_bump_at &&
          u_axi.reads_of(replay_leaf) == replay_leaf_reads_at_bump) begin
        if (u_dut.walker_ptlb_fill_valid === 1'b1 && u_dut.ptlb_walker_fill_ready === 1'b1 &&
            u_dut.walker_ptlb_fill.page == replay_page) begin
          fail($sformatf("replay %s: page-TLB fill of the page in cycle %0d from a walk started before the bump",
                         replay_case.name(), cycle - replay_t0));
        end
        if (u_dut.rwalk_rtlb_fill_valid === 1'b1 && u_dut.rtlb_rwalk_fill_ready === 1'b1) begin
          fail($sformatf("replay %s: range fill in cycle %0d before any walk of the page started after the bump",
                         replay_case.name(), cycle - replay_t0));
        end
      end

      // The coincidence of each case
      walk = int'(u_dut.u_page_walker.event_walk);
      unique case (replay_case)
        REPLAY_BUMP_VS_FILL: begin
          // The fill of the walk is queued and current when the bump comes
          if (u_dut.u_shootdown.sd_walker_bump === 1'b1 &&
              u_dut.u_page_walker.u_fill_queue.entry_valid_q === 1'b1 &&
              u_dut.u_page_walker.u_fill_queue.entry_stale === 1'b0 &&
              u_dut.u_page_walker.u_fill_queue.entry_q.page == replay_page) begin
            if (!replay_hit) replay_hits++;
            replay_hit = 1;
            replay_hit_at = longint'(cycle);
            if (u_dut.walker_ptlb_fill_valid !== 1'b0) begin
              fail("replay bump_vs_fill: the fill is offered in the bump cycle");
            end
          end
        end
        REPLAY_JOIN_ANSWERING_WALK: begin
          // A miss for the page reaches the walker in the cycle the walk answers
          if (u_dut.u_page_walker.walker_lookup_ans_valid === 1'b1 && replay_walk_is_page(walk) &&
              u_dut.lookup_walker_req_valid === 1'b1 &&
              u_dut.lookup_walker_req.page == replay_page &&
              !u_dut.u_page_walker.walk_slots_q[walk][u_dut.lookup_walker_req.slot]) begin
            if (!replay_hit) replay_hits++;
            replay_hit = 1;
            replay_hit_at = longint'(cycle);
            replay_leaf_reads_at_hit = u_axi.reads_of(replay_leaf);
          end
        end
        REPLAY_MARK_VS_ANSWER: begin
          // The mark comes in the cycle the walk would answer
          if (u_dut.u_shootdown.sd_walker_bump === 1'b1 &&
              u_dut.u_page_walker.event_valid === 1'b1 &&
              u_dut.u_page_walker.event_start === 1'b0 &&
              u_dut.u_page_walker.step_issue === 1'b0 && replay_walk_is_page(walk) &&
              u_dut.u_page_walker.walk_mark_q[walk] === 1'b0 &&
              u_dut.u_page_walker.walk_covered[walk] === 1'b1) begin
            if (!replay_hit) replay_hits++;
            replay_hit = 1;
            replay_hit_at = longint'(cycle);
            replay_leaf_reads_at_hit = u_axi.reads_of(replay_leaf);
            if (u_dut.u_page_walker.walker_lookup_ans_valid !== 1'b0) begin
              fail("replay mark_vs_answer: the walk answers in the cycle of its mark");
            end
          end
        end
        REPLAY_PRE_BUMP_RESPONSE: begin
          // A response for the page waits on the port in the bump cycle
          if (u_dut.u_shootdown.sd_walker_bump === 1'b1 && itlb_resp_valid === 1'b1 &&
              itlb_resp_ready !== 1'b1 &&
              u_itlb.sent[int'(itlb_resp.tag)].va_page == replay_va_page) begin
            replay_waiting_tag = int'(itlb_resp.tag);
            replay_hit_at = longint'(cycle);
          end
        end
        default: ;
      endcase
    end
  end

  // One iteration: fresh page with an old leaf, its upper levels in the walk
  // caches, quiet ports and reads of a fixed latency
  task automatic replay_begin(replay_case_e which, int unsigned latency = 1);
    longint unsigned neighbour;
    l1_req_t request;
    wait_idle();
    wait_commands();
    replay_case = which;
    replay_vpn = vpn_of(110 + replay_iteration / 256, 2 * (replay_iteration % 256), 40, 2);
    neighbour = vpn_of(110 + replay_iteration / 256, 2 * (replay_iteration % 256), 40, 3);
    replay_iteration++;
    replay_page = PN_W'(replay_vpn[VPN_W-1:0]);
    request = make_req(replay_vpn, ACCESS_LOAD, PRIV_S);
    replay_va_page = request.va_page;
    write_pte(root_a, replay_vpn, 0, leaf_pte(random_ppn(0), VS_FLAGS_ALL));
    write_pte(root_a, neighbour, 0, leaf_pte(random_ppn(0), VS_FLAGS_ALL));
    replay_leaf = pte_address(root_a, replay_vpn, 0);
    u_itlb.ready_stall_max = REPLAY_READY_CAP;
    set_traffic_knobs(100, 100, 100, 100, latency, latency);
    u_cmd.ack_delay_max = 2;
    u_axi.data_at_ar = 0;
    push(1, make_req(neighbour, ACCESS_LOAD, PRIV_S));
    wait_idle();
    repeat (4) @(negedge clk);
    replay_ar_at = -1;
    replay_leaf_back = 0;
    replay_leaf_at = -1;
    replay_bump_at = -1;
    replay_inv_at = -1;
    replay_done_at = -1;
    replay_ack_at = -1;
    replay_responses = 0;
    replay_old_responses = 0;
    replay_old_at = -1;
    replay_hit = 0;
    replay_hit_at = -1;
    replay_waiting_tag = -1;
    @(negedge clk);
    replay_t0 = cycle;
    replay_active = 1;
  endtask

  // Software changes the leaf once the walk has read the old one
  task automatic replay_write_after_leaf();
    for (int waited = 0; !replay_leaf_back && waited < 400; waited++) @(negedge clk);
    if (!replay_leaf_back) fail($sformatf("replay %s: the leaf was never read", replay_case.name()));
    move_s_leaf(root_a, REPLAY_ASID, replay_vpn, 0, VS_FLAGS_ALL);
  endtask

  // Drain, then one more request, which the monitor requires to be new
  task automatic replay_end(int unsigned responses);
    wait_idle();
    wait_commands();
    if (replay_responses != responses) begin
      fail($sformatf("replay %s iteration %0d: %0d responses for the page, expected %0d",
                     replay_case.name(), replay_iteration, replay_responses, responses));
    end
    if (replay_inv_at < 0) begin
      fail($sformatf("replay %s: no L1 invalidate for the command", replay_case.name()));
    end
    push(0, make_req(replay_vpn, ACCESS_LOAD, PRIV_S));
    wait_idle();
    replay_active = 0;
    u_itlb.ready_percent = 100;
  endtask

  function automatic void replay_log(string detail);
    $display("replay %s iteration %0d: leaf back %0d, bump %0d, L1 invalidate %0d, done %0d, %0d responses (%0d old)%s%s",
             replay_case.name(), replay_iteration, replay_leaf_at - longint'(replay_t0),
             replay_bump_at - longint'(replay_t0), replay_inv_at - longint'(replay_t0),
             replay_done_at - longint'(replay_t0), replay_responses, replay_old_responses,
             replay_hit ? $sformatf(", coincidence in cycle %0d", replay_hit_at - longint'(replay_t0)) : "",
             detail);
  endfunction

  // Context, other pages, and the cycle of the leaf read of a lone request
  task automatic replay_setup(int unsigned latency = 1);
    int unsigned reads_before;
    root_a = new_table();
    set_context(s_context(REPLAY_ASID, root_a));
    replay_hits = 0;
    replay_others.delete();
    for (int i = 0; i < 8; i++) begin
      replay_others.push_back(vpn_of(90, i, 11, 11));
      write_pte(root_a, replay_others[i], 0, leaf_pte(random_ppn(0), VS_FLAGS_ALL));
    end
    replay_ar_delay = 4;
    replay_begin(REPLAY_BUMP_VS_FILL, latency);
    reads_before = u_axi.reads;
    replay_at(1);
    push(0, make_req(replay_vpn, ACCESS_LOAD, PRIV_S));
    wait_idle();
    replay_active = 0;
    if (replay_ar_at < 0) fail("replay: calibration request read no leaf");
    replay_ar_delay = int'(replay_ar_at - longint'(replay_t0));
    if (replay_ar_delay < 5) begin
      fail($sformatf("replay: leaf read in cycle %0d, too early for the case's cycles", replay_ar_delay));
    end
    if (u_axi.reads - reads_before != 1) begin
      fail($sformatf("replay: %0d reads for a walk whose upper levels are cached",
                     u_axi.reads - reads_before));
    end
    $display("replay: a lone walk reads its leaf in cycle %0d", replay_ar_delay);
  endtask

  task automatic replay_check_hits(string name);
    $display("replay %s: coincidence in %0d iterations", name, replay_hits);
    if (replay_hits == 0) fail($sformatf("replay %s: the coincidence of the case never happened", name));
  endtask

  // Fill queued by a walk started before the bump meets the bump cycle. The
  // command and the second request are swept together.
  task automatic test_replay_bump_vs_fill();
    replay_setup();
    for (int offset = 0; offset <= 16; offset++) begin
      replay_begin(REPLAY_BUMP_VS_FILL);
      fork
        begin
          replay_at(1);
          push(0, make_req(replay_vpn, ACCESS_LOAD, PRIV_S));
          replay_at(4);
          move_s_leaf(root_a, REPLAY_ASID, replay_vpn, 0, VS_FLAGS_ALL);
          replay_at(4 + offset);
          push(0, make_req(replay_vpn, ACCESS_LOAD, PRIV_S));
          u_cmd.fence(FENCE_SFENCE_VMA, va_of(replay_vpn), 0, REPLAY_ASID, 0, 0);
        end
      join
      replay_end(2);
      replay_log($sformatf(", command offset %0d", offset));
    end
    replay_check_hits("bump_vs_fill");
  endtask

  // A miss meets the walk of its page in the cycle that walk answers. The
  // second request, with the command, is swept.
  task automatic test_replay_join_answering_walk();
    replay_setup();
    for (int offset = 0; offset <= 18; offset++) begin
      replay_begin(REPLAY_JOIN_ANSWERING_WALK);
      fork
        begin
          replay_at(1);
          push(0, make_req(replay_vpn, ACCESS_LOAD, PRIV_S));
          replay_at(4);
          move_s_leaf(root_a, REPLAY_ASID, replay_vpn, 0, VS_FLAGS_ALL);
          replay_at(4 + offset);
          push(0, make_req(replay_vpn, ACCESS_LOAD, PRIV_S));
          u_cmd.fence(FENCE_SFENCE_VMA, va_of(replay_vpn), 0, REPLAY_ASID, 0, 0);
        end
      join
      replay_end(2);
      if (replay_hit && u_axi.reads_of(replay_leaf) <= replay_leaf_reads_at_hit) begin
        fail("replay join_answering_walk: the second miss started no walk of its own");
      end
      replay_log($sformatf(", request offset %0d", offset));
    end
    replay_check_hits("join_answering_walk");
  endtask

  // The walk's answer is due in the bump cycle. In the model other walks hold
  // the step datapath until then. Here the answer is the leaf's return, so the
  // read takes eight cycles and its data is memory as it was when its address
  // was accepted, which is still the old PTE. Two other walks run alongside.
  // The L1 takes no response until the L1 invalidate is up. The command is
  // swept.
  task automatic test_replay_mark_vs_answer();
    replay_setup(REPLAY_SLOW_READ);
    for (int offset = 0; offset <= 16; offset++) begin
      replay_begin(REPLAY_MARK_VS_ANSWER, REPLAY_SLOW_READ);
      u_axi.data_at_ar = 1;
      u_itlb.ready_percent = 0;
      fork
        begin
          replay_at(1);
          push(0, make_req(replay_vpn, ACCESS_LOAD, PRIV_S));
          replay_at(2);
          push(1, make_req(replay_others[offset % 8], ACCESS_LOAD, PRIV_S));
          replay_at(3);
          push(1, make_req(replay_others[(offset + 3) % 8], ACCESS_LOAD, PRIV_S));
          replay_at(5);
          push(0, make_req(replay_vpn, ACCESS_LOAD, PRIV_S));
          replay_at(6);
          move_s_leaf(root_a, REPLAY_ASID, replay_vpn, 0, VS_FLAGS_ALL);
          replay_at(7 + offset);
          u_cmd.fence(FENCE_SFENCE_VMA, va_of(replay_vpn), 0, REPLAY_ASID, 0, 0);
        end
        begin
          // Port ready from the cycle after the L1 invalidate, or after a cap
          for (int waited = 0; replay_inv_at < 0 && waited < REPLAY_READY_CAP; waited++) begin
            @(negedge clk);
          end
          @(negedge clk);
          u_itlb.ready_percent = 100;
        end
      join
      replay_end(2);
      if (replay_hit) begin
        if (u_axi.reads_of(replay_leaf) <= replay_leaf_reads_at_hit) begin
          fail("replay mark_vs_answer: the marked walk did not read the leaf again");
        end
        if (replay_old_responses != 0) begin
          fail("replay mark_vs_answer: a tag was answered with the old PTE");
        end
      end
      replay_log($sformatf(", command offset %0d", offset));
    end
    replay_check_hits("mark_vs_answer");
  endtask

  // An old response waits on the port in the bump cycle. The command and the
  // cycle the L1 becomes ready are swept.
  task automatic test_replay_pre_bump_response();
    replay_setup();
    for (int offset = 0; offset < 16; offset++) begin
      int command_at;
      int ready_after;
      command_at = 8 + offset / 4;
      ready_after = 4 + 4 * (offset % 4);
      replay_begin(REPLAY_PRE_BUMP_RESPONSE);
      u_itlb.ready_percent = 0;
      fork
        begin
          replay_at(1);
          push(0, make_req(replay_vpn, ACCESS_LOAD, PRIV_S));
          replay_at(6);
          push(0, make_req(replay_vpn, ACCESS_LOAD, PRIV_S));
          replay_write_after_leaf();
          replay_at(command_at);
          u_cmd.fence(FENCE_SFENCE_VMA, va_of(replay_vpn), 0, REPLAY_ASID, 0, 0);
        end
        begin
          replay_at(command_at + ready_after);
          u_itlb.ready_percent = 100;
        end
      join
      replay_end(2);

      // The waiting response was old: it is the case
      if (replay_waiting_tag >= 0 && replay_old_at >= 0 && replay_old_at > replay_hit_at) begin
        replay_hit = 1;
        replay_hits++;
        if (replay_inv_at >= 0 && replay_inv_at <= replay_old_at) begin
          fail($sformatf("replay pre_bump_response: L1 invalidate in cycle %0d, old response accepted in cycle %0d",
                         replay_inv_at - longint'(replay_t0), replay_old_at - longint'(replay_t0)));
        end
      end
      if (replay_done_at >= 0 && replay_done_at <= replay_ack_at) begin
        fail("replay pre_bump_response: the command completed before the last L1 acknowledge");
      end
      replay_log($sformatf(", command in cycle %0d, L1 ready %0d cycles later", command_at,
                           ready_after));
    end
    replay_check_hits("pre_bump_response");
  endtask
