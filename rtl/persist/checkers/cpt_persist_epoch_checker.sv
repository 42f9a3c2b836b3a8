// Persist epoch unit assertions

// The lint tool counts rst_n in disable iff as a synchronous use of an
// asynchronous reset, which is intended here.
/* verilator lint_off SYNCASYNCNET */

module cpt_persist_epoch_checker
  import cpt_persist_pkg::*;
#(
    parameter int unsigned PORT_ENTRIES = PORT_BARRIERS,
    parameter int unsigned COUNT_W = EPOCH_COUNT_W
) (
    input logic clk,
    input logic rst_n,

    input logic                ingress_epoch_persist_valid,
    input logic [PEPOCH_W-1:0] ingress_epoch_persist_epoch,
    input logic [PEPOCH_W-1:0] epoch_ingress_current,

    input logic                egress_epoch_b_valid,
    input logic [PEPOCH_W-1:0] egress_epoch_b_epoch,
    input logic                egress_epoch_b_persistent,
    input logic                egress_epoch_expiry_valid,
    input logic [PEPOCH_W-1:0] egress_epoch_expiry_epoch,

    input logic [   PEPOCH_W-1:0] epoch_slots_drained,
    input logic                   epoch_slots_hold,
    input logic [NUM_PEPOCHS-1:0] epoch_slots_discard,

    input logic          barrier_valid,
    input logic          barrier_ready,
    input barrier_req_t  barrier,
    input logic          barrier_resp_valid,
    input logic          barrier_resp_ready,
    input barrier_resp_t barrier_resp,

    input logic               regs_epoch_drain,
    input logic [QUEUE_W-1:0] epoch_regs_open_barriers,
    input logic               epoch_regs_drain_done,

    // Answer holders, from inside the unit
    input logic [PORT_ENTRIES-1:0] entry_answer_q,
    input logic [PORT_ENTRIES-1:0] entry_open_q,
    input logic [PORT_ENTRIES-1:0] entry_durable_q,
    input logic [PORT_ENTRIES-1:0] resp_from_entry,
    input logic                    resp_from_new
);

  localparam int unsigned LIVE_SPAN = PORT_ENTRIES + 1;
  localparam int unsigned ANSWER_W = 8;

  logic [PEPOCH_W-1:0] current;
  logic [PEPOCH_W-1:0] drained;

  assign current = epoch_ingress_current;
  assign drained = epoch_slots_drained;

  // Owed persistent writes, counted here from the unit's inputs
  // Writes taken in hold are never owed, an epoch that hold discards owes
  // nothing, and an expiry ends a write's debt.
  logic [COUNT_W-1:0] owed_q         [NUM_PEPOCHS];
  logic               owed_in_range;
  logic               owed_underflow;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int e = 0; e < NUM_PEPOCHS; e++) begin
        owed_q[e] <= '0;
      end
    end else begin
      for (int e = 0; e < NUM_PEPOCHS; e++) begin
        if (epoch_slots_discard[e]) begin
          owed_q[e] <= '0;
        end else begin
          owed_q[e] <= owed_q[e] + COUNT_W'(ingress_epoch_persist_valid && !epoch_slots_hold &&
                                            (ingress_epoch_persist_epoch == PEPOCH_W'(e)))
              - COUNT_W'(egress_epoch_b_valid && egress_epoch_b_persistent &&
                         (egress_epoch_b_epoch == PEPOCH_W'(e)))
              - COUNT_W'(egress_epoch_expiry_valid && (egress_epoch_expiry_epoch == PEPOCH_W'(e)));
        end
      end
    end
  end

  always_comb begin
    owed_in_range  = 1'b1;
    owed_underflow = 1'b0;
    for (int e = 0; e < NUM_PEPOCHS; e++) begin
      if ((owed_q[e] != '0) && !epoch_slots_discard[e] &&
          ((PEPOCH_W'(e) - drained) > (current - drained))) begin
        owed_in_range = 1'b0;
      end
    end
    if (egress_epoch_b_valid && egress_epoch_b_persistent && (owed_q[egress_epoch_b_epoch] == '0)) begin
      owed_underflow = 1'b1;
    end
    if (egress_epoch_expiry_valid && (owed_q[egress_epoch_expiry_epoch] == '0)) begin
      owed_underflow = 1'b1;
    end
  end

  // Persist order
  // D never passes an epoch with persistent writes owed, and at most
  // PORT_ENTRIES + 2 epochs are live, so epoch numbers never alias.
  a_drained_owed :
  assert property (@(posedge clk) disable iff (!rst_n) owed_in_range);

  a_live_epochs :
  assert property (@(posedge clk) disable iff (!rst_n) (current - drained) <= PEPOCH_W'(LIVE_SPAN));

  a_epochs_step :
  assert property (@(posedge clk) disable iff (!rst_n) ((drained - $past(
      drained
  )) <= PEPOCH_W'(1)) && ((current - $past(
      current
  )) <= PEPOCH_W'(1)));

  // Only epoch D issues and D cannot pass an owed write, so every persistent B
  // and expiry is of epoch D. The hold logic relies on it.
  a_out_at_drained :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((egress_epoch_b_valid && egress_epoch_b_persistent) |-> egress_epoch_b_epoch == drained) and
      (egress_epoch_expiry_valid |-> egress_epoch_expiry_epoch == drained));

  a_owed_known :
  assert property (@(posedge clk) disable iff (!rst_n) !owed_underflow);

  a_stamp_current :
  assert property (@(posedge clk) disable iff (!rst_n)
      ingress_epoch_persist_valid |-> ingress_epoch_persist_epoch == current);

  // Barrier handshakes
  a_barrier_hold_request :
  assert property (@(posedge clk) disable iff (!rst_n)
      barrier_valid && !barrier_ready |=> barrier_valid && $stable(
      barrier
  ));

  a_resp_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      barrier_resp_valid && !barrier_resp_ready |=> barrier_resp_valid && $stable(
      barrier_resp
  ));

  a_ready_entries :
  assert property (@(posedge clk) disable iff (!rst_n)
      barrier_ready && !epoch_slots_hold |-> epoch_regs_open_barriers <= QUEUE_W'(PORT_ENTRIES));

  // Every accepted barrier gets exactly one answer
  logic [ANSWER_W-1:0] answers_owed_q;
  logic                accept;
  logic                answer;

  assign accept = barrier_valid && barrier_ready;
  assign answer = barrier_resp_valid && barrier_resp_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      answers_owed_q <= '0;
    end else if (accept != answer) begin
      answers_owed_q <= accept ? answers_owed_q + 1'b1 : answers_owed_q - 1'b1;
    end
  end

  a_answer_has_request :
  assert property (@(posedge clk) disable iff (!rst_n) answer |-> (answers_owed_q != '0) || accept);

  // Eight entries and the response register
  a_answers_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      answers_owed_q <= ANSWER_W'(PORT_ENTRIES + 1));

  a_resp_after_request :
  assert property (@(posedge clk) disable iff (!rst_n) barrier_resp_valid |-> answers_owed_q != '0);

  // Answer order
  // We give each owed entry answer the first cycle in which it could be on
  // barrier_resp. An ORDER answer and the answer of a barrier taken in hold
  // could have gone straight to the register, so they are ready in the cycle
  // they show up in the entry. The DURABLE answer of an open entry shows up
  // when its wait ends and is ready a cycle later. The register must take the
  // answer with the earliest such cycle, and a barrier of this cycle (ready in
  // the next) only when nothing is older.
  localparam int unsigned CYCLE_W = 32;

  logic [     CYCLE_W-1:0] cycle_q;
  logic [PORT_ENTRIES-1:0] answer_seen_q;
  logic [     CYCLE_W-1:0] ready_cycle_q  [PORT_ENTRIES];
  logic [     CYCLE_W-1:0] ready_cycle    [PORT_ENTRIES];
  logic [     CYCLE_W-1:0] oldest_ready;
  logic                    answer_pending;
  logic                    resp_free;
  logic                    new_answer;
  logic                    order_kept;

  always_comb begin
    for (int k = 0; k < PORT_ENTRIES; k++) begin
      if (entry_answer_q[k] && !answer_seen_q[k]) begin
        ready_cycle[k] = cycle_q + CYCLE_W'(entry_open_q[k] && entry_durable_q[k]);
      end else begin
        ready_cycle[k] = ready_cycle_q[k];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_q       <= '0;
      answer_seen_q <= '0;
      for (int k = 0; k < PORT_ENTRIES; k++) begin
        ready_cycle_q[k] <= '0;
      end
    end else begin
      cycle_q       <= cycle_q + 1'b1;
      answer_seen_q <= entry_answer_q;
      for (int k = 0; k < PORT_ENTRIES; k++) begin
        ready_cycle_q[k] <= ready_cycle[k];
      end
    end
  end

  always_comb begin
    oldest_ready   = '1;
    answer_pending = |entry_answer_q;
    for (int k = 0; k < PORT_ENTRIES; k++) begin
      if (entry_answer_q[k] && (ready_cycle[k] < oldest_ready)) begin
        oldest_ready = ready_cycle[k];
      end
    end
    order_kept = !resp_from_new || !answer_pending || (oldest_ready > cycle_q);
    for (int k = 0; k < PORT_ENTRIES; k++) begin
      if (resp_from_entry[k] && (!entry_answer_q[k] || (ready_cycle[k] != oldest_ready))) begin
        order_kept = 1'b0;
      end
    end
  end

  assign resp_free  = !barrier_resp_valid || barrier_resp_ready;
  assign new_answer = accept && (epoch_slots_hold || (barrier.kind == BARRIER_ORDER));

  a_answer_order :
  assert property (@(posedge clk) disable iff (!rst_n) order_kept);

  a_answer_one_source :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({resp_from_entry, resp_from_new}));

  // A free register never lets an owed answer or a new one wait
  a_answer_no_gap :
  assert property (@(posedge clk) disable iff (!rst_n)
      resp_free && (answer_pending || new_answer) |=> barrier_resp_valid);

  a_answer_taken_when_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      resp_free && (answer_pending || new_answer) |-> (|resp_from_entry) || resp_from_new);

  c_answer_waits_behind_older :
  cover property (@(posedge clk) disable iff (!rst_n) resp_free && ($countones(
      entry_answer_q
  ) >= 2) && (oldest_ready < cycle_q));

  // One drain at a time, one completion each
  logic drain_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_open_q <= 1'b0;
    end else if (regs_epoch_drain) begin
      drain_open_q <= 1'b1;
    end else if (epoch_regs_drain_done) begin
      drain_open_q <= 1'b0;
    end
  end

  a_drain_single :
  assert property (@(posedge clk) disable iff (!rst_n) regs_epoch_drain |-> !drain_open_q);

  a_drain_done_owed :
  assert property (@(posedge clk) disable iff (!rst_n) epoch_regs_drain_done |-> drain_open_q);

  // Reset
  // Flops start random in simulation and take the reset at the first edge,
  // so the check starts after it.
  bit first_edge_seen = 1'b0;
  always @(posedge clk) first_edge_seen <= 1'b1;

  a_reset_quiet :
  assert property (@(posedge clk) first_edge_seen && !rst_n |-> !barrier_ready && !barrier_resp_valid);

  // E and D leave reset at zero
  a_reset_epochs :
  assert property (@(posedge clk) first_edge_seen && $rose(
      rst_n
  ) |-> (current == '0) && (drained == '0));

  c_queue_full :
  cover property (@(posedge clk) disable iff (!rst_n)
      epoch_regs_open_barriers == QUEUE_W'(PORT_ENTRIES + 1));

  c_hold_barrier :
  cover property (@(posedge clk) disable iff (!rst_n) accept && epoch_slots_hold);

endmodule

bind cpt_persist_epoch cpt_persist_epoch_checker #(
    .PORT_ENTRIES(PORT_ENTRIES),
    .COUNT_W     (COUNT_W)
) u_epoch_checker (
    .clk                        (clk),
    .rst_n                      (rst_n),
    .ingress_epoch_persist_valid(ingress_epoch_persist_valid),
    .ingress_epoch_persist_epoch(ingress_epoch_persist_epoch),
    .epoch_ingress_current      (epoch_ingress_current),
    .egress_epoch_b_valid       (egress_epoch_b_valid),
    .egress_epoch_b_epoch       (egress_epoch_b_epoch),
    .egress_epoch_b_persistent  (egress_epoch_b_persistent),
    .egress_epoch_expiry_valid  (egress_epoch_expiry_valid),
    .egress_epoch_expiry_epoch  (egress_epoch_expiry_epoch),
    .epoch_slots_drained        (epoch_slots_drained),
    .epoch_slots_hold           (epoch_slots_hold),
    .epoch_slots_discard        (epoch_slots_discard),
    .barrier_valid              (barrier_valid),
    .barrier_ready              (barrier_ready),
    .barrier                    (barrier),
    .barrier_resp_valid         (barrier_resp_valid),
    .barrier_resp_ready         (barrier_resp_ready),
    .barrier_resp               (barrier_resp),
    .regs_epoch_drain           (regs_epoch_drain),
    .epoch_regs_open_barriers   (epoch_regs_open_barriers),
    .epoch_regs_drain_done      (epoch_regs_drain_done),
    .entry_answer_q             (entry_answer_q),
    .entry_open_q               (entry_open_q),
    .entry_durable_q            (entry_durable_q),
    .resp_from_entry            (resp_from_entry),
    .resp_from_new              (resp_from_new)
);
