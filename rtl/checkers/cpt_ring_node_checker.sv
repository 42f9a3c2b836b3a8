// Ring node assertions

// The lint tool counts rst_n in disable iff as a synchronous use of an
// asynchronous reset, which is intended here.
/* verilator lint_off SYNCASYNCNET */

module cpt_ring_node_checker
  import cpt_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic link_rst_n,

    input logic [NODE_W-1:0] node_id,

    input logic              ring_in_ready,
    input logic              ring_out_valid,
    input logic              ring_out_ready,
    input logic [FLIT_W-1:0] ring_out_flit,
    input logic              ring_out_start,

    input logic             regs_ring_push_valid,
    input logic             ring_regs_push_ready,
    input logic [SEQ_W-1:0] regs_ring_push_seq,
    input logic             ring_regs_retire_valid,
    input logic [SEQ_W-1:0] ring_regs_retire_seq,

    input logic ring_sd_cmd_valid,
    input logic sd_ring_cmd_ready,
    input cmd_t ring_sd_cmd,
    input logic sd_ring_done,

    input logic [1:0] rx_count,
    input logic [1:0] rx_held,
    input logic [1:0] hold_state,
    input logic [2:0] sent_count,
    input logic [2:0] queue_count,
    input logic       purging,
    input logic [2:0] load,

    input logic        local_eligible,
    input logic        starving,
    input logic        ring_start,
    input logic        marker_take,
    input logic [15:0] hold_mask,
    input logic [ 5:0] wait_count,
    input logic        hold_starve_own
);

  // Checks start after the first reset
  logic reset_seen;

  cpt_reset_seen u_reset_seen (
      .clk       (clk),
      .rst_n     (rst_n),
      .reset_seen(reset_seen)
  );

  localparam logic [1:0] HOLD_EMPTY = 2'd0;
  localparam logic [2:0] LOAD_MARKER = 3'd1;
  localparam logic [2:0] LOAD_LOCAL = 3'd2;
  localparam logic [2:0] LOAD_RELEASE = 3'd4;

  // Injection bound of the interface specification for a 16-node ring,
  // T + 3N - 1 + floor((N - 1)(T(O + 1) + 3N - 1) / (T - N + 1)) with
  // T = 32 and O = 4. Smaller rings have smaller bounds.
  localparam int unsigned STARVE_THRESHOLD = 32;
  localparam int unsigned INJECT_BOUND = 261;
  localparam int unsigned OP_LSB = 61;
  localparam int unsigned INITIATOR_LSB = 54;
  localparam int unsigned SEQ_LSB = 38;

  logic             engine_busy_q;
  logic             applied_q;
  logic [      1:0] flits_left_q;
  logic             retired_once_q;
  logic [SEQ_W-1:0] last_retired_q;
  logic             flit_sent;
  logic             own_marker_sent;
  logic [SEQ_W-1:0] own_marker_seq;
  logic             marker_seen_q;
  logic [SEQ_W-1:0] marker_sent_q;
  logic [     15:0] inject_wait_q;

  assign flit_sent = ring_out_valid && ring_out_ready;
  assign own_marker_sent = flit_sent && ring_out_start && (ring_out_flit[OP_LSB+:3] == 3'd0) &&
      (ring_out_flit[INITIATOR_LSB+:NODE_W] == node_id);
  assign own_marker_seq = ring_out_flit[SEQ_LSB+:SEQ_W];

  // Checker state: engine occupancy, frame position and the last retirement
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      engine_busy_q  <= 1'b0;
      applied_q      <= 1'b0;
      flits_left_q   <= '0;
      retired_once_q <= 1'b0;
      last_retired_q <= '0;
      inject_wait_q  <= '0;
    end else begin
      // Ring commands started ahead of an eligible queued command. A marker
      // means a reset somewhere, which the bound leaves out.
      if (load == LOAD_LOCAL || queue_count == 3'd0 || purging || marker_take) begin
        inject_wait_q <= '0;
      end else if (ring_start && local_eligible && inject_wait_q != '1) begin
        inject_wait_q <= inject_wait_q + 1'b1;
      end

      if (ring_sd_cmd_valid && sd_ring_cmd_ready) engine_busy_q <= 1'b1;
      else if (sd_ring_done) engine_busy_q <= 1'b0;

      if (sd_ring_done) applied_q <= 1'b1;
      else if (flit_sent && ring_out_start) applied_q <= 1'b0;

      if (flit_sent) begin
        if (ring_out_start) flits_left_q <= (ring_out_flit[OP_LSB+:3] == 3'd0) ? 2'd0 : 2'd2;
        else flits_left_q <= flits_left_q - 1'b1;
      end

      if (ring_regs_retire_valid) begin
        retired_once_q <= 1'b1;
        last_retired_q <= ring_regs_retire_seq;
      end
    end
  end

  // Last own marker since the link reset, kept through core resets
  always_ff @(posedge clk or negedge link_rst_n) begin
    if (!link_rst_n) begin
      marker_seen_q <= 1'b0;
      marker_sent_q <= '0;
    end else if (own_marker_sent) begin
      marker_seen_q <= 1'b1;
      marker_sent_q <= own_marker_seq;
    end
  end

  // Link handshakes
  a_out_stable :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n)
      ring_out_valid && !ring_out_ready |=> ring_out_valid && $stable(
      ring_out_flit
  ) && $stable(
      ring_out_start
  ));

  a_offer_stable :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n)
      ring_sd_cmd_valid && !sd_ring_cmd_ready |=> ring_sd_cmd_valid && $stable(
      ring_sd_cmd
  ));

  // Framing: a header, then two page flits unless it is a marker
  a_start_on_header :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n)
      flit_sent |-> ring_out_start == (flits_left_q == 2'd0));

  a_refuse_only_when_full :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) rst_n && $past(
      rst_n
  ) && !ring_in_ready |-> rx_count == 2'd2);

  a_no_flit_past_full :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) rx_count <= 2'd2 && rx_held <= 2'd2);

  // Occupancy: the hold register is either the engine's or the forwarding
  // register, never both
  a_three_held :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n)
      32'(rx_count) + 32'(hold_state != HOLD_EMPTY) <= 3);

  a_engine_only_offered :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n)
      engine_busy_q |-> !ring_sd_cmd_valid && !ring_out_valid);

  a_done_after_offer :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) sd_ring_done |-> engine_busy_q);

  a_forward_after_done :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n)
      flit_sent && ring_out_start && (ring_out_flit[OP_LSB+:3] != 3'd0) |-> applied_q);

  // Initiator
  a_push_only_when_ready :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n)
      regs_ring_push_valid |-> ring_regs_push_ready);

  a_retire_in_order :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n)
      ring_regs_retire_valid && retired_once_q |-> ring_regs_retire_seq == last_retired_q + 1'b1);

  a_outstanding_limit :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) sent_count <= 3'd4 && queue_count <= 3'd4);

  a_no_start_while_purging :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) load == LOAD_LOCAL |-> !purging);

  // Own markers: numbered from 0 at the link reset, one up per marker, and
  // started under the local command rule
  a_marker_numbers_run_on :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n)
      own_marker_sent |-> own_marker_seq == (marker_seen_q ? marker_sent_q + 1'b1 : '0));

  a_marker_start_rule :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n)
      load == LOAD_MARKER |-> hold_state == HOLD_EMPTY && rx_held <= 2'd1);

  // Fairness: hold-back, marks and the injection bound
  a_held_back_no_local :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n)
      load == LOAD_LOCAL |-> hold_mask == '0 || starving);

  a_starving_marks :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) ring_start && starving |=> hold_starve_own);

  a_not_held_for_self :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) !hold_mask[node_id]);

  a_wait_count_limit :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) 32'(wait_count) <= STARVE_THRESHOLD);

  a_wait_count_clears :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) queue_count == 3'd0 |=> wait_count == '0);

  a_release_marker_rule :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n)
      load == LOAD_RELEASE |-> hold_state == HOLD_EMPTY && rx_held <= 2'd1 &&
      (queue_count == 3'd0 || hold_mask != '0) && !purging);

  a_injection_bound :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) 32'(inject_wait_q) <= INJECT_BOUND);

  a_push_seq_follows :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n)
      regs_ring_push_valid && retired_once_q && (sent_count + queue_count == 3'd0)
      |-> regs_ring_push_seq == last_retired_q + 1'b1);

endmodule

bind cpt_ring_node cpt_ring_node_checker u_ring_node_checker (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .link_rst_n            (link_rst_n),
    .node_id               (node_id),
    .ring_in_ready         (ring_in_ready),
    .ring_out_valid        (ring_out_valid),
    .ring_out_ready        (ring_out_ready),
    .ring_out_flit         (ring_out_flit),
    .ring_out_start        (ring_out_start),
    .regs_ring_push_valid  (regs_ring_push_valid),
    .ring_regs_push_ready  (ring_regs_push_ready),
    .regs_ring_push_seq    (regs_ring_push_seq),
    .ring_regs_retire_valid(ring_regs_retire_valid),
    .ring_regs_retire_seq  (ring_regs_retire_seq),
    .ring_sd_cmd_valid     (ring_sd_cmd_valid),
    .sd_ring_cmd_ready     (sd_ring_cmd_ready),
    .ring_sd_cmd           (ring_sd_cmd),
    .sd_ring_done          (sd_ring_done),
    .rx_count              (u_rx.count_q),
    .rx_held               (rx_held),
    .hold_state            (hold_state_q),
    .sent_count            (sent_count_q),
    .queue_count           (queue_count_q),
    .purging               (purging_q),
    .load                  (load),
    .local_eligible        (local_eligible),
    .starving              (starving),
    .ring_start            (ring_start),
    .marker_take           (marker_take),
    .hold_mask             (hold_mask_q),
    .wait_count            (wait_count_q),
    .hold_starve_own       (hold_q.starve[node_id])
);
