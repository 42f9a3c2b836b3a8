// Downstream AXI4 write slave: latency, reordering across IDs, errors, lost
// responses, backpressure and power-fail snapshots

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
  bit              fixed_latency;
  resp_e           address_resp[longint unsigned];
  bit              address_lost[longint unsigned];

  // Writes issued and not answered, in issue order
  mem_write_t      outstanding[$];
  int              early_beats;
  int              issued;
  bit              b_held;
  int              b_index;

  // Statistics
  int unsigned     writes;
  int unsigned     error_bs;
  int unsigned     reordered;
  int unsigned     lost_count;
  int unsigned     snapshots;
  int unsigned     longest_latency;
  longint unsigned b_cycle[$];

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
      if (mem_bvalid && mem_bready) begin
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

      mem_awready <= chance(aw_ready_percent);
      mem_wready <= chance(w_ready_percent);
      if (!b_held) begin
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
      mem_bvalid <= b_held;
      if (b_held) begin
        mem_b.id <= outstanding[b_index].id;
        mem_b.resp <= outstanding[b_index].resp;
      end
    end
  end

endmodule
