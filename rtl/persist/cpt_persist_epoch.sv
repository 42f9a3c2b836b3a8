// Persist epochs, barriers and error hold
//
// We keep the current epoch E, the drained pointer D and, per epoch number, a
// count of owed persistent writes and an error flag. Barriers close E and wait
// in the queue until D moves past their epoch, which happens on the edge that
// the last owed write of D gets its B. A failed persistent write enters hold,
// in which later persistent writes are discarded and barriers are answered at
// once, so nothing waits on software until RESUME.

module cpt_persist_epoch
  import cpt_persist_pkg::*;
#(
    parameter int unsigned PORT_ENTRIES = PORT_BARRIERS,
    parameter int unsigned COUNT_W = EPOCH_COUNT_W
) (
    input logic clk,
    input logic rst_n,

    // Accepted persistent writes
    input  logic                ingress_epoch_persist_valid,
    input  logic [PEPOCH_W-1:0] ingress_epoch_persist_epoch,
    output logic [PEPOCH_W-1:0] epoch_ingress_current,

    // Downstream B and watchdog expiry
    input logic                  egress_epoch_b_valid,
    input logic  [PAXI_ID_W-1:0] egress_epoch_b_id,
    input logic  [ PEPOCH_W-1:0] egress_epoch_b_epoch,
    input logic                  egress_epoch_b_persistent,
    input resp_e                 egress_epoch_b_resp,
    input logic                  egress_epoch_expiry_valid,
    input logic  [PAXI_ID_W-1:0] egress_epoch_expiry_id,
    input logic  [ PEPOCH_W-1:0] egress_epoch_expiry_epoch,

    // Slot table
    output logic [   PEPOCH_W-1:0] epoch_slots_drained,
    output logic                   epoch_slots_hold,
    output logic [NUM_PEPOCHS-1:0] epoch_slots_discard,

    // Barrier port
    input  logic          barrier_valid,
    output logic          barrier_ready,
    input  barrier_req_t  barrier,
    output logic          barrier_resp_valid,
    input  logic          barrier_resp_ready,
    output barrier_resp_t barrier_resp,

    // Register block
    input  logic                      regs_epoch_resume,
    input  logic                      regs_epoch_drain,
    output logic                      epoch_regs_hold,
    output logic       [PEPOCH_W-1:0] epoch_regs_current_epoch,
    output logic       [PEPOCH_W-1:0] epoch_regs_drained_epoch,
    output logic       [ QUEUE_W-1:0] epoch_regs_open_barriers,
    output logic                      epoch_regs_drain_done,
    output logic                      epoch_regs_drain_error,
    output logic                      epoch_regs_log_valid,
    output error_log_t                epoch_regs_log,
    output logic       [         1:0] epoch_regs_barriers
);

  logic [   PEPOCH_W-1:0] current_q;
  logic [   PEPOCH_W-1:0] drained_q;
  logic [   PEPOCH_W-1:0] failed_q;
  logic                   hold_q;
  logic                   active_q;

  logic [NUM_PEPOCHS-1:0] discard_epoch;

  // Out of reset
  // Holds barrier_ready low until the first edge after reset.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
    end else if (!active_q) begin
      active_q <= 1'b1;
    end
  end

  // Barrier handshakes
  // A port barrier in the cycle that RESUME arrives is still a hold barrier,
  // because barrier_ready comes from flops. A drain in that cycle follows the
  // RESUME.
  logic [PEPOCH_W-1:0] live_span;
  logic                port_accept;
  logic                port_hold;
  logic                port_close;
  logic                drain_hold;
  logic                drain_refuse;
  logic                drain_close;
  logic                epoch_close;
  logic                entry_free_any;
  logic                drain_open_q;

  assign live_span    = current_q - drained_q;
  assign port_accept  = barrier_valid && barrier_ready;
  assign port_hold    = port_accept && hold_q;
  assign port_close   = port_accept && !hold_q;
  assign drain_hold   = regs_epoch_drain && hold_q && !regs_epoch_resume;

  // Live epochs are bounded by the queue, except after a hold has freed
  // entries of epochs still owed. A drain that would pass the bound then
  // completes at once with an error, so epoch numbers never alias.
  assign drain_refuse = regs_epoch_drain && !drain_hold &&
      (live_span > PEPOCH_W'(PORT_ENTRIES));
  assign drain_close  = regs_epoch_drain && !drain_hold && !drain_refuse;
  assign epoch_close  = port_close || drain_close;

  // In hold no epoch closes, so a free entry is enough
  always_comb begin
    if (!active_q) begin
      barrier_ready = 1'b0;
    end else if (hold_q) begin
      barrier_ready = entry_free_any;
    end else begin
      barrier_ready = entry_free_any &&
          (live_span < PEPOCH_W'(PORT_ENTRIES + (drain_open_q ? 1 : 0)));
    end
  end

  // Owed writes per epoch
  // A persistent write taken in hold is discarded at once and never counted.
  // A watchdog expiry ends the write's debt, and the egress marks its late B
  // as not persistent.
  // An epoch after F in hold has only discarded writes, because none of them
  // has been issued, so its count is cleared and its error flag set.
  logic [NUM_PEPOCHS-1:0] count_inc;
  logic [NUM_PEPOCHS-1:0] count_dec_b;
  logic [NUM_PEPOCHS-1:0] count_dec_expiry;
  logic [NUM_PEPOCHS-1:0] count_clear;
  logic [NUM_PEPOCHS-1:0] error_set;
  logic [NUM_PEPOCHS-1:0] error_q;
  logic [NUM_PEPOCHS-1:0] error_clear;
  logic [    COUNT_W-1:0] count_q          [NUM_PEPOCHS];
  logic                   b_persist;
  logic                   b_failed;
  logic                   accept_q;
  logic                   accept_hold_q;
  logic [   PEPOCH_W-1:0] accept_epoch_q;
  logic [NUM_PEPOCHS-1:0] accept_pending;

  // Accepted writes
  // We take the AW event a cycle late, off the window compare path. Until it
  // is counted, D treats it as owed. A write taken in hold flags its epoch
  // instead, and D cannot pass that epoch before then, since hold closes no
  // epoch.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accept_q       <= 1'b0;
      accept_hold_q  <= 1'b0;
      accept_epoch_q <= '0;
    end else begin
      accept_q       <= ingress_epoch_persist_valid;
      accept_hold_q  <= hold_q;
      accept_epoch_q <= ingress_epoch_persist_epoch;
    end
  end

  assign b_persist = egress_epoch_b_valid && egress_epoch_b_persistent;
  assign b_failed  = b_persist &&
      ((egress_epoch_b_resp == RESP_SLVERR) || (egress_epoch_b_resp == RESP_DECERR));

  always_comb begin
    for (int e = 0; e < NUM_PEPOCHS; e++) begin
      accept_pending[e] = accept_q && (accept_epoch_q == PEPOCH_W'(e));
      count_inc[e] = accept_pending[e] && !accept_hold_q;
      count_dec_b[e] = b_persist && (egress_epoch_b_epoch == PEPOCH_W'(e));
      count_dec_expiry[e] = egress_epoch_expiry_valid &&
          (egress_epoch_expiry_epoch == PEPOCH_W'(e));
      count_clear[e] = discard_epoch[e] && ((count_q[e] != '0) || count_inc[e]);
      error_set[e] = (b_failed && (egress_epoch_b_epoch == PEPOCH_W'(e))) ||
          count_dec_expiry[e] ||
          (accept_pending[e] && accept_hold_q) ||
          count_clear[e];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int e = 0; e < NUM_PEPOCHS; e++) begin
        count_q[e] <= '0;
      end
    end else begin
      for (int e = 0; e < NUM_PEPOCHS; e++) begin
        if (count_clear[e]) begin
          count_q[e] <= '0;
        end else if (count_inc[e] || count_dec_b[e] || count_dec_expiry[e]) begin
          count_q[e] <= count_q[e] + COUNT_W'(count_inc[e]) - COUNT_W'(count_dec_b[e]) -
              COUNT_W'(count_dec_expiry[e]);
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_q <= '0;
    end else begin
      for (int e = 0; e < NUM_PEPOCHS; e++) begin
        if (error_set[e] || error_clear[e]) begin
          error_q[e] <= !error_clear[e];
        end
      end
    end
  end

  // Drained pointer
  // D moves on the edge at which the count of D reaches zero, so the pick
  // sees the new D one cycle after the B stage. A write of D still to be
  // counted keeps D where it is.
  logic [COUNT_W-1:0] drained_count;
  logic [COUNT_W-1:0] drained_dec;
  logic               drain_advance;
  logic               drained_error;

  assign drained_count = discard_epoch[drained_q] ? '0 :
      (count_q[drained_q] + COUNT_W'(count_inc[drained_q]));
  assign drained_dec = COUNT_W'(count_dec_b[drained_q]) + COUNT_W'(count_dec_expiry[drained_q]);
  assign drain_advance = (drained_q != current_q) && (drained_count == drained_dec);
  assign drained_error = error_q[drained_q] || error_set[drained_q];

  always_comb begin
    for (int e = 0; e < NUM_PEPOCHS; e++) begin
      error_clear[e] = drain_advance && (drained_q == PEPOCH_W'(e));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      current_q <= '0;
      drained_q <= '0;
    end else begin
      if (epoch_close) begin
        current_q <= current_q + 1'b1;
      end
      if (drain_advance) begin
        drained_q <= drained_q + 1'b1;
      end
    end
  end

  // Hold and the failed epoch
  // Only epoch D issues, and D cannot pass a write still out, so every
  // failure is of epoch D and a failure in hold sets F to D again. Once D has
  // passed F in hold no failure can come, and a flop remembers that case so
  // that F is kept all the same.
  logic                fail_any;
  logic [PEPOCH_W-1:0] fail_epoch;
  logic                fail_from_expiry;
  logic                hold_stay;
  logic                hold_d;
  logic                failed_keep;
  logic [PEPOCH_W-1:0] failed_d;
  logic                passed_q;
  logic                passed_d;

  assign fail_any  = b_failed || egress_epoch_expiry_valid;
  assign hold_stay = hold_q && !regs_epoch_resume;
  assign hold_d    = fail_any || hold_stay;

  always_comb begin
    fail_from_expiry = !b_failed;
    fail_epoch = fail_from_expiry ? egress_epoch_expiry_epoch : egress_epoch_b_epoch;
    failed_keep = hold_stay && passed_q;
    failed_d = failed_keep ? failed_q : fail_epoch;
  end


  always_comb begin
    if (fail_any && !failed_keep) begin
      passed_d = drain_advance && (drained_q == fail_epoch);
    end else if (hold_stay) begin
      passed_d = passed_q || (drain_advance && (drained_q == failed_q));
    end else begin
      passed_d = 1'b0;
    end
  end

  // A failure also ends at once the wait of the entries of its epoch and
  // later, which are all waiting entries since the failure is of epoch D. So
  // a B that empties F and fails answers as in hold.

  // Epochs after F in hold, registered
  // The mask is computed from the next F, E and hold, so it equals the rule on
  // the registered state and reaches the slot table's pick from flops. Live
  // epochs run from D to E and E stays put in hold, so the epochs after F are
  // those from F + 1 to E, also once D has passed F. The candidates for the
  // next F get their sets side by side, and the pick of F only selects.
  logic [NUM_PEPOCHS-1:0] discard_d;
  logic [   PEPOCH_W-1:0] current_next;
  logic [NUM_PEPOCHS-1:0] after_failed;
  logic [NUM_PEPOCHS-1:0] after_b;
  logic [NUM_PEPOCHS-1:0] after_expiry;

  function automatic logic [NUM_PEPOCHS-1:0] epochs_after(input logic [PEPOCH_W-1:0] first,
                                                          input logic [PEPOCH_W-1:0] last);
    for (int e = 0; e < NUM_PEPOCHS; e++) begin
      epochs_after[e] = (PEPOCH_W'(e) != first) && ((PEPOCH_W'(e) - first) <= (last - first));
    end
  endfunction

  // Both values of the next E are tried, and the barrier handshake, which
  // comes late in the cycle, only selects.
  assign current_next = current_q + 1'b1;
  assign after_failed = epoch_close ? epochs_after(
      failed_q, current_next
  ) : epochs_after(
      failed_q, current_q
  );
  assign after_b = epoch_close ? epochs_after(
      egress_epoch_b_epoch, current_next
  ) : epochs_after(
      egress_epoch_b_epoch, current_q
  );
  assign after_expiry = epoch_close ? epochs_after(
      egress_epoch_expiry_epoch, current_next
  ) : epochs_after(
      egress_epoch_expiry_epoch, current_q
  );

  always_comb begin
    if (!hold_d) begin
      discard_d = '0;
    end else if (!fail_any || failed_keep) begin
      discard_d = after_failed;
    end else if (fail_from_expiry) begin
      discard_d = after_expiry;
    end else begin
      discard_d = after_b;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      passed_q      <= 1'b0;
      discard_epoch <= '0;
    end else begin
      passed_q      <= passed_d;
      discard_epoch <= discard_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_q <= 1'b0;
    end else begin
      if (fail_any || regs_epoch_resume) begin
        hold_q <= fail_any || hold_stay;
      end
    end
  end

  // F is loaded with every failure and read only in hold, so it has no reset
  always_ff @(posedge clk) begin
    if (fail_any) begin
      failed_q <= failed_d;
    end
  end

  // Sticky error bits of the two consumers
  // A DURABLE answer that D releases reports and clears the consumer's bit.
  // Answers forced by hold leave it alone.
  logic                    sticky_port_q;
  logic                    sticky_drain_q;
  logic                    port_release;
  logic [PORT_ENTRIES-1:0] entry_release;
  logic                    drain_release;
  logic                    drain_kill;

  assign port_release = |entry_release;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sticky_port_q  <= 1'b0;
      sticky_drain_q <= 1'b0;
    end else if (drain_advance) begin
      sticky_port_q  <= !port_release && (sticky_port_q || drained_error);
      sticky_drain_q <= !drain_release && (sticky_drain_q || drained_error);
    end
  end

  // Port queue entries
  // An entry is open from its handshake until D has moved past its epoch (or
  // hold has ended its wait) and its answer has left. ORDER answers are owed
  // from the handshake, DURABLE answers from the release.
  // A barrier accepted in hold whose answer cannot go straight to the response
  // register takes a free entry that only owes that answer. It is never open,
  // so it waits for nothing and OPEN_BARRIERS leaves it out.
  logic [ PORT_ENTRIES-1:0] entry_open_q;
  logic [ PORT_ENTRIES-1:0] entry_wait_q;
  logic [ PORT_ENTRIES-1:0] entry_durable_q;
  logic [ PORT_ENTRIES-1:0] entry_answer_q;
  logic [ PORT_ENTRIES-1:0] entry_error_q;
  logic [     PEPOCH_W-1:0] entry_epoch_q    [PORT_ENTRIES];
  logic [BARRIER_TAG_W-1:0] entry_tag_q      [PORT_ENTRIES];
  logic [ PORT_ENTRIES-1:0] entry_alloc;
  logic [ PORT_ENTRIES-1:0] entry_kill;
  logic [ PORT_ENTRIES-1:0] entry_passed;
  logic [ PORT_ENTRIES-1:0] entry_sent;
  logic [ PORT_ENTRIES-1:0] entry_answer_d;
  logic [ PORT_ENTRIES-1:0] entry_error_d;

  // Lowest free entry
  logic [ PORT_ENTRIES-1:0] entry_free;
  logic [ PORT_ENTRIES-1:0] entry_first_free;

  assign entry_free = ~(entry_open_q | entry_answer_q);

  always_comb begin
    logic found;
    found = 1'b0;
    for (int k = 0; k < PORT_ENTRIES; k++) begin
      entry_first_free[k] = entry_free[k] && !found;
      found = found || entry_free[k];
    end
  end

  assign entry_free_any = |entry_free;
  assign entry_alloc = port_accept ? entry_first_free : '0;

  // A waiting entry is of epoch D or later, and F was D at the failure, so the
  // failure and then hold end the wait of every waiting entry without looking
  // at its epoch. A barrier taken in the failure's own cycle never waits, and
  // a DURABLE one then owes its ERROR from the same edge as the others.
  always_comb begin
    for (int k = 0; k < PORT_ENTRIES; k++) begin
      entry_passed[k] = entry_wait_q[k] && drain_advance && (entry_epoch_q[k] == drained_q);
      entry_kill[k] = entry_wait_q[k] && (hold_q || fail_any);
      entry_release[k] = entry_passed[k] && !entry_kill[k] && entry_wait_q[k] && entry_durable_q[k];
    end
  end

  // Response register
  // It takes the oldest owed answer of the entries, or else the answer of a
  // barrier accepted in this cycle, which is how an ORDER answer reaches the
  // port in the cycle after its handshake.
  logic                             resp_valid_q;
  barrier_resp_t                    resp_q;
  logic                             resp_load;
  logic          [PORT_ENTRIES-1:0] resp_from_entry;
  logic                             resp_from_new;
  logic                             resp_any;
  barrier_resp_t                    resp_d;
  barrier_resp_t                    entry_resp;
  logic          [PORT_ENTRIES-1:0] answer_first;
  logic                             answer_owed;
  logic                             new_answer;
  logic                             new_error;
  logic                             new_killed;

  assign resp_load   = !resp_valid_q || barrier_resp_ready;
  assign new_answer  = port_hold || (port_close && (barrier.kind == BARRIER_ORDER));
  assign new_error   = port_hold && (barrier.kind == BARRIER_DURABLE);
  assign new_killed  = port_close && fail_any && (barrier.kind == BARRIER_DURABLE);
  assign answer_owed = |entry_answer_q;

  // Answer age
  // answer_older_q[i][j], kept for i < j only, is set when the answer of entry
  // i goes before that of entry j. An answer in its first owed cycle goes
  // behind every answer owed before, and the matrix takes it in at the end of
  // that cycle, from flops only, to keep it off the D and handshake paths.
  // Among answers new in one cycle, one that its barrier brought goes first,
  // because a DURABLE answer whose wait has just ended is ready a cycle later.
  // Other ties go in entry order.
  logic [PORT_ENTRIES-1:0] answer_older_q[PORT_ENTRIES];
  logic [PORT_ENTRIES-1:0] answer_older  [PORT_ENTRIES];
  logic [PORT_ENTRIES-1:0] answer_seen_q;
  logic [PORT_ENTRIES-1:0] answer_new;
  logic [PORT_ENTRIES-1:0] answer_early;

  assign answer_new   = entry_answer_q & ~answer_seen_q;
  assign answer_early = ~(entry_open_q & entry_durable_q);

  always_comb begin
    for (int i = 0; i < PORT_ENTRIES; i++) begin
      answer_older[i] = '0;
      for (int j = i + 1; j < PORT_ENTRIES; j++) begin
        if (answer_new[i] || answer_new[j]) begin
          answer_older[i][j] = answer_new[j] && !(answer_new[i] && answer_early[j]);
        end else begin
          answer_older[i][j] = answer_older_q[i][j];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      answer_seen_q <= '0;
      for (int i = 0; i < PORT_ENTRIES; i++) begin
        answer_older_q[i] <= '0;
      end
    end else begin
      answer_seen_q <= entry_answer_q;
      for (int i = 0; i < PORT_ENTRIES; i++) begin
        answer_older_q[i] <= answer_older[i];
      end
    end
  end

  always_comb begin
    for (int i = 0; i < PORT_ENTRIES; i++) begin
      answer_first[i] = entry_answer_q[i];
      for (int j = 0; j < PORT_ENTRIES; j++) begin
        if ((j < i) && entry_answer_q[j] && answer_older[j][i]) begin
          answer_first[i] = 1'b0;
        end
        if ((j > i) && entry_answer_q[j] && !answer_older[i][j]) begin
          answer_first[i] = 1'b0;
        end
      end
    end
  end

  always_comb begin
    entry_resp = '0;
    for (int k = 0; k < PORT_ENTRIES; k++) begin
      if (answer_first[k]) begin
        entry_resp.tag   = entry_resp.tag | entry_tag_q[k];
        entry_resp.error = entry_resp.error | entry_error_q[k];
      end
    end
    resp_d = answer_owed ? entry_resp : '{tag: barrier.tag, error: new_error};
    resp_from_entry = resp_load ? answer_first : '0;
    resp_from_new = resp_load && new_answer && !answer_owed;
    resp_any = answer_owed || new_answer;
  end

  assign entry_sent = resp_from_entry;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      resp_valid_q <= 1'b0;
    end else if (resp_load) begin
      resp_valid_q <= resp_any;
    end
  end

  always_ff @(posedge clk) begin
    if (resp_load && resp_any) begin
      resp_q <= resp_d;
    end
  end

  assign barrier_resp_valid = resp_valid_q;
  assign barrier_resp       = resp_q;

  // Owed answers
  always_comb begin
    for (int k = 0; k < PORT_ENTRIES; k++) begin
      entry_answer_d[k] = entry_answer_q[k];
      entry_error_d[k]  = entry_error_q[k];
      if (entry_alloc[k]) begin
        entry_answer_d[k] = (new_answer && !resp_from_new) || new_killed;
        entry_error_d[k]  = new_error || new_killed;
      end else if (entry_sent[k]) begin
        entry_answer_d[k] = 1'b0;
      end else if ((entry_kill[k] || entry_passed[k]) && entry_wait_q[k] &&
                   entry_durable_q[k]) begin
        entry_answer_d[k] = 1'b1;
        entry_error_d[k]  = entry_kill[k] || sticky_port_q || drained_error;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_open_q    <= '0;
      entry_wait_q    <= '0;
      entry_durable_q <= '0;
      entry_answer_q  <= '0;
      entry_error_q   <= '0;
      for (int k = 0; k < PORT_ENTRIES; k++) begin
        entry_epoch_q[k] <= '0;
        entry_tag_q[k]   <= '0;
      end
    end else begin
      entry_answer_q <= entry_answer_d;
      entry_error_q  <= entry_error_d;
      for (int k = 0; k < PORT_ENTRIES; k++) begin
        if (entry_alloc[k]) begin
          entry_open_q[k]    <= !hold_q;
          entry_wait_q[k]    <= !hold_q && !fail_any;
          entry_durable_q[k] <= barrier.kind == BARRIER_DURABLE;
          entry_epoch_q[k]   <= current_q;
          entry_tag_q[k]     <= barrier.tag;
        end else begin
          if (entry_kill[k] || entry_passed[k]) begin
            entry_wait_q[k] <= 1'b0;
          end
          if (!entry_wait_q[k] && (!entry_answer_q[k] || entry_sent[k])) begin
            entry_open_q[k] <= 1'b0;
          end
        end
      end
    end
  end

  // Drain entry
  logic                drain_done_q;
  logic                drain_error_q;
  logic [PEPOCH_W-1:0] drain_epoch_q;
  logic                drain_passed;

  assign drain_passed = drain_open_q && drain_advance && (drain_epoch_q == drained_q);
  assign drain_kill    = drain_open_q && (hold_q || fail_any);
  assign drain_release = drain_passed && !drain_kill;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_open_q  <= 1'b0;
      drain_epoch_q <= '0;
      drain_done_q  <= 1'b0;
      drain_error_q <= 1'b0;
    end else begin
      drain_done_q <= 1'b0;
      if (drain_close) begin
        drain_open_q  <= 1'b1;
        drain_epoch_q <= current_q;
      end else if (drain_kill || drain_passed) begin
        drain_open_q <= 1'b0;
      end
      if (drain_hold || drain_refuse || drain_kill) begin
        drain_done_q  <= 1'b1;
        drain_error_q <= 1'b1;
      end else if (drain_passed) begin
        drain_done_q  <= 1'b1;
        drain_error_q <= sticky_drain_q || drained_error;
      end
    end
  end

  // Error log pulse, the B ahead of an expiry in the same cycle
  logic       log_valid_q;
  error_log_t log_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      log_valid_q <= 1'b0;
      log_q       <= '0;
    end else begin
      log_valid_q <= fail_any;
      if (b_failed) begin
        log_q <= '{
            id: egress_epoch_b_id,
            epoch: egress_epoch_b_epoch,
            cause: (egress_epoch_b_resp == RESP_DECERR) ? CAUSE_DECERR : CAUSE_SLVERR
        };
      end else if (egress_epoch_expiry_valid) begin
        log_q <= '{
            id: egress_epoch_expiry_id,
            epoch: egress_epoch_expiry_epoch,
            cause: CAUSE_TIMEOUT
        };
      end
    end
  end

  // Outputs
  logic [QUEUE_W-1:0] open_count;

  always_comb begin
    open_count = QUEUE_W'(drain_open_q);
    for (int k = 0; k < PORT_ENTRIES; k++) begin
      open_count = open_count + QUEUE_W'(entry_open_q[k]);
    end
  end

  assign epoch_ingress_current    = current_q;
  assign epoch_slots_drained      = drained_q;
  assign epoch_slots_hold         = hold_q;
  assign epoch_slots_discard      = discard_epoch;
  assign epoch_regs_hold          = hold_q;
  assign epoch_regs_current_epoch = current_q;
  assign epoch_regs_drained_epoch = drained_q;
  assign epoch_regs_open_barriers = open_count;
  assign epoch_regs_drain_done    = drain_done_q;
  assign epoch_regs_drain_error   = drain_error_q;
  assign epoch_regs_log_valid     = log_valid_q;
  assign epoch_regs_log           = log_q;
  assign epoch_regs_barriers      = 2'(port_accept) + 2'(regs_epoch_drain);

endmodule
