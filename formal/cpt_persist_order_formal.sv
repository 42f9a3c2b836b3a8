// Persist order on the slot table and epoch unit at four slots and two port barriers

module cpt_persist_order_formal
  import cpt_persist_pkg::*;
#(
    localparam int unsigned NUM_SLOTS = 4,
    localparam int unsigned SLOT_W = 2,
    localparam int unsigned PORT_ENTRIES = 2,
    localparam int unsigned COUNT_W = 4,
    localparam int unsigned NUM_TRACKS = 4,
    localparam int unsigned TRACK_W = 2,
    localparam int unsigned LIVE_SPAN = PORT_ENTRIES + 1
) (
    input logic clk,
    input logic rst_n,

    input logic                alloc_valid,
    input logic [SLOT_W-1:0]   alloc_slot,
    input pslot_write_t        alloc_write,
    input logic                fill_valid,
    input logic [SLOT_W-1:0]   fill_slot,
    input logic                issue_valid,
    input logic                freed_valid,
    input logic [SLOT_W-1:0]   freed_slot,
    input logic                b_valid,
    input logic                b_persistent,
    input logic [TRACK_W-1:0]  b_track,
    input logic [PEPOCH_W-1:0] b_other_epoch,
    input resp_e               b_resp,
    input logic                expiry_valid,
    input logic [TRACK_W-1:0]  expiry_track,

    input logic          barrier_valid,
    input barrier_req_t  barrier,
    input logic          barrier_resp_ready,
    input logic          regs_epoch_resume,
    input logic          regs_epoch_drain
);

  // Units under proof
  logic [NUM_SLOTS-1:0]   slots_ingress_free;
  logic                   pick_valid;
  logic [SLOT_W-1:0]      pick_slot;
  pslot_write_t           pick_write;
  logic                   pick_local;
  logic [PEPOCH_W-1:0]    drained;
  logic                   hold;
  logic [NUM_PEPOCHS-1:0] discard;
  logic [PEPOCH_W-1:0]    current;
  logic                   local_valid;
  logic                   persist_valid;
  logic                   egress_b_persistent;
  logic [PEPOCH_W-1:0]    egress_b_epoch;
  logic [PEPOCH_W-1:0]    expiry_epoch;
  logic                   barrier_ready;
  logic                   barrier_resp_valid;
  barrier_resp_t          barrier_resp;
  logic                   drain_done;
  logic                   drain_error;
  logic                   log_valid;
  error_log_t             log_entry;
  logic [QUEUE_W-1:0]     open_barriers;
  logic [1:0]             barriers;
  logic                   regs_hold;
  logic [PEPOCH_W-1:0]    regs_current;
  logic [PEPOCH_W-1:0]    regs_drained;

  assign persist_valid = alloc_valid && alloc_write.persistent;
  assign local_valid = issue_valid && pick_local && pick_write.persistent;

  cpt_persist_slots #(
      .NUM_SLOTS(NUM_SLOTS),
      .SLOT_W   (SLOT_W)
  ) u_slots (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .ingress_slots_alloc_valid (alloc_valid),
      .ingress_slots_alloc_slot  (alloc_slot),
      .ingress_slots_alloc_write (alloc_write),
      .ingress_slots_filled_valid(fill_valid),
      .ingress_slots_filled_slot (fill_slot),
      .slots_ingress_free        (slots_ingress_free),
      .slots_egress_pick_valid   (pick_valid),
      .slots_egress_pick_slot    (pick_slot),
      .slots_egress_pick_write   (pick_write),
      .slots_egress_pick_local   (pick_local),
      .egress_slots_issued_valid (issue_valid),
      .egress_slots_issued_slot  (pick_slot),
      .egress_slots_freed_valid  (freed_valid),
      .egress_slots_freed_slot   (freed_slot),
      .epoch_slots_drained       (drained),
      .epoch_slots_hold          (hold),
      .epoch_slots_discard       (discard)
  );

  cpt_persist_epoch #(
      .PORT_ENTRIES(PORT_ENTRIES),
      .COUNT_W     (COUNT_W)
  ) u_epoch (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .ingress_epoch_persist_valid(persist_valid),
      .ingress_epoch_persist_epoch(alloc_write.epoch),
      .epoch_ingress_current      (current),
      .egress_epoch_b_valid       (b_valid),
      .egress_epoch_b_id          ('0),
      .egress_epoch_b_epoch       (egress_b_epoch),
      .egress_epoch_b_persistent  (egress_b_persistent),
      .egress_epoch_b_resp        (b_resp),
      .egress_epoch_expiry_valid  (expiry_valid),
      .egress_epoch_expiry_id     ('0),
      .egress_epoch_expiry_epoch  (expiry_epoch),
      .epoch_slots_drained        (drained),
      .epoch_slots_hold           (hold),
      .epoch_slots_discard        (discard),
      .barrier_valid              (barrier_valid),
      .barrier_ready              (barrier_ready),
      .barrier                    (barrier),
      .barrier_resp_valid         (barrier_resp_valid),
      .barrier_resp_ready         (barrier_resp_ready),
      .barrier_resp               (barrier_resp),
      .regs_epoch_resume          (regs_epoch_resume),
      .regs_epoch_drain           (regs_epoch_drain),
      .epoch_regs_hold            (regs_hold),
      .epoch_regs_current_epoch   (regs_current),
      .epoch_regs_drained_epoch   (regs_drained),
      .epoch_regs_open_barriers   (open_barriers),
      .epoch_regs_drain_done      (drain_done),
      .epoch_regs_drain_error     (drain_error),
      .epoch_regs_log_valid       (log_valid),
      .epoch_regs_log             (log_entry),
      .epoch_regs_barriers        (barriers)
  );

  // Reset in the first cycle only
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    assume (rst_n == started_q);
  end

  // Ghost slots: filling, and issued downstream until the last beat
  logic [NUM_SLOTS-1:0]  filling_q;
  logic [NUM_SLOTS-1:0]  sent_q;
  logic [NUM_TRACKS-1:0] track_valid_q;
  logic [NUM_TRACKS-1:0] track_expired_q;
  logic [PEPOCH_W-1:0]   track_epoch_q[NUM_TRACKS];
  logic                  forward_persist;
  logic [TRACK_W-1:0]    track_free;
  logic                  track_space;
  logic                  drain_busy_q;

  assign forward_persist = issue_valid && !pick_local && pick_write.persistent;

  always_comb begin
    track_free  = '0;
    track_space = 1'b0;
    for (int t = NUM_TRACKS - 1; t >= 0; t--) begin
      if (!track_valid_q[t]) begin
        track_free  = TRACK_W'(t);
        track_space = 1'b1;
      end
    end
  end

  assign egress_b_persistent = b_persistent && !track_expired_q[b_track];
  assign egress_b_epoch = b_persistent ? track_epoch_q[b_track] : b_other_epoch;
  assign expiry_epoch = track_epoch_q[expiry_track];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      filling_q     <= '0;
      sent_q        <= '0;
      track_valid_q <= '0;
      track_expired_q <= '0;
      drain_busy_q  <= 1'b0;
      for (int t = 0; t < NUM_TRACKS; t++) begin
        track_epoch_q[t] <= '0;
      end
    end else begin
      if (alloc_valid) begin
        filling_q[alloc_slot] <= 1'b1;
      end
      if (fill_valid) begin
        filling_q[fill_slot] <= 1'b0;
      end
      if (issue_valid && !pick_local) begin
        sent_q[pick_slot] <= 1'b1;
      end
      if (freed_valid) begin
        sent_q[freed_slot] <= 1'b0;
      end
      if (b_valid && b_persistent) begin
        track_valid_q[b_track] <= 1'b0;
      end
      if (expiry_valid) begin
        track_expired_q[expiry_track] <= 1'b1;
      end
      if (forward_persist) begin
        track_valid_q[track_free] <= 1'b1;
        track_expired_q[track_free] <= 1'b0;
        track_epoch_q[track_free] <= pick_write.epoch;
      end
      if (regs_epoch_drain) begin
        drain_busy_q <= 1'b1;
      end else if (drain_done) begin
        drain_busy_q <= 1'b0;
      end
    end
  end

  // Input rules
  // The ingress stamps E and takes only a free slot, and a malformed write is
  // never persistent. Fills, issues and frees follow the slot's own life, and
  // a B or expiry names a persistent write still out downstream. An expiry
  // comes once per write and never with that write's own B, and a late B
  // after an expiry reaches the epoch unit as not persistent.
  always_comb begin
    if (rst_n) begin
      assume (!alloc_valid || slots_ingress_free[alloc_slot]);
      assume (!alloc_valid || (alloc_write.epoch == current));
      assume (!alloc_valid || !(alloc_write.persistent && alloc_write.malformed));
      assume (!fill_valid || filling_q[fill_slot]);
      assume (!(alloc_valid && fill_valid && (alloc_slot == fill_slot)));
      assume (!issue_valid || pick_valid);
      assume (!forward_persist || track_space);
      assume (!freed_valid || sent_q[freed_slot]);
      assume (!(freed_valid && issue_valid && (freed_slot == pick_slot)));
      assume (!(b_valid && b_persistent) || track_valid_q[b_track]);
      assume (!expiry_valid || (track_valid_q[expiry_track] && !track_expired_q[expiry_track]));
      assume (!(expiry_valid && b_valid && b_persistent && (expiry_track == b_track)));
      assume (!regs_epoch_drain || !drain_busy_q);
    end
  end

  // Owed persistent writes per epoch: those in a slot and not discarded, and
  // those out downstream
  logic [COUNT_W-1:0] owed[NUM_PEPOCHS];

  always_comb begin
    for (int e = 0; e < NUM_PEPOCHS; e++) begin
      owed[e] = '0;
      for (int i = 0; i < NUM_SLOTS; i++) begin
        if (((u_slots.state_q[i] == 2'd1) || (u_slots.state_q[i] == 2'd2)) &&
            u_slots.write_q[i].persistent && !u_slots.discard_q[i] && !discard[e] &&
            (u_slots.write_q[i].epoch == PEPOCH_W'(e))) begin
          owed[e] = owed[e] + 1'b1;
        end
      end
      for (int t = 0; t < NUM_TRACKS; t++) begin
        if (track_valid_q[t] && !track_expired_q[t] && (track_epoch_q[t] == PEPOCH_W'(e))) begin
          owed[e] = owed[e] + 1'b1;
        end
      end
    end
  end

  // Properties
  // Epochs are ordered by their distance back from E, which is exact while
  // fewer than 16 are live.
  logic order_ok;
  logic drained_ok;
  logic picked_persist;

  assign picked_persist = pick_valid && !pick_local && pick_write.persistent;

  always_comb begin
    order_ok   = 1'b1;
    drained_ok = 1'b1;
    for (int e = 0; e < NUM_PEPOCHS; e++) begin
      if ((owed[e] != '0) && picked_persist &&
          ((current - PEPOCH_W'(e)) > (current - pick_write.epoch))) begin
        order_ok = 1'b0;
      end
      if ((owed[e] != '0) && ((PEPOCH_W'(e) - drained) > (current - drained))) begin
        drained_ok = 1'b0;
      end
    end
  end

  // Helper invariants for the induction
  // Ghost slot states match the table, the epoch counts match the owed
  // writes outside the epochs that hold discards, and every tracker is of
  // epoch D.
  logic held_ok;
  logic slots_ok;
  logic tracks_ok;
  logic mask_ok;

  // The registered discard mask follows the rule on the registered state
  always_comb begin
    mask_ok = 1'b1;
    for (int e = 0; e < NUM_PEPOCHS; e++) begin
      if (discard[e] != (hold && (PEPOCH_W'(e) != u_epoch.failed_q) &&
                         ((PEPOCH_W'(e) - u_epoch.failed_q) <= (current - u_epoch.failed_q)))) begin
        mask_ok = 1'b0;
      end
    end
  end

  always_comb begin
    held_ok   = 1'b1;
    slots_ok  = 1'b1;
    tracks_ok = 1'b1;
    for (int e = 0; e < NUM_PEPOCHS; e++) begin
      if (!discard[e] && ((u_epoch.count_q[e] + COUNT_W'(u_epoch.count_inc[e])) != owed[e])) begin
        held_ok = 1'b0;
      end
    end
    for (int i = 0; i < NUM_SLOTS; i++) begin
      if ((filling_q[i] != (u_slots.state_q[i] == 2'd1)) ||
          (sent_q[i] != (u_slots.state_q[i] == 2'd3)) ||
          ((u_slots.state_q[i] != 2'd0) && u_slots.write_q[i].persistent &&
           u_slots.write_q[i].malformed)) begin
        slots_ok = 1'b0;
      end
    end
    for (int t = 0; t < NUM_TRACKS; t++) begin
      if (track_valid_q[t] && !track_expired_q[t] && (track_epoch_q[t] != drained)) begin
        tracks_ok = 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      h_held : assert (held_ok);
      h_slots : assert (slots_ok);
      h_tracks : assert (tracks_ok);
      h_pick_ready : assert (!u_slots.pick_valid_q || (u_slots.state_q[pick_slot] == 2'd2));
      h_drain_busy : assert (drain_busy_q == (u_epoch.drain_open_q || u_epoch.drain_done_q));
      h_hold_tracks : assert (!(hold && u_epoch.passed_q) || ((track_valid_q & ~track_expired_q) == '0));
      h_passed : assert (!hold || (u_epoch.passed_q ==
                                   ((u_epoch.failed_q - drained) > (current - drained))));
      h_mask : assert (mask_ok);
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      a_pick_drained : assert (!picked_persist || ((pick_write.epoch == drained) && !discard[pick_write.epoch]));
      a_pick_order : assert (order_ok);
      a_drained_owed : assert (drained_ok);
      a_live_epochs : assert ((current - drained) <= PEPOCH_W'(LIVE_SPAN));
    end
  end

  // Reachability of the cases the properties are about
  always @(posedge clk) begin
    if (rst_n) begin
      c_persist_issue : cover (issue_valid && picked_persist && (pick_write.epoch != 4'd0));
      c_drained_moves : cover (u_epoch.drain_advance && (drained == 4'd2));
      c_live_full : cover ((current - drained) == PEPOCH_W'(LIVE_SPAN));
      c_discard_answer : cover (local_valid && hold);
      c_durable_answer : cover (barrier_resp_valid && !barrier_resp.error && !hold && (drained != 4'd0));
    end
  end

endmodule
