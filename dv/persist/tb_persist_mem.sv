// Downstream AXI4 write slave: latency, reordering across IDs, errors, lost
// responses, unexpected responses, backpressure and power-fail snapshots

module tb_persist_mem
  import cpt_persist_pkg::*;
  import tb_persist_pkg::*;
(
  input  logic            clk,
  input  logic            active,
  input  longint unsigned cycle,
  input  logic            mem_awvalid,
  output logic            mem_awready,
  input  paxi_aw_t        mem_aw,
  input  logic            mem_wvalid,
  output logic            mem_wready,
  input  paxi_w_t         mem_w,
  output logic            mem_bvalid,
  input  logic            mem_bready,
  output paxi_b_t         mem_b
);

  typedef struct {
    int              number;
    logic [3:0]      id;
    longint unsigned addr;
    int              beats;
    int              beats_got;
    longint unsigned aw_cycle;
    longint unsigned due;
    resp_e           resp;
    bit              lost;
  } mem_write_t;

  // A B sent on purpose, at or after at_cycle (see stray_mode_e)
  typedef struct {
    logic [3:0]      id;
    logic [1:0]      resp;
    stray_mode_e     mode;
    longint unsigned at_cycle;
  } mem_stray_t;

  // Knobs, set by the test
  int unsigned     aw_ready_percent;
  int unsigned     w_ready_percent;
  int unsigned     latency_min;
  int unsigned     latency_max;
  int unsigned     long_percent;
  int unsigned     long_max;
  int unsigned     error_percent;
  int unsigned     lose_percent;
  int unsigned     snapshot_percent;
  int unsigned     unexpected_percent;
  bit              fixed_latency;
  resp_e           address_resp[longint unsigned];
  bit              address_lost[longint unsigned];

  // Writes issued and not answered, in issue order
  mem_write_t      outstanding[$];
  int              early_beats;
  int              issued;
  bit              b_held;
  int              b_index;
  mem_stray_t      stray_queue[$];
  bit              b_unexpected;
  logic [3:0]      b_unexpected_id;
  logic [1:0]      b_unexpected_resp;

  // Statistics
  int unsigned     writes;
  int unsigned     error_bs;
  int unsigned     reordered;
  int unsigned     lost_count;
  int unsigned     snapshots;
  int unsigned     longest_latency;
  longint unsigned b_cycle[$];
  int unsigned     unexpected_sent;
  longint unsigned unexpected_cycle[$];

  function automatic void configure_default();
    aw_ready_percent = 80;
    w_ready_percent = 80;
    latency_min = 1;
    latency_max = 40;
    long_percent = 3;
    long_max = 400;
    error_percent = 0;
    lose_percent = 0;
    snapshot_percent = 2;
    unexpected_percent = 0;
    fixed_latency = 0;
    address_resp.delete();
    address_lost.delete();
  endfunction

  function automatic void flush();
    writes = 0;
    error_bs = 0;
    reordered = 0;
    lost_count = 0;
    snapshots = 0;
    longest_latency = 0;
    outstanding.delete();
    early_beats = 0;
    issued = 0;
    b_held = 0;
    b_index = -1;
    b_cycle.delete();
    stray_queue.delete();
    b_unexpected = 0;
    unexpected_sent = 0;
    unexpected_cycle.delete();
  endfunction

  // Lost responses are sent late when the test asks
  function automatic void release_lost();
    address_lost.delete();
    foreach (outstanding[i]) begin
      if (outstanding[i].lost) begin
        outstanding[i].lost = 0;
        outstanding[i].due = cycle + 1;
      end
    end
  endfunction

  function automatic int lost_pending();
    int count = 0;
    foreach (outstanding[i]) count += outstanding[i].lost;
    return count;
  endfunction

  function automatic int pending();
    return outstanding.size();
  endfunction

  task automatic send_stray(input logic [3:0] id, input logic [1:0] resp,
                            input stray_mode_e mode = STRAY_SAFE,
                            input longint unsigned at_cycle = 0);
    mem_stray_t request;
    request.id = id;
    request.resp = resp;
    request.mode = mode;
    request.at_cycle = at_cycle;
    stray_queue.push_back(request);
  endtask

  function automatic int strays_pending();
    return stray_queue.size() + int'(b_unexpected);
  endfunction

  function automatic bit id_outstanding(input logic [3:0] id);
    foreach (outstanding[i]) if (outstanding[i].id == id) return 1;
    return 0;
  endfunction

  // No write of the ID here and no AW of the ID presented now, and unless
  // the test says otherwise none that the block may issue soon
  function automatic bit stray_safe(input logic [3:0] id, input bit any_slot = 0);
    return !id_outstanding(id) && (any_slot || cptp_model_b_unexpected_safe(int'(id)) != 0) &&
           !(mem_awvalid && mem_aw.id == id);
  endfunction

  function automatic void release_address(input longint unsigned addr);
    address_lost.delete(addr);
    foreach (outstanding[i]) begin
      if (outstanding[i].lost && outstanding[i].addr == addr) begin
        outstanding[i].lost = 0;
        outstanding[i].due = cycle + 1;
      end
    end
  endfunction

  function automatic int oldest_complete(input logic [3:0] id);
    foreach (outstanding[i]) begin
      if (outstanding[i].id == id) begin
        return outstanding[i].beats_got == outstanding[i].beats ? i : -2;
      end
    end
    return -1;
  endfunction

  function automatic void take_beat(int index);
    outstanding[index].beats_got++;
    if (outstanding[index].beats_got == outstanding[index].beats) begin
      longint unsigned latency;
      if (fixed_latency) latency = latency_min;
      else if (chance(long_percent)) latency = rand_range(latency_max, long_max);
      else latency = rand_range(latency_min, latency_max);
      // Counted from the AW handshake, and never before the cycle after the last beat
      outstanding[index].due = outstanding[index].aw_cycle + latency;
      if (outstanding[index].due <= cycle) outstanding[index].due = cycle + 1;
    end
  endfunction

  // Handshakes of the cycle that ends at this edge
  always @(posedge clk) begin
    if (active) begin
      if (mem_awvalid && mem_awready) begin
        mem_write_t record;
        record.number = issued++;
        record.id = mem_aw.id;
        record.addr = mem_aw.addr;
        record.beats = int'(mem_aw.len) + 1;
        record.beats_got = 0;
        record.aw_cycle = cycle;
        record.due = '1;
        record.lost = 0;
        if (address_resp.exists(mem_aw.addr)) record.resp = address_resp[mem_aw.addr];
        else if (chance(error_percent)) record.resp = chance(50) ? RESP_SLVERR : RESP_DECERR;
        else record.resp = RESP_OKAY;
        if (address_lost.exists(mem_aw.addr) || chance(lose_percent)) begin
          record.lost = 1;
          lost_count++;
        end
        outstanding.push_back(record);
        writes++;
        while (early_beats > 0 && outstanding[$].beats_got < outstanding[$].beats) begin
          early_beats--;
          take_beat(outstanding.size() - 1);
        end
      end
      if (mem_wvalid && mem_wready) begin
        int index;
        index = -1;
        foreach (outstanding[i]) begin
          if (index < 0 && outstanding[i].beats_got < outstanding[i].beats) index = i;
        end
        if (index < 0) early_beats++;
        else take_beat(index);
      end
      if (mem_bvalid && mem_bready && b_unexpected) begin
        unexpected_sent++;
        unexpected_cycle.push_back(cycle);
        b_unexpected = 0;
      end else if (mem_bvalid && mem_bready) begin
        longint unsigned latency;
        latency = cycle - outstanding[b_index].aw_cycle;
        if (latency > longest_latency) longest_latency = int'(latency);
        if (outstanding[b_index].resp != RESP_OKAY) error_bs++;
        for (int i = 0; i < b_index; i++) begin
          if (outstanding[i].id != outstanding[b_index].id) begin
            reordered++;
            break;
          end
        end
        b_cycle.push_back(cycle);
        outstanding.delete(b_index);
        b_held = 0;
        b_index = -1;
      end
    end
  end

  // Drive for the next cycle
  bit aw_ready_draw;

  always @(negedge clk) begin
    if (!active) begin
      mem_awready <= 1'b0;
      mem_wready <= 1'b0;
      mem_bvalid <= 1'b0;
      mem_b <= '0;
    end else begin
      // Power-fail snapshot, taken after the model has seen this edge: every
      // issued write without its B is not durable
      if (chance(snapshot_percent)) begin
        cptp_model_snapshot_begin();
        foreach (outstanding[i]) cptp_model_snapshot_pending(outstanding[i].number);
        if (cptp_model_snapshot_check() != 0) begin
          string text;
          text = cptp_model_message();
          while (text != "") begin
            fail(text);
            text = cptp_model_message();
          end
        end
        snapshots++;
      end

      // Drawn in this order whatever else happens, so that a seed keeps its stimulus
      aw_ready_draw = chance(aw_ready_percent);
      mem_wready <= chance(w_ready_percent);

      // Directed strays first, then random ones
      if (!b_held && !b_unexpected && stray_queue.size() != 0 && cycle >= stray_queue[0].at_cycle) begin
        int index;
        index = stray_queue[0].mode == STRAY_TO_OLDEST ? oldest_complete(stray_queue[0].id) : -1;
        if (index >= 0) begin
          outstanding[index].resp = resp_e'(stray_queue[0].resp);
          outstanding[index].lost = 0;
          b_index = index;
          b_held = 1;
          void'(stray_queue.pop_front());
        end else if (index == -1 && stray_safe(stray_queue[0].id, stray_queue[0].mode == STRAY_NOW)) begin
          b_unexpected = 1;
          b_unexpected_id = stray_queue[0].id;
          b_unexpected_resp = stray_queue[0].resp;
          void'(stray_queue.pop_front());
        end
      end
      if (!b_held && !b_unexpected && unexpected_percent != 0 && chance(unexpected_percent)) begin
        logic [3:0] choices[$];
        choices.delete();
        for (int id = 0; id < 16; id++) if (stray_safe(4'(id))) choices.push_back(4'(id));
        if (choices.size() != 0) begin
          b_unexpected = 1;
          b_unexpected_id = choices[rand_range(0, choices.size() - 1)];
          b_unexpected_resp = 2'(rand_range(0, 3));
        end
      end

      // The ID of a stray B takes no AW until the B is taken
      mem_awready <= aw_ready_draw &&
                     !(b_unexpected && mem_awvalid && mem_aw.id == b_unexpected_id);
      if (!b_held && !b_unexpected) begin
        int candidates[$];
        candidates.delete();
        foreach (outstanding[i]) begin
          bit older_same_id;
          older_same_id = 0;
          for (int j = 0; j < i; j++) begin
            if (outstanding[j].id == outstanding[i].id) older_same_id = 1;
          end
          if (!older_same_id && !outstanding[i].lost &&
              outstanding[i].beats_got == outstanding[i].beats && outstanding[i].due <= cycle) begin
            candidates.push_back(i);
          end
        end
        if (candidates.size() != 0) begin
          b_index = fixed_latency ? candidates[0] :
                                    candidates[rand_range(0, candidates.size() - 1)];
          b_held = 1;
        end
      end
      mem_bvalid <= b_held || b_unexpected;
      if (b_unexpected) begin
        mem_b.id <= b_unexpected_id;
        mem_b.resp <= resp_e'(b_unexpected_resp);
      end else if (b_held) begin
        mem_b.id <= outstanding[b_index].id;
        mem_b.resp <= outstanding[b_index].resp;
      end
    end
  end

endmodule
