// Lookup front end assertions

// The lint tool counts rst_n in disable iff and in the reset check as a
// synchronous use of an asynchronous reset, which is intended here.
/* verilator lint_off SYNCASYNCNET */

module cpt_lookup_checker
  import cpt_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic     [NUM_PORTS-1:0] l1_req_valid,
    input logic     [NUM_PORTS-1:0] l1_req_ready,
    input l1_req_t  [NUM_PORTS-1:0] l1_req,
    input logic     [NUM_PORTS-1:0] l1_resp_valid,
    input logic     [NUM_PORTS-1:0] l1_resp_ready,
    input l1_resp_t [NUM_PORTS-1:0] l1_resp,

    input context_t  ctx_in,
    input snapshot_t snapshot_q,
    input logic      snapshot_valid_q,
    input logic      ctx_changed_q,
    input logic      lookup_snapshot_load,
    input logic      walker_lookup_idle,
    input logic      rwalk_lookup_idle,
    input logic      ptlb_lookup_block,
    input logic      sd_lookup_hold,

    input logic valid_s1_q,
    input logic valid_s2_q,
    input logic lookup_tlb_valid_s1,

    input logic                      lookup_walker_req_valid,
    input logic                      walker_lookup_req_ready,
    input walk_req_t                 lookup_walker_req,
    input logic                      walker_lookup_ans_valid,
    input logic      [NUM_SLOTS-1:0] walker_lookup_ans_slots,
    input logic                      walk_answer_valid_q,
    input logic      [NUM_SLOTS-1:0] walk_answer_slots_q,

    input logic [NUM_SLOTS-1:0][          2:0] slot_state_q,
    input logic [NUM_SLOTS-1:0][          3:0] slot_class_q,
    input logic [NUM_SLOTS-1:0]                slot_alloc,
    input logic [NUM_SLOTS-1:0]                slot_port_q,
    input logic [NUM_PORTS-1:0][NUM_SLOTS-1:0] resp_pick_q,
    input logic [NUM_SLOTS-1:0]                lookup_sd_resp_pending,
    input logic                                sd_lookup_key_load,

    input logic [RANGE_KEY_COPIES-1:0][PN_W-1:0] lookup_rtlb_page_s1,
    // Only the key page is checked against its copies
    /* verilator lint_off UNUSEDSIGNAL */
    input lookup_key_t lookup_tlb_key_s1,
    /* verilator lint_on UNUSEDSIGNAL */

    // Only the leaf bits of the hit and of the walk answer are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                         tlb_valid_s2_q,
    input result_e                      hit_result_s2,
    input hit_t                         hit_data_s2,
    input logic         [NUM_SLOTS-1:0] slot_answered,
    input result_e      [NUM_SLOTS-1:0] slot_walk_result,
    input walk_result_t                 walk_answer_q
    /* verilator lint_on UNUSEDSIGNAL */
);

  // Checks start after the first reset
  logic reset_seen;

  cpt_reset_seen u_reset_seen (
      .clk       (clk),
      .rst_n     (rst_n),
      .reset_seen(reset_seen)
  );

  // Failed assertions, read by the unit testbench before it declares a pass
  int unsigned failures = 0;

  function automatic void note_failure(input string name);
    failures++;
    $error("%m: %s failed", name);
  endfunction

  // Assertions start one edge after reset ends. An attempt whose antecedent was
  // sampled in the last reset cycle would otherwise see the release edge, at
  // which the design's flops were still held.
  logic checking_q;

  // The disables also name the reset itself. From a random start with the
  // synchronized reset already low, this flop sees no reset edge and keeps its
  // start value until the first clock.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      checking_q <= 1'b0;
    end else begin
      checking_q <= 1'b1;
    end
  end

  // Slot state encodings of cpt_lookup_slots
  localparam logic [2:0] SLOT_FREE = 3'd0;
  localparam logic [2:0] SLOT_PIPE = 3'd1;
  localparam logic [2:0] SLOT_MISS = 3'd2;
  localparam logic [2:0] SLOT_WALK = 3'd3;
  localparam logic [2:0] SLOT_RESP = 3'd4;
  localparam logic [2:0] SLOT_SEND = 3'd5;

  logic [NUM_PORTS-1:0] accept;
  logic [NUM_PORTS-1:0] resp_done;
  logic [NUM_SLOTS-1:0] slot_busy;
  logic [NUM_SLOTS-1:0] slot_miss;
  logic [NUM_SLOTS-1:0] slot_walk;
  logic [NUM_SLOTS-1:0] slot_pipe;
  logic [NUM_SLOTS-1:0] slot_waiting;
  logic [NUM_SLOTS-1:0] slot_send;
  logic [TAG_W-1:0] accepted_tag;
  logic [NUM_SLOTS-1:0] slot_in_resp_reg;
  logic [NUM_SLOTS-1:0] owed_q;
  logic [NUM_SLOTS-1:0][TAG_W-1:0] owed_tag_q;
  logic [NUM_SLOTS-1:0] released;
  logic [NUM_PORTS-1:0][SLOT_W-1:0] resp_slot_q;

  assign accept = l1_req_valid & l1_req_ready;
  assign resp_done = l1_resp_valid & l1_resp_ready;

  // Slot named by each response register
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      resp_slot_q[p] = '0;
      for (int i = 0; i < NUM_SLOTS; i++) begin
        if (resp_pick_q[p][i]) resp_slot_q[p] = SLOT_W'(i);
      end
    end
  end

  always_comb begin
    slot_in_resp_reg = '0;
    released = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      slot_in_resp_reg[resp_slot_q[p]] |= l1_resp_valid[p];
      released[resp_slot_q[p]] |= resp_done[p];
    end
    for (int i = 0; i < NUM_SLOTS; i++) begin
      slot_busy[i] = slot_state_q[i] != SLOT_FREE;
      slot_miss[i] = slot_state_q[i] == SLOT_MISS;
      slot_pipe[i] = slot_state_q[i] == SLOT_PIPE;
      slot_walk[i] = slot_state_q[i] == SLOT_WALK;
      slot_waiting[i] = slot_state_q[i] == SLOT_RESP;
      slot_send[i] = slot_state_q[i] == SLOT_SEND;
    end
  end

  // Requests the front end owes a response, by slot
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed_q <= '0;
      owed_tag_q <= '0;
    end else begin
      for (int i = 0; i < NUM_SLOTS; i++) begin
        if (slot_alloc[i]) begin
          owed_q[i] <= 1'b1;
          owed_tag_q[i] <= accepted_tag;
        end else if (released[i]) begin
          owed_q[i] <= 1'b0;
        end
      end
    end
  end

  assign accepted_tag = accept[1] ? l1_req[1].tag : l1_req[0].tag;

  // Outputs stay low in reset
  a_reset_quiet :
  assert property (@(posedge clk) reset_seen && !rst_n |->
      l1_req_ready == '0 && l1_resp_valid == '0 && !lookup_walker_req_valid &&
      !lookup_tlb_valid_s1 && !lookup_snapshot_load)
  else note_failure("a_reset_quiet");

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    // L1 request handshake, as the front end expects it. An L1 that is reset
    // with rst_n can drop its request as soon as rst_n falls, two edges before
    // the block takes the reset, so a change passes only if that reset comes
    // within three edges.
    a_req_stable :
    assert property (@(posedge clk) disable iff (!reset_seen || !checking_q || !rst_n)
        l1_req_valid[p] && !l1_req_ready[p] ##1 !(l1_req_valid[p] && $stable(
        l1_req[p]
    )) |-> ##3 !rst_n)
    else note_failure("a_req_stable");

    // L1 response handshake
    a_resp_stable :
    assert property (@(posedge clk) disable iff (!reset_seen || !checking_q || !rst_n)
        l1_resp_valid[p] && !l1_resp_ready[p] |=> l1_resp_valid[p] && $stable(
        l1_resp[p]
    ))
    else note_failure("a_resp_stable");

    // The response register names exactly one slot while valid
    a_resp_pick :
    assert property (@(posedge clk) disable iff (!reset_seen || !checking_q || !rst_n)
        l1_resp_valid[p] |-> $onehot(
        resp_pick_q[p]
    ))
    else note_failure("a_resp_pick");

    // The response register holds a sending slot of its own port
    a_resp_slot :
    assert property (@(posedge clk) disable iff (!reset_seen || !checking_q || !rst_n)
        l1_resp_valid[p] |->
        slot_state_q[resp_slot_q[p]] == SLOT_SEND && slot_port_q[resp_slot_q[p]] == 1'(p))
    else note_failure("a_resp_slot");

    // One response per accepted request, with its tag
    a_resp_owed :
    assert property (@(posedge clk) disable iff (!reset_seen || !checking_q || !rst_n)
        resp_done[p] |-> owed_q[resp_slot_q[p]] && owed_tag_q[resp_slot_q[p]] == l1_resp[p].tag)
    else note_failure("a_resp_owed");
  end

  // The shootdown borrows the key register only while nothing is accepted
  a_key_load_held :
  assert property (@(posedge clk) disable iff (!reset_seen || !checking_q || !rst_n)
      sd_lookup_key_load |-> sd_lookup_hold && !(|accept))
  else note_failure("a_key_load_held");

  // Acceptance
  a_one_accept :
  assert property (@(posedge clk) disable iff (!reset_seen || !checking_q || !rst_n) $onehot0(
      accept
  ))
  else note_failure("a_one_accept");

  a_accept_open :
  assert property (@(posedge clk) disable iff (!reset_seen || !checking_q || !rst_n)
      |accept |-> !sd_lookup_hold && !ptlb_lookup_block && !(&slot_busy) && snapshot_valid_q &&
      !ctx_changed_q)
  else note_failure("a_accept_open");

  a_accept_pipe :
  assert property (@(posedge clk) disable iff (!reset_seen || !checking_q || !rst_n) |accept |=> valid_s1_q ##1 valid_s2_q)
  else note_failure("a_accept_pipe");

  a_alloc_free :
  assert property (@(posedge clk) disable iff (!reset_seen || !checking_q || !rst_n) $onehot0(
      slot_alloc
  ) && (|slot_alloc) == (|accept) && (slot_alloc & owed_q) == '0)
  else note_failure("a_alloc_free");

  // Slot accounting
  a_owed_busy :
  assert property (@(posedge clk) disable iff (!reset_seen || !checking_q || !rst_n) owed_q == slot_busy)
  else note_failure("a_owed_busy");

  a_send_in_register :
  assert property (@(posedge clk) disable iff (!reset_seen || !checking_q || !rst_n) slot_send == slot_in_resp_reg)
  else note_failure("a_send_in_register");

  a_resp_pending :
  assert property (@(posedge clk) disable iff (!reset_seen || !checking_q || !rst_n)
      lookup_sd_resp_pending == (slot_send | slot_waiting |
      (walk_answer_valid_q ? walk_answer_slots_q : '0)))
  else note_failure("a_resp_pending");

  for (genvar i = 0; i < NUM_SLOTS; i++) begin : g_slot
    a_state_legal :
    assert property (@(posedge clk) disable iff (!reset_seen || !checking_q || !rst_n) slot_state_q[i] <= SLOT_SEND)
    else note_failure("a_state_legal");

    // Decoded copy, fields free, miss, resp and send from the top
    a_class_decode :
    assert property (@(posedge clk) disable iff (!reset_seen || !checking_q || !rst_n) slot_class_q[i] == {
      !slot_busy[i], slot_miss[i], slot_waiting[i], slot_send[i]
    })
    else note_failure("a_class_decode");
  end

  a_pipe_slots :
  assert property (@(posedge clk) disable iff (!reset_seen || !checking_q || !rst_n) $countones(
      slot_pipe
  ) == 32'(valid_s1_q) + 32'(valid_s2_q))
  else note_failure("a_pipe_slots");

  // Walker handshake
  a_walker_req_stable :
  assert property (@(posedge clk) disable iff (!reset_seen || !checking_q || !rst_n)
      lookup_walker_req_valid && !walker_lookup_req_ready |=>
      lookup_walker_req_valid && $stable(
      lookup_walker_req
  ))
  else note_failure("a_walker_req_stable");

  a_walker_req_slot :
  assert property (@(posedge clk) disable iff (!reset_seen || !checking_q || !rst_n)
      lookup_walker_req_valid == (|slot_miss) &&
      (!lookup_walker_req_valid || slot_miss[lookup_walker_req.slot]))
  else note_failure("a_walker_req_slot");

  a_walker_ans_slots :
  assert property (@(posedge clk) disable iff (!reset_seen || !checking_q || !rst_n)
      walker_lookup_ans_valid |->
      walker_lookup_ans_slots != '0 && (walker_lookup_ans_slots & ~slot_walk) == '0)
  else note_failure("a_walker_ans_slots");

  // The registered answer still finds its slots walking
  a_walk_answer_slots :
  assert property (@(posedge clk) disable iff (!reset_seen || !checking_q || !rst_n)
      walk_answer_valid_q |-> (walk_answer_slots_q & ~slot_walk) == '0)
  else note_failure("a_walk_answer_slots");

  a_walk_answer_taken :
  assert property (@(posedge clk) disable iff (!reset_seen || !checking_q || !rst_n)
      walker_lookup_ans_valid |=> walk_answer_valid_q &&
      walk_answer_slots_q == $past(
      walker_lookup_ans_slots
  ))
  else note_failure("a_walk_answer_taken");

  // A translation that passes its check has A set at its stages, U set at the
  // G stage and R, W or X set, and zero leaf bits at a stage it does not have.
  // The slots keep neither A nor the G stage's U, and the port rebuilds them.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic leaf_bits_rebuilt(input pte_perm_t perm_s1, input pte_perm_t perm_g);
    logic leaf_s1;
    logic leaf_g;
    leaf_s1 = perm_s1.x | perm_s1.w | perm_s1.r;
    leaf_g  = perm_g.x | perm_g.w | perm_g.r;
    return perm_s1.a == leaf_s1 && perm_g.a == leaf_g && perm_g.u == leaf_g;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  a_hit_leaf_rebuilt :
  assert property (@(posedge clk) disable iff (!reset_seen || !checking_q || !rst_n)
      tlb_valid_s2_q && hit_result_s2 == RESULT_OK |->
      leaf_bits_rebuilt(
      hit_data_s2.perm_s1, hit_data_s2.perm_g
  ))
  else note_failure("a_hit_leaf_rebuilt");

  for (genvar i = 0; i < NUM_SLOTS; i++) begin : g_walk_leaf
    a_walk_leaf_rebuilt :
    assert property (@(posedge clk) disable iff (!reset_seen || !checking_q || !rst_n)
        slot_answered[i] && slot_walk_result[i] == RESULT_OK |->
        leaf_bits_rebuilt(
        walk_answer_q.perm_s1, walk_answer_q.perm_g
    ))
    else note_failure("a_walk_leaf_rebuilt");
  end

  // Snapshot
  a_snapshot_quiet :
  assert property (@(posedge clk) disable iff (!reset_seen || !checking_q || !rst_n)
      lookup_snapshot_load |->
      !(|slot_busy) && !valid_s1_q && !valid_s2_q && walker_lookup_idle && rwalk_lookup_idle &&
      !sd_lookup_hold)
  else note_failure("a_snapshot_quiet");

  a_snapshot_loaded :
  assert property (@(posedge clk) disable iff (!reset_seen || !checking_q || !rst_n)
      lookup_snapshot_load |=> snapshot_valid_q && snapshot_q == context_snapshot(
      $past(ctx_in)
  ))
  else note_failure("a_snapshot_loaded");

  a_snapshot_held :
  assert property (@(posedge clk) disable iff (!reset_seen || !checking_q || !rst_n) !lookup_snapshot_load |=> $stable(
      snapshot_q
  ))
  else note_failure("a_snapshot_held");

  a_snapshot_load_single :
  assert property (@(posedge clk) disable iff (!reset_seen || !checking_q || !rst_n)
      lookup_snapshot_load |=> !lookup_snapshot_load)
  else note_failure("a_snapshot_load_single");

  // The flag is the compare of last cycle's ctx with the snapshot as it is now.
  // checking_q is taken as a sampled value, because the flag holds its reset
  // value at the release edge.
  a_ctx_changed :
  assert property (@(posedge clk) disable iff (!reset_seen || !checking_q || !rst_n) checking_q |-> ctx_changed_q == (context_snapshot(
      $past(ctx_in)
  ) != snapshot_q))
  else note_failure("a_ctx_changed");

  // A request is translated with the ctx of the cycle before its acceptance
  a_accept_context :
  assert property (@(posedge clk) disable iff (!reset_seen || !checking_q || !rst_n)
      |accept |-> snapshot_valid_q && snapshot_q == context_snapshot(
      $past(ctx_in)
  ))
  else note_failure("a_accept_context");

  // Range TLB key copies
  a_rtlb_page_copies :
  assert property (@(posedge clk) disable iff (!reset_seen || !checking_q || !rst_n)
      lookup_rtlb_page_s1 === {RANGE_KEY_COPIES{lookup_tlb_key_s1.page}})
  else note_failure("a_rtlb_page_copies");

endmodule

// The slot table's own state is reached through its instance
bind cpt_lookup cpt_lookup_checker u_lookup_checker (
    .*,
    .slot_state_q       (u_slots.slot_state_q),
    .slot_class_q       (u_slots.slot_class_q),
    .slot_alloc         (u_slots.slot_alloc),
    .slot_port_q        (u_slots.slot_port_q),
    .resp_pick_q        (u_slots.resp_pick_q),
    .walk_answer_valid_q(u_slots.walk_answer_valid_q),
    .walk_answer_slots_q(u_slots.walk_answer_slots_q),
    .slot_answered      (u_slots.slot_answered),
    .slot_walk_result   (u_slots.slot_walk_result),
    .walk_answer_q      (u_slots.walk_answer_q)
);
