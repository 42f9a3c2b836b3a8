// Assertions for cpt_persist_egress

module cpt_persist_egress_checker
  import cpt_persist_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input logic                        slots_egress_pick_valid,
    input logic                        slots_egress_pick_local,
    // Only some fields of the record are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input pslot_write_t                slots_egress_pick_write,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                        egress_slots_issued_valid,
    input logic                        egress_slots_freed_valid,
    input logic                        mem_awvalid,
    input logic                        mem_awready,
    input paxi_aw_t                    mem_aw,
    input logic                        mem_wvalid,
    input logic                        mem_wready,
    input paxi_w_t                     mem_w,
    input logic                        mem_bvalid,
    input logic                        mem_bready,
    input paxi_b_t                     mem_b,
    input logic         [PEPOCH_W-1:0] epoch_egress_drained,
    input logic                        l2_bvalid,
    input logic                        l2_bready,
    input paxi_b_t                     l2_b,
    // Internal
    input logic                        take,
    input logic                        tracker_space,
    input logic         [         1:0] out_count_q,
    input logic         [         2:0] job_count_q,
    input logic                        aw_valid_q
);

  logic up_q;
  logic w_fire;
  logic [BEAT_W:0] beat_q;
  logic [BEAT_W-1:0] len_q[$];

  assign w_fire = mem_wvalid && mem_wready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      up_q <= 1'b0;
    end else begin
      up_q <= 1'b1;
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
    take |-> slots_egress_pick_valid && tracker_space);

  // The trackers report D as the epoch of every write that owes a B, which
  // holds because a persistent write is issued only in epoch D
  a_issue_at_drained :
  assert property (@(posedge clk) disable iff (!up_q || !rst_n)
    take && !slots_egress_pick_local && slots_egress_pick_write.persistent |->
      slots_egress_pick_write.epoch == epoch_egress_drained);

  a_issued_is_take :
  assert property (@(posedge clk) disable iff (!up_q || !rst_n) egress_slots_issued_valid == take);

  // Queues
  a_out_bound :
  assert property (@(posedge clk) disable iff (!up_q || !rst_n) out_count_q <= 2'd2);

  a_job_bound :
  assert property (@(posedge clk) disable iff (!up_q || !rst_n) job_count_q <= 3'd4);

  a_aw_take_empty :
  assert property (@(posedge clk) disable iff (!up_q || !rst_n)
    take && !slots_egress_pick_local |-> !aw_valid_q);

  c_trackers_full :
  cover property (@(posedge clk) disable iff (!up_q || !rst_n)
    slots_egress_pick_valid && !tracker_space);

  c_w_back_to_back :
  cover property (@(posedge clk) disable iff (!up_q || !rst_n) w_fire && mem_w.last ##1 w_fire);

endmodule

bind cpt_persist_egress cpt_persist_egress_checker u_egress_checker (.*);
