// Page walker and fill queue against the epoch and restart-mark rules

module cpt_walker_formal
  import cpt_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input snapshot_t                      lookup_snapshot,
    input logic                           lookup_walker_req_valid,
    input walk_req_t                      lookup_walker_req,
    input logic                           ptlb_walker_fill_ready,
    input logic                           axi_walker_req_ready,
    input logic                           axi_walker_resp_valid,
    input logic      [    WALK_W-1:0]     axi_walker_resp_walk,
    input logic      [AXI_DATA_W-1:0]     axi_walker_resp_data,
    input logic                           axi_walker_resp_err,
    input logic                           sd_walker_bump,
    input cmd_t                           sd_walker_cmd,
    input logic      [           1:0]     ctx_cur_valid,
    input logic      [1:0][CTX_W-1:0]     ctx_cur_idx,
    input logic                           ctx_evict_valid,
    input logic      [     CTX_W-1:0]     ctx_evict_idx,
    input logic                           sd_walker_wc_inv_valid,
    input logic      [   NUM_CTX-1:0]     sd_walker_wc_inv_ctx,

    output logic                          walker_ptlb_fill_valid,
    output fill_t                         walker_ptlb_fill,
    output logic                          fill_old
);

  localparam int unsigned SPAN_SHIFT = 27;

  logic                        walker_lookup_req_ready;
  logic                        walker_lookup_ans_valid;
  logic        [NUM_SLOTS-1:0] walker_lookup_ans_slots;
  walk_result_t                walker_lookup_ans;
  logic                        walker_lookup_idle;
  logic                        walker_axi_req_valid;
  logic        [   WALK_W-1:0] walker_axi_req_walk;
  logic        [     PA_W-1:0] walker_axi_req_addr;
  logic        [NUM_WALKS-1:0] walker_axi_active;
  logic                        walker_rwalk_trigger_valid;
  fill_t                       walker_rwalk_trigger;
  logic        [  EPOCH_W-1:0] walker_epoch;

  assign walker_epoch = u_walker.epoch_q;

  cpt_page_walker u_walker (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .lookup_snapshot           (lookup_snapshot),
      .lookup_walker_req_valid   (lookup_walker_req_valid),
      .walker_lookup_req_ready   (walker_lookup_req_ready),
      .lookup_walker_req         (lookup_walker_req),
      .walker_lookup_ans_valid   (walker_lookup_ans_valid),
      .walker_lookup_ans_slots   (walker_lookup_ans_slots),
      .walker_lookup_ans         (walker_lookup_ans),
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
      .axi_walker_resp_data      (axi_walker_resp_data),
      .axi_walker_resp_err       (axi_walker_resp_err),
      .walker_axi_active         (walker_axi_active),
      .sd_walker_bump            (sd_walker_bump),
      .sd_walker_cmd             (sd_walker_cmd),
      .walker_rwalk_trigger_valid(walker_rwalk_trigger_valid),
      .walker_rwalk_trigger      (walker_rwalk_trigger),
      .ctx_cur_valid             (ctx_cur_valid),
      .ctx_cur_idx               (ctx_cur_idx),
      .ctx_evict_valid           (ctx_evict_valid),
      .ctx_evict_idx             (ctx_evict_idx),
      .sd_walker_wc_inv_valid    (sd_walker_wc_inv_valid),
      .sd_walker_wc_inv_ctx      (sd_walker_wc_inv_ctx)
  );

  // Walk coverage, from the command table of the interface
  function automatic logic covered_by(input cmd_t cmd, input xlate_e xlate,
                                      input logic [PN_W-1:0] page, input snapshot_t snapshot);
    logic vmid_ok;
    logic asid_ok;
    logic in_span;
    logic stage_ok;
    vmid_ok = cmd.vmid_all || (cmd.vmid == snapshot.hgatp.vmid);
    in_span = (page[PN_W-1:SPAN_SHIFT] >= cmd.first_page[PN_W-1:SPAN_SHIFT]) &&
        (page[PN_W-1:SPAN_SHIFT] <= cmd.last_page[PN_W-1:SPAN_SHIFT]);
    if (cmd.stage_vs) begin
      stage_ok = ((xlate == XLATE_VS) || (xlate == XLATE_VSG)) && vmid_ok;
      asid_ok  = cmd.asid_all || (cmd.asid == snapshot.vsatp.asid);
    end else begin
      stage_ok = xlate == XLATE_S;
      asid_ok  = cmd.asid_all || (cmd.asid == snapshot.satp.asid);
    end
    case (cmd.op)
      OP_INV_RANGE: covered_by = stage_ok && asid_ok && in_span;
      OP_INV_ASID: covered_by = stage_ok && asid_ok;
      OP_INV_GPA, OP_INV_VMID:
      covered_by = ((xlate == XLATE_VS) || (xlate == XLATE_G) || (xlate == XLATE_VSG)) && vmid_ok;
      OP_INV_ALL: covered_by = 1'b1;
      default: covered_by = 1'b0;
    endcase
  endfunction

  // Reset in the first cycle only
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    assume (rst_n == started_q);
  end

  // Walker internals
  logic       [NUM_WALKS-1:0] walk_live;
  logic       [NUM_WALKS-1:0] walk_has_epoch;
  logic       [NUM_WALKS-1:0] covered_now;
  logic       [NUM_WALKS-1:0] start_now;
  logic       [  WALK_W-1:0]  event_walk;
  logic                       entry_valid;
  logic                       entry_stale;
  logic                       entry_write;
  logic                       wc_fill;
  logic                       wc_write;

  assign event_walk  = u_walker.event_walk;
  assign entry_valid = u_walker.u_fill_queue.entry_valid_q;
  assign entry_stale = u_walker.u_fill_queue.entry_stale_q;
  assign entry_write = u_walker.u_fill_queue.entry_write;
  assign wc_fill     = u_walker.s1_fill_valid || u_walker.g_fill_valid;
  assign wc_write    = u_walker.u_probe.s1_fill_write || u_walker.u_probe.g_fill_write;

  always_comb begin
    for (int w = 0; w < NUM_WALKS; w++) begin
      walk_live[w] = u_walker.walk_state_q[w] != 3'd0;
      walk_has_epoch[w] = walk_live[w] && (u_walker.walk_state_q[w] != 3'd1);
      covered_now[w] = sd_walker_bump && walk_live[w] && covered_by(
        sd_walker_cmd, u_walker.walk_key_q[w].xlate, u_walker.walk_key_q[w].page, lookup_snapshot
      );
      start_now[w] = u_walker.event_valid && u_walker.event_start && (event_walk == WALK_W'(w));
    end
  end

  // Memory answers only reads it owes
  logic [NUM_WALKS-1:0] owed_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owed_q <= '0;
    end else begin
      for (int w = 0; w < NUM_WALKS; w++) begin
        if (walker_axi_req_valid && axi_walker_req_ready && (walker_axi_req_walk == WALK_W'(w))) begin
          owed_q[w] <= 1'b1;
        end else if (axi_walker_resp_valid && (axi_walker_resp_walk == WALK_W'(w))) begin
          owed_q[w] <= 1'b0;
        end
      end
    end
  end

  // Only translated regimes walk
  always_comb begin
    if (rst_n) begin
      assume (!axi_walker_resp_valid || owed_q[axi_walker_resp_walk]);
      assume (!lookup_walker_req_valid ||
              (lookup_walker_req.xlate inside {XLATE_S, XLATE_VS, XLATE_G, XLATE_VSG}));
    end
  end

  // At most 2^16 - 1 bumps while one attempt waits, so the epoch compare
  // cannot alias. Simulation checks the same limit as an
  // assertion.
  always_comb begin
    if (rst_n && sd_walker_bump) begin
      for (int w = 0; w < NUM_WALKS; w++) begin
        assume (!walk_has_epoch[w] ||
                (u_walker.walk_pos_q[w].epoch != walker_epoch + EPOCH_W'(1)));
      end
    end
  end

  // Ghost state: an attempt that was live at a bump, a queued fill of such an
  // attempt, a registered walk-cache fill of such an attempt, and a restart
  // mark
  logic [NUM_WALKS-1:0] attempt_old_q;
  logic [NUM_WALKS-1:0] marked_q;
  logic                 entry_old_q;
  logic                 wc_fill_old_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      attempt_old_q <= '0;
      marked_q      <= '0;
      entry_old_q   <= 1'b0;
      wc_fill_old_q <= 1'b0;
    end else begin
      for (int w = 0; w < NUM_WALKS; w++) begin
        if (!walk_live[w] || start_now[w]) begin
          attempt_old_q[w] <= 1'b0;
          marked_q[w]      <= 1'b0;
        end else begin
          attempt_old_q[w] <= attempt_old_q[w] || sd_walker_bump;
          marked_q[w]      <= marked_q[w] || covered_now[w];
        end
      end
      if (entry_write) begin
        entry_old_q <= attempt_old_q[event_walk] || sd_walker_bump;
      end else begin
        entry_old_q <= entry_old_q || sd_walker_bump;
      end
      if (wc_fill) begin
        wc_fill_old_q <= attempt_old_q[event_walk] || sd_walker_bump;
      end else begin
        wc_fill_old_q <= wc_fill_old_q || sd_walker_bump;
      end
    end
  end

  logic fill_fire;

  assign fill_old = entry_old_q;

  assign fill_fire = walker_ptlb_fill_valid && ptlb_walker_fill_ready;

  always @(posedge clk) begin
    if (rst_n) begin
      // Page-TLB fill: current epoch, no bump, no attempt from before a bump
      a_fill_epoch : assert (!fill_fire || ((walker_ptlb_fill.epoch == walker_epoch) && !sd_walker_bump));
      a_fill_not_old : assert (!fill_fire || !entry_old_q);

      // No answer from a marked attempt, also not in the mark's own cycle
      a_marked_silent :
      assert (!walker_lookup_ans_valid || (!marked_q[event_walk] && !covered_now[event_walk]));

      // Walk-cache fills follow the epoch rule
      a_wc_fill_epoch :
      assert (!wc_fill || (!sd_walker_bump && (u_walker.walk_pos_q[event_walk].epoch == walker_epoch)));
      a_wc_fill_not_old : assert (!wc_fill || !attempt_old_q[event_walk]);

      // and so do their writes one cycle later
      a_wc_write_epoch :
      assert (!wc_write || (!sd_walker_bump && (u_walker.u_probe.fill_epoch_q == walker_epoch)));
      a_wc_write_not_old : assert (!wc_write || !wc_fill_old_q);
    end
  end

  function automatic logic one_walk(input logic [NUM_WALKS-1:0] walks);
    return (walks != '0) && ((walks & (walks - 1'b1)) == '0);
  endfunction

  // Slots in START or REPLAY, and the lowest of them
  logic [NUM_WALKS-1:0] start_ready;
  logic [   WALK_W-1:0] start_lowest;

  always_comb begin
    start_lowest = '0;
    for (int w = NUM_WALKS - 1; w >= 0; w--) begin
      start_ready[w] = u_walker.walk_state_q[w] inside {3'd1, 3'd5};
      if (start_ready[w]) start_lowest = WALK_W'(w);
    end
  end

  // Induction helpers
  for (genvar w = 0; w < NUM_WALKS; w++) begin : g_walk
    always @(posedge clk) begin
      if (rst_n) begin
        h_owed : assert (owed_q[w] == (u_walker.walk_state_q[w] == 3'd3));
        h_mark : assert (!marked_q[w] || u_walker.walk_mark_q[w]);
        h_epoch :
        assert (!walk_has_epoch[w] ||
                ((u_walker.walk_pos_q[w].epoch == walker_epoch) == !attempt_old_q[w]));
        h_probe :
        assert ((u_walker.walk_state_q[w] == 3'd4) ==
                ((u_walker.u_probe.probe_valid_q && u_walker.u_probe.probe_walk_q[w]) ||
                 (u_walker.apply_valid_q && u_walker.apply_walk_q[w])));
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      h_issue_lock :
      assert (!u_walker.issue_lock_q ||
              (u_walker.walk_state_q[u_walker.issue_lock_walk_q] == 3'd2));
      h_entry : assert (!entry_valid || (entry_stale == entry_old_q));
      h_start_pick :
      assert ((u_walker.start_any_q == (start_ready != '0)) &&
              (!u_walker.start_any_q || ((u_walker.start_walk_q == start_lowest) &&
               (u_walker.start_replay_q == (u_walker.walk_state_q[start_lowest] == 3'd5)))));
      h_probe_onehot : assert (!u_walker.u_probe.probe_valid_q || one_walk(u_walker.u_probe.probe_walk_q));
      h_apply_onehot : assert (!u_walker.apply_valid_q || one_walk(u_walker.apply_walk_q));
      h_probe_apart :
      assert (!(u_walker.u_probe.probe_valid_q && u_walker.apply_valid_q) ||
              ((u_walker.u_probe.probe_walk_q & u_walker.apply_walk_q) == '0));
    end
  end

endmodule
