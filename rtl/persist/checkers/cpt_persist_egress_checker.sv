// Assertions for cpt_persist_egress

module cpt_persist_egress_checker
  import cpt_persist_pkg::*;
(
    input logic                            clk,
    input logic                            rst_n,
    input logic                            slots_egress_pick_valid,
    input logic                            slots_egress_pick_local,
    // Only some fields of the record are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input pslot_write_t                    slots_egress_pick_write,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                            egress_slots_issued_valid,
    input logic                            egress_slots_freed_valid,
    input logic                            mem_awvalid,
    input logic                            mem_awready,
    input paxi_aw_t                        mem_aw,
    input logic                            mem_wvalid,
    input logic                            mem_wready,
    input paxi_w_t                         mem_w,
    input logic                            mem_bvalid,
    input logic                            mem_bready,
    input paxi_b_t                         mem_b,
    input logic                            l2_bvalid,
    input logic                            l2_bready,
    input paxi_b_t                         l2_b,
    input logic                            egress_epoch_local_valid,
    // Internal
    input logic                            take,
    input logic                            tracker_space,
    input logic         [     TRACKER_W:0] tracker_used,
    input logic         [NUM_TRACKERS-1:0] valid_q,
    input logic         [NUM_TRACKERS-1:0] done_q,
    input logic         [NUM_TRACKERS-1:0] first_q,
    input logic         [   TRACKER_W-1:0] alloc_index,
    input logic                            b_found,
    input logic                            up_load,
    input logic         [   TRACKER_W-1:0] up_index,
    input logic         [   TRACKER_W-1:0] b_index,
    input logic         [             1:0] out_count_q,
    input logic         [             2:0] job_count_q,
    input logic         [             1:0] aw_count_q
);

  localparam int unsigned SEQ_W = TRACKER_W;

  logic up_q;
  logic w_fire;
  logic b_fire;
  logic l2_b_fire;
  logic [NUM_PAXI_IDS-1:0][SEQ_W-1:0] issue_seq_q;
  logic [NUM_PAXI_IDS-1:0][SEQ_W-1:0] leave_seq_q;
  logic [NUM_TRACKERS-1:0][SEQ_W-1:0] tracker_seq_q;
  logic [NUM_TRACKERS-1:0][PAXI_ID_W-1:0] tracker_id_q;
  logic [PAXI_ID_W-1:0] up_id_q;
  logic [SEQ_W-1:0] up_seq_q;
  logic [BEAT_W:0] beat_q;
  logic [BEAT_W-1:0] len_q[$];

  assign w_fire = mem_wvalid && mem_wready;
  assign b_fire = mem_bvalid && mem_bready;
  assign l2_b_fire = l2_bvalid && l2_bready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      up_q <= 1'b0;
    end else begin
      up_q <= 1'b1;
    end
  end

  // Per-ID sequence numbers: at issue, and as each B leaves upstream
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_seq_q <= '0;
      leave_seq_q <= '0;
      tracker_seq_q <= '0;
      tracker_id_q <= '0;
      up_id_q <= '0;
      up_seq_q <= '0;
    end else begin
      if (take) begin
        issue_seq_q[slots_egress_pick_write.aw.id] <= issue_seq_q[slots_egress_pick_write.aw.id] + 1'b1;
        tracker_seq_q[alloc_index] <= issue_seq_q[slots_egress_pick_write.aw.id];
        tracker_id_q[alloc_index] <= slots_egress_pick_write.aw.id;
      end
      if (up_load) begin
        up_id_q  <= tracker_id_q[up_index];
        up_seq_q <= tracker_seq_q[up_index];
      end
      if (l2_b_fire) begin
        leave_seq_q[l2_b.id] <= leave_seq_q[l2_b.id] + 1'b1;
      end
    end
  end

  // Beats per downstream write, in AW order
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_q <= '0;
      len_q.delete();
    end else begin
      if (take && !slots_egress_pick_local) begin
        len_q.push_back(slots_egress_pick_write.aw.len[BEAT_W-1:0]);
      end
      if (w_fire) begin
        if (mem_w.last) begin
          beat_q <= '0;
          void'(len_q.pop_front());
        end else begin
          beat_q <= beat_q + 1'b1;
        end
      end
    end
  end

  // Downstream AW and W, upstream B: stable until taken
  a_mem_aw_stable :
  assert property (@(posedge clk) disable iff (!up_q || !rst_n)
    mem_awvalid && !mem_awready |=> mem_awvalid && $stable(
      mem_aw
  ));

  a_mem_w_stable :
  assert property (@(posedge clk) disable iff (!up_q || !rst_n)
    mem_wvalid && !mem_wready |=> mem_wvalid && $stable(
      mem_w
  ));

  a_l2_b_stable :
  assert property (@(posedge clk) disable iff (!up_q || !rst_n)
    l2_bvalid && !l2_bready |=> l2_bvalid && $stable(
      l2_b
  ));

  a_mem_b_stable :
  assert property (@(posedge clk) disable iff (!up_q || !rst_n)
    mem_bvalid && !mem_bready |=> mem_bvalid && $stable(
      mem_b
  ));

  // WLAST on beat AWLEN of the write the beats belong to
  a_wlast_from_len :
  assert property (@(posedge clk) disable iff (!up_q || !rst_n)
    w_fire |-> len_q.size() > 0 && mem_w.last == (beat_q == {1'b0, len_q[0]}));

  a_freed_at_last :
  assert property (@(posedge clk) disable iff (!up_q || !rst_n)
    egress_slots_freed_valid |-> w_fire && mem_w.last);

  // Picks
  a_take_needs_tracker :
  assert property (@(posedge clk) disable iff (!up_q || !rst_n)
    take |-> slots_egress_pick_valid && tracker_space && !valid_q[alloc_index]);

  a_issued_is_take :
  assert property (@(posedge clk) disable iff (!up_q || !rst_n) egress_slots_issued_valid == take);

  a_local_event :
  assert property (@(posedge clk) disable iff (!up_q || !rst_n)
    egress_epoch_local_valid |-> take && slots_egress_pick_local &&
      slots_egress_pick_write.persistent);

  // Trackers
  a_b_has_tracker :
  assert property (@(posedge clk) disable iff (!up_q || !rst_n) b_fire |-> b_found);

  a_b_to_outstanding :
  assert property (@(posedge clk) disable iff (!up_q || !rst_n)
    b_fire && b_found |-> valid_q[b_index] && !done_q[b_index]);

  a_free_once :
  assert property (@(posedge clk) disable iff (!up_q || !rst_n)
    up_load |-> valid_q[up_index] && done_q[up_index] && first_q[up_index]);

  a_tracker_bound :
  assert property (@(posedge clk) disable iff (!up_q || !rst_n)
    tracker_used <= (TRACKER_W + 1)'(NUM_TRACKERS));

  a_first_only_valid :
  assert property (@(posedge clk) disable iff (!up_q || !rst_n) (first_q & ~valid_q) == '0);

  // Upstream B in each ID's issue order
  a_b_id_order :
  assert property (@(posedge clk) disable iff (!up_q || !rst_n)
    l2_b_fire |-> l2_b.id == up_id_q && up_seq_q == leave_seq_q[l2_b.id]);

  // Queues
  a_out_bound :
  assert property (@(posedge clk) disable iff (!up_q || !rst_n) out_count_q <= 2'd2);

  a_job_bound :
  assert property (@(posedge clk) disable iff (!up_q || !rst_n) job_count_q <= 3'd4);

  a_aw_bound :
  assert property (@(posedge clk) disable iff (!up_q || !rst_n) aw_count_q <= 2'd2);

  c_trackers_full :
  cover property (@(posedge clk) disable iff (!up_q || !rst_n)
    tracker_used == (TRACKER_W + 1)'(NUM_TRACKERS));

  c_w_back_to_back :
  cover property (@(posedge clk) disable iff (!up_q || !rst_n) w_fire && mem_w.last ##1 w_fire);

endmodule

bind cpt_persist_egress cpt_persist_egress_checker u_egress_checker (.*);
