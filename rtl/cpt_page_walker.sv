// Page walker
//
// Four walk slots share one step datapath that serves one event per cycle: a
// PTE return, which cannot wait, or else the start of a slot or a G-stage leaf
// replayed from the walk cache. A slot reads one PTE at a time through the AXI
// master and ends by answering every front-end slot attached to it and queuing
// one fill. Before each stage-1 walk and each G-stage translation the event
// probes the walk caches, and the hit is applied to the slot one cycle later.
// A shootdown bump marks covered walks, and a marked walk restarts with the
// new epoch instead of answering.

module cpt_page_walker
  import cpt_pkg::*;
(
    input  logic                                     clk,
    input  logic                                     rst_n,
    // The modes are the front end's and the range roots the range walker's
    /* verilator lint_off UNUSEDSIGNAL */
    input  snapshot_t                                lookup_snapshot,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                     lookup_walker_req_valid,
    output logic                                     walker_lookup_req_ready,
    input  walk_req_t                                lookup_walker_req,
    output logic                                     walker_lookup_ans_valid,
    output logic         [ NUM_SLOTS-1:0]            walker_lookup_ans_slots,
    output walk_result_t                             walker_lookup_ans,
    output logic                                     walker_lookup_idle,
    output logic                                     walker_ptlb_fill_valid,
    input  logic                                     ptlb_walker_fill_ready,
    output fill_t                                    walker_ptlb_fill,
    output logic                                     walker_axi_req_valid,
    input  logic                                     axi_walker_req_ready,
    output logic         [    WALK_W-1:0]            walker_axi_req_walk,
    output logic         [      PA_W-1:0]            walker_axi_req_addr,
    input  logic                                     axi_walker_resp_valid,
    input  logic         [    WALK_W-1:0]            axi_walker_resp_walk,
    input  logic         [AXI_DATA_W-1:0]            axi_walker_resp_data,
    input  logic                                     axi_walker_resp_err,
    output logic         [ NUM_WALKS-1:0]            walker_axi_active,
    input  logic                                     sd_walker_bump,
    input  cmd_t                                     sd_walker_cmd,
    output logic                                     walker_rwalk_trigger_valid,
    output fill_t                                    walker_rwalk_trigger,
    input  logic         [           1:0]            ctx_cur_valid,
    input  logic         [           1:0][CTX_W-1:0] ctx_cur_idx,
    input  logic                                     ctx_evict_valid,
    input  logic         [     CTX_W-1:0]            ctx_evict_idx,
    input  logic                                     sd_walker_wc_inv_valid,
    input  logic         [   NUM_CTX-1:0]            sd_walker_wc_inv_ctx
);

  // A command covers walks within its span widened to 512 GiB boundaries
  localparam int unsigned TERA_PAGE_SHIFT = 27;

  typedef enum logic [2:0] {
    WALK_IDLE,
    WALK_START,
    WALK_ISSUE,
    WALK_WAIT,
    WALK_PROBE,
    WALK_REPLAY
  } walk_state_e;

  typedef struct packed {
    xlate_e          xlate;
    logic [PN_W-1:0] page;
  } walk_key_t;

  // Two-dimensional walk position: stage-1 level, G-stage level, the GPA under
  // G-stage translation, whether that translation is implicit, and the VS leaf
  // bits while the final GPA is translated
  typedef struct packed {
    logic [EPOCH_W-1:0] epoch;
    logic [PA_W-1:0]    pte_addr;
    logic               g_active;
    logic [LEVEL_W-1:0] s1_level;
    logic [LEVEL_W-1:0] g_level;
    logic [PN_W-1:0]    gpa;
    logic               implicit_access;
    pte_perm_t          s1_perm;
  } walk_pos_t;

  // Position fields that a walk-cache hit rewrites
  typedef struct packed {
    logic [PA_W-1:0]    pte_addr;
    logic               g_active;
    logic [LEVEL_W-1:0] s1_level;
    logic [LEVEL_W-1:0] g_level;
  } walk_step_t;

  walk_state_e [NUM_WALKS-1:0] walk_state_q;
  walk_state_e [NUM_WALKS-1:0] walk_state_held;
  walk_state_e [NUM_WALKS-1:0] walk_state_d;
  walk_state_e event_state;
  logic [NUM_WALKS-1:0] walk_mark_q;
  logic [NUM_WALKS-1:0] walk_mark_d;
  logic [NUM_WALKS-1:0][NUM_SLOTS-1:0] walk_slots_q;
  logic [NUM_WALKS-1:0][NUM_SLOTS-1:0] walk_slots_d;
  walk_key_t [NUM_WALKS-1:0] walk_key_q;
  walk_pos_t [NUM_WALKS-1:0] walk_pos_q;

  logic walker_up_q;
  logic [NUM_WALKS-1:0] walk_idle;
  logic [NUM_WALKS-1:0] walk_covered;
  logic [NUM_WALKS-1:0] join_hit;
  logic join_found;
  logic join_blocked;
  logic [WALK_W-1:0] join_walk;
  logic free_any;
  logic [WALK_W-1:0] free_walk;
  logic req_fire;
  logic [NUM_SLOTS-1:0] req_slot_bit;
  logic [NUM_WALKS-1:0] key_write;
  walk_key_t key_new;

  logic start_any_q;
  logic start_replay_q;
  logic [WALK_W-1:0] start_walk_q;
  logic start_any_d;
  logic start_replay_d;
  logic [WALK_W-1:0] start_walk_d;
  logic [NUM_WALKS-1:0] start_want;
  logic [NUM_WALKS-1:0] start_replay_want;
  logic stay_any;
  logic stay_replay;
  logic [WALK_W-1:0] stay_walk;
  logic restart_replay;
  logic [WALK_W-1:0] restart_walk;
  logic event_valid;
  logic event_start;
  logic event_replay;
  logic [AXI_DATA_W-1:0] event_pte;
  logic event_err;
  logic [WALK_W-1:0] event_walk;
  logic [NUM_WALKS-1:0] event_onehot;
  logic event_marked;
  logic event_virt;
  logic [PPN_W-1:0] event_root_ppn;
  logic event_ctx_valid;
  logic [CTX_W-1:0] event_ctx;
  logic event_current;
  logic event_continue;
  logic event_probe;
  logic [ASID_W-1:0] event_asid;
  logic [VMID_W-1:0] event_vmid;
  logic answer_fire;
  logic restart;
  logic [NUM_WALKS-1:0] pos_write;
  logic [NUM_WALKS-1:0] step_write;
  walk_pos_t pos_new;
  walk_step_t [NUM_WALKS-1:0] step_in;

  logic step_issue;
  logic step_probe_s1;
  logic step_probe_g;
  logic [PA_W-1:0] step_pte_addr;
  logic step_g_active;
  logic [LEVEL_W-1:0] step_s1_level;
  logic [LEVEL_W-1:0] step_g_level;
  logic [PN_W-1:0] step_gpa;
  logic step_implicit;
  pte_perm_t step_s1_perm;
  walk_result_t step_result;
  logic step_fill_valid;
  fill_t step_fill;
  logic step_s1_cache_fill;
  logic [LEVEL_W-1:0] step_s1_cache_level;
  logic [PPN_W-1:0] step_s1_cache_ppn;
  logic step_g_cache_fill;
  logic [LEVEL_W-1:0] step_g_cache_level;
  logic [PPN_W-1:0] step_g_cache_ppn;
  pte_perm_t step_g_cache_perm;

  logic [PN_W-1:0] s1_cache_page;
  logic s1_fill_valid;
  logic g_fill_valid;
  logic apply_valid_q;
  logic [NUM_WALKS-1:0] apply_walk_q;
  logic probe_s1_hit;
  logic probe_g_hit;
  logic probe_replay;
  walk_step_t probe_step;
  logic [NUM_WALKS-1:0][PN_W-1:0] walk_page;
  logic [NUM_WALKS-1:0][PN_W-1:0] walk_gpa;
  logic [NUM_WALKS-1:0][LEVEL_W-1:0] walk_s1_level;
  logic [NUM_WALKS-1:0][LEVEL_W-1:0] walk_g_level;

  logic [NUM_WALKS-1:0] issue_want;
  logic issue_lock_q;
  logic [WALK_W-1:0] issue_lock_walk_q;
  logic [WALK_W-1:0] issue_next_q;
  logic [WALK_W-1:0] issue_pick;
  logic [WALK_W-1:0] issue_walk;
  logic issue_fire;

  logic [EPOCH_W-1:0] epoch_q;
  logic [EPOCH_W-1:0] epoch_next;
  logic fill_busy;

  function automatic logic covers(input cmd_t cmd, input walk_key_t key,
                                  input logic [ASID_W-1:0] s_asid, input logic [ASID_W-1:0] vs_asid,
                                  input logic [VMID_W-1:0] vmid);
    logic vmid_hit;
    logic asid_hit;
    logic span_hit;
    logic stage_hit;
    vmid_hit = cmd.vmid_all | (cmd.vmid == vmid);
    span_hit = (key.page[PN_W-1:TERA_PAGE_SHIFT] >= cmd.first_page[PN_W-1:TERA_PAGE_SHIFT]) &&
        (key.page[PN_W-1:TERA_PAGE_SHIFT] <= cmd.last_page[PN_W-1:TERA_PAGE_SHIFT]);
    if (cmd.stage_vs) begin
      stage_hit = (key.xlate inside {XLATE_VS, XLATE_VSG}) & vmid_hit;
      asid_hit  = cmd.asid_all | (cmd.asid == vs_asid);
    end else begin
      stage_hit = key.xlate == XLATE_S;
      asid_hit  = cmd.asid_all | (cmd.asid == s_asid);
    end
    unique case (cmd.op)
      OP_INV_RANGE: covers = stage_hit & asid_hit & span_hit;
      OP_INV_ASID: covers = stage_hit & asid_hit;
      OP_INV_GPA, OP_INV_VMID:
      covers = (key.xlate inside {XLATE_VS, XLATE_G, XLATE_VSG}) & vmid_hit;
      OP_INV_ALL: covers = 1'b1;
      default: covers = 1'b0;
    endcase
  endfunction

  // Slot status
  always_comb begin
    for (int w = 0; w < NUM_WALKS; w++) begin
      walk_idle[w] = walk_state_q[w] == WALK_IDLE;
      walk_covered[w] = sd_walker_bump & !walk_idle[w] & covers(
        sd_walker_cmd,
        walk_key_q[w],
        lookup_snapshot.satp.asid,
        lookup_snapshot.vsatp.asid,
        lookup_snapshot.hgatp.vmid
      );
      join_hit[w] = !walk_idle[w] & (walk_key_q[w].page == lookup_walker_req.page) &
          (walk_key_q[w].xlate == lookup_walker_req.xlate);
    end
  end

  // Join or start
  always_comb begin
    join_walk = '0;
    free_walk = '0;
    for (int w = NUM_WALKS - 1; w >= 0; w--) begin
      if (join_hit[w]) join_walk = WALK_W'(w);
      if (walk_idle[w]) free_walk = WALK_W'(w);
    end
  end

  assign join_found = |join_hit;
  assign free_any = |walk_idle;

  // A join waits while its walk is in the step datapath, so that the slot bit
  // never arrives in the cycle the walk answers or restarts.
  assign join_blocked = |(join_hit & event_onehot);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walker_up_q <= 1'b0;
    end else begin
      walker_up_q <= 1'b1;
    end
  end

  assign walker_lookup_req_ready = walker_up_q & (join_found ? !join_blocked : free_any);
  assign req_fire = lookup_walker_req_valid & walker_lookup_req_ready;
  assign req_slot_bit = NUM_SLOTS'(1) << lookup_walker_req.slot;

  assign key_new.xlate = lookup_walker_req.xlate;
  assign key_new.page = lookup_walker_req.page;

  always_comb begin
    for (int w = 0; w < NUM_WALKS; w++) begin
      key_write[w] = req_fire & !join_found & (free_walk == WALK_W'(w));
    end
  end

  // Event choice: a PTE return has no ready, so it always wins. Starts and
  // replays share the lower priority, lowest slot first. The pick is made from
  // the next slot states and registered, which keeps it off the event path.
  // The event's own walk can only restart into the pick, so we pick once with
  // it and once without, and let restart choose at the end. This keeps the PTE
  // check ahead of restart off the pick.
  always_comb begin
    for (int w = 0; w < NUM_WALKS; w++) begin
      start_want[w] = !event_onehot[w] && (walk_state_held[w] inside {WALK_START, WALK_REPLAY});
      start_replay_want[w] = walk_state_held[w] == WALK_REPLAY;
    end
  end

  always_comb begin
    stay_any = 1'b0;
    stay_replay = 1'b0;
    stay_walk = '0;
    restart_replay = 1'b0;
    restart_walk = '0;
    for (int w = NUM_WALKS - 1; w >= 0; w--) begin
      if (start_want[w]) begin
        stay_any = 1'b1;
        stay_replay = start_replay_want[w];
        stay_walk = WALK_W'(w);
      end
      if (start_want[w] || event_onehot[w]) begin
        restart_replay = start_want[w] && start_replay_want[w];
        restart_walk   = WALK_W'(w);
      end
    end
  end

  assign start_any_d = restart | stay_any;
  assign start_replay_d = restart ? restart_replay : stay_replay;
  assign start_walk_d = restart ? restart_walk : stay_walk;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_any_q <= 1'b0;
      start_replay_q <= 1'b0;
      start_walk_q <= '0;
    end else begin
      start_any_q <= start_any_d;
      start_replay_q <= start_replay_d;
      start_walk_q <= start_walk_d;
    end
  end

  assign event_valid  = axi_walker_resp_valid | start_any_q;
  assign event_walk   = axi_walker_resp_valid ? axi_walker_resp_walk : start_walk_q;
  assign event_start  = !axi_walker_resp_valid & start_any_q & !start_replay_q;
  assign event_replay = !axi_walker_resp_valid & start_any_q & start_replay_q;
  assign event_onehot = event_valid ? (NUM_WALKS'(1) << event_walk) : '0;
  assign event_marked = walk_mark_q[event_walk] | walk_covered[event_walk];

  // A replayed G-stage leaf is rebuilt as a valid PTE from the slot, which
  // holds its PPN and bits in the PTE address field while it has no read.
  always_comb begin
    event_pte = axi_walker_resp_data;
    event_err = axi_walker_resp_err;
    if (!axi_walker_resp_valid) begin
      event_pte = '0;
      event_pte[10+:PPN_W] = walk_pos_q[event_walk].pte_addr[$bits(pte_perm_t)+:PPN_W];
      event_pte[1+:$bits(pte_perm_t)] = walk_pos_q[event_walk].pte_addr[$bits(pte_perm_t)-1:0];
      event_pte[0] = 1'b1;
      event_err = 1'b0;
    end
  end

  // Step datapath
  assign event_virt = walk_key_q[event_walk].xlate != XLATE_S;
  assign event_root_ppn = event_virt ? lookup_snapshot.vsatp.ppn : lookup_snapshot.satp.ppn;
  assign event_asid = event_virt ? lookup_snapshot.vsatp.asid : lookup_snapshot.satp.asid;
  assign event_vmid = event_virt ? lookup_snapshot.hgatp.vmid : '0;

  cpt_walk_step u_step (
      .step_start         (event_start),
      .step_from_cache    (event_replay),
      .walk_s1_root_ppn   (event_root_ppn),
      .walk_g_root_high   (lookup_snapshot.hgatp.ppn_high),
      .walk_asid          (event_asid),
      .walk_vmid          (event_vmid),
      .walk_xlate         (walk_key_q[event_walk].xlate),
      .walk_page          (walk_key_q[event_walk].page),
      .walk_epoch         (walk_pos_q[event_walk].epoch),
      .walk_g_active      (walk_pos_q[event_walk].g_active),
      .walk_s1_level      (walk_pos_q[event_walk].s1_level),
      .walk_g_level       (walk_pos_q[event_walk].g_level),
      .walk_gpa           (walk_pos_q[event_walk].gpa),
      .walk_implicit      (walk_pos_q[event_walk].implicit_access),
      .walk_s1_perm       (walk_pos_q[event_walk].s1_perm),
      .pte_data           (event_pte),
      .pte_err            (event_err),
      .step_issue         (step_issue),
      .step_probe_s1      (step_probe_s1),
      .step_probe_g       (step_probe_g),
      .step_pte_addr      (step_pte_addr),
      .step_g_active      (step_g_active),
      .step_s1_level      (step_s1_level),
      .step_g_level       (step_g_level),
      .step_gpa           (step_gpa),
      .step_implicit      (step_implicit),
      .step_s1_perm       (step_s1_perm),
      .step_result        (step_result),
      .step_fill_valid    (step_fill_valid),
      .step_fill          (step_fill),
      .step_s1_cache_fill (step_s1_cache_fill),
      .step_s1_cache_level(step_s1_cache_level),
      .step_s1_cache_ppn  (step_s1_cache_ppn),
      .step_g_cache_fill  (step_g_cache_fill),
      .step_g_cache_level (step_g_cache_level),
      .step_g_cache_ppn   (step_g_cache_ppn),
      .step_g_cache_perm  (step_g_cache_perm)
  );

  // Walk caches, tagged by the walk's current context. Stage-1 entries of
  // nested walks hold host tables behind a G-stage translation, so they are
  // kept apart from VS entries of the same context by a marker bit just above
  // the 36-bit VPN.
  assign event_ctx_valid = ctx_cur_valid[event_virt];
  assign event_ctx = ctx_cur_idx[event_virt];
  assign event_current = (walk_pos_q[event_walk].epoch == epoch_q) & !sd_walker_bump;
  assign event_continue = event_valid & step_issue & !restart;
  assign event_probe = event_continue & event_ctx_valid & (step_probe_s1 | step_probe_g);

  assign s1_cache_page = PN_W'({
    walk_key_q[event_walk].xlate == XLATE_VSG, walk_key_q[event_walk].page[VPN_W-1:0]
  });
  assign s1_fill_valid = event_valid & !event_start & event_current & event_ctx_valid &
      step_s1_cache_fill;
  assign g_fill_valid = event_valid & !event_start & event_current & event_ctx_valid &
      step_g_cache_fill;

  always_comb begin
    for (int w = 0; w < NUM_WALKS; w++) begin
      walk_page[w] = walk_key_q[w].page;
      walk_gpa[w] = walk_pos_q[w].gpa;
      walk_s1_level[w] = walk_pos_q[w].s1_level;
      walk_g_level[w] = walk_pos_q[w].g_level;
    end
  end

  cpt_walk_probe u_probe (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .walker_probe_valid      (event_probe),
      .walker_probe_s1         (step_probe_s1),
      .walker_probe_g          (step_probe_g),
      .walker_probe_walk       (event_onehot),
      .walker_probe_ctx        (event_ctx),
      .walker_probe_s1_page    (s1_cache_page),
      .walker_probe_gpa        (step_gpa),
      .walker_s1_fill_valid    (s1_fill_valid),
      .walker_g_fill_valid     (g_fill_valid),
      .walker_fill_ctx         (event_ctx),
      .walker_fill_epoch       (walk_pos_q[event_walk].epoch),
      .walker_s1_fill_level    (step_s1_cache_level),
      .walker_s1_fill_page     (s1_cache_page),
      .walker_s1_fill_ppn      (step_s1_cache_ppn),
      .walker_g_fill_level     (step_g_cache_level),
      .walker_g_fill_page      (walk_pos_q[event_walk].gpa),
      .walker_g_fill_ppn       (step_g_cache_ppn),
      .walker_g_fill_perm      (step_g_cache_perm),
      .walk_page               (walk_page),
      .walk_gpa                (walk_gpa),
      .walk_s1_level           (walk_s1_level),
      .walk_g_level            (walk_g_level),
      .probe_walker_apply_valid(apply_valid_q),
      .probe_walker_apply_walk (apply_walk_q),
      .probe_walker_s1_hit     (probe_s1_hit),
      .probe_walker_g_hit      (probe_g_hit),
      .probe_walker_replay     (probe_replay),
      .probe_walker_pte_addr   (probe_step.pte_addr),
      .probe_walker_s1_level   (probe_step.s1_level),
      .probe_walker_g_level    (probe_step.g_level),
      .walker_epoch            (epoch_q),
      .sd_walker_bump          (sd_walker_bump),
      .sd_walker_wc_inv_valid  (sd_walker_wc_inv_valid),
      .sd_walker_wc_inv_ctx    (sd_walker_wc_inv_ctx),
      .ctx_evict_valid         (ctx_evict_valid),
      .ctx_evict_idx           (ctx_evict_idx)
  );

  assign probe_step.g_active = !probe_s1_hit;

  // A mark, also one that arrives in this cycle, turns an answer or a PTE
  // return into a restart. A start event clears it, since the walk has read
  // nothing yet.
  assign answer_fire = event_valid & !step_issue & !event_marked;
  assign restart = event_valid & event_marked & (!event_start | !step_issue);

  assign epoch_next = epoch_q + EPOCH_W'(sd_walker_bump);

  assign pos_new.epoch = event_start ? epoch_next : walk_pos_q[event_walk].epoch;
  assign pos_new.pte_addr = step_pte_addr;
  assign pos_new.g_active = step_g_active;
  assign pos_new.s1_level = step_s1_level;
  assign pos_new.g_level = step_g_level;
  assign pos_new.gpa = step_gpa;
  assign pos_new.implicit_access = step_implicit;
  assign pos_new.s1_perm = step_s1_perm;

  // The epoch, GPA and VS bits change only at events, and a hit rewrites only
  // the step fields
  always_comb begin
    for (int w = 0; w < NUM_WALKS; w++) begin
      logic apply_here;
      apply_here = apply_valid_q & apply_walk_q[w] & (probe_s1_hit | probe_g_hit);
      pos_write[w] = event_onehot[w] & (event_start | (step_issue & !restart));
      step_write[w] = pos_write[w] | apply_here;
      step_in[w] = apply_here ? probe_step : {
        pos_new.pte_addr, pos_new.g_active, pos_new.s1_level, pos_new.g_level
      };
    end
  end

  // Issue arbiter: round-robin, held until the AXI master takes the read
  always_comb begin
    for (int w = 0; w < NUM_WALKS; w++) begin
      issue_want[w] = walk_state_q[w] == WALK_ISSUE;
    end
  end

  always_comb begin
    issue_pick = issue_next_q;
    for (int offset = NUM_WALKS - 1; offset >= 0; offset--) begin
      if (issue_want[issue_next_q+WALK_W'(offset)]) issue_pick = issue_next_q + WALK_W'(offset);
    end
  end

  assign issue_walk = issue_lock_q ? issue_lock_walk_q : issue_pick;
  assign walker_axi_req_valid = issue_lock_q | (|issue_want);
  assign walker_axi_req_walk = issue_walk;
  assign walker_axi_req_addr = walk_pos_q[issue_walk].pte_addr;
  assign issue_fire = walker_axi_req_valid & axi_walker_req_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_lock_q <= 1'b0;
      issue_lock_walk_q <= '0;
      issue_next_q <= '0;
    end else begin
      issue_lock_q <= walker_axi_req_valid & !axi_walker_req_ready;
      if (walker_axi_req_valid) begin
        issue_lock_walk_q <= issue_walk;
      end
      if (issue_fire) begin
        issue_next_q <= issue_walk + 1'b1;
      end
    end
  end

  // Slot control. The event's walk takes the state that its step gives, and
  // every other walk the state of its own handshakes.
  always_comb begin
    walk_state_held = walk_state_q;
    walk_mark_d = walk_mark_q | walk_covered;
    walk_slots_d = walk_slots_q;
    for (int w = 0; w < NUM_WALKS; w++) begin
      if (key_write[w]) begin
        walk_state_held[w] = WALK_START;
        walk_mark_d[w] = 1'b0;
        walk_slots_d[w] = req_slot_bit;
      end
      if (req_fire && join_found && join_walk == WALK_W'(w)) begin
        walk_slots_d[w] = walk_slots_q[w] | req_slot_bit;
      end
      if (issue_fire && issue_walk == WALK_W'(w)) begin
        walk_state_held[w] = WALK_WAIT;
      end
      if (apply_valid_q && apply_walk_q[w]) begin
        walk_state_held[w] = probe_replay ? WALK_REPLAY : WALK_ISSUE;
      end
      if (event_onehot[w]) begin
        if (event_start) begin
          walk_mark_d[w] = 1'b0;
        end
        if (!restart && !step_issue) begin
          walk_slots_d[w] = '0;
        end
      end
    end
  end

  always_comb begin
    if (restart) begin
      event_state = WALK_START;
    end else if (step_issue) begin
      event_state = event_probe ? WALK_PROBE : WALK_ISSUE;
    end else begin
      event_state = WALK_IDLE;
    end
  end

  always_comb begin
    for (int w = 0; w < NUM_WALKS; w++) begin
      walk_state_d[w] = event_onehot[w] ? event_state : walk_state_held[w];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_state_q <= {NUM_WALKS{WALK_IDLE}};
      walk_mark_q  <= '0;
      walk_slots_q <= '0;
    end else begin
      walk_state_q <= walk_state_d;
      walk_mark_q  <= walk_mark_d;
      walk_slots_q <= walk_slots_d;
    end
  end

  // Slot payloads
  for (genvar w = 0; w < NUM_WALKS; w++) begin : g_walk
    logic key_clk;
    logic pos_clk;
    logic step_clk;
    walk_key_t key_q;
    logic [EPOCH_W-1:0] start_epoch_q;
    logic [PN_W-1:0] gpa_q;
    logic implicit_q;
    pte_perm_t s1_perm_q;
    walk_step_t step_q;

    cpt_clock_gate u_key_gate (
        .clk      (clk),
        .enable   (key_write[w]),
        .gated_clk(key_clk)
    );

    always_ff @(posedge key_clk) begin
      key_q <= key_new;
    end

    assign walk_key_q[w] = key_q;

    cpt_clock_gate u_pos_gate (
        .clk      (clk),
        .enable   (pos_write[w]),
        .gated_clk(pos_clk)
    );

    always_ff @(posedge pos_clk) begin
      start_epoch_q <= pos_new.epoch;
      gpa_q <= pos_new.gpa;
      implicit_q <= pos_new.implicit_access;
      s1_perm_q <= pos_new.s1_perm;
    end

    cpt_clock_gate u_step_gate (
        .clk      (clk),
        .enable   (step_write[w]),
        .gated_clk(step_clk)
    );

    always_ff @(posedge step_clk) begin
      step_q <= step_in[w];
    end

    assign walk_pos_q[w].epoch = start_epoch_q;
    assign walk_pos_q[w].pte_addr = step_q.pte_addr;
    assign walk_pos_q[w].g_active = step_q.g_active;
    assign walk_pos_q[w].s1_level = step_q.s1_level;
    assign walk_pos_q[w].g_level = step_q.g_level;
    assign walk_pos_q[w].gpa = gpa_q;
    assign walk_pos_q[w].implicit_access = implicit_q;
    assign walk_pos_q[w].s1_perm = s1_perm_q;
  end

  // Epoch
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      epoch_q <= '0;
    end else if (sd_walker_bump) begin
      epoch_q <= epoch_next;
    end
  end

  // Answer
  assign walker_lookup_ans_valid = answer_fire;
  assign walker_lookup_ans_slots = walk_slots_q[event_walk];
  assign walker_lookup_ans = step_result;

  // Fill
  cpt_fill_queue u_fill_queue (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .push_valid            (answer_fire & step_fill_valid),
      .push_fill             (step_fill),
      .walker_epoch          (epoch_q),
      .sd_walker_bump        (sd_walker_bump),
      .walker_ptlb_fill_valid(walker_ptlb_fill_valid),
      .ptlb_walker_fill_ready(ptlb_walker_fill_ready),
      .walker_ptlb_fill      (walker_ptlb_fill),
      .queue_busy            (fill_busy)
  );

  assign walker_rwalk_trigger_valid = walker_ptlb_fill_valid & ptlb_walker_fill_ready;
  assign walker_rwalk_trigger = walker_ptlb_fill;

  // Status
  assign walker_lookup_idle = (&walk_idle) & !fill_busy;
  assign walker_axi_active = ~walk_idle;

endmodule
