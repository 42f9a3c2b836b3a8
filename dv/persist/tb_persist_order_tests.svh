// Persist testbench: ID order, trackers, watchdog chains and unexpected B tests

  // Port monitors
  int unsigned     ids_issued[16];
  int unsigned     b_meets_answer;
  int unsigned     b_meets_slverr;
  int unsigned     peak_outstanding;
  longint unsigned last_apb_cycle;
  longint unsigned irq_rise[$];
  longint unsigned model_expiry[$];
  longint unsigned model_expiries_seen;
  bit              irq_seen;
  bit              follow_mem_b;

  // Sampled before the edge's updates, like the handshake monitor
  always @(posedge clk) begin
    if (active) begin
      if (mem_awvalid && mem_awready) ids_issued[mem_aw.id]++;
      if (mem_bvalid && mem_bready && l2_bvalid && l2_bready && mem_b.id == l2_b.id) begin
        b_meets_answer++;
        if (l2_b.resp == RESP_SLVERR && mem_b.resp == RESP_OKAY) b_meets_slverr++;
      end
      if (u_mem.pending() > peak_outstanding) peak_outstanding = u_mem.pending();
      if (psel && penable && pready) last_apb_cycle = cycle;
      if (irq && !irq_seen) irq_rise.push_back(cycle);
      irq_seen = irq;
    end else begin
      irq_seen = 0;
    end
  end

  // The model has taken the cycle by the falling edge
  always @(negedge clk) begin
    if (cptp_model_stat(STAT_EXPIRIES) > model_expiries_seen) begin
      model_expiries_seen = cptp_model_stat(STAT_EXPIRIES);
      model_expiry.push_back(cycle - 1);
    end else if (cptp_model_stat(STAT_EXPIRIES) < model_expiries_seen) begin
      model_expiries_seen = cptp_model_stat(STAT_EXPIRIES);
    end
  end

  // Upstream B taken when a downstream B of its ID is offered, else now and
  // then, so that the two meet often. Applied after the drivers of the edge.
  always @(negedge clk) begin
    #1;
    if (follow_mem_b && rst_n) begin
      l2_bready = (l2_bvalid && mem_bvalid && mem_b.id == l2_b.id) || chance(25);
    end
  end

  function automatic void clear_monitors();
    foreach (ids_issued[i]) ids_issued[i] = 0;
    b_meets_answer = 0;
    b_meets_slverr = 0;
    peak_outstanding = 0;
    irq_rise.delete();
    model_expiry.delete();
  endfunction

  // Software for these tests: resumes a hold, and clears the log and every
  // IRQ_STATUS bit now and then outside hold too
  task automatic clearing_software(input int unsigned clear_percent);
    while (software_running) begin
      logic [31:0] value;
      repeat (rand_range(20, 80)) @(negedge clk);
      if (!software_running) break;
      software_busy = 1;
      reg_read("STATUS", value);
      if (value[0]) begin
        hold_seen_by_software++;
        repeat (rand_range(0, software_resume_delay)) @(negedge clk);
        reg_write("ERROR_LOG", 32'h8000_0000);
        reg_write("IRQ_STATUS", 32'h1F);
        reg_write("COMMAND", 32'h1);
        resumes++;
      end else if (chance(clear_percent)) begin
        reg_read("ERROR_LOG", value);
        reg_read("IRQ_STATUS", value);
        reg_write(chance(50) ? "ERROR_LOG" : "IRQ_STATUS", chance(50) ? 32'h8000_0000 : 32'h1F);
      end
      software_busy = 0;
    end
  endtask

  task automatic stop_software();
    software_running = 0;
    wait (!software_busy && !apb_busy);
  endtask

  task automatic resume_if_held();
    if (cptp_model_hold()) begin
      reg_write("COMMAND", 32'h1);
      resumes++;
    end
  endtask

  task automatic wait_strays(input int limit = 5000);
    int waited = 0;
    while (u_mem.strays_pending() != 0 && waited < limit) begin
      @(negedge clk);
      waited++;
    end
    if (u_mem.strays_pending() != 0) fail($sformatf("a stray B was not sent within %0d cycles", limit));
  endtask

  // Polled, because a wait on a function call is not woken in every simulator
  task automatic wait_pending(input int count, input int limit = 5000);
    int waited = 0;
    while (u_mem.pending() != count && waited < limit) begin
      @(negedge clk);
      waited++;
    end
    if (u_mem.pending() != count) begin
      fail($sformatf("%0d writes outstanding downstream after %0d cycles, the stimulus needs %0d",
                     u_mem.pending(), limit, count));
    end
  endtask

  task automatic wait_expiries(input longint unsigned count, input int limit);
    int waited = 0;
    while (cptp_model_stat(STAT_EXPIRIES) < count && waited < limit) begin
      @(negedge clk);
      waited++;
    end
    if (cptp_model_stat(STAT_EXPIRIES) < count) begin
      fail($sformatf("%0d watchdog expiries after %0d cycles, the stimulus needs %0d",
                     cptp_model_stat(STAT_EXPIRIES), limit, count));
    end
  endtask

  function automatic paxi_aw_t line_of(input int id, input bit persistent);
    paxi_aw_t aw;
    aw = make_aw(FORM_LINE, persistent);
    aw.id = 4'(id);
    return aw;
  endfunction

  function automatic paxi_aw_t malformed_of(input int id);
    paxi_aw_t aw;
    aw = make_aw(FORM_MALFORMED, 0);
    aw.id = 4'(id);
    return aw;
  endfunction

  task automatic quiet_downstream();
    u_mem.aw_ready_percent = 100;
    u_mem.w_ready_percent = 100;
  endtask

  // Unexpected downstream B

  // A stray B in the completing cycle of an APB write, retried while the
  // block holds mem_bready low in that cycle
  task automatic stray_with_write(input string name, input logic [31:0] data, input int id);
    bit hit = 0;
    for (int attempt = 0; attempt < 8 && !hit; attempt++) begin
      int sent;
      longint unsigned start;
      wait (!apb_busy);
      @(negedge clk);
      sent = u_mem.unexpected_sent;
      start = cycle;
      u_mem.send_stray(4'(id), 2'(rand_range(0, 3)), STRAY_SAFE, cycle + 1);
      reg_write(name, data);
      wait_strays();
      hit = u_mem.unexpected_sent > sent && u_mem.unexpected_cycle[$] == last_apb_cycle &&
            last_apb_cycle > start;
      repeat (10) @(negedge clk);
    end
    if (!hit) fail($sformatf("no stray B met the %s write in its completing cycle", name));
  endtask

  task automatic test_unexpected_b();
    paxi_aw_t held;
    paxi_aw_t waiting;
    paxi_aw_t lost;
    paxi_aw_t first;
    longint unsigned due;
    setup_windows();
    reg_write("IRQ_ENABLE", 32'h1F);
    bready_percent = 100;
    resp_ready_percent = 100;
    quiet_downstream();
    u_mem.latency_min = 5;
    u_mem.latency_max = 20;
    u_mem.long_percent = 0;

    // Idle block, every BRESP, and only the first is logged
    for (int resp = 0; resp < 4; resp++) begin
      u_mem.send_stray(4'(3 * resp + 1), 2'(resp));
      wait_strays();
      repeat (5) @(negedge clk);
    end
    check_registers();
    if (!irq) fail("irq low with UNEXPECTED_B set and enabled");

    // An event wins over a clear of its log or IRQ bit in the same cycle
    stray_with_write("ERROR_LOG", 32'h8000_0000, 6);
    check_registers();
    stray_with_write("IRQ_STATUS", 32'h10, 7);
    check_registers();
    reg_write("ERROR_LOG", 32'h8000_0000);
    reg_write("IRQ_STATUS", 32'h1F);

    // After every forwarded write of its ID has its B, while other IDs wait
    for (int i = 0; i < 6; i++) begin
      lost = line_of(i + 8, 0);
      u_mem.address_lost[lost.addr] = 1;
      push_write(lost);
      push_write(line_of(2, i % 2));
    end
    wait (aw_queue.size() == 0 && w_queue.size() == 0);
    while (!cptp_model_b_unexpected_safe(2)) @(negedge clk);
    u_mem.send_stray(2, RESP_SLVERR);
    wait_strays();
    if (u_mem.pending() == 0) fail("no write of another ID was outstanding at the stray B");
    u_mem.release_lost();
    wait_idle();
    check_registers();

    // An ID whose only write was answered locally, and one whose write waits
    // in a slot for an earlier epoch
    push_write(malformed_of(10));
    wait_idle();
    u_mem.send_stray(10, RESP_OKAY);
    wait_strays();
    held = line_of(1, 1);
    waiting = line_of(11, 1);
    u_mem.address_lost[held.addr] = 1;
    push_write(held);
    push_barrier(0);
    push_write(waiting);
    wait (aw_queue.size() == 0 && w_queue.size() == 0);
    repeat (20) @(negedge clk);
    u_mem.send_stray(11, RESP_DECERR, STRAY_NOW);
    wait_strays();
    repeat (20) @(negedge clk);
    u_mem.release_lost();
    wait_idle();
    check_registers();

    // The B of the oldest outstanding write of its ID, sent early
    reg_write("ERROR_LOG", 32'h8000_0000);
    u_mem.latency_min = 300;
    u_mem.latency_max = 300;
    first = line_of(12, 0);
    push_write(first);
    push_write(line_of(12, 0));
    wait_pending(2);
    u_mem.send_stray(12, RESP_SLVERR, STRAY_TO_OLDEST);
    wait_idle();
    check_registers();
    u_mem.latency_min = 5;
    u_mem.latency_max = 20;

    // IDs whose only writes timed out and got their late B, one plain and
    // one persistent (which enters hold)
    reg_write("TIMEOUT", 32'd150);
    for (int persistent = 0; persistent < 2; persistent++) begin
      longint unsigned expiries = cptp_model_stat(STAT_EXPIRIES);
      lost = line_of(3 + persistent, persistent);
      u_mem.address_lost[lost.addr] = 1;
      push_write(lost);
      wait_expiries(expiries + 1, 2000);
      repeat (30) @(negedge clk);
      u_mem.release_lost();
      wait_idle();
      u_mem.send_stray(4'(3 + persistent), 2'(persistent * 2));
      wait_strays();
      check_registers();
      resume_if_held();
      reg_write("ERROR_LOG", 32'h8000_0000);
      reg_write("IRQ_STATUS", 32'h1F);
    end

    // A stray B in the cycle of a persistent write's expiry and one a cycle
    // after it. The log takes the expiry both times.
    for (int offset = 0; offset < 2; offset++) begin
      longint unsigned expiries = cptp_model_stat(STAT_EXPIRIES);
      lost = line_of(5, 1);
      u_mem.address_lost[lost.addr] = 1;
      push_write(lost);
      wait_pending(1);
      repeat (3) @(negedge clk);
      due = cptp_model_expiry_due();
      if (due == 0) fail("the model times no write after its issue");
      u_mem.send_stray(9, RESP_OKAY, STRAY_SAFE, due + offset);
      wait_strays();
      wait_expiries(expiries + 1, 1000);
      if (u_mem.unexpected_cycle[$] != due + offset) begin
        $display("stray B in cycle %0d, expiry due in cycle %0d", u_mem.unexpected_cycle[$], due);
      end
      repeat (40) @(negedge clk);
      check_registers();
      u_mem.release_lost();
      wait_idle();
      resume_if_held();
      reg_write("ERROR_LOG", 32'h8000_0000);
      reg_write("IRQ_STATUS", 32'h1F);
    end
    reg_write("TIMEOUT", 32'd0);
    check_registers();

    // Random: strays at random points among errors, lost writes, expiries
    // and holds, with software clearing the log and the bits
    barrier_percent = 20;
    durable_percent = 60;
    lag_percent = 10;
    legal_percent = 20;
    malformed_percent = 5;
    u_mem.configure_default();
    quiet_downstream();
    u_mem.error_percent = 2;
    u_mem.lose_percent = 1;
    u_mem.unexpected_percent = 2;
    reg_write("TIMEOUT", 32'd400);
    software_running = 1;
    fork
      clearing_software(40);
      while (software_running) begin
        repeat (rand_range(500, 3000)) @(negedge clk);
        u_mem.release_lost();
      end
    join_none
    random_traffic(writes_per_test);
    wait_queue_below(1);
    repeat (50) @(negedge clk);
    stop_software();
    u_mem.unexpected_percent = 0;
    u_mem.lose_percent = 0;
    u_mem.release_lost();
    wait_idle();
    resume_if_held();
    if (u_mem.unexpected_sent < 10) fail($sformatf("only %0d stray B responses were sent", u_mem.unexpected_sent));
    if (cptp_model_stat(STAT_UNEXPECTED_BS) != u_mem.unexpected_sent) begin
      fail($sformatf("the memory sent %0d stray B responses and the model took %0d as unexpected",
                     u_mem.unexpected_sent, cptp_model_stat(STAT_UNEXPECTED_BS)));
    end
    $display("stray B responses: %0d", u_mem.unexpected_sent);
  endtask

  // B order per ID with all 16 IDs, the memory answering across IDs in any
  // order at latencies from 1 to 1,500 cycles
  task automatic test_b_order_all_ids();
    setup_windows();
    cptp_model_age_check(8, 0);
    quiet_downstream();
    u_mem.latency_min = 1;
    u_mem.latency_max = 300;
    u_mem.long_percent = 15;
    u_mem.long_max = 1500;
    barrier_percent = 8;
    durable_percent = 50;
    persist_percent = 40;
    legal_percent = 20;
    random_traffic(writes_per_test);
    wait_idle();
    foreach (ids_issued[i]) begin
      if (ids_issued[i] == 0) fail($sformatf("no write of ID %0d was issued", i));
    end
    if (u_mem.reordered < writes_per_test / 4) begin
      fail($sformatf("only %0d B responses went ahead of an older ID", u_mem.reordered));
    end
    if (u_mem.longest_latency < 1000) fail($sformatf("longest B latency only %0d", u_mem.longest_latency));
    if (cptp_model_stat(STAT_AGE_CHECKS) == 0) fail("the issue-order check never ran");
  endtask

  // Every tracker in use

  task automatic fill_trackers(input int writes, input int id);
    int settled = 0;
    int last = -1;
    u_mem.lose_percent = 100;
    for (int i = 0; i < writes; i++) push_write(line_of(id < 0 ? i % 16 : id, 0));
    while (settled < 200) begin
      @(negedge clk);
      settled = u_mem.pending() == last ? settled + 1 : 0;
      last = u_mem.pending();
    end
    if (u_mem.pending() != cptp_model_trackers()) begin
      fail($sformatf("%0d writes outstanding downstream with %0d eligible, the trackers allow %0d",
                     u_mem.pending(), writes, cptp_model_trackers()));
    end
    u_mem.lose_percent = 0;
    u_mem.latency_min = 1;
    u_mem.latency_max = 600;
    u_mem.release_lost();
    wait_idle();
  endtask

  task automatic measure_line_rate(input int latency, input int ids);
    longint unsigned start_cycle;
    int unsigned start_in;
    int unsigned start_out;
    real rate_in;
    real rate_out;
    real expected;
    wait_idle();
    u_mem.fixed_latency = 1;
    u_mem.latency_min = latency;
    u_mem.snapshot_percent = 0;
    peak_outstanding = 0;
    for (int i = 0; i < 600; i++) begin
      push_write(line_of(rand_range(0, ids - 1), 0));
      if (i == 200) begin
        start_cycle = cycle;
        start_in = l2_beats;
        start_out = mem_beats;
      end
      while (aw_queue.size() > 8) @(negedge clk);
    end
    rate_in = real'(l2_beats - start_in) / real'(cycle - start_cycle);
    rate_out = real'(mem_beats - start_out) / real'(cycle - start_cycle);
    expected = cptp_model_line_rate(latency);
    $display("rate latency=%0d ids=%0d in=%0.3f out=%0.3f peak_outstanding=%0d (model: %0.3f beats per cycle)",
             latency, ids, rate_in, rate_out, peak_outstanding, expected);
    if (rate_in < expected - 0.03 || rate_out < expected - 0.03) begin
      fail($sformatf("rate at B latency %0d with %0d IDs: in %0.3f out %0.3f, the model gives %0.3f",
                     latency, ids, rate_in, rate_out, expected));
    end
    if (latency >= 200 && peak_outstanding != cptp_model_trackers()) begin
      fail($sformatf("at B latency %0d at most %0d writes were outstanding, the trackers allow %0d",
                     latency, peak_outstanding, cptp_model_trackers()));
    end
    wait_idle();
    u_mem.fixed_latency = 0;
    u_mem.snapshot_percent = 2;
  endtask

  task automatic test_trackers_full();
    setup_windows();
    cptp_model_age_check(8, 0);
    quiet_downstream();
    aw_gap_percent = 0;
    w_gap_percent = 0;
    u_mem.long_percent = 0;

    // Held with no B: exactly every tracker, then released in any order
    fill_trackers(48, -1);
    fill_trackers(40, 5);
    bready_percent = 40;
    fill_trackers(44, -1);
    bready_percent = 100;

    // Rate figure at long latency, over all IDs and over one
    measure_line_rate(200, 16);
    measure_line_rate(400, 16);
    measure_line_rate(200, 1);
    measure_line_rate(100, 16);
  endtask

  // The oldest write that may be issued takes the next free tracker, also
  // when a younger one could be chosen earlier, while every tracker was busy
  // and the older one still waited for its own ID
  task automatic test_issue_order_full_trackers();
    paxi_aw_t held[$];
    paxi_aw_t aw;
    paxi_aw_t predecessor;
    setup_windows();
    cptp_model_age_check(8, 1);
    quiet_downstream();
    bready_percent = 100;
    u_mem.latency_min = 5;
    u_mem.latency_max = 10;
    u_mem.long_percent = 0;
    // Every tracker held, then the predecessor of ID 5, its successor and a
    // younger write of another ID wait. The first tracker freed goes to the
    // predecessor, and the second must go to its successor.
    for (int round = 0; round < 4; round++) begin
      held.delete();
      for (int i = 0; i < cptp_model_trackers(); i++) begin
        aw = line_of(8 + i % 8, 0);
        u_mem.address_lost[aw.addr] = 1;
        held.push_back(aw);
        push_write(aw);
      end
      wait_pending(cptp_model_trackers());
      predecessor = line_of(5, round % 2);
      u_mem.address_lost[predecessor.addr] = 1;
      push_write(predecessor);
      push_write(line_of(5, 0));
      push_write(line_of(round, round % 2));
      wait (aw_queue.size() == 0 && w_queue.size() == 0);
      repeat (30) @(negedge clk);
      u_mem.release_address(held[0].addr);
      repeat (50) @(negedge clk);
      u_mem.release_address(held[1].addr);
      repeat (50) @(negedge clk);
      u_mem.release_lost();
      wait_idle();
    end
  endtask

  // A local answer waits only for the writes of its own ID: malformed
  // writes, and in hold persistent writes, of other IDs are answered while
  // one ID's forwarded write, with a local answer behind it, has no B
  task automatic test_local_answer_other_id();
    paxi_aw_t stuck;
    paxi_aw_t failing;
    int waited;
    bit in_hold;
    setup_windows();
    quiet_downstream();
    bready_percent = 100;
    u_mem.latency_min = 5;
    u_mem.latency_max = 10;
    u_mem.long_percent = 0;
    for (int round = 0; round < 6; round++) begin
      in_hold = round >= 3;
      if (in_hold) begin
        failing = line_of(1, 1);
        u_mem.address_resp[failing.addr] = RESP_SLVERR;
        push_write(failing);
        wait_idle();
        if (!cptp_model_hold()) fail("no hold after a persistent SLVERR");
      end
      stuck = line_of(10, 0);
      u_mem.address_lost[stuck.addr] = 1;
      push_write(stuck);
      push_write(in_hold ? line_of(10, 1) : malformed_of(10));
      push_write(in_hold ? line_of(2, 1) : malformed_of(2));
      push_write(line_of(3, 0));
      push_write(in_hold ? line_of(round + 4, 1) : malformed_of(round + 4));
      waited = 0;
      while (cptp_model_live_writes() > 2 && waited < 1000) begin
        @(negedge clk);
        waited++;
      end
      if (cptp_model_live_writes() > 2) begin
        fail($sformatf("%0d writes unanswered 1000 cycles on, while only ID 10 waits for a B",
                       cptp_model_live_writes()));
      end
      u_mem.release_lost();
      wait_idle();
      resume_if_held();
      repeat (4) @(negedge clk);
    end
  endtask

  // Local answers between forwarded writes of one ID

  task automatic test_local_answers();
    paxi_aw_t failing;
    setup_windows();
    reg_write("IRQ_ENABLE", 32'h9);
    cptp_model_age_check(8, 0);
    quiet_downstream();
    bready_percent = 100;
    resp_ready_percent = 100;
    u_mem.long_percent = 0;

    // Malformed writes between slow forwarded writes of ID 7
    u_mem.latency_min = 60;
    u_mem.latency_max = 120;
    for (int i = 0; i < 12; i++) begin
      push_write(i % 3 == 1 ? malformed_of(7) : line_of(7, i % 2));
      if (i % 4 == 0) push_write(line_of(8, 0));
    end
    wait_idle();

    // Hold at epoch 0: ID 7's persistent writes of epoch 1 are discarded in
    // their slots or at acceptance, among plain and malformed ones
    failing = line_of(3, 1);
    u_mem.address_resp[failing.addr] = RESP_SLVERR;
    u_mem.latency_min = 40;
    u_mem.latency_max = 40;
    push_write(failing);
    push_barrier(0);
    for (int i = 0; i < 10; i++) begin
      case (i % 4)
        0, 2: push_write(line_of(7, 1));
        1: push_write(line_of(7, 0));
        default: push_write(malformed_of(7));
      endcase
    end
    wait_idle();
    if (!cptp_model_hold()) fail("no hold after a persistent SLVERR");
    for (int i = 0; i < 8; i++) push_write(i % 3 == 2 ? malformed_of(7) : line_of(7, i % 2));
    wait_idle();
    check_registers();
    reg_write("ERROR_LOG", 32'h8000_0000);
    reg_write("COMMAND", 32'h1);
    resumes++;

    // Random: two IDs, many local answers, holds resumed by software
    u_mem.configure_default();
    quiet_downstream();
    u_mem.error_percent = 3;
    id_count = 2;
    malformed_percent = 25;
    legal_percent = 20;
    persist_percent = 60;
    barrier_percent = 20;
    durable_percent = 50;
    software_running = 1;
    fork
      clearing_software(10);
    join_none
    random_traffic(writes_per_test);
    wait_queue_below(1);
    repeat (50) @(negedge clk);
    stop_software();
    wait_idle();
    resume_if_held();
    if (cptp_model_stat(STAT_DISCARDED) == 0) fail("no write was discarded in hold");
    if (cptp_model_stat(STAT_MALFORMED) == 0) fail("no malformed write was sent");
  endtask

  // Watchdog expiries across IDs with same-ID chains behind an expired
  // write. Each expiry raises irq from IRQ_STATUS.TIMEOUT, which is cleared
  // in between, so the cycles of the rises must keep the model's spacing.
  task automatic check_expiry_spacing(input int first, input bit first_from_issue);
    int count;
    int reference;
    count = model_expiry.size() - first;
    if (irq_rise.size() != model_expiry.size()) begin
      fail($sformatf("%0d irq rises for %0d watchdog expiries of the model", irq_rise.size(),
                     model_expiry.size()));
      return;
    end
    reference = int'(irq_rise[first + 1] - model_expiry[first + 1]);
    if (reference < 1 || reference > 4) begin
      fail($sformatf("irq rose %0d cycles after the model's expiry in cycle %0d", reference,
                     model_expiry[first + 1]));
    end
    for (int i = first; i < first + count; i++) begin
      int delay = int'(irq_rise[i] - model_expiry[i]);
      $display("expiry %0d: model cycle %0d, irq in cycle %0d", i, model_expiry[i], irq_rise[i]);
      // Only the first write of a chain is timed from its issue, which the
      // block may count from a tracker taken a cycle or two early
      if (i == first && first_from_issue ? (delay > reference || delay < reference - 2) :
          delay != reference) begin
        fail($sformatf("watchdog expiry %0d: irq %0d cycles after the model's expiry in cycle %0d, the others %0d",
                       i, delay, model_expiry[i], reference));
      end
    end
  endtask

  task automatic timeout_clearer();
    while (software_running) begin
      @(negedge clk);
      if (irq && !apb_busy) reg_write("IRQ_STATUS", 32'h2);
    end
  endtask

  task automatic test_watchdog_chains();
    paxi_aw_t lost[$];
    paxi_aw_t aw;
    int ids[] = '{1, 1, 1, 2, 2, 4, 1, 2};
    int timeout = 60;
    int first;
    int hits;
    longint unsigned due;
    setup_windows();
    reg_write("IRQ_ENABLE", 32'h2);
    reg_write("TIMEOUT", timeout);
    quiet_downstream();
    aw_gap_percent = 0;
    bready_percent = 100;
    resp_ready_percent = 100;
    u_mem.latency_min = 4;
    u_mem.latency_max = 12;
    u_mem.long_percent = 0;
    software_running = 1;
    fork
      timeout_clearer();
    join_none

    // Round 1: eight writes that never answer, two of them persistent, and
    // quick writes of other IDs between them
    irq_rise.delete();
    model_expiry.delete();
    foreach (ids[i]) begin
      aw = line_of(ids[i], i == 3 || i == 6);
      u_mem.address_lost[aw.addr] = 1;
      lost.push_back(aw);
      push_write(aw);
      push_write(line_of(9 + i % 3, i % 2));
    end
    push_barrier(1);
    wait_expiries(ids.size(), 20 * timeout * ids.size());
    repeat (20) @(negedge clk);
    check_expiry_spacing(0, 1);

    // Round 2: a B of the timed write restarts the count for the next one
    first = model_expiry.size();
    u_mem.release_lost();
    wait_idle();
    resume_if_held();
    lost.delete();
    for (int i = 0; i < 6; i++) begin
      aw = line_of(i < 3 ? 6 : 7 + i, i == 4);
      u_mem.address_lost[aw.addr] = 1;
      lost.push_back(aw);
      push_write(aw);
    end
    wait_pending(6);
    repeat (timeout / 2) @(negedge clk);
    u_mem.release_address(lost[0].addr);
    wait_expiries(first + 2, 10 * timeout);
    repeat (timeout / 3) @(negedge clk);
    u_mem.release_address(lost[3].addr);
    wait_expiries(first + 4, 20 * timeout);
    repeat (20) @(negedge clk);
    check_expiry_spacing(first, 0);
    software_running = 0;
    u_mem.release_lost();
    wait_idle();
    resume_if_held();

    // Round 3: a B in its own write's expiry cycle, OKAY and SLVERR, plain
    // and persistent. The write is timed from the expiry of the one before
    // it, so its expiry cycle is exact.
    hits = 0;
    for (int kind = 0; kind < 4; kind++) begin
      longint unsigned expiries = cptp_model_stat(STAT_EXPIRIES);
      reg_write("ERROR_LOG", 32'h8000_0000);
      reg_write("IRQ_STATUS", 32'h1F);
      lost.delete();
      lost.push_back(line_of(6, 0));
      lost.push_back(line_of(7, kind >= 2));
      foreach (lost[i]) begin
        u_mem.address_lost[lost[i].addr] = 1;
        push_write(lost[i]);
      end
      wait_pending(2);
      wait_expiries(expiries + 1, 4 * timeout);
      repeat (2) @(negedge clk);
      due = cptp_model_expiry_due();
      u_mem.send_stray(7, kind % 2 ? RESP_SLVERR : RESP_OKAY, STRAY_TO_OLDEST, due);
      wait_expiries(expiries + 2, 4 * timeout);
      repeat (3) @(negedge clk);
      if (u_mem.b_cycle.size() != 0 && u_mem.b_cycle[$] == due) hits++;
      u_mem.release_lost();
      wait_idle();
      check_registers();
      resume_if_held();
      repeat (4) @(negedge clk);
    end
    if (hits == 0) fail("no B met its own write's expiry cycle");
    $display("B responses in their own write's expiry cycle: %0d of 4", hits);
    reg_write("TIMEOUT", 32'd0);
    reg_write("ERROR_LOG", 32'h8000_0000);
    reg_write("IRQ_STATUS", 32'h1F);
    check_registers();
  endtask

  // A downstream B and an upstream answer of one ID in one cycle
  task automatic test_b_meets_answer();
    setup_windows();
    reg_write("TIMEOUT", 32'd0);
    follow_mem_b = 1;
    u_mem.latency_min = 1;
    u_mem.latency_max = 8;
    u_mem.long_percent = 0;
    u_mem.error_percent = 2;
    id_count = 2;
    malformed_percent = 20;
    legal_percent = 30;
    persist_percent = 50;
    barrier_percent = 10;
    durable_percent = 50;
    software_running = 1;
    fork
      clearing_software(5);
    join_none
    random_traffic(writes_per_test);
    wait_queue_below(1);
    repeat (50) @(negedge clk);
    stop_software();
    follow_mem_b = 0;
    wait_idle();
    resume_if_held();
    $display("downstream B met an upstream B of its ID %0d times, %0d of them an upstream SLVERR",
             b_meets_answer, b_meets_slverr);
    if (b_meets_answer < 20) fail($sformatf("a downstream B met an upstream B of its ID only %0d times", b_meets_answer));
    if (b_meets_slverr < 5) fail($sformatf("a downstream OKAY met an upstream SLVERR of its ID only %0d times", b_meets_slverr));
  endtask

  // Reset under load, with every tracker busy, same-ID chains, local
  // answers, holds or expiries, then a write and a barrier in the first
  // cycle after reset
  task automatic load_everything();
    id_count = 16;
    persist_percent = 50;
    malformed_percent = 5;
    legal_percent = 30;
    barrier_percent = 15;
    durable_percent = 50;
    lag_percent = 10;
    u_mem.configure_default();
    u_mem.latency_min = 1;
    u_mem.latency_max = 300;
    u_mem.long_percent = 10;
    u_mem.long_max = 800;
    u_mem.error_percent = 2;
    u_mem.lose_percent = 2;
    // AWREADY high, so that a write's watchdog count starts at a known
    // distance from its AW handshake
    u_mem.aw_ready_percent = 100;
  endtask

  task automatic test_reset_under_load();
    for (int round = 0; round < 6; round++) begin
      int waited = 0;
      bit reached = 0;
      setup_windows();
      reg_write("IRQ_ENABLE", 32'h1F);
      reg_write("TIMEOUT", 32'd300);
      load_everything();
      // The first round fills every tracker with slow writes
      if (round == 0) begin
        u_mem.latency_min = 300;
        u_mem.latency_max = 600;
        u_mem.error_percent = 0;
        malformed_percent = 0;
      end
      software_running = 1;
      fork
        clearing_software(10);
        random_traffic(3000);
      join_none
      // Each round waits for its own moment, or gives up after a while
      while (!reached && waited < 6000) begin
        @(negedge clk);
        waited++;
        case (round)
          0: reached = u_mem.pending() >= cptp_model_trackers() - 2;
          1: reached = cptp_model_hold() != 0;
          2: reached = cptp_model_stat(STAT_EXPIRIES) != 0;
          3: reached = u_mem.pending() >= 8 && cptp_model_open_barriers() >= 4;
          default: reached = waited >= rand_range(100, 3000);
        endcase
      end
      $display("reset round %0d after %0d cycles, moment %sreached, %0d outstanding downstream",
               round, waited, reached ? "" : "not ", u_mem.pending());
      disable fork;
      software_running = 0;
      software_busy = 0;
      apply_reset(rand_range(1, 5));
      push_write(make_aw(FORM_LINE, 0));
      push_barrier(round % 2);
      wait (active);
    end
    load_everything();
    u_mem.lose_percent = 0;
    setup_windows();
    software_running = 1;
    fork
      clearing_software(10);
    join_none
    random_traffic(400);
    wait_queue_below(1);
    stop_software();
    wait_idle();
    resume_if_held();
    check_registers();
  endtask

  task automatic order_tests(input string name, output bit known);
    known = 1;
    clear_monitors();
    follow_mem_b = 0;
    case (name)
      "unexpected_b": test_unexpected_b();
      "b_order_all_ids": test_b_order_all_ids();
      "trackers_full": test_trackers_full();
      "issue_order_full_trackers": test_issue_order_full_trackers();
      "local_answers": test_local_answers();
      "local_answer_other_id": test_local_answer_other_id();
      "watchdog_chains": test_watchdog_chains();
      "b_meets_answer": test_b_meets_answer();
      "reset_under_load": test_reset_under_load();
      default: known = 0;
    endcase
  endtask
