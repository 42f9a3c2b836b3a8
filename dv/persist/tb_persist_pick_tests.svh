  // Issue timing and order where the pick meets a hold entry or a move of D

  // First cycle of mem_awvalid for the write at addr, within limit cycles,
  // and the first for the write at other_addr before it (0 if none)
  task automatic first_awvalid(input longint unsigned addr, input longint unsigned other_addr,
                               input int limit, output longint unsigned valid_cycle,
                               output longint unsigned other_cycle);
    valid_cycle = 0;
    other_cycle = 0;
    for (int waited = 0; waited < limit && valid_cycle == 0; waited++) begin
      @(posedge clk);
      if (mem_awvalid && mem_aw.addr == addr) valid_cycle = cycle;
      else if (mem_awvalid && mem_aw.addr == other_addr && other_cycle == 0) other_cycle = cycle;
    end
  endtask

  // A lone single-beat plain write has its last W beat near the cycle of an
  // event on another write: a failing B that enters hold, a watchdog expiry
  // that enters hold, or a B that moves D while a persistent write of a later
  // epoch waits. Its mem_awvalid must follow the beat by three cycles at most,
  // unless the older persistent write becomes issuable first and goes ahead of
  // it (issue rule 4), which the figure's condition leaves out.
  task automatic issue_near_event(input int kind);
    localparam int LATENCY = 40;
    bit met = 0;
    int older_first = 0;
    setup_windows();
    exact_timing(LATENCY);
    if (kind == 1) reg_write("TIMEOUT", 32'd200);
    for (int offset = 0; offset < 8; offset++) begin
      paxi_aw_t other = line_of(1, 1);
      paxi_aw_t held = line_of(2, 1);
      paxi_aw_t plain = line_of(3, 0);
      longint unsigned event_cycle;
      longint unsigned valid_cycle;
      longint unsigned held_cycle;
      longint unsigned beat_cycle;
      int aws = mem_aw_cycles.size();
      int bs = u_mem.b_cycle.size();
      longint unsigned expiries = cptp_model_stat(STAT_EXPIRIES);
      plain.len = 0;
      if (kind == 0) u_mem.address_resp[other.addr] = RESP_SLVERR;
      if (kind == 1) u_mem.address_lost[other.addr] = 1;
      push_write(other);
      if (kind == 2) begin
        // two ORDER barriers close epoch D and an empty epoch, and a
        // persistent write of the epoch after them waits
        push_barrier(0);
        push_barrier(0);
        while (barrier_queue.size() != 0) @(negedge clk);
        @(negedge clk);
        push_write(held);
      end
      while (mem_aw_cycles.size() == aws) @(negedge clk);
      event_cycle = mem_aw_cycles[aws] + LATENCY;
      if (kind == 1) begin
        @(negedge clk);
        event_cycle = cptp_model_expiry_due();
      end

      // The beat lands about two cycles after the push
      while (cycle + 7 - offset < event_cycle) @(negedge clk);
      push_write(plain);
      while (w_queue.size() != 0) @(negedge clk);
      first_awvalid(plain.addr, kind == 2 ? held.addr : plain.addr, 40, valid_cycle, held_cycle);
      beat_cycle = last_l2_w_cycle;
      if (held_cycle != 0) begin
        older_first++;
      end else if (valid_cycle == 0 || valid_cycle - beat_cycle > 3) begin
        fail($sformatf("offset %0d: a lone plain write with its last W beat in cycle %0d has mem_awvalid %s, the specification gives n+3 at the latest",
                       offset, beat_cycle,
                       valid_cycle == 0 ? "not within 40 cycles" : $sformatf("in n+%0d", valid_cycle - beat_cycle)));
      end

      // Where the event really fell
      if (kind == 1) begin
        wait_expiries(expiries + 1, 1000);
        met |= model_expiry.size() != 0 && model_expiry[$] == beat_cycle;
        u_mem.release_lost();
      end else begin
        while (u_mem.b_cycle.size() == bs) @(negedge clk);
        met |= u_mem.b_cycle[bs] == beat_cycle;
      end
      wait_idle();
      reg_write("ERROR_LOG", 32'h8000_0000);
      reg_write("IRQ_STATUS", 32'h1F);
      resume_if_held();
      u_mem.address_resp.delete();
      repeat (2) @(negedge clk);
    end
    if (!met) fail("in no round did the plain write's last W beat meet the event");
    if (older_first > 1) fail($sformatf("the older persistent write went first in %0d rounds, so the figure was checked in too few", older_first));
  endtask

  // Every tracker is busy, a persistent write of epoch 1 waits for D and a
  // younger plain write waits for a tracker. The last write of epoch 0 fails,
  // and RESUME is written so that it takes effect around the first cycle of
  // hold. The waiting persistent write is discarded at hold entry and is then
  // the oldest write that may be issued, so its local answer must take a
  // tracker before the plain write does (issue rule 4).
  task automatic test_resume_at_hold_entry();
    localparam int LATENCY = 300;
    bit met = 0;
    setup_windows();
    exact_timing(LATENCY);
    for (int round = 0; round < 6; round++) begin
      paxi_aw_t failing = line_of(1, 1);
      paxi_aw_t held = line_of(2, 1);
      paxi_aw_t younger = line_of(3, 0);
      longint unsigned b_cycle;
      longint unsigned answer_cycle = 0;
      longint unsigned valid_cycle = 0;
      int aws;
      int bs;
      wait_idle();
      aws = mem_aw_cycles.size();
      bs = u_mem.b_cycle.size();
      u_mem.address_resp[failing.addr] = RESP_SLVERR;
      push_write(failing);
      push_barrier(0);
      for (int i = 0; i < NUM_TRACKERS - 1; i++) begin
        paxi_aw_t filler = line_of(8 + i % 8, 0);
        u_mem.address_lost[filler.addr] = 1;
        push_write(filler);
      end
      while (barrier_queue.size() != 0) @(negedge clk);
      push_write(held);
      push_write(younger);
      while (mem_aw_cycles.size() == aws) @(negedge clk);

      // RESUME's completing cycle is stepped from n-1 to n+4 around the
      // failing B in n; n+1 makes the hold last one cycle
      while (cycle < mem_aw_cycles[aws] + LATENCY - 2 + round) @(negedge clk);
      reg_write("COMMAND", 32'h1);
      resumes++;
      while (u_mem.b_cycle.size() == bs) @(negedge clk);
      b_cycle = u_mem.b_cycle[bs];
      met |= last_apb_cycle == b_cycle + 1;

      for (int waited = 0; waited < 60 && valid_cycle == 0; waited++) begin
        @(posedge clk);
        if (l2_bvalid && l2_bready && l2_b.id == held.id && answer_cycle == 0) answer_cycle = cycle;
        if (mem_awvalid && mem_aw.addr == younger.addr) valid_cycle = cycle;
      end
      if (valid_cycle != 0 && (answer_cycle == 0 || valid_cycle <= answer_cycle)) begin
        fail($sformatf("round %0d: RESUME completing in n%s%0d after the failing B in n: the younger plain write has mem_awvalid in n+%0d before the local answer of the older discarded write (issue rule 4)",
                       round, last_apb_cycle < b_cycle ? "-" : "+",
                       last_apb_cycle < b_cycle ? b_cycle - last_apb_cycle : last_apb_cycle - b_cycle,
                       valid_cycle - b_cycle));
      end
      u_mem.release_lost();
      wait_idle();
      reg_write("ERROR_LOG", 32'h8000_0000);
      reg_write("IRQ_STATUS", 32'h1F);
      resume_if_held();
      u_mem.address_resp.delete();
    end
    if (!met) fail("in no round did RESUME take effect in the first cycle of hold");
  endtask

  task automatic pick_tests(input string name, output bit known);
    known = 1;
    case (name)
      "issue_at_hold_entry": issue_near_event(0);
      "issue_at_expiry": issue_near_event(1);
      "issue_at_drain": issue_near_event(2);
      "resume_at_hold_entry": test_resume_at_hold_entry();
      default: known = 0;
    endcase
  endtask
