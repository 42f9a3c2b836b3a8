  // Windows, commands and register timing, included by tb_persist

  localparam int PAGE_BITS = 44;
  localparam int PAGE_CHUNK_BITS = 11;

  // One full-line write to a page, not malformed, any ID
  function automatic paxi_aw_t page_write(input longint unsigned page);
    paxi_aw_t aw = make_aw(FORM_LINE, 0);
    aw.addr = (page << 12) | (longint'(rand_range(0, 63)) << 6);
    return aw;
  endfunction

  function automatic longint unsigned page_wrap(input longint unsigned page);
    return page & ((longint'(1) << PAGE_BITS) - 1);
  endfunction

  // Waits until the model has nothing owed, then lets the counters settle
  task automatic settle();
    wait_idle();
    repeat (40) @(negedge clk);
  endtask

  // Each window bound with pages on either side of it, and pages that differ
  // from the base in one 11-bit chunk of the page number
  task automatic test_window_bounds();
    longint unsigned base;
    longint unsigned limit;
    longint unsigned probes[$];
    reg_write("CONTROL", 32'h1);
    for (int round = 0; round < 24; round++) begin
      int window = round % NUM_WINDOWS;
      base = page_wrap(rng_next() >> rand_range(0, 40));
      case (rand_range(0, 4))
        0: limit = base;
        1: limit = page_wrap(base + 1);
        2: limit = page_wrap(base + (longint'(1) << (PAGE_CHUNK_BITS * rand_range(1, 3))));
        3: limit = page_wrap(base + (rng_next() >> rand_range(20, 60)));
        default: limit = base > 0 ? base - 1 : 0;
      endcase
      set_window(window, base << 12, limit << 12, round % 7 != 6);

      probes.delete();
      probes.push_back(page_wrap(base - 1));
      probes.push_back(base);
      probes.push_back(page_wrap(base + 1));
      probes.push_back(page_wrap(limit - 1));
      probes.push_back(limit);
      probes.push_back(page_wrap(limit + 1));
      for (int chunk = 0; chunk < PAGE_BITS / PAGE_CHUNK_BITS; chunk++) begin
        int bit_index = chunk * PAGE_CHUNK_BITS + rand_range(0, PAGE_CHUNK_BITS - 1);
        probes.push_back(base ^ (longint'(1) << bit_index));
        probes.push_back(limit ^ (longint'(1) << bit_index));
      end
      foreach (probes[i]) push_write(page_write(probes[i]));
      settle();
      check_registers();
    end

    // Windows 0 and 1 overlap on pages 0x10008000 to 0x1000FFFF, and the
    // writes fall in either, both or neither, then ordering is turned off
    set_window(0, 64'h1000_0000 << 12, 64'h1000_FFFF << 12, 1);
    set_window(1, 64'h1000_8000 << 12, 64'h1001_7FFF << 12, 1);
    for (int i = 0; i < 40; i++) begin
      push_write(page_write(64'h0FFF_F000 + rand_range(0, 32'h3_0000)));
    end
    settle();
    check_registers();
    reg_write("CONTROL", 32'h0);
    for (int i = 0; i < 20; i++) begin
      push_write(page_write(64'h0FFF_F000 + rand_range(0, 32'h3_0000)));
    end
    settle();
  endtask

  // An APB write that changes how a write is classified, swept from three
  // cycles before to four cycles after that write's AW handshake
  task automatic classify_race(input string name, input logic [31:0] data, input int offset);
    paxi_aw_t aw = make_aw(FORM_LINE, 1);
    aw.addr = WINDOW0_BASE + 64 * rand_range(0, 255);
    fork
      begin
        repeat (4) @(negedge clk);
        reg_write(name, data);
      end
      begin
        repeat (4 + 2 + offset) @(negedge clk);
        push_write(aw);
      end
    join
    settle();
    check_registers();
  endtask

  // A command written around a port barrier, with the same sweep
  task automatic command_race(input logic [31:0] command, input bit durable, input int offset);
    fork
      begin
        repeat (4) @(negedge clk);
        reg_write("COMMAND", command);
      end
      begin
        repeat (4 + 2 + offset) @(negedge clk);
        push_barrier(durable);
      end
    join
  endtask

  // Enters hold through a persistent write whose B is SLVERR
  task automatic enter_hold_by_error();
    paxi_aw_t failing = make_aw(FORM_LINE, 1);
    u_mem.address_resp[failing.addr] = RESP_SLVERR;
    push_write(failing);
    push_barrier(1);
    while (!cptp_model_hold() || aw_queue.size() != 0 || barrier_queue.size() != 0) begin
      @(negedge clk);
    end
    repeat (4) @(negedge clk);
  endtask

  task automatic test_register_timing();
    setup_windows();
    aw_gap_percent = 0;
    w_gap_percent = 0;
    bready_percent = 100;
    resp_ready_percent = 100;
    u_mem.latency_min = 20;
    u_mem.latency_max = 40;
    u_mem.long_percent = 0;
    for (int offset = -3; offset <= 4; offset++) begin
      // ORDER_ENABLE off, then on again
      classify_race("CONTROL", 32'h0, offset);
      classify_race("CONTROL", 32'h1, offset);

      // Window 0 disabled, then enabled again
      classify_race("WINDOW0_BASE_HI", 32'h0, offset);
      classify_race("WINDOW0_BASE_HI", {1'b1, 19'h0, 12'((WINDOW0_BASE >> 44) & 12'hFFF)}, offset);

      // DRAIN and a port barrier behind a slow persistent write
      push_write(make_aw(FORM_LINE, 1));
      command_race(32'h2, offset % 2 != 0, offset);
      settle();
      check_registers();

      // RESUME and a port barrier, in hold
      enter_hold_by_error();
      reg_write("ERROR_LOG", 32'h8000_0000);
      command_race(32'h1, 1, offset);
      settle();
      check_registers();
      if (cptp_model_hold()) reg_write("COMMAND", 32'h1);
      u_mem.address_resp.delete();
      settle();
    end
  endtask

  // Drains that end in hold, drains refused, and commands that do nothing
  task automatic test_drain_hold();
    paxi_aw_t failing;
    paxi_aw_t lost;
    setup_windows();
    reg_write("IRQ_ENABLE", 32'h4);
    reg_write("TIMEOUT", 32'd300);
    bready_percent = 100;
    resp_ready_percent = 100;
    u_mem.latency_min = 150;
    u_mem.latency_max = 150;
    u_mem.long_percent = 0;

    // A drain open when its epoch's write fails completes with DRAIN_ERROR
    failing = make_aw(FORM_LINE, 1);
    u_mem.address_resp[failing.addr] = RESP_SLVERR;
    push_write(failing);
    while (aw_queue.size() != 0) @(negedge clk);
    reg_write("COMMAND", 32'h2);
    repeat (20) @(negedge clk);
    reg_write("COMMAND", 32'h2);
    settle();
    check_registers();
    if (!irq) fail("irq low after a drain completed with DRAIN_DONE enabled");

    // A drain written in hold completes at once with DRAIN_ERROR
    reg_write("IRQ_STATUS", 32'h4);
    reg_write("COMMAND", 32'h2);
    repeat (10) @(negedge clk);
    check_registers();

    // RESUME and DRAIN in one write: the drain is ordinary and takes the
    // sticky bit that the failed epoch left
    u_mem.address_resp.delete();
    push_write(make_aw(FORM_LINE, 1));
    reg_write("COMMAND", 32'h3);
    settle();
    check_registers();
    reg_write("COMMAND", 32'h2);
    settle();
    check_registers();

    // A write that is not persistent expires and sets STATUS.TIMEOUT. A DRAIN
    // with RESUME while a drain is open is refused whole, so TIMEOUT stays.
    lost = make_aw(FORM_LINE, 0);
    u_mem.address_lost[lost.addr] = 1;
    push_write(lost);
    repeat (500) @(negedge clk);
    push_write(make_aw(FORM_LINE, 1));
    while (aw_queue.size() != 0) @(negedge clk);
    reg_write("COMMAND", 32'h2);
    reg_write("COMMAND", 32'h3);
    reg_write("COMMAND", 32'h2, 4'hE);
    reg_write("COMMAND", 32'h0);

    // The lost write stays owed upstream, so the block cannot go idle
    repeat (400) @(negedge clk);
    check_registers();

    // RESUME alone outside hold clears TIMEOUT
    reg_write("COMMAND", 32'h1);
    u_mem.release_lost();
    settle();
    check_registers();
  endtask

  // Barrier answers held back by the L2 while ORDER and DURABLE answers
  // become ready in every order
  task automatic test_answer_backpressure();
    barrier_percent = 60;
    durable_percent = 50;
    lag_percent = 30;
    resp_ready_percent = 5;
    run_random(writes_per_test, 0);
  endtask

  // Quiet ports with a fixed B latency, for the answer-order cases
  task automatic exact_timing(input int latency);
    aw_gap_percent = 0;
    w_gap_percent = 0;
    bready_percent = 100;
    resp_ready_percent = 100;
    u_mem.aw_ready_percent = 100;
    u_mem.w_ready_percent = 100;
    u_mem.fixed_latency = 1;
    u_mem.latency_min = latency;
    u_mem.long_percent = 0;
  endtask

  // Four DURABLE barriers are open when their first epoch's only write fails,
  // so all four hold-entry answers are ready in one cycle. A DURABLE barrier
  // accepted in hold becomes ready while they still leave, and must wait for
  // them. Its handshake is stepped across the cycles in which they leave.
  task automatic test_answer_order_hold();
    setup_windows();
    exact_timing(30);
    for (int offset = 0; offset < 6; offset++) begin
      paxi_aw_t failing = make_aw(FORM_LINE, 1);
      failing.id = 1;
      u_mem.address_resp[failing.addr] = RESP_SLVERR;
      push_write(failing);
      for (int tag = 0; tag < 4; tag++) push_barrier(1, 0, tag);
      while (!cptp_model_hold()) @(negedge clk);
      push_barrier(1, 0, 4, cycle + offset);
      wait_idle();

      // Out of hold for the next offset
      reg_write("ERROR_LOG", 32'h8000_0000);
      reg_write("IRQ_STATUS", 32'h1F);
      reg_write("COMMAND", 32'h1);
      resumes++;
      u_mem.address_resp.delete();
      repeat (2) @(negedge clk);
    end
    if (cptp_model_stat(STAT_ANSWER_ORDER_CHECKS) == 0) begin
      fail("no answer became ready while an earlier one waited for the port");
    end
  endtask

  // In hold with barrier_resp_ready low, the first hold answer sits in the
  // response register and the answers behind it take port entries until all
  // eight are taken, so the last barriers wait for barrier_ready
  task automatic test_hold_entries_full();
    paxi_aw_t failing;
    setup_windows();
    exact_timing(20);
    for (int round = 0; round < 2; round++) begin
      failing = make_aw(FORM_LINE, 1);
      u_mem.address_resp[failing.addr] = RESP_SLVERR;
      push_write(failing);
      push_barrier(1);
      while (!cptp_model_hold() || cptp_model_open_barriers() != 0) @(negedge clk);
      resp_low_first = cycle;
      resp_low_last = cycle + 60;
      for (int i = 0; i < 11; i++) push_barrier(i % 2);
      repeat (40) @(negedge clk);
      if (barrier_queue.size() == 0) begin
        fail("every barrier was accepted in hold while barrier_resp_ready was low");
      end
      wait_idle();
      resp_low_first = 1;
      resp_low_last = 0;

      // Out of hold for the next round
      reg_write("ERROR_LOG", 32'h8000_0000);
      reg_write("IRQ_STATUS", 32'h1F);
      reg_write("COMMAND", 32'h1);
      resumes++;
      u_mem.address_resp.delete();
      repeat (2) @(negedge clk);
    end
    if (cptp_model_stat(STAT_HOLD_READY_CHECKS) == 0) fail("barrier_ready was never checked in hold");
  endtask

  // A DURABLE answer becomes ready in n+3 after the B that drains its epoch.
  // Two ORDER barriers follow it in consecutive cycles while
  // barrier_resp_ready is low for two cycles, so the first ORDER answer
  // waits and the second becomes ready behind it. The window is stepped
  // across the DURABLE answer's cycle.
  task automatic test_answer_order_ready_low();
    setup_windows();
    exact_timing(30);
    for (int offset = 0; offset < 4; offset++) begin
      paxi_aw_t slow = make_aw(FORM_LINE, 1);
      int bs_before = u_mem.b_cycle.size();
      longint unsigned durable_ready;
      slow.id = 2;
      push_write(slow);
      push_barrier(1, 0, 1);
      while (u_mem.b_cycle.size() == bs_before) @(negedge clk);
      durable_ready = u_mem.b_cycle[$] + 3;
      resp_low_first = durable_ready - 1 + offset;
      resp_low_last = durable_ready + offset;
      push_barrier(0, 0, 3, durable_ready - 1 + offset);
      push_barrier(0, 0, 4, durable_ready + offset);
      wait_idle();
      resp_low_first = 1;
      resp_low_last = 0;
    end
    if (cptp_model_stat(STAT_ANSWER_ORDER_CHECKS) == 0) begin
      fail("no answer became ready while an earlier one waited for the port");
    end
  endtask

  // Every malformed rule at its boundary, next to the legal form beside it
  task automatic test_burst_edges();
    paxi_aw_t aw;
    setup_windows();
    reg_write("IRQ_ENABLE", 32'h8);
    for (int size = 0; size <= 7; size++) begin
      for (int len = 0; len <= 4; len++) begin
        for (int burst = 0; burst < 4; burst++) begin
          int bytes = (len + 1) << size;
          longint unsigned line;
          aw = make_aw(FORM_LINE, chance(50));
          line = aw.addr & ~longint'(63);
          aw.size = 3'(size);
          aw.len = 8'(len);
          aw.burst = burst_e'(burst);

          // Ends on the last byte of the line, then one size step later
          aw.addr = bytes <= 64 ? line + 64 - bytes : line;
          push_write(aw);
          aw.addr = line + (bytes <= 64 ? 64 - bytes : 0) + (longint'(1) << size);
          if (aw.addr >= line + 64) aw.addr = line + 63;
          push_write(aw);

          // Unaligned inside the size, which INCR aligns down and WRAP refuses
          aw.addr = line + (size > 0 && size <= 6 ? 1 : 0);
          push_write(aw);
          wait_queue_below(3);
        end
      end
    end
    aw = make_aw(FORM_LINE, 1);
    aw.len = 255;
    push_write(aw);
    settle();
    check_registers();
  endtask

  // Waits for the next downstream AW handshake
  task automatic wait_mem_aw();
    int unsigned start = u_mem.writes;
    while (u_mem.writes == start) @(negedge clk);
  endtask

  // Leaves hold, if a failure entered it, with the log and interrupts cleared
  task automatic clear_and_resume();
    settle();
    check_registers();
    reg_write("ERROR_LOG", 32'h8000_0000);
    reg_write("IRQ_STATUS", 32'h1F);
    if (cptp_model_hold()) reg_write("COMMAND", 32'h1);
    settle();
  endtask

  // A DRAIN written from four cycles before to four cycles after a failing B
  // of its epoch, so that it is accepted before, at and after hold entry
  task automatic test_drain_meets_failure();
    localparam int LATENCY = 30;
    setup_windows();
    reg_write("IRQ_ENABLE", 32'h5);
    aw_gap_percent = 0;
    w_gap_percent = 0;
    bready_percent = 100;
    resp_ready_percent = 100;
    u_mem.aw_ready_percent = 100;
    u_mem.w_ready_percent = 100;
    u_mem.fixed_latency = 1;
    u_mem.latency_min = LATENCY;
    for (int offset = -4; offset <= 4; offset++) begin
      paxi_aw_t failing = make_aw(FORM_LINE, 1);
      u_mem.address_resp[failing.addr] = RESP_SLVERR;
      push_write(failing);
      wait_mem_aw();
      repeat (LATENCY - 2 + offset) @(negedge clk);
      reg_write("COMMAND", 32'h2);
      clear_and_resume();
      u_mem.address_resp.delete();
    end
  endtask

  // A persistent write whose watchdog limit falls from four cycles before to
  // four cycles after its B, under a DURABLE barrier
  task automatic test_watchdog_meets_b();
    localparam int LATENCY = 24;
    setup_windows();
    reg_write("IRQ_ENABLE", 32'h3);
    aw_gap_percent = 0;
    w_gap_percent = 0;
    bready_percent = 100;
    resp_ready_percent = 100;
    u_mem.aw_ready_percent = 100;
    u_mem.w_ready_percent = 100;
    u_mem.fixed_latency = 1;
    u_mem.latency_min = LATENCY;
    for (int limit = LATENCY - 4; limit <= LATENCY + 4; limit++) begin
      reg_write("TIMEOUT", 32'(limit));
      push_write(make_aw(FORM_LINE, 1));
      push_barrier(1);
      clear_and_resume();
      reg_write("COMMAND", 32'h1);
    end
  endtask
