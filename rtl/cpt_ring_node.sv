// Shootdown ring node
//
// Queues the commands pushed through the registers, keeps the initiator's
// outstanding list and passes ring commands through the shootdown engine. One
// hold register carries a command from the engine to the downstream link, so
// the engine is busy only while nothing waits to be forwarded and the node
// holds at most three commands. After reset the node purges the ring with a
// numbered marker and starts none of its own commands until the last marker
// it sent comes back. Marker numbers run on across core resets, so a marker
// of an earlier incarnation can never end a later purge. A node whose queued
// command has waited past the threshold marks the ring commands it passes, and
// their initiators hold back their own injections until it has injected.

module cpt_ring_node
  import cpt_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic link_rst_n,

    input logic [NODE_W-1:0] node_id,

    input  logic              ring_in_valid,
    output logic              ring_in_ready,
    input  logic [FLIT_W-1:0] ring_in_flit,
    input  logic              ring_in_start,
    output logic              ring_out_valid,
    input  logic              ring_out_ready,
    output logic [FLIT_W-1:0] ring_out_flit,
    output logic              ring_out_start,

    input  logic                   regs_ring_push_valid,
    output logic                   ring_regs_push_ready,
    input  cmd_t                   regs_ring_push_cmd,
    input  logic [      SEQ_W-1:0] regs_ring_push_seq,
    input  logic [RING_TIME_W-1:0] regs_ring_timeout,
    output logic                   ring_regs_retire_valid,
    output logic [      SEQ_W-1:0] ring_regs_retire_seq,
    output logic                   ring_regs_retire_failed,
    output logic [            2:0] ring_regs_queue_count,
    output logic                   ring_regs_in_flight,
    output logic                   ring_regs_purging,
    output logic [            1:0] ring_regs_error,

    output logic ring_sd_cmd_valid,
    input  logic sd_ring_cmd_ready,
    output cmd_t ring_sd_cmd,
    input  logic sd_ring_done
);

  localparam int unsigned MAX_OUTSTANDING = 4;
  localparam int unsigned LIVE_MAX = CMD_QUEUE_DEPTH + MAX_OUTSTANDING;
  localparam int unsigned QUEUE_W = $clog2(CMD_QUEUE_DEPTH);
  localparam int unsigned LIVE_W = $clog2(LIVE_MAX);
  localparam int unsigned COUNT_W = 3;
  localparam int unsigned TIME_W = RING_TIME_W;
  localparam int unsigned MASK_W = 2 ** NODE_W;

  // Ring commands started ahead of an eligible queued command before the
  // node starts marking. The bound in the interface specification needs it
  // above the ring size less one.
  localparam int unsigned STARVE_THRESHOLD = 32;
  localparam int unsigned WAIT_W = $clog2(STARVE_THRESHOLD + 1);

  // Marker resend interval while TIMEOUT is 0. It must stay above the slowest
  // marker round trip, about 29,000 cycles with six commands of 300 cycles
  // ahead of it at each of 16 nodes, or a purge behind a busy ring would
  // never end.
  localparam logic [TIME_W-1:0] MARKER_RESEND_CYCLES = TIME_W'(65_536);

  typedef struct packed {
    logic [2:0]        op;
    logic              stage_vs;
    logic              asid_all;
    logic              vmid_all;
    logic [NODE_W-1:0] initiator;
    logic [SEQ_W-1:0]  seq;
    logic [ASID_W-1:0] asid;
    logic [VMID_W-1:0] vmid;
    logic              release_marker;
    logic [6:0]        reserved;
  } ring_header_t;

  typedef struct packed {
    ring_header_t      header;
    logic [MASK_W-1:0] starve;
    logic [PN_W-1:0]   first_page;
    logic [PN_W-1:0]   last_page;
  } ring_msg_t;

  typedef enum logic [1:0] {
    HOLD_EMPTY,
    HOLD_OFFER,
    HOLD_APPLY,
    HOLD_SEND
  } hold_state_e;

  typedef enum logic [1:0] {
    MARKER_IDLE,
    MARKER_SEND,
    MARKER_OUT
  } marker_state_e;

  typedef enum logic [2:0] {
    LOAD_NONE,
    LOAD_MARKER,
    LOAD_LOCAL,
    LOAD_RING,
    LOAD_RELEASE
  } load_e;

  logic                                            running_q;
  logic          [         TIME_W-1:0]             now_q;

  // Receive buffer
  logic                                            rx_head_valid;
  logic          [         FLIT_W-1:0]             rx_head_flit;
  ring_header_t                                    rx_head_header;
  logic          [           PN_W-1:0]             rx_head_first_page;
  logic          [           PN_W-1:0]             rx_head_last_page;
  logic          [         MASK_W-1:0]             rx_head_starve;
  logic                                            rx_head_pop;
  logic          [                1:0]             rx_held;
  logic                                            rx_error_partial;
  logic                                            rx_error_opcode;
  logic                                            rx_head_own;
  logic                                            rx_head_marker;

  // Queue and outstanding list
  logic          [          SEQ_W-1:0]             live_head_q;
  logic          [        COUNT_W-1:0]             sent_count_q;
  logic          [        COUNT_W-1:0]             queue_count_q;
  logic          [          COUNT_W:0]             live_count;
  logic          [          SEQ_W-1:0]             queue_head_seq;
  logic          [          SEQ_W-1:0]             return_distance;
  cmd_t          [CMD_QUEUE_DEPTH-1:0]             queue_q;
  logic          [CMD_QUEUE_DEPTH-1:0]             queue_write;
  logic          [CMD_QUEUE_DEPTH-1:0]             queue_clk;
  logic          [       LIVE_MAX-1:0][TIME_W-1:0] stamp_q;
  logic          [       LIVE_MAX-1:0]             stamp_write;
  logic          [       LIVE_MAX-1:0]             stamp_clk;
  logic          [         TIME_W-1:0]             head_stamp_q;
  logic                                            head_moved_q;
  logic                                            head_over;
  logic                                            marker_over;
  logic                                            push;
  logic                                            timeout_enabled;
  logic                                            timeout_due_q;
  logic                                            queue_expiring;

  // Retirement
  logic                                            return_outstanding;
  logic                                            return_retire;
  logic                                            timeout_retire;
  logic                                            retire;
  logic                                            retire_queued;
  logic                                            own_return_drop;
  logic                                            own_marker_take;
  logic                                            purge_done;

  // Purge marker
  logic                                            purging_q;
  marker_state_e                                   marker_state_q;
  logic          [          SEQ_W-1:0]             marker_count_q;
  logic          [          SEQ_W-1:0]             marker_number_q;
  logic                                            marker_sent;
  logic          [         TIME_W-1:0]             marker_stamp_q;
  logic          [         TIME_W-1:0]             marker_age;
  logic                                            marker_timeout;
  logic                                            marker_timeout_q;

  // Fairness
  logic          [         WAIT_W-1:0]             wait_count_q;
  logic          [         MASK_W-1:0]             hold_mask_q;
  logic                                            owes_release_q;
  logic          [         MASK_W-1:0]             node_bit;
  logic                                            local_eligible;
  logic                                            starving;
  logic                                            held_back;
  logic                                            release_due;
  logic                                            ring_start;
  logic                                            own_return_take;
  logic                                            marker_take;

  // Hold register
  hold_state_e                                     hold_state_q;
  logic          [                1:0]             flit_count_q;
  ring_msg_t                                       hold_q;
  ring_msg_t                                       hold_d;
  logic                                            hold_clk;
  load_e                                           load;
  logic                                            hold_load;
  logic                                            offer_taken;
  logic                                            flit_sent;
  logic                                            last_flit;
  cmd_t                                            queue_head_cmd;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q <= 1'b0;
      now_q     <= '0;
    end else begin
      running_q <= 1'b1;
      now_q     <= now_q + 1'b1;
    end
  end

  // Receive side
  cpt_ring_rx u_rx (
      .clk               (clk),
      .rst_n             (rst_n),
      .ring_in_valid     (ring_in_valid),
      .ring_in_ready     (ring_in_ready),
      .ring_in_flit      (ring_in_flit),
      .ring_in_start     (ring_in_start),
      .rx_head_valid     (rx_head_valid),
      .rx_head_header    (rx_head_flit),
      .rx_head_first_page(rx_head_first_page),
      .rx_head_last_page (rx_head_last_page),
      .rx_head_starve    (rx_head_starve),
      .rx_head_pop       (rx_head_pop),
      .rx_held           (rx_held),
      .rx_error_partial  (rx_error_partial),
      .rx_error_opcode   (rx_error_opcode)
  );

  assign rx_head_header = ring_header_t'(rx_head_flit);
  assign rx_head_own = rx_head_valid && (rx_head_header.initiator == node_id);
  assign rx_head_marker = rx_head_header.op == 3'd0;
  assign ring_regs_error = {rx_error_opcode, rx_error_partial};

  // Local queue and outstanding list
  assign live_count = {1'b0, sent_count_q} + {1'b0, queue_count_q};
  assign queue_head_seq = live_head_q + SEQ_W'(sent_count_q);
  assign queue_head_cmd = queue_q[queue_head_seq[QUEUE_W-1:0]];
  assign ring_regs_push_ready = running_q && (queue_count_q != COUNT_W'(CMD_QUEUE_DEPTH));
  assign push = regs_ring_push_valid && ring_regs_push_ready;

  for (genvar i = 0; i < CMD_QUEUE_DEPTH; i++) begin : g_queue
    assign queue_write[i] = push && (regs_ring_push_seq[QUEUE_W-1:0] == QUEUE_W'(i));

    cpt_clock_gate u_queue_gate (
        .clk      (clk),
        .enable   (queue_write[i]),
        .gated_clk(queue_clk[i])
    );

    cmd_t entry_q;

    always_ff @(posedge queue_clk[i]) begin
      entry_q <= regs_ring_push_cmd;
    end

    assign queue_q[i] = entry_q;
  end

  // Push times, kept for every command from push to retirement
  for (genvar i = 0; i < LIVE_MAX; i++) begin : g_stamp
    assign stamp_write[i] = push && (regs_ring_push_seq[LIVE_W-1:0] == LIVE_W'(i));

    cpt_clock_gate u_stamp_gate (
        .clk      (clk),
        .enable   (stamp_write[i]),
        .gated_clk(stamp_clk[i])
    );

    logic [TIME_W-1:0] entry_q;

    always_ff @(posedge stamp_clk[i]) begin
      entry_q <= now_q;
    end

    assign stamp_q[i] = entry_q;
  end

  // Push time of the oldest command, copied every cycle so that the age
  // compare starts from flops. The copy lags a cycle behind a move of the
  // head, and the compare skips that cycle.
  always_ff @(posedge clk) begin
    head_stamp_q <= stamp_q[live_head_q[LIVE_W-1:0]];
  end

  // Age compares start from flops and end in flags, so a timeout is seen a
  // cycle late
  assign timeout_enabled = regs_ring_timeout != '0;
  assign head_over = (now_q - head_stamp_q) >= regs_ring_timeout;
  assign marker_age = now_q - marker_stamp_q;
  assign marker_over = timeout_enabled ? (marker_age >= regs_ring_timeout) :
      (marker_age >= MARKER_RESEND_CYCLES);

  // Own returns. A return retires every older outstanding command as failed,
  // one per cycle, before it retires itself from the buffer head.
  assign return_distance = rx_head_header.seq - live_head_q;
  assign return_outstanding = return_distance < SEQ_W'(sent_count_q);
  assign return_retire = rx_head_own && !rx_head_marker && !purging_q && return_outstanding;
  assign own_return_drop = rx_head_own && !rx_head_marker && !return_retire;
  assign own_marker_take = rx_head_own && rx_head_marker;
  assign purge_done = own_marker_take && purging_q && (marker_state_q == MARKER_OUT) &&
      !rx_head_header.release_marker && (rx_head_header.seq == marker_number_q);

  // A retirement or a first push moves the head, which drops the flag
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_moved_q  <= 1'b0;
      timeout_due_q <= 1'b0;
    end else begin
      head_moved_q <= retire || (push && (live_count == '0));
      if (retire || (push && (live_count == '0)) || head_moved_q) begin
        timeout_due_q <= 1'b0;
      end else begin
        timeout_due_q <= head_over && timeout_enabled && (live_count != '0);
      end
    end
  end

  assign timeout_retire = !return_retire && timeout_due_q && timeout_enabled;
  assign retire = return_retire || timeout_retire;
  assign retire_queued = timeout_retire && (sent_count_q == '0);
  assign queue_expiring = timeout_due_q && timeout_enabled && (sent_count_q == '0);

  assign ring_regs_retire_valid = retire;
  assign ring_regs_retire_seq = live_head_q;
  assign ring_regs_retire_failed = timeout_retire || (return_distance != '0);

  // Starvation state
  assign node_bit = MASK_W'(1) << node_id;
  assign local_eligible = !purging_q && (queue_count_q != '0) &&
      (sent_count_q != COUNT_W'(MAX_OUTSTANDING));
  assign starving = local_eligible && (wait_count_q == WAIT_W'(STARVE_THRESHOLD));
  assign held_back = (hold_mask_q != '0) && !starving;
  // A release goes out once no local command can carry it, also when a new
  // push finds the node held back, or two such nodes could hold each other.
  assign release_due = owes_release_q && !purging_q && ((queue_count_q == '0) || held_back);

  // Hold register loading: own marker, then a local command, then a release
  // marker, then the head of the receive buffer. Markers and local commands
  // start only with the hold register empty (no ring command in the engine,
  // nothing to forward) and at most one command in the receive buffer,
  // counting one still arriving. That keeps the ring from filling.
  always_comb begin
    load = LOAD_NONE;
    if (hold_state_q == HOLD_EMPTY) begin
      if ((marker_state_q == MARKER_SEND) && (rx_held <= 2'd1)) begin
        load = LOAD_MARKER;
      end else if (local_eligible && (rx_held <= 2'd1) && !queue_expiring && !held_back) begin
        load = LOAD_LOCAL;
      end else if (release_due && (rx_held <= 2'd1)) begin
        load = LOAD_RELEASE;
      end else if (rx_head_valid && !rx_head_own) begin
        load = LOAD_RING;
      end
    end
  end

  assign hold_load = load != LOAD_NONE;
  assign rx_head_pop = (load == LOAD_RING) || own_marker_take || own_return_drop ||
      (return_retire && (return_distance == '0));
  assign ring_start = (load == LOAD_RING) && !rx_head_marker;
  // The mask of an own return is taken while it waits at the head, not when
  // it leaves, to keep the return compare off this path. Taking it twice
  // changes nothing.
  assign own_return_take = rx_head_own && !rx_head_marker;
  assign marker_take = rx_head_pop && rx_head_marker;

  // Wait count, starvation marks and hold-back
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_count_q   <= '0;
      owes_release_q <= 1'b0;
      hold_mask_q    <= '0;
    end else begin
      if ((load == LOAD_LOCAL) || (queue_count_q == '0) || purging_q) begin
        wait_count_q <= '0;
      end else if (ring_start && local_eligible && !starving) begin
        wait_count_q <= wait_count_q + 1'b1;
      end

      if ((load == LOAD_LOCAL) || (load == LOAD_RELEASE)) begin
        owes_release_q <= 1'b0;
      end else if (ring_start && starving) begin
        owes_release_q <= 1'b1;
      end

      // A purge marker may follow a reset that lost a release, so it clears
      // every bit. A release marker clears only its sender's.
      if (marker_take && !rx_head_header.release_marker) begin
        hold_mask_q <= '0;
      end else if (marker_take) begin
        hold_mask_q[rx_head_header.initiator] <= 1'b0;
      end else if (own_return_take) begin
        hold_mask_q <= hold_mask_q | (rx_head_starve & ~node_bit);
      end else if (ring_start) begin
        hold_mask_q[rx_head_header.initiator] <= 1'b0;
      end
    end
  end

  always_comb begin
    hold_d = '0;
    unique case (load)
      LOAD_MARKER: begin
        hold_d.header.initiator = node_id;
        hold_d.header.seq = marker_count_q;
      end
      LOAD_RELEASE: begin
        hold_d.header.initiator = node_id;
        hold_d.header.seq = marker_count_q;
        hold_d.header.release_marker = 1'b1;
      end
      LOAD_LOCAL: begin
        hold_d.header.op = 3'(queue_head_cmd.op);
        hold_d.header.stage_vs = queue_head_cmd.stage_vs;
        hold_d.header.asid_all = queue_head_cmd.asid_all;
        hold_d.header.vmid_all = queue_head_cmd.vmid_all;
        hold_d.header.initiator = node_id;
        hold_d.header.seq = queue_head_seq;
        hold_d.header.asid = queue_head_cmd.asid;
        hold_d.header.vmid = queue_head_cmd.vmid;
        hold_d.first_page = queue_head_cmd.first_page;
        hold_d.last_page = queue_head_cmd.last_page;
      end
      default: begin
        hold_d.header = rx_head_header;
        hold_d.starve = rx_head_starve | (starving ? node_bit : '0);
        hold_d.first_page = rx_head_first_page;
        hold_d.last_page = rx_head_last_page;
      end
    endcase
  end

  cpt_clock_gate u_hold_gate (
      .clk      (clk),
      .enable   (hold_load),
      .gated_clk(hold_clk)
  );

  always_ff @(posedge hold_clk) begin
    hold_q <= hold_d;
  end

  // Engine and downstream link
  assign ring_sd_cmd_valid = hold_state_q == HOLD_OFFER;
  assign offer_taken = ring_sd_cmd_valid && sd_ring_cmd_ready;

  // Opcodes 6 and 7 are applied as INV_ALL and forwarded as received
  always_comb begin
    ring_sd_cmd.op = (hold_q.header.op inside {3'd6, 3'd7}) ? OP_INV_ALL :
        cmd_op_e'(hold_q.header.op);
    ring_sd_cmd.stage_vs = hold_q.header.stage_vs;
    ring_sd_cmd.asid_all = hold_q.header.asid_all;
    ring_sd_cmd.vmid_all = hold_q.header.vmid_all;
    ring_sd_cmd.asid = hold_q.header.asid;
    ring_sd_cmd.vmid = hold_q.header.vmid;
    ring_sd_cmd.first_page = hold_q.first_page;
    ring_sd_cmd.last_page = hold_q.last_page;
  end

  assign ring_out_valid = hold_state_q == HOLD_SEND;
  assign ring_out_start = flit_count_q == 2'd0;
  assign flit_sent = ring_out_valid && ring_out_ready;
  assign last_flit = (hold_q.header.op == 3'd0) || (flit_count_q == 2'd2);
  assign marker_sent = flit_sent && (hold_q.header.op == 3'd0) &&
      (hold_q.header.initiator == node_id);

  always_comb begin
    unique case (flit_count_q)
      2'd0: ring_out_flit = FLIT_W'(hold_q.header);
      2'd1: ring_out_flit = FLIT_W'({hold_q.starve, hold_q.first_page});
      default: ring_out_flit = FLIT_W'(hold_q.last_page);
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_state_q <= HOLD_EMPTY;
      flit_count_q <= '0;
    end else begin
      unique case (hold_state_q)
        HOLD_EMPTY: begin
          if (load == LOAD_MARKER || load == LOAD_RELEASE || (load == LOAD_RING && rx_head_marker)) begin
            hold_state_q <= HOLD_SEND;
          end else if (hold_load) begin
            hold_state_q <= HOLD_OFFER;
          end
          flit_count_q <= '0;
        end
        HOLD_OFFER: begin
          if (offer_taken) hold_state_q <= HOLD_APPLY;
        end
        HOLD_APPLY: begin
          if (sd_ring_done) hold_state_q <= HOLD_SEND;
        end
        default: begin
          if (flit_sent) begin
            flit_count_q <= flit_count_q + 1'b1;
            if (last_flit) hold_state_q <= HOLD_EMPTY;
          end
        end
      endcase
    end
  end

  // Initiator bookkeeping
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_head_q   <= '0;
      sent_count_q  <= '0;
      queue_count_q <= '0;
    end else begin
      if (push && (live_count == '0)) begin
        live_head_q <= regs_ring_push_seq;
      end else if (retire) begin
        live_head_q <= live_head_q + 1'b1;
      end

      sent_count_q <= sent_count_q + COUNT_W'(load == LOAD_LOCAL) -
          COUNT_W'(retire && !retire_queued);
      queue_count_q <= queue_count_q + COUNT_W'(push) - COUNT_W'(load == LOAD_LOCAL) -
          COUNT_W'(retire_queued);
    end
  end

  // Purge. A lost marker is sent again even with TIMEOUT at its reset value
  // of 0, or the purge and every queued command would wait for good.
  assign marker_timeout = marker_timeout_q && (marker_state_q == MARKER_OUT);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      purging_q        <= 1'b1;
      marker_state_q   <= MARKER_SEND;
      marker_number_q  <= '0;
      marker_stamp_q   <= '0;
      marker_timeout_q <= 1'b0;
    end else begin
      if ((marker_state_q != MARKER_OUT) || purge_done || marker_timeout) begin
        marker_timeout_q <= 1'b0;
      end else begin
        marker_timeout_q <= marker_over;
      end

      if (purge_done) begin
        purging_q      <= 1'b0;
        marker_state_q <= MARKER_IDLE;
      end else if (load == LOAD_MARKER) begin
        marker_state_q  <= MARKER_OUT;
        marker_number_q <= marker_count_q;
        marker_stamp_q  <= now_q;
      end else if (marker_timeout) begin
        marker_state_q <= MARKER_SEND;
      end
    end
  end

  // Marker count, cleared only with the link. It counts markers that left on
  // the link, so a marker lost in the hold register by a core reset uses no
  // number. Every marker on the ring then carries a number of its own, the
  // purge ends only on the marker of the current incarnation, and every
  // older marker and command of the node is ahead of that one on the ring.
  //
  // SUBMIT_SEQ restarts at every core reset and needs no such treatment. A
  // node drops its own returns while it purges, and the ring is first-in
  // first-out for the commands of one initiator, so by the time the last
  // marker returns every command of an earlier incarnation has come back or
  // been lost with a reset node. No such command is left to alias a new
  // sequence number.
  always_ff @(posedge clk or negedge link_rst_n) begin
    if (!link_rst_n) begin
      marker_count_q <= '0;
    end else if (marker_sent) begin
      marker_count_q <= marker_count_q + 1'b1;
    end
  end

  // Status
  assign ring_regs_queue_count = queue_count_q;
  assign ring_regs_in_flight = sent_count_q != '0;
  assign ring_regs_purging = purging_q;

endmodule
