// Persist-ordering controller egress
//
// A pick from the slot table is taken when a write tracker is free. Forwarded
// writes go to an AW register and a W job queue, and the W side reads the
// data buffer one beat per cycle. The two-entry output queue holds only beat
// addresses, and the buffer is read for the beat that heads it in the next
// cycle, so a stalled beat is read again and needs no data register. Local
// answers (malformed, or discarded in hold) take a tracker that is already
// done with SLVERR. Trackers form a queue in issue order that closes up when
// one leaves, so age is the position: a downstream B goes to the lowest
// outstanding tracker of its ID, and the upstream B takes the lowest done
// tracker that is first of its ID. A watchdog ages the oldest outstanding
// tracker that has not expired yet.

module cpt_persist_egress
  import cpt_persist_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             slots_egress_pick_valid,
    input  logic         [      PSLOT_W-1:0] slots_egress_pick_slot,
    // The malformed flag reaches us folded into pick_local
    /* verilator lint_off UNUSEDSIGNAL */
    input  pslot_write_t                     slots_egress_pick_write,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                             slots_egress_pick_local,
    output logic                             egress_slots_issued_valid,
    output logic         [      PSLOT_W-1:0] egress_slots_issued_slot,
    output logic                             egress_slots_freed_valid,
    output logic         [      PSLOT_W-1:0] egress_slots_freed_slot,
    output logic                             egress_buffer_read_valid,
    output logic         [BUFFER_ADDR_W-1:0] egress_buffer_read_addr,
    input  logic         [ BEAT_STORE_W-1:0] buffer_egress_read_data,
    output logic                             mem_awvalid,
    input  logic                             mem_awready,
    output paxi_aw_t                         mem_aw,
    output logic                             mem_wvalid,
    input  logic                             mem_wready,
    output paxi_w_t                          mem_w,
    input  logic                             mem_bvalid,
    output logic                             mem_bready,
    input  paxi_b_t                          mem_b,
    output logic                             l2_bvalid,
    input  logic                             l2_bready,
    output paxi_b_t                          l2_b,
    output logic                             egress_epoch_b_valid,
    output logic         [    PAXI_ID_W-1:0] egress_epoch_b_id,
    output logic         [     PEPOCH_W-1:0] egress_epoch_b_epoch,
    output logic                             egress_epoch_b_persistent,
    output resp_e                            egress_epoch_b_resp,
    output logic                             egress_epoch_expiry_valid,
    output logic         [    PAXI_ID_W-1:0] egress_epoch_expiry_id,
    output logic         [     PEPOCH_W-1:0] egress_epoch_expiry_epoch,
    input  logic         [    TIMEOUT_W-1:0] regs_egress_timeout,
    output logic                             egress_regs_timeout,
    output logic                             egress_regs_discarded,
    output logic                             egress_regs_bus_error,
    output logic                             egress_regs_unexpected_b,
    output logic         [    PAXI_ID_W-1:0] egress_regs_unexpected_b_id
);

  localparam int unsigned JOB_DEPTH = 4;
  localparam int unsigned JOB_PTR_W = 2;
  localparam int unsigned OUT_DEPTH = 2;
  localparam int unsigned OUT_PTR_W = 1;

  // One forwarded write waiting for its W beats
  typedef struct packed {
    logic [PSLOT_W-1:0] slot;
    logic [BEAT_W-1:0]  len;
  } job_t;

  // One beat address, waiting for WREADY
  typedef struct packed {
    logic [BUFFER_ADDR_W-1:0] addr;
    logic                     last;
  } out_beat_t;

  // One write tracker
  typedef struct packed {
    logic [PAXI_ID_W-1:0] id;
    logic [PEPOCH_W-1:0]  epoch;
    logic                 persistent;
    logic                 expired;
    resp_e                resp;
  } tracker_t;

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

  logic take;
  logic take_forward;
  logic take_local;
  logic tracker_space;

  logic aw_valid_q;
  paxi_aw_t aw_q;

  job_t job_q[JOB_DEPTH];
  logic [JOB_PTR_W-1:0] job_head_q;
  logic [JOB_PTR_W-1:0] job_tail_q;
  logic [JOB_PTR_W:0] job_count_q;
  job_t job_head;
  logic job_pop;

  logic [BEAT_W-1:0] read_beat_q;
  logic read_last;
  logic read_fire;
  logic read_pending_q;
  logic read_last_q;
  logic [BUFFER_ADDR_W-1:0] read_addr_q;

  out_beat_t out_q[OUT_DEPTH];
  logic [OUT_PTR_W-1:0] out_head_q;
  logic [OUT_PTR_W-1:0] out_tail_q;
  logic [OUT_PTR_W+1-1:0] out_count_q;
  out_beat_t out_head;
  logic [BUFFER_ADDR_W-1:0] out_next_addr;
  logic [OUT_PTR_W-1:0] out_next_ptr;
  logic out_kept;
  logic w_fire;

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
  logic [NUM_TRACKERS-1:0] b_candidates;
  logic b_found;
  logic [TRACKER_W-1:0] b_index;
  logic unexpected_q;
  logic [PAXI_ID_W-1:0] unexpected_id_q;
  logic b_stage_valid_q;
  logic [PAXI_ID_W-1:0] b_stage_id_q;
  logic [PEPOCH_W-1:0] b_stage_epoch_q;
  logic b_stage_persistent_q;
  resp_e b_stage_resp_q;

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

  // Pick take
  assign tracker_space = !valid_q[NUM_TRACKERS-1];
  // A local answer also waits for the AW register to empty, so that it never
  // passes an older write of its ID whose AW is still waiting for AWREADY.
  assign take = slots_egress_pick_valid && tracker_space && !aw_valid_q
      && (slots_egress_pick_local || job_count_q != (JOB_PTR_W + 1)'(JOB_DEPTH));
  assign take_forward = take && !slots_egress_pick_local;
  assign take_local = take && slots_egress_pick_local;

  assign egress_slots_issued_valid = take;
  assign egress_slots_issued_slot = slots_egress_pick_slot;

  assign egress_regs_discarded = take_local;

  // Downstream AW register. It takes a pick only when empty, so the take
  // never waits on AWREADY. Line writes need one AW in four cycles.
  assign mem_awvalid = aw_valid_q;
  assign mem_aw = aw_q;

  always_ff @(posedge clk) begin
    if (take_forward) begin
      aw_q <= slots_egress_pick_write.aw;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_valid_q <= 1'b0;
    end else if (take_forward) begin
      aw_valid_q <= 1'b1;
    end else if (mem_awready) begin
      aw_valid_q <= 1'b0;
    end
  end

  // W job queue
  assign job_head = job_q[job_head_q];

  always_ff @(posedge clk) begin
    if (take_forward) begin
      job_q[job_tail_q] <= '{
          slot: slots_egress_pick_slot,
          len: slots_egress_pick_write.aw.len[BEAT_W-1:0]
      };
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_head_q  <= '0;
      job_tail_q  <= '0;
      job_count_q <= '0;
    end else begin
      if (job_pop) begin
        job_head_q <= job_head_q + 1'b1;
      end
      if (take_forward) begin
        job_tail_q <= job_tail_q + 1'b1;
      end
      if (take_forward != job_pop) begin
        job_count_q <= take_forward ? job_count_q + 1'b1 : job_count_q - 1'b1;
      end
    end
  end

  // Beat addresses, one per cycle while the output queue has room. A beat
  // enters the queue one cycle after it is taken from the job, as a buffer
  // read of it would have returned.
  assign w_fire = mem_wvalid && mem_wready;
  assign read_fire = job_count_q != '0
      && ((out_count_q + (OUT_PTR_W + 1)'(read_pending_q)) < (OUT_PTR_W + 1)'(OUT_DEPTH) || w_fire);
  assign read_last = read_beat_q == job_head.len;
  assign job_pop = read_fire && read_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_beat_q    <= '0;
      read_pending_q <= 1'b0;
      read_last_q    <= 1'b0;
      read_addr_q    <= '0;
    end else begin
      read_pending_q <= read_fire;
      if (read_fire) begin
        read_beat_q <= read_last ? '0 : read_beat_q + 1'b1;
        read_last_q <= read_last;
        read_addr_q <= {job_head.slot, read_beat_q};
      end
    end
  end

  // Buffer read of the next cycle's head beat
  // The head stays, moves to the second entry, or is the beat entering the
  // queue. A slot is only freed after its last beat, so a beat read again
  // while WREADY is low returns the same data.
  assign out_kept = out_count_q[OUT_PTR_W] || (out_count_q[0] && !w_fire);
  assign out_next_ptr = out_head_q + w_fire;
  assign out_next_addr = out_kept ? out_q[out_next_ptr].addr : read_addr_q;

  assign egress_buffer_read_valid = out_kept || read_pending_q;
  assign egress_buffer_read_addr = out_next_addr;

  // Output beats, the last one frees its slot
  assign out_head = out_q[out_head_q];
  assign mem_wvalid = out_count_q != '0;
  assign mem_w = '{
          data: buffer_egress_read_data[BEAT_STORE_W-1:PAXI_STRB_W],
          strb: buffer_egress_read_data[PAXI_STRB_W-1:0],
          last: out_head.last
      };

  always_ff @(posedge clk) begin
    if (read_pending_q) begin
      out_q[out_tail_q] <= '{addr: read_addr_q, last: read_last_q};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_head_q  <= '0;
      out_tail_q  <= '0;
      out_count_q <= '0;
    end else begin
      if (w_fire) begin
        out_head_q <= out_head_q + 1'b1;
      end
      if (read_pending_q) begin
        out_tail_q <= out_tail_q + 1'b1;
      end
      if (read_pending_q != w_fire) begin
        out_count_q <= read_pending_q ? out_count_q + 1'b1 : out_count_q - 1'b1;
      end
    end
  end

  assign egress_slots_freed_valid = w_fire && out_head.last;
  assign egress_slots_freed_slot = out_head.addr[BUFFER_ADDR_W-1-:PSLOT_W];

  // Tracker allocation in issue order
  // Valid trackers fill the queue from position 0, so valid_q is a
  // thermometer and a new tracker goes to its first zero
  assign valid = valid_q;
  assign alloc_slot = ~valid_q & {valid_q[NUM_TRACKERS-2:0], 1'b1};

  always_comb begin
    alloc_tracker.id = slots_egress_pick_write.aw.id;
    alloc_tracker.epoch = slots_egress_pick_write.epoch;
    alloc_tracker.persistent = slots_egress_pick_write.persistent;
    alloc_tracker.expired = 1'b0;
    alloc_tracker.resp = slots_egress_pick_local ? RESP_SLVERR : RESP_OKAY;
    for (int t = 0; t < NUM_TRACKERS; t++) begin
      alloc_id_match[t] = valid[t] && tracker_q[t].id == slots_egress_pick_write.aw.id;
    end
  end

  // Downstream B to the oldest outstanding tracker of its ID
  assign mem_bready = 1'b1;
  assign b_fire = mem_bvalid && mem_bready;

  always_comb begin
    for (int t = 0; t < NUM_TRACKERS; t++) begin
      b_candidates[t] = valid[t] && !done_q[t] && tracker_q[t].id == mem_b.id;
    end
  end

  assign b_found = |b_candidates;
  assign b_index = lowest(b_candidates);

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
      if (take && alloc_slot[t]) begin
        tracker_held[t] = alloc_tracker;
        done_held[t] = slots_egress_pick_local;
        first_held[t] = !(|alloc_id_match);
        valid_held[t] = 1'b1;
      end
    end
    if (b_fire && b_found) begin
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

  // B stage to the epoch unit and the error counter. An expired write's debt
  // ended at its expiry, so its late B goes to the epoch unit as not
  // persistent, also when the B comes in the expiry cycle itself.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_stage_valid_q      <= 1'b0;
      b_stage_id_q         <= '0;
      b_stage_epoch_q      <= '0;
      b_stage_persistent_q <= 1'b0;
      b_stage_resp_q       <= RESP_OKAY;
    end else begin
      b_stage_valid_q <= b_fire && b_found;
      if (b_fire && b_found) begin
        b_stage_id_q <= mem_b.id;
        b_stage_epoch_q <= tracker_q[b_index].epoch;
        b_stage_persistent_q <= tracker_q[b_index].persistent && !tracker_q[b_index].expired
            && !(watch_expire && watch_index == b_index);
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
      watch_age_q         <= '0;
      expiry_valid_q      <= 1'b0;
      expiry_id_q         <= '0;
      expiry_epoch_q      <= '0;
      expiry_persistent_q <= 1'b0;
    end else begin
      watch_have_q <= watch_found;
      watch_done_q <= watch_expire || (b_fire && b_found && watch_found && b_index == watch_index);
      watch_age_q <= watch_age;
      expiry_valid_q <= watch_expire;
      if (watch_expire) begin
        expiry_id_q         <= tracker_q[watch_index].id;
        expiry_epoch_q      <= tracker_q[watch_index].epoch;
        expiry_persistent_q <= tracker_q[watch_index].persistent;
      end
    end
  end

  assign egress_regs_timeout = expiry_valid_q;
  assign egress_epoch_expiry_valid = expiry_valid_q && expiry_persistent_q;
  assign egress_epoch_expiry_id = expiry_id_q;
  assign egress_epoch_expiry_epoch = expiry_epoch_q;

endmodule
