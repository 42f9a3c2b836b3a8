// Persist-ordering controller write trackers
//
// Trackers form a queue in issue order that closes up when one leaves, so
// age is the position. A downstream B goes to the lowest outstanding tracker
// of its ID, and the upstream B takes the lowest done tracker that is first
// of its ID. A watchdog ages the oldest outstanding tracker that has not
// expired yet. A tracker keeps no epoch, because a write that owes its B is
// always of epoch D.

module cpt_persist_trackers
  import cpt_persist_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    egress_trackers_alloc_valid,
    input  logic    [PAXI_ID_W-1:0] egress_trackers_alloc_id,
    input  logic                    egress_trackers_alloc_persistent,
    input  logic                    egress_trackers_alloc_local,
    input  logic                    egress_trackers_aw_pending,
    output logic                    trackers_egress_space,
    input  logic                    mem_bvalid,
    output logic                    mem_bready,
    input  paxi_b_t                 mem_b,
    output logic                    l2_bvalid,
    input  logic                    l2_bready,
    output paxi_b_t                 l2_b,
    input  logic    [ PEPOCH_W-1:0] epoch_egress_drained,
    output logic                    egress_epoch_b_valid,
    output logic    [PAXI_ID_W-1:0] egress_epoch_b_id,
    output logic    [ PEPOCH_W-1:0] egress_epoch_b_epoch,
    output logic                    egress_epoch_b_persistent,
    output resp_e                   egress_epoch_b_resp,
    output logic                    egress_epoch_expiry_valid,
    output logic    [PAXI_ID_W-1:0] egress_epoch_expiry_id,
    output logic    [ PEPOCH_W-1:0] egress_epoch_expiry_epoch,
    input  logic    [TIMEOUT_W-1:0] regs_egress_timeout,
    output logic                    egress_regs_timeout,
    output logic                    egress_regs_bus_error,
    output logic                    egress_regs_unexpected_b,
    output logic    [PAXI_ID_W-1:0] egress_regs_unexpected_b_id
);

  // Lowest set bit, which is the oldest tracker
  function automatic logic [TRACKER_W-1:0] lowest(input logic [NUM_TRACKERS-1:0] candidates);
    logic [TRACKER_W-1:0] index;
    index = '0;
    for (int t = NUM_TRACKERS - 1; t >= 0; t--) begin
      if (candidates[t]) begin
        index = TRACKER_W'(t);
      end
    end
    return index;
  endfunction

  tracker_t tracker_q[NUM_TRACKERS];
  logic [NUM_TRACKERS-1:0] valid_q;
  logic [NUM_TRACKERS-1:0] valid_d;
  logic [NUM_TRACKERS-1:0] valid_held;
  logic [NUM_TRACKERS-1:0] alloc_slot;
  logic [NUM_TRACKERS-1:0] leave_mask;
  logic [NUM_TRACKERS-1:0] valid;
  logic [NUM_TRACKERS-1:0] done_q;
  logic [NUM_TRACKERS-1:0] first_q;
  tracker_t tracker_d[NUM_TRACKERS];
  logic [NUM_TRACKERS-1:0] done_d;
  logic [NUM_TRACKERS-1:0] first_d;
  tracker_t tracker_held[NUM_TRACKERS];
  logic [NUM_TRACKERS-1:0] done_held;
  logic [NUM_TRACKERS-1:0] first_held;
  tracker_t alloc_tracker;
  logic [NUM_TRACKERS-1:0] alloc_id_match;

  logic b_fire;
  logic [NUM_TRACKERS-1:0] top;
  logic [NUM_TRACKERS-1:0] b_candidates;
  logic b_found;
  logic [TRACKER_W-1:0] b_index;
  logic b_remove;
  logic b_failed;
  logic b_timed;
  logic b_stage_valid_q;
  logic [PAXI_ID_W-1:0] b_stage_id_q;
  logic [PEPOCH_W-1:0] b_stage_epoch_q;
  logic b_stage_persistent_q;
  resp_e b_stage_resp_q;
  logic unexpected_q;
  logic [PAXI_ID_W-1:0] unexpected_id_q;

  logic [NUM_TRACKERS-1:0] up_candidates;
  logic up_found;
  logic [TRACKER_W-1:0] up_index;
  logic up_load;
  logic up_valid_q;
  paxi_b_t up_b_q;
  logic refresh_valid_q;
  logic [PAXI_ID_W-1:0] refresh_id_q;
  logic [NUM_TRACKERS-1:0] refresh_candidates;
  logic refresh_found;
  logic [TRACKER_W-1:0] refresh_index;

  logic [NUM_TRACKERS-1:0] watch_candidates;
  logic watch_found;
  logic [TRACKER_W-1:0] watch_index;
  logic watch_same;
  logic [TIMEOUT_W-1:0] watch_age;
  logic watch_expire;
  logic watch_have_q;
  logic watch_done_q;
  logic [TIMEOUT_W-1:0] watch_age_q;
  logic expiry_valid_q;
  logic [PAXI_ID_W-1:0] expiry_id_q;
  logic [PEPOCH_W-1:0] expiry_epoch_q;
  logic expiry_persistent_q;

  assign trackers_egress_space = !valid_q[NUM_TRACKERS-1];

  // Tracker allocation in issue order
  // Valid trackers fill the queue from position 0, so valid_q is a
  // thermometer and a new tracker goes to its first zero
  assign valid = valid_q;
  assign alloc_slot = ~valid_q & {valid_q[NUM_TRACKERS-2:0], 1'b1};

  always_comb begin
    alloc_tracker.id = egress_trackers_alloc_id;
    alloc_tracker.persistent = egress_trackers_alloc_persistent;
    alloc_tracker.expired = 1'b0;
    alloc_tracker.resp = egress_trackers_alloc_local ? RESP_SLVERR : RESP_OKAY;
    for (int t = 0; t < NUM_TRACKERS; t++) begin
      alloc_id_match[t] = valid[t] && tracker_q[t].id == egress_trackers_alloc_id;
    end
  end

  // Downstream B to the oldest outstanding tracker of its ID
  // The top tracker is left out while its AW waits in the AW register,
  // because no B can answer a write whose AW has not been accepted. Any take
  // needs an empty AW register, so that write is always the top tracker.
  assign mem_bready = 1'b1;
  assign b_fire = mem_bvalid && mem_bready;
  assign top = valid & ~{1'b0, valid[NUM_TRACKERS-1:1]};

  always_comb begin
    for (int t = 0; t < NUM_TRACKERS; t++) begin
      b_candidates[t] = valid[t] && !done_q[t] && tracker_q[t].id == mem_b.id
          && !(egress_trackers_aw_pending && top[t]);
    end
  end

  assign b_found = |b_candidates;
  assign b_index = lowest(b_candidates);
  assign b_remove = b_fire && b_found;
  assign b_failed = mem_b.resp == RESP_SLVERR || mem_b.resp == RESP_DECERR;
  assign b_timed = watch_found && b_index == watch_index;

  // Upstream B: oldest done tracker that is first of its ID
  assign up_candidates = valid & done_q & first_q;
  assign up_found = |up_candidates;
  assign up_index = lowest(up_candidates);
  assign up_load = up_found && (!up_valid_q || l2_bready);

  // The next tracker of a freed tracker's ID becomes first one cycle later.
  // Until then that ID has no first tracker, so nothing of it can leave.
  always_comb begin
    for (int t = 0; t < NUM_TRACKERS; t++) begin
      refresh_candidates[t] = valid[t] && tracker_q[t].id == refresh_id_q;
    end
  end

  assign refresh_found = refresh_valid_q && (|refresh_candidates);
  assign refresh_index = lowest(refresh_candidates);

  // Positions at and above the leaving tracker take the one above them. The
  // mask is a prefix OR in log depth, and l2_bready only enters at the end.
  always_comb begin
    leave_mask = up_candidates;
    for (int span = 1; span < NUM_TRACKERS; span = span * 2) begin
      for (int t = NUM_TRACKERS - 1; t >= span; t--) begin
        leave_mask[t] = leave_mask[t] || leave_mask[t-span];
      end
    end
  end

  // Tracker updates in place, then the queue closes up over a leaving tracker.
  // A B, a refresh and an allocation never touch the tracker that leaves.
  always_comb begin
    for (int t = 0; t < NUM_TRACKERS; t++) begin
      tracker_held[t] = tracker_q[t];
      done_held[t] = done_q[t];
      first_held[t] = first_q[t];
    end
    valid_held = valid_q;
    for (int t = 0; t < NUM_TRACKERS; t++) begin
      if (egress_trackers_alloc_valid && alloc_slot[t]) begin
        tracker_held[t] = alloc_tracker;
        done_held[t] = egress_trackers_alloc_local;
        first_held[t] = !(|alloc_id_match);
        valid_held[t] = 1'b1;
      end
    end
    if (b_remove) begin
      done_held[b_index] = 1'b1;
      tracker_held[b_index].resp = mem_b.resp;
    end
    if (refresh_found) begin
      first_held[refresh_index] = 1'b1;
    end
    if (watch_expire) begin
      tracker_held[watch_index].expired = 1'b1;
    end
    for (int t = 0; t < NUM_TRACKERS; t++) begin
      if (up_load && leave_mask[t]) begin
        if (t == NUM_TRACKERS - 1) begin
          tracker_d[t] = '0;
          done_d[t] = 1'b0;
          first_d[t] = 1'b0;
          valid_d[t] = 1'b0;
        end else begin
          tracker_d[t] = tracker_held[t+1];
          done_d[t] = done_held[t+1];
          first_d[t] = first_held[t+1];
          valid_d[t] = valid_held[t+1];
        end
      end else begin
        tracker_d[t] = tracker_held[t];
        done_d[t] = done_held[t];
        first_d[t] = first_held[t];
        valid_d[t] = valid_held[t];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int t = 0; t < NUM_TRACKERS; t++) begin
        tracker_q[t] <= '0;
      end
      done_q  <= '0;
      first_q <= '0;
      valid_q <= '0;
    end else begin
      for (int t = 0; t < NUM_TRACKERS; t++) begin
        tracker_q[t] <= tracker_d[t];
      end
      done_q  <= done_d;
      first_q <= first_d;
      valid_q <= valid_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      refresh_valid_q <= 1'b0;
      refresh_id_q    <= '0;
    end else begin
      refresh_valid_q <= up_load;
      if (up_load) begin
        refresh_id_q <= tracker_q[up_index].id;
      end
    end
  end

  // Upstream B register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      up_valid_q <= 1'b0;
      up_b_q     <= '0;
    end else if (up_load) begin
      up_valid_q <= 1'b1;
      up_b_q     <= '{id: tracker_q[up_index].id, resp: tracker_q[up_index].resp};
    end else if (l2_bready) begin
      up_valid_q <= 1'b0;
    end
  end

  assign l2_bvalid = up_valid_q;
  assign l2_b = up_b_q;

  // B stage to the epoch unit and the error counter. The epoch of a write
  // that still owes its B is D. An expired write's debt ended at its expiry,
  // so its late B goes to the epoch unit as not persistent. A B in the expiry
  // cycle itself counts as that late B unless it fails, and then the B
  // carries the failure and the expiry only sets TIMEOUT.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_stage_valid_q      <= 1'b0;
      b_stage_id_q         <= '0;
      b_stage_epoch_q      <= '0;
      b_stage_persistent_q <= 1'b0;
      b_stage_resp_q       <= RESP_OKAY;
    end else begin
      b_stage_valid_q <= b_remove;
      if (b_remove) begin
        b_stage_id_q <= mem_b.id;
        b_stage_epoch_q <= epoch_egress_drained;
        b_stage_persistent_q <= tracker_q[b_index].persistent && !tracker_q[b_index].expired
            && !(watch_expire && b_timed && !b_failed);
        b_stage_resp_q <= mem_b.resp;
      end
    end
  end

  // A B with no outstanding write of its ID is taken and dropped
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unexpected_q    <= 1'b0;
      unexpected_id_q <= '0;
    end else begin
      unexpected_q <= b_fire && !b_found;
      if (b_fire && !b_found) begin
        unexpected_id_q <= mem_b.id;
      end
    end
  end

  assign egress_regs_unexpected_b = unexpected_q;
  assign egress_regs_unexpected_b_id = unexpected_id_q;

  assign egress_epoch_b_valid = b_stage_valid_q;
  assign egress_epoch_b_id = b_stage_id_q;
  assign egress_epoch_b_epoch = b_stage_epoch_q;
  assign egress_epoch_b_persistent = b_stage_persistent_q;
  assign egress_epoch_b_resp = b_stage_resp_q;
  assign egress_regs_bus_error = b_stage_valid_q
      && (b_stage_resp_q == RESP_SLVERR || b_stage_resp_q == RESP_DECERR);

  // Watchdog over the oldest outstanding tracker
  always_comb begin
    for (int t = 0; t < NUM_TRACKERS; t++) begin
      watch_candidates[t] = valid[t] && !done_q[t] && !tracker_q[t].expired;
    end
  end

  assign watch_found = |watch_candidates;
  assign watch_index = lowest(watch_candidates);
  // The oldest outstanding tracker that has not expired only changes when it
  // gets its B or expires, because every other one is younger. Positions
  // move, so we follow those events. An expired write no longer ages, so the
  // one behind it is timed from the expiry on.
  assign watch_same = watch_have_q && !watch_done_q && watch_found;
  assign watch_age = watch_same ? watch_age_q + 1'b1 : '0;
  assign watch_expire = regs_egress_timeout != '0 && watch_found
      && watch_age == regs_egress_timeout;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watch_have_q        <= 1'b0;
      watch_done_q        <= 1'b0;
      expiry_valid_q      <= 1'b0;
      expiry_epoch_q      <= '0;
      expiry_persistent_q <= 1'b0;
    end else begin
      watch_have_q   <= watch_found;
      watch_done_q   <= watch_expire || (b_remove && b_timed);
      expiry_valid_q <= watch_expire;
      if (watch_expire) begin
        expiry_epoch_q <= epoch_egress_drained;
        expiry_persistent_q <= tracker_q[watch_index].persistent && !(b_remove && b_timed && b_failed);
      end
    end
  end

  // The age is read only while watch_have_q is set, and the ID only beside
  // expiry_valid_q, so neither has a reset
  always_ff @(posedge clk) begin
    watch_age_q <= watch_age;
    if (watch_expire) begin
      expiry_id_q <= tracker_q[watch_index].id;
    end
  end

  assign egress_regs_timeout = expiry_valid_q;
  assign egress_epoch_expiry_valid = expiry_valid_q && expiry_persistent_q;
  assign egress_epoch_expiry_id = expiry_id_q;
  assign egress_epoch_expiry_epoch = expiry_epoch_q;

endmodule
