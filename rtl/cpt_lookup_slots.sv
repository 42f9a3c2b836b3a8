// Lookup slot table
//
// We keep the eight outstanding requests of the front end here, each with its
// port, tag, age and a payload that holds first its miss and then its answer.
// Stage 2 of the pipeline writes a hit or a miss into its slot, misses go to
// the walker oldest first, and every slot that a walk answers checks the result
// against its own request. Each port's response register names the slot whose
// answer it shows.

module cpt_lookup_slots
  import cpt_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Allocation at acceptance
    output logic [NUM_SLOTS-1:0] slot_free,
    output logic [NUM_PORTS-1:0] port_blocked,
    output logic [   SLOT_W-1:0] alloc_slot,
    input  logic                 accept_s0,
    input  logic [   PORT_W-1:0] port_s0,
    input  logic [    TAG_W-1:0] tag_s0,

    // Stage 2 answer or miss
    input logic                       valid_s2,
    input logic          [SLOT_W-1:0] slot_s2,
    input logic          [PORT_W-1:0] port_s2,
    input logic                       miss_s2,
    input logic                       answer_s2,
    input slot_payload_t              payload_s2,

    output logic     [NUM_PORTS-1:0] l1_resp_valid,
    input  logic     [NUM_PORTS-1:0] l1_resp_ready,
    output l1_resp_t [NUM_PORTS-1:0] l1_resp,

    output logic                         lookup_walker_req_valid,
    input  logic                         walker_lookup_req_ready,
    output walk_req_t                    lookup_walker_req,
    input  logic                         walker_lookup_ans_valid,
    input  logic         [NUM_SLOTS-1:0] walker_lookup_ans_slots,
    input  walk_result_t                 walker_lookup_ans,

    output logic [NUM_SLOTS-1:0] lookup_sd_resp_pending
);

  typedef enum logic [2:0] {
    SLOT_FREE = 3'd0,
    SLOT_PIPE = 3'd1,
    SLOT_MISS = 3'd2,
    SLOT_WALK = 3'd3,
    SLOT_RESP = 3'd4,
    SLOT_SEND = 3'd5
  } slot_state_e;

  // States that other slots and ports read, kept decoded in flops of their own
  typedef struct packed {
    logic free;
    logic miss;
    logic resp;
    logic send;
  } slot_class_t;

  function automatic l1_resp_t port_response(input logic [TAG_W-1:0] tag, input slot_resp_t answer);
    l1_resp_t response;
    logic     leaf_s1;
    logic     leaf_g;
    leaf_s1 = answer.perm_s1.x | answer.perm_s1.w | answer.perm_s1.r;
    leaf_g = answer.perm_g.x | answer.perm_g.w | answer.perm_g.r;
    response = '0;
    response.tag = tag;
    response.result = answer.result;
    if (answer.result == RESULT_GUEST_PAGE_FAULT) begin
      response.gpa_page = answer.ppn[PN_W-1:0];
      response.implicit_access = answer.ppn[PN_W];
    end else if (answer.result == RESULT_OK) begin
      response.ppn = answer.ppn;
      response.size = answer.size;
      response.perm_s1 = '{
          d: answer.perm_s1.d,
          a: leaf_s1,
          g: answer.perm_s1.g,
          u: answer.perm_s1.u,
          x: answer.perm_s1.x,
          w: answer.perm_s1.w,
          r: answer.perm_s1.r
      };
      response.perm_g = '{
          d: answer.perm_g.d,
          a: leaf_g,
          g: answer.perm_g.g,
          u: leaf_g,
          x: answer.perm_g.x,
          w: answer.perm_g.w,
          r: answer.perm_g.r
      };
    end
    return response;
  endfunction

  // Oldest candidate: no other candidate is older
  function automatic logic [NUM_SLOTS-1:0] oldest_slot(
      input logic [NUM_SLOTS-1:0] candidates, input logic [NUM_SLOTS-1:0][NUM_SLOTS-1:0] older);
    logic [NUM_SLOTS-1:0] oldest;
    for (int i = 0; i < NUM_SLOTS; i++) begin
      oldest[i] = candidates[i] && !(|(candidates & older[i]));
    end
    return oldest;
  endfunction

  // One-hot read of the slot payloads and tags
  function automatic slot_payload_t payload_pick(input logic [NUM_SLOTS-1:0] pick,
                                                 input slot_payload_t [NUM_SLOTS-1:0] payloads);
    slot_payload_t picked;
    picked = '0;
    for (int i = 0; i < NUM_SLOTS; i++) begin
      picked |= payloads[i] & {SLOT_PAYLOAD_W{pick[i]}};
    end
    return picked;
  endfunction

  function automatic logic [TAG_W-1:0] tag_pick(input logic [NUM_SLOTS-1:0] pick,
                                                input logic [NUM_SLOTS-1:0][TAG_W-1:0] tags);
    logic [TAG_W-1:0] picked;
    picked = '0;
    for (int i = 0; i < NUM_SLOTS; i++) begin
      picked |= tags[i] & {TAG_W{pick[i]}};
    end
    return picked;
  endfunction

  function automatic slot_class_t slot_class(input slot_state_e state);
    slot_class_t decoded;
    decoded.free = state == SLOT_FREE;
    decoded.miss = state == SLOT_MISS;
    decoded.resp = state == SLOT_RESP;
    decoded.send = state == SLOT_SEND;
    return decoded;
  endfunction

  function automatic logic [SLOT_W-1:0] slot_index(input logic [NUM_SLOTS-1:0] onehot);
    logic [SLOT_W-1:0] index;
    index = '0;
    for (int i = 0; i < NUM_SLOTS; i++) begin
      if (onehot[i]) begin
        index |= SLOT_W'(i);
      end
    end
    return index;
  endfunction

  // Slot control
  slot_state_e [NUM_SLOTS-1:0] slot_state_q;
  slot_state_e [NUM_SLOTS-1:0] slot_state_d;
  slot_class_t [NUM_SLOTS-1:0] slot_class_q;
  slot_class_t [NUM_SLOTS-1:0] slot_class_d;
  logic [NUM_SLOTS-1:0][PORT_W-1:0] slot_port_q;
  logic [NUM_SLOTS-1:0][TAG_W-1:0] slot_tag_q;
  logic [NUM_SLOTS-1:0][NUM_SLOTS-1:0] slot_older;
  logic [NUM_SLOTS-1:0] slot_miss;
  logic [NUM_SLOTS-1:0] slot_waiting;
  logic [NUM_SLOTS-1:0] slot_alloc;
  logic [NUM_SLOTS-1:0] slot_to_walker;
  logic [NUM_SLOTS-1:0] slot_answered;
  logic [NUM_SLOTS-1:0] slot_write;
  logic [NUM_SLOTS-1:0] slot_alloc_pick;
  logic [NUM_PORTS-1:0][NUM_SLOTS-1:0] port_slots;

  // Slot payloads
  slot_payload_t [NUM_SLOTS-1:0] slot_payload_q;
  slot_payload_t [NUM_SLOTS-1:0] slot_payload_d;
  slot_miss_t [NUM_SLOTS-1:0] slot_miss_q;

  // Walk answer, registered on arrival
  logic walk_answer_valid_q;
  logic [NUM_SLOTS-1:0] walk_answer_slots_q;
  walk_result_t walk_answer_q;
  slot_resp_t walk_answer_ok;
  result_e [NUM_SLOTS-1:0] slot_walk_result;
  slot_resp_t walk_answer_gpa;

  // Response registers
  logic [NUM_PORTS-1:0] resp_valid_q;
  logic [NUM_PORTS-1:0][NUM_SLOTS-1:0] resp_pick_q;
  logic [NUM_PORTS-1:0] resp_free;
  logic [NUM_PORTS-1:0] resp_done;
  logic [NUM_PORTS-1:0] resp_load_pipe;
  logic [NUM_PORTS-1:0] resp_load_slot;
  logic [NUM_PORTS-1:0][NUM_SLOTS-1:0] resp_oldest;
  logic [NUM_PORTS-1:0][NUM_SLOTS-1:0] resp_send;
  logic [NUM_PORTS-1:0][NUM_SLOTS-1:0] resp_release;

  // Walker hand-off
  logic [NUM_SLOTS-1:0] walker_oldest;
  logic [SLOT_W-1:0] walker_slot;

  // Slot classes. A slot named by the registered walk answer already holds a
  // response as far as a shootdown is concerned.
  always_comb begin
    for (int i = 0; i < NUM_SLOTS; i++) begin
      slot_free[i] = slot_class_q[i].free;
      slot_miss[i] = slot_class_q[i].miss;
      slot_waiting[i] = slot_class_q[i].resp;
      lookup_sd_resp_pending[i] = slot_class_q[i].resp || slot_class_q[i].send ||
          (walk_answer_valid_q && walk_answer_slots_q[i]);
    end
  end

  // A port with a response waiting in a slot takes no new request until that
  // response has left, because a stream of hits on the port would otherwise
  // keep the response register busy and starve the waiting one.
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int i = 0; i < NUM_SLOTS; i++) begin
        port_slots[p][i] = slot_port_q[i] == PORT_W'(p);
      end
      port_blocked[p] = |(slot_waiting & port_slots[p]);
    end
  end

  // Free slot, lowest index first
  always_comb begin
    slot_alloc_pick = '0;
    for (int i = NUM_SLOTS - 1; i >= 0; i--) begin
      if (slot_free[i]) begin
        slot_alloc_pick = '0;
        slot_alloc_pick[i] = 1'b1;
      end
    end
  end

  assign alloc_slot = slot_index(slot_alloc_pick);
  assign slot_alloc = accept_s0 ? slot_alloc_pick : '0;

  // Response ports. A port's register names the slot whose answer it shows, and
  // the answer itself stays in the slot. The pipeline goes first, then the
  // oldest waiting slot.
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      resp_free[p] = !resp_valid_q[p] || l1_resp_ready[p];
      resp_done[p] = resp_valid_q[p] && l1_resp_ready[p];
      resp_oldest[p] = oldest_slot(slot_waiting & port_slots[p], slot_older);
      resp_load_pipe[p] = answer_s2 && port_s2 == PORT_W'(p) && resp_free[p];
      resp_load_slot[p] = !(answer_s2 && port_s2 == PORT_W'(p)) && resp_free[p] &&
          (|resp_oldest[p]);
      resp_send[p] = resp_load_slot[p] ? resp_oldest[p] : '0;
      resp_release[p] = resp_done[p] ? resp_pick_q[p] : '0;
    end
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_resp
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        resp_valid_q[p] <= 1'b0;
      end else begin
        resp_valid_q[p] <= resp_load_pipe[p] || resp_load_slot[p] || !resp_free[p];
      end
    end

    // The register names its slot one-hot, which makes the read an AND-OR
    always_ff @(posedge clk) begin
      if (resp_load_pipe[p]) begin
        resp_pick_q[p] <= NUM_SLOTS'(1) << slot_s2;
      end else if (resp_load_slot[p]) begin
        resp_pick_q[p] <= resp_oldest[p];
      end
    end

    assign l1_resp[p] = port_response(
        tag_pick(
            resp_pick_q[p], slot_tag_q
        ),
        slot_resp_t'(payload_pick(
            resp_pick_q[p], slot_payload_q))
    );
  end

  assign l1_resp_valid = resp_valid_q;

  // Walker hand-off, oldest miss first. Slots reach SLOT_MISS in age order, so
  // the offered slot stays the oldest until the walker takes it.
  assign walker_oldest = oldest_slot(slot_miss, slot_older);
  assign walker_slot = slot_index(walker_oldest);
  assign lookup_walker_req_valid = |slot_miss;

  always_comb begin
    lookup_walker_req.slot  = walker_slot;
    lookup_walker_req.xlate = slot_miss_q[walker_slot].xlate;
    lookup_walker_req.page  = slot_miss_q[walker_slot].page;
  end

  assign slot_to_walker = (lookup_walker_req_valid && walker_lookup_req_ready) ? walker_oldest : '0;

  // Walk answer. The walker's answer comes straight from its step datapath, so
  // we register it before the eight slot checks. The translation is decoded
  // once, in two forms, and each attached slot only picks one by its own
  // permission check.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_answer_valid_q <= 1'b0;
    end else begin
      walk_answer_valid_q <= walker_lookup_ans_valid;
    end
  end

  logic walk_answer_clk;

  cpt_clock_gate u_walk_answer_gate (
      .clk      (clk),
      .enable   (walker_lookup_ans_valid),
      .gated_clk(walk_answer_clk)
  );

  always_ff @(posedge walk_answer_clk) begin
    walk_answer_slots_q <= walker_lookup_ans_slots;
    walk_answer_q <= walker_lookup_ans;
  end

  assign slot_answered = walk_answer_valid_q ? walk_answer_slots_q : '0;

  always_comb begin
    walk_answer_ok = '0;
    walk_answer_ok.ppn = walk_answer_q.ppn;
    walk_answer_ok.size = walk_answer_q.size;
    walk_answer_ok.perm_s1 = slot_perm_s1(walk_answer_q.perm_s1);
    walk_answer_ok.perm_g = slot_perm_g(walk_answer_q.perm_g);
    walk_answer_gpa = walk_answer_ok;
    walk_answer_gpa.ppn = PPN_W'({walk_answer_q.implicit_access, walk_answer_q.gpa_page});
  end

  // Slot state
  always_comb begin
    for (int i = 0; i < NUM_SLOTS; i++) begin
      logic at_s2;
      at_s2 = valid_s2 && slot_s2 == SLOT_W'(i);
      slot_state_d[i] = slot_state_q[i];
      slot_class_d[i] = slot_class_q[i];
      slot_write[i] = 1'b0;
      unique case (slot_state_q[i])
        SLOT_FREE: begin
          if (slot_alloc[i]) begin
            slot_state_d[i] = SLOT_PIPE;
            slot_class_d[i] = slot_class(SLOT_PIPE);
          end
        end
        SLOT_PIPE: begin
          if (at_s2) begin
            slot_write[i] = 1'b1;
            if (miss_s2) begin
              slot_state_d[i] = SLOT_MISS;
              slot_class_d[i] = slot_class(SLOT_MISS);
            end else begin
              slot_state_d[i] = resp_load_pipe[slot_port_q[i]] ? SLOT_SEND : SLOT_RESP;
              slot_class_d[i] = resp_load_pipe[slot_port_q[i]] ? slot_class(SLOT_SEND) :
                  slot_class(SLOT_RESP);
            end
          end
        end
        SLOT_MISS: begin
          if (slot_to_walker[i]) begin
            slot_state_d[i] = SLOT_WALK;
            slot_class_d[i] = slot_class(SLOT_WALK);
          end
        end
        SLOT_WALK: begin
          if (slot_answered[i]) begin
            slot_write[i]   = 1'b1;
            slot_state_d[i] = SLOT_RESP;
            slot_class_d[i] = slot_class(SLOT_RESP);
          end
        end
        SLOT_RESP: begin
          if (resp_send[slot_port_q[i]][i]) begin
            slot_state_d[i] = SLOT_SEND;
            slot_class_d[i] = slot_class(SLOT_SEND);
          end
        end
        SLOT_SEND: begin
          if (resp_release[slot_port_q[i]][i]) begin
            slot_state_d[i] = SLOT_FREE;
            slot_class_d[i] = slot_class(SLOT_FREE);
          end
        end
        default: begin
          slot_state_d[i] = SLOT_FREE;
          slot_class_d[i] = slot_class(SLOT_FREE);
        end
      endcase

      // Each walking slot checks the answer against its own request
      slot_walk_result[i] = check_result(
        slot_miss_q[i].xlate,
        walk_answer_q.fault_early,
        walk_answer_q.fault_late,
        walk_answer_q.perm_s1,
        walk_answer_q.perm_g,
        permission_request(
          slot_miss_q[i].check)
      );
      if (slot_state_q[i] != SLOT_WALK) begin
        slot_payload_d[i] = payload_s2;
      end else if (slot_walk_result[i] == RESULT_GUEST_PAGE_FAULT) begin
        slot_payload_d[i] = slot_payload_t'(walk_answer_gpa);
        slot_payload_d[i][SLOT_PAYLOAD_W-1-:$bits(result_e)] = slot_walk_result[i];
      end else begin
        slot_payload_d[i] = slot_payload_t'(walk_answer_ok);
        slot_payload_d[i][SLOT_PAYLOAD_W-1-:$bits(result_e)] = slot_walk_result[i];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_state_q <= {NUM_SLOTS{SLOT_FREE}};
      slot_class_q <= {NUM_SLOTS{slot_class(SLOT_FREE)}};
    end else begin
      slot_state_q <= slot_state_d;
      slot_class_q <= slot_class_d;
    end
  end

  // Age, one flop per pair of slots: a new slot is younger than every busy
  // one. The order of a pair matters only while both are busy.
  for (genvar i = 0; i < NUM_SLOTS; i++) begin : g_age
    assign slot_older[i][i] = 1'b0;

    for (genvar j = i + 1; j < NUM_SLOTS; j++) begin : g_pair
      logic j_older_q;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          j_older_q <= 1'b0;
        end else if (slot_alloc[i]) begin
          j_older_q <= 1'b1;
        end else if (slot_alloc[j]) begin
          j_older_q <= 1'b0;
        end
      end

      assign slot_older[i][j] = j_older_q;
      assign slot_older[j][i] = !j_older_q;
    end
  end

  // Port and tag are read only while the slot is busy
  always_ff @(posedge clk) begin
    for (int i = 0; i < NUM_SLOTS; i++) begin
      if (slot_alloc[i]) begin
        slot_port_q[i] <= port_s0;
        slot_tag_q[i]  <= tag_s0;
      end
    end
  end

  for (genvar i = 0; i < NUM_SLOTS; i++) begin : g_slot
    logic payload_clk;
    slot_payload_t payload_q;

    cpt_clock_gate u_payload_gate (
        .clk      (clk),
        .enable   (slot_write[i]),
        .gated_clk(payload_clk)
    );

    always_ff @(posedge payload_clk) begin
      payload_q <= slot_payload_d[i];
    end

    assign slot_payload_q[i] = payload_q;
    assign slot_miss_q[i] = slot_miss_t'(payload_q[$bits(slot_miss_t)-1:0]);
  end

endmodule
