// Shootdown cycle bound at one node
//
// The specification's 300 cycles from accept to done hold only while each L1
// accepts every pending response and acknowledges the L1 invalidate within 16
// cycles. We count the cycles of the open command and leave out those in which
// the engine waits on an L1 that is past its 16 cycles, so a slow L1 only
// stretches the command while a slow engine still fails the bound.

// The lint tool counts rst_n in disable iff as a synchronous use of an
// asynchronous reset, which is intended here.
/* verilator lint_off SYNCASYNCNET */

module cpt_shootdown_bound_checker
  import cpt_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Commands
    input logic fence_valid,
    input logic fence_ready,
    input logic fence_done,
    input logic ring_sd_cmd_valid,
    input logic sd_ring_cmd_ready,
    input logic sd_ring_done,

    // Response drain
    input logic                                sd_walker_bump,
    input logic [NUM_SLOTS-1:0]                lookup_sd_resp_pending,
    input logic [NUM_PORTS-1:0][NUM_SLOTS-1:0] port_slots,
    input logic [NUM_PORTS-1:0]                l1_resp_valid,
    input logic [NUM_PORTS-1:0]                l1_resp_ready,

    // L1 invalidate
    input logic l1_inv_valid,
    input logic itlb_inv_ack,
    input logic dtlb_inv_ack
);

  // Checks start after the first reset
  logic reset_seen;

  cpt_reset_seen u_reset_seen (
      .clk       (clk),
      .rst_n     (rst_n),
      .reset_seen(reset_seen)
  );

  localparam int unsigned SD_CYCLE_BOUND = 300;
  localparam int unsigned L1_ALLOWANCE = 16;
  localparam int unsigned CYCLE_W = 10;
  localparam int unsigned WAIT_W = 5;

  logic cmd_accept;
  logic done;

  assign cmd_accept = (fence_valid && fence_ready) || (ring_sd_cmd_valid && sd_ring_cmd_ready);
  assign done = fence_done || sd_ring_done;

  // L1 waits, each counted up to the allowance
  logic [NUM_PORTS-1:0][WAIT_W-1:0] resp_wait_q;
  logic [   WAIT_W-1:0]             inv_wait_q;
  logic                             itlb_acked_q;
  logic                             dtlb_acked_q;
  logic [NUM_SLOTS-1:0]             pre_bump_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      resp_wait_q  <= '0;
      inv_wait_q   <= '0;
      itlb_acked_q <= 1'b0;
      dtlb_acked_q <= 1'b0;
      pre_bump_q   <= '0;
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (!l1_resp_valid[p] || l1_resp_ready[p]) begin
          resp_wait_q[p] <= '0;
        end else if (resp_wait_q[p] != WAIT_W'(L1_ALLOWANCE)) begin
          resp_wait_q[p] <= resp_wait_q[p] + WAIT_W'(1);
        end
      end

      if (!l1_inv_valid) begin
        inv_wait_q <= '0;
      end else if (inv_wait_q != WAIT_W'(L1_ALLOWANCE)) begin
        inv_wait_q <= inv_wait_q + WAIT_W'(1);
      end

      if (!l1_inv_valid) begin
        itlb_acked_q <= 1'b0;
        dtlb_acked_q <= 1'b0;
      end else begin
        itlb_acked_q <= itlb_acked_q || itlb_inv_ack;
        dtlb_acked_q <= dtlb_acked_q || dtlb_inv_ack;
      end

      pre_bump_q <= sd_walker_bump ? lookup_sd_resp_pending : pre_bump_q & lookup_sd_resp_pending;
    end
  end

  // Cycles the L1s owe
  // A port is late once its response has been offered for 16 cycles, and it
  // holds the engine only while a response from before the bump waits on it.
  logic [NUM_PORTS-1:0] resp_late;
  logic                 inv_late;
  logic                 l1_late;

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      resp_late[p] = (resp_wait_q[p] == WAIT_W'(L1_ALLOWANCE)) &&
          |(pre_bump_q & lookup_sd_resp_pending & port_slots[p]);
    end
  end

  assign inv_late = l1_inv_valid && (inv_wait_q == WAIT_W'(L1_ALLOWANCE)) &&
      !(itlb_acked_q && dtlb_acked_q);
  assign l1_late = |resp_late || inv_late;

  // Engine cycles of the open command
  logic               open_q;
  logic [CYCLE_W-1:0] cycles_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q   <= 1'b0;
      cycles_q <= '0;
    end else if (cmd_accept) begin
      open_q   <= 1'b1;
      cycles_q <= CYCLE_W'(1);
    end else begin
      if (done) begin
        open_q <= 1'b0;
      end
      if (open_q && !l1_late && (cycles_q != '1)) begin
        cycles_q <= cycles_q + CYCLE_W'(1);
      end
    end
  end

  a_cycle_bound :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n)
      open_q |-> cycles_q <= CYCLE_W'(SD_CYCLE_BOUND));

  c_response_late :
  cover property (@(posedge clk) disable iff (!reset_seen || !rst_n) open_q && |resp_late);

  c_invalidate_late :
  cover property (@(posedge clk) disable iff (!reset_seen || !rst_n) open_q && inv_late);

endmodule

bind cpt_top cpt_shootdown_bound_checker u_shootdown_bound_checker (
    .clk                   (clk),
    .rst_n                 (core_rst_n),
    .fence_valid           (fence_valid),
    .fence_ready           (fence_ready),
    .fence_done            (fence_done),
    .ring_sd_cmd_valid     (ring_sd_cmd_valid),
    .sd_ring_cmd_ready     (sd_ring_cmd_ready),
    .sd_ring_done          (sd_ring_done),
    .sd_walker_bump        (sd_walker_bump),
    .lookup_sd_resp_pending(lookup_sd_resp_pending),
    .port_slots            (u_lookup.u_slots.port_slots),
    .l1_resp_valid         ({dtlb_resp_valid, itlb_resp_valid}),
    .l1_resp_ready         ({dtlb_resp_ready, itlb_resp_ready}),
    .l1_inv_valid          (l1_inv_valid),
    .itlb_inv_ack          (itlb_inv_ack),
    .dtlb_inv_ack          (dtlb_inv_ack)
);
