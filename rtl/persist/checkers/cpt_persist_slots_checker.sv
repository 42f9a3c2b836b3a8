// Persist slot table assertions

// The lint tool counts rst_n in disable iff as a synchronous use of an
// asynchronous reset, which is intended here.
/* verilator lint_off SYNCASYNCNET */

module cpt_persist_slots_checker
  import cpt_persist_pkg::*;
#(
    parameter int unsigned NUM_SLOTS = NUM_PSLOTS,
    parameter int unsigned SLOT_W = PSLOT_W
) (
    input logic clk,
    input logic rst_n,

    input logic                    ingress_slots_alloc_valid,
    input logic   [    SLOT_W-1:0] ingress_slots_alloc_slot,
    input logic   [ PAXI_ID_W-1:0] alloc_id,
    input logic   [PAXI_LEN_W-1:0] alloc_len,
    input burst_e                  alloc_burst,
    input logic                    alloc_malformed,
    input logic                    ingress_slots_filled_valid,
    input logic   [    SLOT_W-1:0] ingress_slots_filled_slot,
    input logic   [ NUM_SLOTS-1:0] slots_ingress_free,

    input logic                slots_egress_pick_valid,
    input logic                pick_valid_q,
    input logic                pick_withheld,
    input logic [  SLOT_W-1:0] slots_egress_pick_slot,
    input logic [PEPOCH_W-1:0] pick_epoch,
    input logic                pick_persistent,
    input logic                slots_egress_pick_local,
    input logic                egress_slots_issued_valid,
    input logic [  SLOT_W-1:0] egress_slots_issued_slot,
    input logic                egress_slots_freed_valid,
    input logic [  SLOT_W-1:0] egress_slots_freed_slot,

    input logic [   PEPOCH_W-1:0] epoch_slots_drained,
    input logic [NUM_PEPOCHS-1:0] epoch_slots_discard,

    input logic [NUM_SLOTS-1:0] slot_pending,
    input logic [NUM_SLOTS-1:0] slot_ready,
    input logic [NUM_SLOTS-1:0] discard_set,
    input logic [NUM_SLOTS-1:0] eligible,
    input logic [NUM_SLOTS-1:0] pick_onehot,
    input logic [NUM_SLOTS-1:0] older         [NUM_SLOTS],
    input logic [NUM_SLOTS-1:0] id_wait_q,
    input logic [   SLOT_W-1:0] id_wait_slot_q[NUM_SLOTS]
);

  localparam int unsigned SEQ_W = 32;

  logic pick_persist;

  assign pick_persist = slots_egress_pick_valid && !slots_egress_pick_local && pick_persistent;

  // Persist order
  // A persistent write is picked only in epoch D, which is the oldest epoch
  // with writes owed, and never in an epoch that hold discards.
  a_pick_drained :
  assert property (@(posedge clk) disable iff (!rst_n)
      pick_persist |-> (pick_epoch == epoch_slots_drained) &&
      !epoch_slots_discard[pick_epoch]);

  // The age order is total, so exactly one eligible slot is the oldest
  a_pick_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      pick_onehot
  ) && ((eligible == '0) || (pick_onehot != '0)));

  // The record keeps two bits of AWLEN and one of AWBURST
  a_alloc_short_record :
  assert property (@(posedge clk) disable iff (!rst_n)
      ingress_slots_alloc_valid && !alloc_malformed |-> (alloc_len < PAXI_LEN_W'(BEATS_PER_LINE)) &&
      ((alloc_burst == BURST_INCR) || (alloc_burst == BURST_WRAP)));

  // Slot life
  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      ingress_slots_alloc_valid |-> slots_ingress_free[ingress_slots_alloc_slot]);

  a_filled_filling :
  assert property (@(posedge clk) disable iff (!rst_n)
      ingress_slots_filled_valid |-> slot_pending[ingress_slots_filled_slot] &&
      !slot_ready[ingress_slots_filled_slot]);

  a_issue_is_pick :
  assert property (@(posedge clk) disable iff (!rst_n)
      egress_slots_issued_valid |-> slots_egress_pick_valid &&
      (egress_slots_issued_slot == slots_egress_pick_slot));

  a_pick_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      pick_valid_q |-> slot_ready[slots_egress_pick_slot]);

  // Oldest first at the pick
  // A pick that is not taken stays, or is replaced by a slot that was older
  // than it, and it must be replaced when an eligible slot is older. A taken
  // pick has no older eligible slot, and no older ready slot that hold is
  // about to turn into a local answer.
  logic [NUM_SLOTS-1:0] pick_row;
  logic                 held_q;
  logic [   SLOT_W-1:0] held_slot_q;
  logic                 held_local_q;
  logic [NUM_SLOTS-1:0] held_row_q;
  logic                 held_older_q;

  assign pick_row = older[slots_egress_pick_slot];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q       <= 1'b0;
      held_slot_q  <= '0;
      held_local_q <= 1'b0;
      held_row_q   <= '0;
      held_older_q <= 1'b0;
    end else begin
      held_q       <= pick_valid_q && !egress_slots_issued_valid;
      held_slot_q  <= slots_egress_pick_slot;
      held_local_q <= slots_egress_pick_local;
      held_row_q   <= pick_row;
      held_older_q <= |(eligible & pick_row);
    end
  end

  a_pick_kept_or_older :
  assert property (@(posedge clk) disable iff (!rst_n)
      held_q |-> pick_valid_q &&
      (((slots_egress_pick_slot == held_slot_q) && (slots_egress_pick_local == held_local_q)) ||
      held_row_q[slots_egress_pick_slot]));

  a_pick_replaced :
  assert property (@(posedge clk) disable iff (!rst_n)
      held_q && held_older_q |-> held_row_q[slots_egress_pick_slot]);

  a_issue_oldest :
  assert property (@(posedge clk) disable iff (!rst_n)
      egress_slots_issued_valid |-> (eligible & pick_row) == '0);

  a_issue_before_discard :
  assert property (@(posedge clk) disable iff (!rst_n)
      egress_slots_issued_valid |-> (discard_set & slot_ready & pick_row) == '0);

  // A pick that the search loaded in the cycle before is withheld only for an
  // older write that is eligible or being marked.
  a_withheld_for_older :
  assert property (@(posedge clk) disable iff (!rst_n)
      pick_valid_q && pick_withheld && !held_q |->
      ((eligible | (discard_set & slot_ready)) & pick_row) != '0);

  a_freed_issued :
  assert property (@(posedge clk) disable iff (!rst_n)
      egress_slots_freed_valid |-> !slots_ingress_free[egress_slots_freed_slot] &&
      !slot_pending[egress_slots_freed_slot]);

  // Per-ID order, against allocation order kept here
  logic [    SEQ_W-1:0] seq_q;
  logic [    SEQ_W-1:0] slot_seq_q     [NUM_SLOTS];
  logic [PAXI_ID_W-1:0] slot_id_q      [NUM_SLOTS];
  logic [NUM_SLOTS-1:0] waiting_q;
  logic                 issue_in_order;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_q     <= '0;
      waiting_q <= '0;
    end else begin
      if (ingress_slots_alloc_valid) begin
        seq_q <= seq_q + 1'b1;
        slot_seq_q[ingress_slots_alloc_slot] <= seq_q;
        slot_id_q[ingress_slots_alloc_slot] <= alloc_id;
        waiting_q[ingress_slots_alloc_slot] <= 1'b1;
      end
      if (egress_slots_issued_valid) begin
        waiting_q[egress_slots_issued_slot] <= 1'b0;
      end
    end
  end

  always_comb begin
    issue_in_order = 1'b1;
    for (int j = 0; j < NUM_SLOTS; j++) begin
      if (waiting_q[j] && (slot_id_q[j] == slot_id_q[egress_slots_issued_slot]) &&
          (slot_seq_q[j] < slot_seq_q[egress_slots_issued_slot])) begin
        issue_in_order = 1'b0;
      end
    end
  end

  // Age order of every two slots in use follows their allocation order
  logic age_ok;

  always_comb begin
    age_ok = 1'b1;
    for (int i = 0; i < NUM_SLOTS; i++) begin
      for (int j = 0; j < NUM_SLOTS; j++) begin
        if ((i != j) && !slots_ingress_free[i] && !slots_ingress_free[j] &&
            (older[i][j] != (slot_seq_q[j] < slot_seq_q[i]))) begin
          age_ok = 1'b0;
        end
      end
    end
  end

  a_age_order :
  assert property (@(posedge clk) disable iff (!rst_n) age_ok);

  // A slot waits only on an older slot of its ID not yet issued
  logic id_wait_ok;

  always_comb begin
    id_wait_ok = 1'b1;
    for (int i = 0; i < NUM_SLOTS; i++) begin
      if (waiting_q[i] && id_wait_q[i] && (!waiting_q[id_wait_slot_q[i]] ||
          (slot_id_q[id_wait_slot_q[i]] != slot_id_q[i]) ||
          (slot_seq_q[id_wait_slot_q[i]] >= slot_seq_q[i]))) begin
        id_wait_ok = 1'b0;
      end
    end
  end

  a_id_wait_older :
  assert property (@(posedge clk) disable iff (!rst_n) id_wait_ok);

  a_issue_id_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      egress_slots_issued_valid |-> issue_in_order);

  c_local_pick :
  cover property (@(posedge clk) disable iff (!rst_n)
      egress_slots_issued_valid && slots_egress_pick_local && pick_persistent);

  c_pick_replaced :
  cover property (@(posedge clk) disable iff (!rst_n)
      held_q && pick_valid_q && (slots_egress_pick_slot != held_slot_q));

  c_withheld_replaced :
  cover property (@(posedge clk) disable iff (!rst_n)
      pick_valid_q && pick_withheld ##1 pick_valid_q && (slots_egress_pick_slot != held_slot_q));

  c_all_taken :
  cover property (@(posedge clk) disable iff (!rst_n) slots_ingress_free == '0);

endmodule

bind cpt_persist_slots cpt_persist_slots_checker #(
    .NUM_SLOTS(NUM_SLOTS),
    .SLOT_W   (SLOT_W)
) u_slots_checker (
    .clk                       (clk),
    .rst_n                     (rst_n),
    .ingress_slots_alloc_valid (ingress_slots_alloc_valid),
    .ingress_slots_alloc_slot  (ingress_slots_alloc_slot),
    .alloc_id                  (ingress_slots_alloc_write.aw.id),
    .alloc_len                 (ingress_slots_alloc_write.aw.len),
    .alloc_burst               (ingress_slots_alloc_write.aw.burst),
    .alloc_malformed           (ingress_slots_alloc_write.malformed),
    .ingress_slots_filled_valid(ingress_slots_filled_valid),
    .ingress_slots_filled_slot (ingress_slots_filled_slot),
    .slots_ingress_free        (slots_ingress_free),
    .slots_egress_pick_valid   (slots_egress_pick_valid),
    .pick_valid_q              (pick_valid_q),
    .pick_withheld             (pick_withheld),
    .slots_egress_pick_slot    (slots_egress_pick_slot),
    .pick_epoch                (slots_egress_pick_write.epoch),
    .pick_persistent           (slots_egress_pick_write.persistent),
    .slots_egress_pick_local   (slots_egress_pick_local),
    .egress_slots_issued_valid (egress_slots_issued_valid),
    .egress_slots_issued_slot  (egress_slots_issued_slot),
    .egress_slots_freed_valid  (egress_slots_freed_valid),
    .egress_slots_freed_slot   (egress_slots_freed_slot),
    .epoch_slots_drained       (epoch_slots_drained),
    .epoch_slots_discard       (epoch_slots_discard),
    .slot_pending              (slot_pending),
    .slot_ready                (slot_ready),
    .discard_set               (discard_set),
    .eligible                  (eligible),
    .pick_onehot               (pick_onehot),
    .older                     (older),
    .id_wait_q                 (id_wait_q),
    .id_wait_slot_q            (id_wait_slot_q)
);
