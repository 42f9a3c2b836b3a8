  // Directed tests for faults that the random tests do not reach

  // The first DURABLE answer of each consumer after reset, with no write
  // failed and epochs passed by an ORDER barrier first, reports no error
  task automatic test_first_durable_answers();
    setup_windows();
    u_mem.long_percent = 0;
    for (int i = 0; i < 6; i++) push_write(make_aw(FORM_LINE, 1));
    push_barrier(0);
    for (int i = 0; i < 4; i++) push_write(make_aw(FORM_LINE, 1));
    push_barrier(0);
    wait_idle();

    // Drain first, then the port
    reg_write("COMMAND", 32'h2);
    wait_idle();
    check_registers();
    for (int i = 0; i < 4; i++) push_write(make_aw(FORM_LINE, 1));
    push_barrier(1);
    wait_idle();
    if (cptp_model_stat(STAT_DRAINS) != 1) fail("the drain was not seen by the model");
    if (cptp_model_stat(STAT_DURABLE_ANSWERS) == 0) fail("no DURABLE answer was checked");
  endtask

  // The last write of epoch D fails while a barrier is accepted near its B,
  // and a persistent write of the next epoch waits in its slot. That write
  // must be discarded, whatever the cycle of the barrier. We cannot see the
  // cycle in which the B reaches the epoch unit, so the barrier is presented
  // at each offset from the B's release in turn.
  task automatic test_hold_entry_with_barrier();
    setup_windows();
    aw_gap_percent = 0;
    w_gap_percent = 0;
    bready_percent = 100;
    resp_ready_percent = 100;
    u_mem.aw_ready_percent = 100;
    u_mem.w_ready_percent = 100;
    u_mem.latency_min = 2;
    u_mem.latency_max = 2;
    u_mem.long_percent = 0;
    for (int offset = 0; offset < 8; offset++) begin
      for (int durable = 0; durable < 2; durable++) begin
        paxi_aw_t failing;
        paxi_aw_t later;
        int unsigned discarded;
        failing = make_aw(FORM_LINE, 1);
        failing.id = 1;
        later = make_aw(FORM_LINE, 1);
        later.id = 2;
        u_mem.address_resp[failing.addr] = RESP_SLVERR;
        u_mem.address_lost[failing.addr] = 1;
        discarded = cptp_model_stat(STAT_DISCARDED);

        // Epoch D holds only the failing write, the next one only the later.
        // The later AW must not meet the barrier's handshake, or it joins D.
        push_write(failing);
        push_barrier(0);
        wait (barrier_queue.size() == 0);
        @(negedge clk);
        push_write(later);
        wait (aw_queue.size() == 0 && w_queue.size() == 0 && barrier_queue.size() == 0);
        repeat (20) @(negedge clk);

        u_mem.release_lost();
        repeat (offset) @(negedge clk);
        push_barrier(durable);
        wait_idle();
        // The model checks the block's answers; this only checks the case arose
        if (cptp_model_stat(STAT_DISCARDED) != discarded + 1) begin
          fail($sformatf("offset %0d: the model expected no discard, so the case did not arise",
                         offset));
        end

        // Out of hold for the next round
        reg_write("ERROR_LOG", 32'h8000_0000);
        reg_write("IRQ_STATUS", 32'hF);
        reg_write("COMMAND", 32'h1);
        resumes++;
        u_mem.address_resp.delete();
        // A write in the cycle that RESUME takes effect is still one in hold
        repeat (2) @(negedge clk);
      end
    end
  endtask

  // A persistent write fails with its B near the cycle in which its watchdog
  // expires. Where the two meet, the B carries the failure, so the log takes
  // SLVERR and WRITE_ERROR is raised. The latency is stepped across TIMEOUT,
  // because the watchdog counts from the tracker, which the testbench does
  // not see. The model may place the expiry a cycle late, so only irq with
  // WRITE_ERROR alone enabled and the log are compared, which agree either way.
  task automatic test_expiry_meets_failing_b();
    logic [31:0] log_value;
    setup_windows();
    reg_write("IRQ_ENABLE", 32'h1);
    reg_write("TIMEOUT", 32'd40);
    aw_gap_percent = 0;
    w_gap_percent = 0;
    bready_percent = 100;
    resp_ready_percent = 100;
    u_mem.aw_ready_percent = 100;
    u_mem.w_ready_percent = 100;
    u_mem.fixed_latency = 1;
    u_mem.long_percent = 0;
    for (int latency = 34; latency <= 46; latency++) begin
      paxi_aw_t failing;
      failing = make_aw(FORM_LINE, 1);
      u_mem.latency_min = latency;
      u_mem.address_resp[failing.addr] = RESP_SLVERR;
      push_write(failing);
      push_barrier(1);
      wait_idle();
      repeat (40) @(negedge clk);
      reg_read("ERROR_LOG", log_value);

      // Out of hold for the next latency
      reg_write("ERROR_LOG", 32'h8000_0000);
      reg_write("IRQ_STATUS", 32'h1F);
      reg_write("COMMAND", 32'h1);
      resumes++;
      u_mem.address_resp.delete();
      repeat (2) @(negedge clk);
    end
    if (cptp_model_stat(STAT_EXPIRIES) == 0) fail("no watchdog expiry happened");
  endtask
