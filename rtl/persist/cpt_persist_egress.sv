// Persist-ordering controller egress
//
// A pick from the slot table is taken when a write tracker is free. Forwarded
// writes go to an AW register and a W job queue, and the W side reads the
// data buffer one beat per cycle. The two-entry output queue holds only beat
// addresses, and the buffer is read for the beat that heads it in the next
// cycle, so a stalled beat is read again and needs no data register. Local
// answers (malformed, or discarded in hold) take a tracker that is already
// done with SLVERR, and the trackers return every B upstream in its ID's
// order.

module cpt_persist_egress
  import cpt_persist_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             slots_egress_pick_valid,
    input  logic         [      PSLOT_W-1:0] slots_egress_pick_slot,
    // The malformed flag reaches us folded into pick_local, and the epoch of
    // an issued write is D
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
    input  logic         [     PEPOCH_W-1:0] epoch_egress_drained,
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


  // Pick take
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
  assign egress_slots_freed_slot  = out_head.addr[BUFFER_ADDR_W-1-:PSLOT_W];

  // Trackers
  cpt_persist_trackers u_trackers (
      .clk                             (clk),
      .rst_n                           (rst_n),
      .egress_trackers_alloc_valid     (take),
      .egress_trackers_alloc_id        (slots_egress_pick_write.aw.id),
      .egress_trackers_alloc_persistent(slots_egress_pick_write.persistent),
      .egress_trackers_alloc_local     (slots_egress_pick_local),
      .egress_trackers_aw_pending      (aw_valid_q),
      .trackers_egress_space           (tracker_space),
      .mem_bvalid                      (mem_bvalid),
      .mem_bready                      (mem_bready),
      .mem_b                           (mem_b),
      .l2_bvalid                       (l2_bvalid),
      .l2_bready                       (l2_bready),
      .l2_b                            (l2_b),
      .epoch_egress_drained            (epoch_egress_drained),
      .egress_epoch_b_valid            (egress_epoch_b_valid),
      .egress_epoch_b_id               (egress_epoch_b_id),
      .egress_epoch_b_epoch            (egress_epoch_b_epoch),
      .egress_epoch_b_persistent       (egress_epoch_b_persistent),
      .egress_epoch_b_resp             (egress_epoch_b_resp),
      .egress_epoch_expiry_valid       (egress_epoch_expiry_valid),
      .egress_epoch_expiry_id          (egress_epoch_expiry_id),
      .egress_epoch_expiry_epoch       (egress_epoch_expiry_epoch),
      .regs_egress_timeout             (regs_egress_timeout),
      .egress_regs_timeout             (egress_regs_timeout),
      .egress_regs_bus_error           (egress_regs_bus_error),
      .egress_regs_unexpected_b        (egress_regs_unexpected_b),
      .egress_regs_unexpected_b_id     (egress_regs_unexpected_b_id)
  );

endmodule
