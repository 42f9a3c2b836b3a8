// One L1 port: request driver, response monitor and scoreboard

module tb_l1_port
  import cpt_pkg::*;
  import tb_pkg::*;
#(
  parameter string NAME = "itlb"
) (
  input  logic            clk,
  input  logic            core_run,
  input  logic            core_steady,
  input  longint unsigned cycle,
  input  context_t        context_prev,
  output logic            req_valid,
  input  logic            req_ready,
  output l1_req_t         req,
  input  logic            resp_valid,
  output logic            resp_ready,
  input  l1_resp_t        resp
);

  localparam int NUM_TAGS = 1 << TAG_W;

  // Knobs, set by the test
  int unsigned     valid_percent;
  int unsigned     ready_percent;
  int unsigned     ready_stall_max;
  bit              ready_hold;
  longint unsigned response_bound;
  bit              log_accepts;

  // Requests waiting to be presented
  tb_item_t        pending[$];
  bit              presenting;
  int              presenting_label;
  bit              flush_presented;

  // Outstanding requests by tag
  bit              busy[NUM_TAGS];
  bit              overdue[NUM_TAGS];
  l1_req_t         sent[NUM_TAGS];
  l1_resp_t        expected[NUM_TAGS];
  int              walk_reads[NUM_TAGS];
  int              label[NUM_TAGS];
  longint unsigned accept_cycle[NUM_TAGS];
  bit              seen_valid[NUM_TAGS];
  longint unsigned valid_cycle[NUM_TAGS];
  context_t        accept_context[NUM_TAGS];
  longint unsigned applied_at_accept[NUM_TAGS];

  // Statistics
  int unsigned     accepted;
  int unsigned     checked;
  int unsigned     dropped;
  longint unsigned model_reads;
  int unsigned     result_count[4];
  int unsigned     size_count[3];
  int unsigned     label_count[NUM_LABELS];
  int              label_latency_min[NUM_LABELS];
  int              label_latency_max[NUM_LABELS];
  longint unsigned last_accept_cycle;
  longint unsigned label_accept_cycle[NUM_LABELS];
  l1_resp_t        last_resp;
  int              last_latency;
  longint unsigned accept_log[$];

  // Response stability
  bit              stalled_prev;
  l1_resp_t        resp_prev;
  int unsigned     ready_stall;

  initial begin
    valid_percent = 100;
    ready_percent = 100;
    ready_stall_max = 4;
    ready_hold = 0;
    response_bound = 4000;
    log_accepts = 0;
    presenting = 0;
    presenting_label = 0;
    flush_presented = 0;
    accepted = 0;
    checked = 0;
    dropped = 0;
    model_reads = 0;
    for (int r = 0; r < 4; r++) result_count[r] = 0;
    for (int z = 0; z < 3; z++) size_count[z] = 0;
    last_accept_cycle = 0;
    for (int l = 0; l < NUM_LABELS; l++) label_accept_cycle[l] = 0;
    last_latency = -1;
    last_resp = '0;
    stalled_prev = 0;
    resp_prev = '0;
    ready_stall = 0;
    for (int t = 0; t < NUM_TAGS; t++) begin
      busy[t] = 0;
      overdue[t] = 0;
      seen_valid[t] = 0;
      sent[t] = '0;
      expected[t] = '0;
      walk_reads[t] = 0;
      label[t] = 0;
      accept_cycle[t] = 0;
      valid_cycle[t] = 0;
      accept_context[t] = '0;
      applied_at_accept[t] = 0;
    end
    clear_stats();
    req_valid = 0;
    req = '0;
    resp_ready = 0;
  end

  function automatic void push(input l1_req_t request, input int item_label = LABEL_NONE);
    tb_item_t item;
    item.req = request;
    item.label = item_label;
    pending.push_back(item);
  endfunction

  // The L1 drops what it has not yet sent. A request already presented stays valid until it
  // is taken or the reset reaches the block, which still runs for two cycles after rst_n falls.
  function automatic void flush();
    pending.delete();
    flush_presented = presenting;
  endfunction

  function automatic int outstanding();
    int count = 0;
    for (int t = 0; t < NUM_TAGS; t++) count += int'(busy[t]);
    return count;
  endfunction

  function automatic bit idle();
    return pending.size() == 0 && !presenting && outstanding() == 0;
  endfunction

  function automatic void clear_stats();
    for (int l = 0; l < NUM_LABELS; l++) begin
      label_count[l] = 0;
      label_latency_min[l] = 1 << 30;
      label_latency_max[l] = -1;
    end
    accept_log.delete();
  endfunction

  function automatic void check_response(input int tag);
    int latency;
    latency = int'(valid_cycle[tag] - accept_cycle[tag]);
    if (!response_allowed(accept_context[tag], sent[tag], resp, expected[tag], accept_cycle[tag])) begin
      fail($sformatf("%s response mismatch for %s accepted in cycle %0d\n  expected %s\n  seen     %s",
                     NAME, req_text(sent[tag]), accept_cycle[tag], resp_text(expected[tag]),
                     resp_text(resp)));
    end
    checked++;
    result_count[expected[tag].result]++;
    if (expected[tag].result == RESULT_OK && expected[tag].size <= SIZE_1G) begin
      size_count[expected[tag].size]++;
    end
    last_resp = resp;
    last_latency = latency;
    label_count[label[tag]]++;
    if (latency < label_latency_min[label[tag]]) label_latency_min[label[tag]] = latency;
    if (latency > label_latency_max[label[tag]]) label_latency_max[label[tag]] = latency;
    busy[tag] = 0;
    overdue[tag] = 0;
  endfunction

  always @(posedge clk) begin
    int tag;
    int free_tags[$];
    longint unsigned junk;

    free_tags.delete();
    if (!core_run) begin
      // Reset loses every accepted request
      for (int t = 0; t < NUM_TAGS; t++) begin
        if (busy[t]) dropped++;
        busy[t] = 0;
        overdue[t] = 0;
      end
      stalled_prev = 0;
      if (flush_presented) presenting = 0;
      flush_presented = 0;
    end else begin

      // Request handshake
      if ($isunknown(req_ready)) fail($sformatf("%s req_ready unknown", NAME));
      if (req_valid && req_ready === 1'b1) begin
        tag = int'(req.tag);
        if (busy[tag]) fail($sformatf("%s tag %0d reused while outstanding", NAME, tag));
        busy[tag] = 1;
        overdue[tag] = 0;
        sent[tag] = req;
        expected[tag] = model_expect(context_prev, req, walk_reads[tag]);
        accept_context[tag] = context_prev;
        range_errors_possible |= range_error_of(context_prev, req);
        applied_at_accept[tag] = commands_applied;
        model_reads += walk_reads[tag];
        label[tag] = presenting_label;
        accept_cycle[tag] = cycle;
        seen_valid[tag] = 0;
        accepted++;
        last_accept_cycle = cycle;
        label_accept_cycle[presenting_label] = cycle;
        if (log_accepts) accept_log.push_back(cycle);
        presenting = 0;
        flush_presented = 0;
      end

      // Response
      if ($isunknown(resp_valid)) fail($sformatf("%s resp_valid unknown", NAME));
      if (stalled_prev && core_steady && (resp_valid !== 1'b1 || resp !== resp_prev)) begin
        fail($sformatf("%s response changed while stalled: was %s", NAME, resp_text(resp_prev)));
      end
      if (resp_valid === 1'b1) begin
        tag = int'(resp.tag);
        if ($isunknown(resp)) begin
          fail($sformatf("%s response payload unknown: %s", NAME, resp_text(resp)));
        end else if (!busy[tag]) begin
          fail($sformatf("%s response without an outstanding request: %s", NAME,
                         resp_text(resp)));
        end else begin
          if (!seen_valid[tag]) begin
            seen_valid[tag] = 1;
            valid_cycle[tag] = cycle;
          end
          if (resp_ready) check_response(tag);
        end
      end
      stalled_prev = resp_valid === 1'b1 && !resp_ready;
      resp_prev = resp;

      // Response bound
      for (int t = 0; t < NUM_TAGS; t++) begin
        longint unsigned bound;
        bound = response_bound + (commands_issued - applied_at_accept[t]) * command_allowance;
        if (busy[t] && !overdue[t] && cycle - accept_cycle[t] > bound) begin
          overdue[t] = 1;
          fail($sformatf("%s no response within %0d cycles for %s accepted in cycle %0d", NAME,
                         bound, req_text(sent[t]), accept_cycle[t]));
        end
      end
    end

    // Next request, never depending on ready
    if (!presenting && core_run && pending.size() > 0 && chance(valid_percent)) begin
      for (int t = 0; t < NUM_TAGS; t++) if (!busy[t]) free_tags.push_back(t);
      if (free_tags.size() > 0) begin
        tb_item_t item;
        item = pending.pop_front();
        item.req.tag = TAG_W'(free_tags[rand_range(0, free_tags.size() - 1)]);
        presenting = 1;
        presenting_label = item.label;
        req <= item.req;
      end
    end
    if (!presenting) begin
      junk = rng_next();
      req <= junk[$bits(l1_req_t)-1:0];
    end
    req_valid <= presenting;

    // Response backpressure with a bounded stall, unless the test holds ready low
    if (ready_hold) begin
      resp_ready <= 0;
    end else if (chance(ready_percent) || ready_stall >= ready_stall_max) begin
      resp_ready <= 1;
      ready_stall = 0;
    end else begin
      resp_ready <= 0;
      ready_stall++;
    end
  end

endmodule
