// Shootdown engine assertions

// The lint tool counts rst_n in disable iff and in the reset check as a
// synchronous use of an asynchronous reset, which is intended here.
/* verilator lint_off SYNCASYNCNET */

module cpt_shootdown_checker
  import cpt_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic fence_valid,
    input logic fence_ready,
    input logic fence_done,
    input logic ring_sd_cmd_valid,
    input logic sd_ring_cmd_ready,
    input logic sd_ring_done,

    input logic                 sd_lookup_hold,
    input logic                 lookup_sd_idle,
    input logic [NUM_SLOTS-1:0] lookup_sd_resp_pending,
    input logic                 sd_lookup_key_load,

    input logic sd_walker_bump,
    input logic sd_walker_wc_inv_valid,

    input logic      sd_ptlb_inv_valid,
    input logic      ptlb_sd_inv_ready,
    input ptlb_inv_t sd_ptlb_inv,
    input logic      ptlb_sd_inv_done,
    input logic      ptlb_sd_split_possible,

    input logic sd_rtlb_inv_valid,
    input logic rtlb_sd_inv_done,

    input logic l1_inv_valid,
    input cmd_t l1_inv,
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

  logic fence_accept;
  logic ring_accept;
  logic cmd_accept;
  logic done;
  logic ptlb_accept;

  assign fence_accept = fence_valid && fence_ready;
  assign ring_accept = ring_sd_cmd_valid && sd_ring_cmd_ready;
  assign cmd_accept = fence_accept || ring_accept;
  assign done = fence_done || sd_ring_done;
  assign ptlb_accept = sd_ptlb_inv_valid && ptlb_sd_inv_ready;

  // Command bookkeeping
  logic                 open_q;
  logic                 fence_open_q;
  logic                 ring_open_q;
  logic                 bumped_q;
  logic                 split_q;
  logic [NUM_SLOTS-1:0] pre_bump_q;
  logic                 wc_seen_q;
  logic                 ptlb_sent_q;
  logic                 ptlb_seen_q;
  logic                 rtlb_sent_q;
  logic                 rtlb_seen_q;
  logic                 l1_raised_q;
  logic                 l1_seen_q;
  logic                 itlb_acked_q;
  logic                 dtlb_acked_q;
  logic                 l1_acked;

  assign l1_acked = l1_inv_valid && (itlb_acked_q || itlb_inv_ack) && (dtlb_acked_q || dtlb_inv_ack);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q       <= 1'b0;
      fence_open_q <= 1'b0;
      ring_open_q  <= 1'b0;
      bumped_q     <= 1'b0;
      split_q      <= 1'b0;
      pre_bump_q   <= '0;
      wc_seen_q    <= 1'b0;
      ptlb_sent_q  <= 1'b0;
      ptlb_seen_q  <= 1'b0;
      rtlb_sent_q  <= 1'b0;
      rtlb_seen_q  <= 1'b0;
      l1_raised_q  <= 1'b0;
      l1_seen_q    <= 1'b0;
      itlb_acked_q <= 1'b0;
      dtlb_acked_q <= 1'b0;
    end else begin
      if (cmd_accept) begin
        open_q       <= 1'b1;
        fence_open_q <= fence_accept;
        ring_open_q  <= ring_accept;
        bumped_q     <= 1'b0;
        wc_seen_q    <= 1'b0;
        ptlb_sent_q  <= 1'b0;
        ptlb_seen_q  <= 1'b0;
        rtlb_sent_q  <= 1'b0;
        rtlb_seen_q  <= 1'b0;
        l1_raised_q  <= 1'b0;
        l1_seen_q    <= 1'b0;
      end else begin
        if (done) begin
          open_q       <= 1'b0;
          fence_open_q <= 1'b0;
          ring_open_q  <= 1'b0;
        end
        if (sd_walker_bump) begin
          bumped_q <= 1'b1;
          split_q  <= ptlb_sd_split_possible;
        end
        if (sd_walker_wc_inv_valid) begin
          wc_seen_q <= 1'b1;
        end
        if (ptlb_accept) begin
          ptlb_sent_q <= 1'b1;
        end
        if (ptlb_sd_inv_done && ptlb_sent_q) begin
          ptlb_seen_q <= 1'b1;
        end
        if (sd_rtlb_inv_valid) begin
          rtlb_sent_q <= 1'b1;
        end
        if (rtlb_sd_inv_done && rtlb_sent_q) begin
          rtlb_seen_q <= 1'b1;
        end
        if (l1_inv_valid) begin
          l1_raised_q <= 1'b1;
        end
        if (l1_acked) begin
          l1_seen_q <= 1'b1;
        end
      end
      pre_bump_q <= sd_walker_bump ? lookup_sd_resp_pending : pre_bump_q & lookup_sd_resp_pending;
      if (!l1_inv_valid || l1_acked) begin
        itlb_acked_q <= 1'b0;
        dtlb_acked_q <= 1'b0;
      end else begin
        itlb_acked_q <= itlb_acked_q || itlb_inv_ack;
        dtlb_acked_q <= dtlb_acked_q || dtlb_inv_ack;
      end
    end
  end

  // One command at a time
  a_one_source :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) !(fence_accept && ring_accept));

  a_accept_when_free :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) cmd_accept |-> !open_q && !sd_lookup_hold);

  // The hold covers the whole command, and every step happens inside it
  a_hold_covers :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) open_q |-> sd_lookup_hold);

  a_steps_inside :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n)
      sd_walker_bump || sd_walker_wc_inv_valid || sd_ptlb_inv_valid || sd_rtlb_inv_valid ||
      l1_inv_valid |-> open_q);

  // The key register is ours only in the bump cycle and the range TLB's
  // compare cycle, both under the hold, after the pipeline has drained
  a_key_load :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n)
      sd_lookup_key_load == (sd_walker_bump || sd_rtlb_inv_valid));

  a_key_load_held :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) sd_lookup_key_load |-> sd_lookup_hold);

  // Bump once, after two idle cycles under the hold
  a_bump_once :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) sd_walker_bump |-> !bumped_q);

  a_bump_after_drain :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) sd_walker_bump |-> lookup_sd_idle && $past(
      lookup_sd_idle
  ) && $past(
      lookup_sd_idle, 2
  ) && $past(
      sd_lookup_hold
  ) && $past(
      sd_lookup_hold, 2
  ));

  // Step 3 requests follow the bump
  a_step3_after_bump :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n)
      sd_ptlb_inv_valid || sd_rtlb_inv_valid || sd_walker_wc_inv_valid |-> bumped_q);

  a_rtlb_pulse :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) sd_rtlb_inv_valid |-> !rtlb_sent_q);

  a_wc_pulse :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) sd_walker_wc_inv_valid |-> !wc_seen_q);

  a_ptlb_once :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) sd_ptlb_inv_valid |-> !ptlb_sent_q);

  a_ptlb_hold :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n)
      sd_ptlb_inv_valid && !ptlb_sd_inv_ready |=> sd_ptlb_inv_valid && $stable(
      sd_ptlb_inv
  ));

  // Probe only for short S spans, or VS spans while no split entry can exist
  a_probe_choice :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n)
      ptlb_accept && (sd_ptlb_inv.mode == PTLB_INV_PROBE)
      |-> (sd_ptlb_inv.cmd.op == OP_INV_RANGE) &&
          (sd_ptlb_inv.cmd.last_page >= sd_ptlb_inv.cmd.first_page) &&
          (sd_ptlb_inv.cmd.last_page - sd_ptlb_inv.cmd.first_page < PN_W'(PROBE_MAX_PAGES)) &&
          (!sd_ptlb_inv.cmd.stage_vs || !split_q));

  a_clear_choice :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n)
      ptlb_accept |-> (sd_ptlb_inv.mode == PTLB_INV_CLEAR) == (sd_ptlb_inv.cmd.op == OP_INV_ALL));

  // L1 invalidate after the pre-bump responses, stable and held until both acknowledge
  a_l1_after_drain :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n)
      l1_inv_valid |-> bumped_q && (pre_bump_q == '0));

  a_l1_once :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) l1_inv_valid && !$past(
      l1_inv_valid
  ) |-> !l1_raised_q);

  a_l1_stable :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n)
      l1_inv_valid && !l1_acked |=> l1_inv_valid && $stable(
      l1_inv
  ));

  a_l1_release :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) l1_acked |=> !l1_inv_valid);

  // Done once per accepted command, after both halves
  a_fence_done_once :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) fence_done |-> fence_open_q);

  a_ring_done_once :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) sd_ring_done |-> ring_open_q);

  a_done_after_both :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n)
      done |-> bumped_q && wc_seen_q && rtlb_seen_q && ptlb_seen_q && l1_seen_q);

  a_done_pulse :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) done |=> !fence_done && !sd_ring_done);

  a_reset_quiet :
  assert property (@(posedge clk) reset_seen && !rst_n |-> !fence_ready && !sd_ring_cmd_ready &&
                 !fence_done && !sd_ring_done && !sd_lookup_hold && !sd_walker_bump &&
                 !sd_walker_wc_inv_valid && !sd_ptlb_inv_valid && !sd_rtlb_inv_valid &&
                 !l1_inv_valid);

  c_both_sources :
  cover property (@(posedge clk) disable iff (!reset_seen || !rst_n) fence_valid && ring_sd_cmd_valid && cmd_accept);

  c_drain_wait :
  cover property (@(posedge clk) disable iff (!reset_seen || !rst_n) bumped_q && !l1_raised_q && (pre_bump_q != '0));

  c_acks_together :
  cover property (@(posedge clk) disable iff (!reset_seen || !rst_n)
      l1_inv_valid && itlb_inv_ack && dtlb_inv_ack && !itlb_acked_q && !dtlb_acked_q);

endmodule

bind cpt_shootdown cpt_shootdown_checker u_checker (.*);
