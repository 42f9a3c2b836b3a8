// Assertions for cpt_persist_ingress

module cpt_persist_ingress_checker
  import cpt_persist_pkg::*;
(
    input logic                          clk,
    input logic                          rst_n,
    input logic                          l2_awvalid,
    input logic                          l2_awready,
    input paxi_aw_t                      l2_aw,
    input logic                          l2_wvalid,
    input logic                          l2_wready,
    input paxi_w_t                       l2_w,
    input logic                          ingress_epoch_persist_valid,
    input logic                          ingress_regs_persist_write,
    input logic                          ingress_regs_malformed,
    input logic         [NUM_PSLOTS-1:0] slots_ingress_free,
    input logic                          ingress_slots_alloc_valid,
    input logic         [   PSLOT_W-1:0] ingress_slots_alloc_slot,
    // Only some fields of the record are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input pslot_write_t                  ingress_slots_alloc_write,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                          ingress_slots_filled_valid,
    input logic         [   PSLOT_W-1:0] ingress_slots_filled_slot,
    input logic                          ingress_buffer_write_valid,
    // Internal
    input logic                          w_last,
    input logic                          wait_empty,
    input logic         [     PSLOT_W:0] wait_head_q,
    input logic         [     PSLOT_W:0] wait_tail_q
);

  logic up_q;
  logic aw_fire;
  logic w_fire;
  logic [PSLOT_W:0] waiting;
  logic [NUM_PSLOTS-1:0] lower_slots;

  assign aw_fire = l2_awvalid && l2_awready;
  assign w_fire = l2_wvalid && l2_wready;
  assign waiting = wait_tail_q - wait_head_q;
  assign lower_slots = (NUM_PSLOTS'(1) << ingress_slots_alloc_slot) - 1'b1;

  // Assertions are disabled through this flop, so that rst_n stays an
  // asynchronous net
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      up_q <= 1'b0;
    end else begin
      up_q <= 1'b1;
    end
  end

  // Upstream AW and W follow AXI
  a_aw_stable :
  assert property (@(posedge clk) disable iff (!up_q || !rst_n)
    l2_awvalid && !l2_awready |=> l2_awvalid && $stable(
      l2_aw
  ));

  a_w_stable :
  assert property (@(posedge clk) disable iff (!up_q || !rst_n)
    l2_wvalid && !l2_wready |=> l2_wvalid && $stable(
      l2_w
  ));

  // WLAST must agree with the beat count from AWLEN
  a_wlast :
  assert property (@(posedge clk) disable iff (!up_q || !rst_n) w_fire |-> l2_w.last == w_last);

  // Slot allocation
  a_alloc_free :
  assert property (@(posedge clk) disable iff (!up_q || !rst_n)
    ingress_slots_alloc_valid |-> slots_ingress_free[ingress_slots_alloc_slot]);

  a_alloc_lowest :
  assert property (@(posedge clk) disable iff (!up_q || !rst_n)
    ingress_slots_alloc_valid |-> (slots_ingress_free & lower_slots) == '0);

  a_alloc_is_handshake :
  assert property (@(posedge clk) disable iff (!up_q || !rst_n) ingress_slots_alloc_valid == aw_fire);

  a_ready_with_slot :
  assert property (@(posedge clk) disable iff (!up_q || !rst_n) l2_awready == (|slots_ingress_free));

  a_filled_taken :
  assert property (@(posedge clk) disable iff (!up_q || !rst_n)
    ingress_slots_filled_valid |-> !slots_ingress_free[ingress_slots_filled_slot]);

  // Classification
  a_malformed_not_persistent :
  assert property (@(posedge clk) disable iff (!up_q || !rst_n)
    ingress_slots_alloc_valid && ingress_slots_alloc_write.malformed |->
      !ingress_slots_alloc_write.persistent);

  a_persist_count :
  assert property (@(posedge clk) disable iff (!up_q || !rst_n)
    ingress_epoch_persist_valid == (aw_fire && ingress_slots_alloc_write.persistent) &&
      ingress_regs_persist_write == ingress_epoch_persist_valid);

  a_malformed_event :
  assert property (@(posedge clk) disable iff (!up_q || !rst_n)
    ingress_regs_malformed == (aw_fire && ingress_slots_alloc_write.malformed));

  // W waits for its AW, and the queue never holds more than the slots
  a_w_after_aw :
  assert property (@(posedge clk) disable iff (!up_q || !rst_n) l2_wready |-> !wait_empty);

  a_wait_bound :
  assert property (@(posedge clk) disable iff (!up_q || !rst_n) waiting <= (PSLOT_W + 1)'(NUM_PSLOTS));

  a_buffer_write_is_beat :
  assert property (@(posedge clk) disable iff (!up_q || !rst_n) ingress_buffer_write_valid |-> w_fire);

  c_aw_ahead_of_w :
  cover property (@(posedge clk) disable iff (!up_q || !rst_n) waiting >= (PSLOT_W + 1)'(2));

  c_malformed_long :
  cover property (@(posedge clk) disable iff (!up_q || !rst_n)
    aw_fire && ingress_slots_alloc_write.malformed && l2_aw.len > 8'd3);

endmodule

bind cpt_persist_ingress cpt_persist_ingress_checker u_ingress_checker (.*);
