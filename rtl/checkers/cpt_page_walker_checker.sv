// Assertions for cpt_page_walker

module cpt_page_walker_checker
  import cpt_pkg::*;
#(
    // Packed widths of the walker's slot key {xlate, page} and position
    // {epoch, ...}
    parameter int unsigned KEY_W = 3 + PN_W,
    parameter int unsigned POS_W = EPOCH_W + PA_W + 1 + 2 * LEVEL_W + PN_W + 1 + 7
) (
    input logic                                 clk,
    input logic                                 rst_n,
    input logic      [   ASID_W-1:0]            snapshot_s_asid,
    input logic      [   ASID_W-1:0]            snapshot_vs_asid,
    input logic      [   VMID_W-1:0]            snapshot_vmid,
    input logic                                 lookup_walker_req_valid,
    input logic                                 walker_lookup_req_ready,
    input walk_req_t                            lookup_walker_req,
    input logic                                 walker_lookup_ans_valid,
    input logic      [NUM_SLOTS-1:0]            walker_lookup_ans_slots,
    input logic                                 walker_lookup_idle,
    input logic                                 walker_ptlb_fill_valid,
    input logic                                 ptlb_walker_fill_ready,
    input fill_t                                walker_ptlb_fill,
    input logic                                 walker_axi_req_valid,
    input logic                                 axi_walker_req_ready,
    input logic      [   WALK_W-1:0]            walker_axi_req_walk,
    input logic      [     PA_W-1:0]            walker_axi_req_addr,
    input logic                                 axi_walker_resp_valid,
    input logic      [   WALK_W-1:0]            axi_walker_resp_walk,
    input logic      [NUM_WALKS-1:0]            walker_axi_active,
    input logic                                 sd_walker_bump,
    input cmd_t                                 sd_walker_cmd,
    input logic      [  EPOCH_W-1:0]            walker_epoch,
    input logic                                 walker_rwalk_trigger_valid,
    // Internal
    input logic      [NUM_WALKS-1:0][      2:0] walk_state,
    input logic      [NUM_WALKS-1:0][KEY_W-1:0] walk_key,
    input logic      [NUM_WALKS-1:0][POS_W-1:0] walk_pos,
    input logic                                 event_valid,
    input logic                                 event_start,
    input logic      [   WALK_W-1:0]            event_walk,
    input logic                                 step_issue,
    input logic                                 event_replay,
    input logic                                 event_probe,
    input logic                                 s1_lookup_valid,
    input logic                                 g_lookup_valid,
    input logic                                 s1_fill_valid,
    input logic                                 g_fill_valid,
    input pte_perm_t                            g_fill_perm,
    input logic                                 event_ctx_valid,
    input logic                                 probe_valid_q,
    input logic      [NUM_WALKS-1:0]            probe_walk_q,
    input logic                                 apply_valid_q,
    input logic      [NUM_WALKS-1:0]            apply_walk_q,
    input logic                                 probe_s1_hit,
    input logic                                 probe_g_hit,
    input logic      [  EPOCH_W-1:0]            event_epoch,
    input logic                                 fill_write,
    input logic                                 s1_fill_write,
    input logic                                 g_fill_write,
    input logic      [    CTX_W-1:0]            wc_fill_ctx,
    input logic      [  EPOCH_W-1:0]            wc_fill_epoch,
    input logic                                 ctx_evict_valid,
    input logic      [    CTX_W-1:0]            ctx_evict_idx
);

  // Checks start after the first reset
  logic reset_seen;

  cpt_reset_seen u_reset_seen (
      .clk       (clk),
      .rst_n     (rst_n),
      .reset_seen(reset_seen)
  );

  localparam logic [2:0] STATE_IDLE = 3'd0;
  localparam logic [2:0] STATE_START = 3'd1;
  localparam logic [2:0] STATE_ISSUE = 3'd2;
  localparam logic [2:0] STATE_WAIT = 3'd3;
  localparam logic [2:0] STATE_PROBE = 3'd4;
  localparam logic [2:0] STATE_REPLAY = 3'd5;
  localparam int unsigned READS_SINGLE = 4;
  localparam int unsigned READS_NESTED = 24;
  localparam int unsigned READ_COUNT_W = 5;
  localparam int unsigned ATTEMPT_W = 8;
  localparam int unsigned SPAN_SHIFT = 27;

  logic [NUM_WALKS-1:0][2:0] walk_xlate;
  logic [NUM_WALKS-1:0][PN_W-1:0] walk_page;
  logic [NUM_WALKS-1:0][EPOCH_W-1:0] walk_epoch;
  logic up_q;
  logic [NUM_WALKS-1:0] outstanding_q;
  logic [NUM_WALKS-1:0] marked_q;
  logic [NUM_WALKS-1:0] covered_now;
  logic [NUM_WALKS-1:0][READ_COUNT_W-1:0] reads_q;
  logic [NUM_WALKS-1:0][ATTEMPT_W-1:0] attempts_q;
  logic [NUM_SLOTS-1:0] attached_q;
  logic req_fire;
  logic axi_fire;
  logic fill_fire;
  logic [NUM_SLOTS-1:0] req_bit;

  // Coverage rule of a bump, written from the command definitions: the span
  // compare is on 512 GiB regions
  function automatic logic walk_is_covered(
      input cmd_t cmd, input xlate_e xlate, input logic [PN_W-1:SPAN_SHIFT] region,
      input logic [ASID_W-1:0] s_asid, input logic [ASID_W-1:0] vs_asid,
      input logic [VMID_W-1:0] vmid);
    logic vmid_ok;
    logic in_span;
    logic [ASID_W-1:0] asid;
    vmid_ok = cmd.vmid_all || cmd.vmid == vmid;
    in_span = region >= cmd.first_page[PN_W-1:SPAN_SHIFT] &&
        region <= cmd.last_page[PN_W-1:SPAN_SHIFT];
    asid = cmd.stage_vs ? vs_asid : s_asid;
    walk_is_covered = 1'b0;
    if (cmd.op == OP_INV_ALL) begin
      walk_is_covered = 1'b1;
    end else if (cmd.op == OP_INV_GPA || cmd.op == OP_INV_VMID) begin
      walk_is_covered = xlate != XLATE_S && vmid_ok;
    end else if (cmd.op == OP_INV_RANGE || cmd.op == OP_INV_ASID) begin
      if ((cmd.stage_vs && (xlate == XLATE_VS || xlate == XLATE_VSG) && vmid_ok) ||
          (!cmd.stage_vs && xlate == XLATE_S)) begin
        walk_is_covered = (cmd.asid_all || cmd.asid == asid) && (cmd.op == OP_INV_ASID || in_span);
      end
    end
  endfunction

  assign req_fire  = lookup_walker_req_valid && walker_lookup_req_ready;
  assign axi_fire  = walker_axi_req_valid && axi_walker_req_ready;
  assign fill_fire = walker_ptlb_fill_valid && ptlb_walker_fill_ready;
  assign req_bit   = NUM_SLOTS'(1) << lookup_walker_req.slot;

  always_comb begin
    for (int w = 0; w < NUM_WALKS; w++) begin
      walk_xlate[w] = walk_key[w][KEY_W-1-:3];
      walk_page[w]  = walk_key[w][PN_W-1:0];
      walk_epoch[w] = walk_pos[w][POS_W-1-:EPOCH_W];
    end
  end

  always_comb begin
    for (int w = 0; w < NUM_WALKS; w++) begin
      covered_now[w] = sd_walker_bump && walk_state[w] != STATE_IDLE && walk_is_covered(
        sd_walker_cmd,
        xlate_e'(walk_xlate[w]),
        walk_page[w][PN_W-1:SPAN_SHIFT],
        snapshot_s_asid,
        snapshot_vs_asid,
        snapshot_vmid
      );
    end
  end

  // Out of reset from the first clock edge after release. Assertions are
  // disabled through this flop, so that the reset stays an asynchronous net.
  // The disables also name the reset itself. From a random start with the
  // synchronized reset already low, this flop sees no reset edge and keeps its
  // start value until the first clock.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      up_q <= 1'b0;
    end else begin
      up_q <= 1'b1;
    end
  end

  // Model state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= '0;
      marked_q <= '0;
      reads_q <= '0;
      attempts_q <= '0;
      attached_q <= '0;
    end else begin
      for (int w = 0; w < NUM_WALKS; w++) begin
        if (walk_state[w] == STATE_IDLE) begin
          attempts_q[w] <= '0;
        end else if (event_valid && event_start && event_walk == WALK_W'(w) &&
                     attempts_q[w] != '1) begin
          attempts_q[w] <= attempts_q[w] + 1'b1;
        end
        // A new walk, and every restart, begins an attempt with no reads
        if (walk_state[w] == STATE_IDLE ||
            (event_valid && event_start && event_walk == WALK_W'(w))) begin
          marked_q[w] <= 1'b0;
          reads_q[w]  <= '0;
        end else begin
          marked_q[w] <= marked_q[w] || covered_now[w];
          if (axi_fire && walker_axi_req_walk == WALK_W'(w)) begin
            reads_q[w] <= reads_q[w] + 1'b1;
          end
        end
        if (axi_fire && walker_axi_req_walk == WALK_W'(w)) begin
          outstanding_q[w] <= 1'b1;
        end else if (axi_walker_resp_valid && axi_walker_resp_walk == WALK_W'(w)) begin
          outstanding_q[w] <= 1'b0;
        end
      end
      attached_q <= (attached_q | (req_fire ? req_bit : '0)) &
          ~(walker_lookup_ans_valid ? walker_lookup_ans_slots : '0);
    end
  end

  // Attempts live at a bump, and a queued fill from such an attempt
  logic [NUM_WALKS-1:0] attempt_old_q;
  logic                 fill_old_q;

  cpt_bump_ghost u_bump_ghost (
      .clk           (clk),
      .rst_n         (rst_n),
      .sd_walker_bump(sd_walker_bump),
      .walk_state    (walk_state),
      .event_valid   (event_valid),
      .event_start   (event_start),
      .event_walk    (event_walk),
      .fill_write    (fill_write),
      .attempt_old   (attempt_old_q),
      .fill_old      (fill_old_q)
  );

  // Handshakes
  a_req_stable :
  assert property (@(posedge clk) disable iff (!reset_seen || !up_q || !rst_n)
    lookup_walker_req_valid && !walker_lookup_req_ready |=>
      lookup_walker_req_valid && $stable(
      lookup_walker_req
  ));

  a_axi_req_stable :
  assert property (@(posedge clk) disable iff (!reset_seen || !up_q || !rst_n)
    walker_axi_req_valid && !axi_walker_req_ready |=>
      walker_axi_req_valid && $stable(
      walker_axi_req_walk
  ) && $stable(
      walker_axi_req_addr
  ));

  a_axi_req_aligned :
  assert property (@(posedge clk) disable iff (!reset_seen || !up_q || !rst_n)
    walker_axi_req_valid |-> walker_axi_req_addr[2:0] == 3'b000);

  // A waiting fill is withdrawn only by a bump, which makes it stale
  a_fill_stable :
  assert property (@(posedge clk) disable iff (!reset_seen || !up_q || !rst_n)
    walker_ptlb_fill_valid && !ptlb_walker_fill_ready |=>
      (walker_ptlb_fill_valid && $stable(
      walker_ptlb_fill
  )) || sd_walker_bump);

  // Epoch rule: no fill with an old epoch, none in a bump cycle
  a_fill_epoch :
  assert property (@(posedge clk) disable iff (!reset_seen || !up_q || !rst_n)
    walker_ptlb_fill_valid |-> walker_ptlb_fill.epoch == walker_epoch && !sd_walker_bump);

  a_fill_not_old :
  assert property (@(posedge clk) disable iff (!reset_seen || !up_q || !rst_n) fill_fire |-> !fill_old_q);

  a_epoch_step :
  assert property (@(posedge clk) disable iff (!reset_seen || !up_q || !rst_n) ##1 walker_epoch == $past(
      walker_epoch
  ) + EPOCH_W'($past(
      sd_walker_bump
  )));

  a_trigger :
  assert property (@(posedge clk) disable iff (!reset_seen || !up_q || !rst_n) walker_rwalk_trigger_valid == fill_fire);

  // One read outstanding per walk
  a_one_read :
  assert property (@(posedge clk) disable iff (!reset_seen || !up_q || !rst_n)
    axi_fire |-> !outstanding_q[walker_axi_req_walk]);

  a_resp_owed :
  assert property (@(posedge clk) disable iff (!reset_seen || !up_q || !rst_n)
    axi_walker_resp_valid |-> outstanding_q[axi_walker_resp_walk]);

  // A marked walk never answers, also not in the mark's own cycle
  a_marked_silent :
  assert property (@(posedge clk) disable iff (!reset_seen || !up_q || !rst_n)
    walker_lookup_ans_valid |-> !marked_q[event_walk] && !covered_now[event_walk]);

  // Slot bookkeeping
  a_slot_new :
  assert property (@(posedge clk) disable iff (!reset_seen || !up_q || !rst_n) req_fire |-> (attached_q & req_bit) == '0);

  a_ans_slots :
  assert property (@(posedge clk) disable iff (!reset_seen || !up_q || !rst_n)
    walker_lookup_ans_valid |-> walker_lookup_ans_slots != '0 &&
      (walker_lookup_ans_slots & ~attached_q) == '0);

  a_idle :
  assert property (@(posedge clk) disable iff (!reset_seen || !up_q || !rst_n)
    walker_lookup_idle |-> walker_axi_active == '0 && !walker_ptlb_fill_valid);

  // Outputs in reset and in the first cycle after it
  a_quiet_in_reset :
  assert property (@(posedge clk) reset_seen && !up_q |->
    !walker_axi_req_valid && !walker_lookup_ans_valid && !walker_ptlb_fill_valid &&
      !walker_lookup_req_ready);

  // Read bound per attempt, and no epoch wrap inside an attempt
  for (genvar w = 0; w < NUM_WALKS; w++) begin : g_walk
    a_read_bound :
    assert property (@(posedge clk) disable iff (!reset_seen || !up_q || !rst_n)
      walk_state[w] != STATE_IDLE |->
        reads_q[w] <= ((xlate_e'(walk_xlate[w]) inside {XLATE_S, XLATE_VS}) ?
                       READ_COUNT_W'(READS_SINGLE) : READ_COUNT_W'(READS_NESTED)));

    a_no_wrap :
    assert property (@(posedge clk) disable iff (!reset_seen || !up_q || !rst_n)
      sd_walker_bump && (walk_state[w] inside {STATE_ISSUE, STATE_WAIT}) |->
        walker_epoch + 1'b1 != walk_epoch[w]);

    c_restart :
    cover property (@(posedge clk) disable iff (!reset_seen || !up_q || !rst_n)
      event_valid && !event_start && event_walk == WALK_W'(w) && covered_now[w]);
  end

  // Walk-cache use. A slot waits in the probe state through the compare cycle
  // and the cycle its result is applied, and a probe or fill never happens
  // without a current context.
  a_probe_state :
  assert property (@(posedge clk) disable iff (!reset_seen || !up_q || !rst_n)
    event_probe |=> probe_valid_q && probe_walk_q == NUM_WALKS'(1) << $past(
      event_walk
  ) && walk_state[$past(
      event_walk
  )] == STATE_PROBE);

  a_probe_to_apply :
  assert property (@(posedge clk) disable iff (!reset_seen || !up_q || !rst_n)
    probe_valid_q |=> apply_valid_q && apply_walk_q == $past(
      probe_walk_q
  ));

  a_probe_onehot :
  assert property (@(posedge clk) disable iff (!reset_seen || !up_q || !rst_n) probe_valid_q |-> $onehot(
      probe_walk_q
  ));

  for (genvar w = 0; w < NUM_WALKS; w++) begin : g_probe_owned
    a_probe_state_owned :
    assert property (@(posedge clk) disable iff (!reset_seen || !up_q || !rst_n)
      walk_state[w] == STATE_PROBE |->
        (probe_valid_q && probe_walk_q[w]) || (apply_valid_q && apply_walk_q[w]));

    a_probe_two_cycles :
    assert property (@(posedge clk) disable iff (!reset_seen || !up_q || !rst_n)
      apply_valid_q && apply_walk_q[w] |=> walk_state[w] != STATE_PROBE);

    a_probe_no_event :
    assert property (@(posedge clk) disable iff (!reset_seen || !up_q || !rst_n)
      ((probe_valid_q && probe_walk_q[w]) || (apply_valid_q && apply_walk_q[w])) && event_valid
        |-> event_walk != WALK_W'(w));

    // A walk that starts again after a restart begins a new attempt
    c_second_attempt :
    cover property (@(posedge clk) disable iff (!reset_seen || !up_q || !rst_n)
      event_valid && event_start && event_walk == WALK_W'(w) && attempts_q[w] != '0);
  end

  // Two probes in flight, one comparing and one applied
  c_probe_overlap :
  cover property (@(posedge clk) disable iff (!reset_seen || !up_q || !rst_n) probe_valid_q && apply_valid_q);

  a_fill_context :
  assert property (@(posedge clk) disable iff (!reset_seen || !up_q || !rst_n)
    (s1_fill_valid || g_fill_valid) |-> event_ctx_valid);

  a_probe_from_event :
  assert property (@(posedge clk) disable iff (!reset_seen || !up_q || !rst_n)
    event_probe |-> event_valid && step_issue && event_ctx_valid);

  a_lookup_from_probe :
  assert property (@(posedge clk) disable iff (!reset_seen || !up_q || !rst_n)
    (s1_lookup_valid || g_lookup_valid) |-> probe_valid_q);

  // Fills only from a walk of the current epoch, and never in a bump cycle
  a_fill_current :
  assert property (@(posedge clk) disable iff (!reset_seen || !up_q || !rst_n)
    (s1_fill_valid || g_fill_valid) |->
      event_valid && !event_start && !sd_walker_bump && event_epoch == walker_epoch);

  a_wc_fill_not_old :
  assert property (@(posedge clk) disable iff (!reset_seen || !up_q || !rst_n)
    (s1_fill_valid || g_fill_valid) |-> !attempt_old_q[event_walk]);

  // Registered walk-cache fills: written in the cycle after their event, and
  // only while their epoch is current and their context index is not evicted
  a_fill_write_s1 :
  assert property (@(posedge clk) disable iff (!reset_seen || !up_q || !rst_n) s1_fill_write |-> $past(
      s1_fill_valid
  ));

  a_fill_write_g :
  assert property (@(posedge clk) disable iff (!reset_seen || !up_q || !rst_n) g_fill_write |-> $past(
      g_fill_valid
  ));

  a_fill_write_current :
  assert property (@(posedge clk) disable iff (!reset_seen || !up_q || !rst_n)
    (s1_fill_write || g_fill_write) |->
      !sd_walker_bump && wc_fill_epoch == walker_epoch &&
      !(ctx_evict_valid && ctx_evict_idx == wc_fill_ctx));

  c_fill_write_dropped :
  cover property (@(posedge clk) disable iff (!reset_seen || !up_q || !rst_n) $past(
      s1_fill_valid || g_fill_valid
  ) && sd_walker_bump);

  // A replayed G-stage leaf never comes with a read return, and only S1 and
  // VS walks start from the stage-1 cache without a G-stage translation
  a_replay_event :
  assert property (@(posedge clk) disable iff (!reset_seen || !up_q || !rst_n)
    event_replay |-> !axi_walker_resp_valid && walk_state[event_walk] == STATE_REPLAY);

  // The registered start pick is the lowest slot in START or REPLAY
  logic              start_expected;
  logic [WALK_W-1:0] start_expected_walk;

  always_comb begin
    start_expected = 1'b0;
    start_expected_walk = '0;
    for (int w = NUM_WALKS - 1; w >= 0; w--) begin
      if (walk_state[w] == STATE_START || walk_state[w] == STATE_REPLAY) begin
        start_expected = 1'b1;
        start_expected_walk = WALK_W'(w);
      end
    end
  end

  a_start_pick :
  assert property (@(posedge clk) disable iff (!reset_seen || !up_q || !rst_n)
    !axi_walker_resp_valid |-> event_valid == start_expected &&
      (!start_expected || (event_walk == start_expected_walk &&
                           event_start == (walk_state[start_expected_walk] == STATE_START))));

  // A G-stage cache entry is a pointer with no leaf bits, or a leaf with R, A
  // and U set, which lets the cache keep those three as one bit
  a_g_fill_bits :
  assert property (@(posedge clk) disable iff (!reset_seen || !up_q || !rst_n)
    g_fill_valid |-> (g_fill_perm == '0) ||
      (g_fill_perm.r && g_fill_perm.a && g_fill_perm.u));

  a_replay_no_start :
  assert property (@(posedge clk) disable iff (!reset_seen || !up_q || !rst_n) !(event_replay && event_start));

  c_s1_hit :
  cover property (@(posedge clk) disable iff (!reset_seen || !up_q || !rst_n) probe_s1_hit);

  c_g_hit :
  cover property (@(posedge clk) disable iff (!reset_seen || !up_q || !rst_n) probe_g_hit);

  c_replay :
  cover property (@(posedge clk) disable iff (!reset_seen || !up_q || !rst_n) event_replay);

  // The mark meets the answer in the same cycle
  c_mark_at_answer :
  cover property (@(posedge clk) disable iff (!reset_seen || !up_q || !rst_n)
    event_valid && !event_start && !step_issue && covered_now[event_walk] &&
      !marked_q[event_walk]);

  c_join :
  cover property (@(posedge clk) disable iff (!reset_seen || !up_q || !rst_n) walker_lookup_ans_valid && !$onehot(
      walker_lookup_ans_slots
  ));

  c_fill_withdrawn :
  cover property (@(posedge clk) disable iff (!reset_seen || !up_q || !rst_n) $past(
      walker_ptlb_fill_valid && !ptlb_walker_fill_ready
  ) && !walker_ptlb_fill_valid);

endmodule

bind cpt_page_walker cpt_page_walker_checker u_page_walker_checker (
    .clk                       (clk),
    .rst_n                     (rst_n),
    .snapshot_s_asid           (lookup_snapshot.satp.asid),
    .snapshot_vs_asid          (lookup_snapshot.vsatp.asid),
    .snapshot_vmid             (lookup_snapshot.hgatp.vmid),
    .lookup_walker_req_valid   (lookup_walker_req_valid),
    .walker_lookup_req_ready   (walker_lookup_req_ready),
    .lookup_walker_req         (lookup_walker_req),
    .walker_lookup_ans_valid   (walker_lookup_ans_valid),
    .walker_lookup_ans_slots   (walker_lookup_ans_slots),
    .walker_lookup_idle        (walker_lookup_idle),
    .walker_ptlb_fill_valid    (walker_ptlb_fill_valid),
    .ptlb_walker_fill_ready    (ptlb_walker_fill_ready),
    .walker_ptlb_fill          (walker_ptlb_fill),
    .walker_axi_req_valid      (walker_axi_req_valid),
    .axi_walker_req_ready      (axi_walker_req_ready),
    .walker_axi_req_walk       (walker_axi_req_walk),
    .walker_axi_req_addr       (walker_axi_req_addr),
    .axi_walker_resp_valid     (axi_walker_resp_valid),
    .axi_walker_resp_walk      (axi_walker_resp_walk),
    .walker_axi_active         (walker_axi_active),
    .sd_walker_bump            (sd_walker_bump),
    .sd_walker_cmd             (sd_walker_cmd),
    .walker_epoch              (epoch_q),
    .walker_rwalk_trigger_valid(walker_rwalk_trigger_valid),
    .walk_state                (walk_state_q),
    .walk_key                  (walk_key_q),
    .walk_pos                  (walk_pos_q),
    .event_valid               (event_valid),
    .event_start               (event_start),
    .event_walk                (event_walk),
    .step_issue                (step_issue),
    .event_replay              (event_replay),
    .event_probe               (event_probe),
    .s1_lookup_valid           (u_probe.s1_lookup_valid),
    .g_lookup_valid            (u_probe.g_lookup_valid),
    .s1_fill_valid             (s1_fill_valid),
    .g_fill_valid              (g_fill_valid),
    .g_fill_perm               (step_g_cache_perm),
    .event_ctx_valid           (event_ctx_valid),
    .probe_valid_q             (u_probe.probe_valid_q),
    .probe_walk_q              (u_probe.probe_walk_q),
    .apply_valid_q             (apply_valid_q),
    .apply_walk_q              (apply_walk_q),
    .probe_s1_hit              (probe_s1_hit),
    .probe_g_hit               (probe_g_hit),
    .event_epoch               (walk_pos_q[event_walk].epoch),
    .fill_write                (u_fill_queue.entry_write),
    .s1_fill_write             (u_probe.s1_fill_write),
    .g_fill_write              (u_probe.g_fill_write),
    .wc_fill_ctx               (u_probe.fill_ctx_q),
    .wc_fill_epoch             (u_probe.fill_epoch_q),
    .ctx_evict_valid           (ctx_evict_valid),
    .ctx_evict_idx             (ctx_evict_idx)
);
