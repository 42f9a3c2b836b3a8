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

  // Two malformed writes are the next picks while an older plain write (A)
  // waits in the downstream AW with mem_awready low, and a persistent write
  // of the next epoch (M) sits between them and a younger plain write (Y).
  // A's AW handshake is stepped from three cycles before to three after the
  // failing B of epoch 0, and round 3 puts both in one cycle n. Hold makes M a
  // local answer, and from then on M is older than Y, so its SLVERR must not
  // come after Y reaches mem_awvalid (issue rule 4). The two may fall in one
  // cycle, because the specification gives no latency from a local answer's
  // issue to its B.
  task automatic test_hold_two_local_answers();
    localparam int LATENCY = 60;
    int met_rounds[$];
    setup_windows();
    exact_timing(LATENCY);
    for (int round = 0; round < 7; round++) begin
      int offset = round - 3;
      paxi_aw_t failing = line_of(4, 1);
      paxi_aw_t owed = line_of(7, 1);
      paxi_aw_t waiting = line_of(6, 0);
      paxi_aw_t first_local = line_of(5, 0);
      paxi_aw_t second_local = line_of(1, 0);
      paxi_aw_t discarded = line_of(2, 1);
      paxi_aw_t younger = line_of(3, 0);
      longint unsigned due;
      longint unsigned target;
      longint unsigned b_cycle;
      longint unsigned waiting_cycle = 0;
      longint unsigned answer_cycle = 0;
      longint unsigned valid_cycle = 0;
      logic [1:0] answer_resp = '0;
      int aws;
      int bs;

      // Single beats, so that every beat is in well before the failing B
      waiting.len = 0;
      first_local.len = 0;
      first_local.burst = BURST_FIXED;
      second_local.len = 0;
      second_local.burst = BURST_FIXED;
      discarded.len = 0;
      younger.len = 0;

      // X1 fails, X2 never answers until released, so epoch 0 stays owed
      wait_idle();
      aws = mem_aw_cycles.size();
      bs = u_mem.b_cycle.size();
      u_mem.address_resp[failing.addr] = RESP_SLVERR;
      u_mem.address_lost[owed.addr] = 1;
      push_write(failing);
      push_write(owed);
      while (mem_aw_cycles.size() < aws + 2) @(negedge clk);
      u_mem.aw_ready_percent = 0;
      if (mem_aw_order[aws] != failing.addr) fail($sformatf("round %0d: the failing write was not issued first", round));
      due = mem_aw_cycles[aws] + LATENCY;
      target = longint'(due) + offset;

      push_barrier(0);
      while (barrier_queue.size() != 0) @(negedge clk);
      while (cycle + 20 < due) @(negedge clk);
      push_write(waiting);
      push_write(first_local);
      push_write(second_local);
      push_write(discarded);
      push_write(younger);

      // mem_awready rises for A's handshake in the target cycle, drawn by
      // the memory at the falling edge inside that cycle
      for (int waited = 0; waited < 100 && (answer_cycle == 0 || valid_cycle == 0); waited++) begin
        @(posedge clk);
        if (cycle + 1 == target) u_mem.aw_ready_percent = 100;
        if (mem_awvalid && mem_awready && mem_aw.addr == waiting.addr) waiting_cycle = cycle;
        if (l2_bvalid && l2_bready && l2_b.id == discarded.id && answer_cycle == 0) begin
          answer_cycle = cycle;
          answer_resp = l2_b.resp;
        end
        if (mem_awvalid && mem_aw.addr == younger.addr && valid_cycle == 0) valid_cycle = cycle;
      end
      u_mem.aw_ready_percent = 100;

      if (u_mem.b_cycle.size() == bs) begin
        fail($sformatf("round %0d: the failing write had no downstream B", round));
        b_cycle = due;
      end else begin
        b_cycle = u_mem.b_cycle[bs];
      end
      if (waiting_cycle != target) begin
        fail($sformatf("round %0d: A's AW handshake in cycle %0d, the stimulus needs it in %0d",
                       round, waiting_cycle, target));
      end
      if (waiting_cycle == b_cycle && last_l2_w_cycle < b_cycle) begin
        met_rounds.push_back(round);
        $display("round %0d: A's AW handshake and the failing B are both in cycle %0d, every beat in by %0d",
                 round, b_cycle, last_l2_w_cycle);
      end

      // Every round: M answered with SLVERR, and Y forwarded
      if (answer_cycle == 0) begin
        fail($sformatf("round %0d: no upstream B for the write discarded at hold entry within 100 cycles", round));
      end else if (answer_resp != RESP_SLVERR) begin
        fail($sformatf("round %0d: the write discarded at hold entry was answered with BRESP %0d, expected SLVERR",
                       round, answer_resp));
      end
      if (valid_cycle == 0) begin
        fail($sformatf("round %0d: the younger plain write had no mem_awvalid within 100 cycles", round));
      end

      // Y at mem_awvalid by the first cycle of hold left its slot before
      // hold began, so the order is judged only from the second cycle on
      if (valid_cycle > b_cycle + 2 && answer_cycle > valid_cycle) begin
        fail($sformatf("round %0d: A's AW handshake in n%s%0d after the failing B in n: the younger plain write has mem_awvalid in n+%0d, before the SLVERR of the older write discarded at hold entry in n+%0d (issue rule 4)",
                       round, waiting_cycle < b_cycle ? "-" : "+",
                       waiting_cycle < b_cycle ? b_cycle - waiting_cycle : waiting_cycle - b_cycle,
                       valid_cycle - b_cycle, answer_cycle - b_cycle));
      end

      u_mem.release_lost();
      wait_idle();
      reg_write("ERROR_LOG", 32'h8000_0000);
      reg_write("IRQ_STATUS", 32'h1F);
      resume_if_held();
      u_mem.address_resp.delete();
      repeat (2) @(negedge clk);
    end
    if (met_rounds.size() == 0) fail("in no round did A's AW handshake meet the failing B with every beat in before it");
  endtask

  task automatic pick_tests(input string name, output bit known);
    known = 1;
    case (name)
      "issue_at_hold_entry": issue_near_event(0);
      "issue_at_expiry": issue_near_event(1);
      "issue_at_drain": issue_near_event(2);
      "resume_at_hold_entry": test_resume_at_hold_entry();
      "hold_two_local_answers": test_hold_two_local_answers();
      default: known = 0;
    endcase
  endtask
