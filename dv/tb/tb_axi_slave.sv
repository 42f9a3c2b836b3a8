// AXI4 read slave over the model memory, with master-side protocol checks

module tb_axi_slave
  import cpt_pkg::*;
  import tb_pkg::*;
(
  input  logic                  clk,
  input  logic                  axi_rst_n,
  input  logic                  core_run,
  input  longint unsigned       cycle,
  input  logic                  arvalid,
  output logic                  arready,
  input  logic [AXI_ID_W-1:0]   arid,
  input  logic [AXI_ADDR_W-1:0] araddr,
  input  logic [AXI_LEN_W-1:0]  arlen,
  input  logic [2:0]            arsize,
  input  logic [1:0]            arburst,
  input  logic [2:0]            arprot,
  input  logic [3:0]            arcache,
  output logic                  rvalid,
  input  logic                  rready,
  output logic [AXI_ID_W-1:0]   rid,
  output logic [AXI_DATA_W-1:0] rdata,
  output logic [1:0]            rresp,
  output logic                  rlast
);

  localparam int AR_W = AXI_ID_W + AXI_ADDR_W + AXI_LEN_W + 3 + 2 + 3 + 4;

  // Knobs, set by the test
  int unsigned     ar_ready_percent;
  int unsigned     ar_stall_max;
  int unsigned     latency_min;
  int unsigned     latency_max;
  int unsigned     r_percent;
  int unsigned     r_gap_max;
  bit              data_at_ar;

  // Reads owed, at most one per ID
  bit              owed[NUM_AXI_IDS];
  longint unsigned owed_address[NUM_AXI_IDS];
  int              owed_beats[NUM_AXI_IDS];
  int              owed_beat[NUM_AXI_IDS];
  bit              owed_failed[NUM_AXI_IDS];
  longint unsigned owed_due[NUM_AXI_IDS];
  longint unsigned owed_order[NUM_AXI_IDS];
  longint unsigned ar_count;
  longint unsigned owed_data[NUM_AXI_IDS];

  // Statistics
  int unsigned     reads;
  int unsigned     bursts;
  int unsigned     beats;
  int unsigned     error_beats;
  int unsigned     reordered_beats;
  int unsigned     ar_stalls;
  int unsigned     reads_at[longint unsigned];
  int unsigned     ar_by_id[NUM_AXI_IDS];
  int unsigned     done_by_id[NUM_AXI_IDS];

  bit              ar_waiting;
  logic [AR_W-1:0] ar_held;
  int unsigned     ar_stall;
  int unsigned     r_gap;

  initial begin
    ar_ready_percent = 100;
    ar_stall_max = 3;
    latency_min = 1;
    latency_max = 8;
    r_percent = 100;
    r_gap_max = 3;
    data_at_ar = 0;
    for (int id = 0; id < NUM_AXI_IDS; id++) begin
      owed[id] = 0;
      owed_address[id] = 0;
      owed_beats[id] = 0;
      owed_beat[id] = 0;
      owed_failed[id] = 0;
      owed_due[id] = 0;
      owed_order[id] = 0;
      ar_by_id[id] = 0;
      done_by_id[id] = 0;
    end
    ar_count = 0;
    reads = 0;
    bursts = 0;
    beats = 0;
    error_beats = 0;
    reordered_beats = 0;
    ar_stalls = 0;
    ar_waiting = 0;
    ar_held = '0;
    ar_stall = 0;
    r_gap = 0;
    arready = 0;
    rvalid = 0;
    rid = '0;
    rdata = '0;
    rresp = '0;
    rlast = 0;
  end

  function automatic int unsigned owed_count();
    int unsigned count = 0;
    for (int id = 0; id < NUM_AXI_IDS; id++) count += int'(owed[id]);
    return count;
  endfunction

  function automatic int unsigned reads_of(input longint unsigned address);
    return reads_at.exists(address) ? reads_at[address] : 0;
  endfunction

  function automatic void clear_stats();
    reads_at.delete();
  endfunction

  // Worst case of one read: AR wait, latency, and the beats of the other IDs ahead of it
  function automatic int unsigned read_bound();
    return ar_stall_max + 1 + latency_max + NUM_AXI_IDS * (r_gap_max + 2);
  endfunction

  function automatic void check_ar();
    if (arlen == 0) begin
      if (araddr[2:0] != 0) fail($sformatf("AXI PTE read not 8-byte aligned: %h", araddr));
    end else if (arlen == 7) begin
      if (araddr[5:0] != 0) fail($sformatf("AXI node read not 64-byte aligned: %h", araddr));
    end else begin
      fail($sformatf("AXI ARLEN %0d", arlen));
    end
    if (arsize != 3'd3) fail($sformatf("AXI ARSIZE %0d", arsize));
    if (arburst != 2'b01) fail($sformatf("AXI ARBURST %0d", arburst));
    if (arprot != 3'b001) fail($sformatf("AXI ARPROT %b", arprot));
    if (arcache != 4'b1111) fail($sformatf("AXI ARCACHE %b", arcache));
    if ($isunknown({arid, araddr, arlen})) fail("AXI AR payload unknown");
  endfunction

  always @(posedge clk) begin
    int candidates[$];
    int id;
    longint unsigned address;
    longint unsigned junk;

    candidates.delete();
    if (!axi_rst_n) begin
      for (int i = 0; i < NUM_AXI_IDS; i++) owed[i] = 0;
      ar_waiting = 0;
      arready <= 0;
      rvalid <= 0;
    end else begin

      // R beat accepted
      if (rvalid && rready === 1'b1) begin
        id = int'(rid);
        owed_beat[id]++;
        beats++;
        if (rresp[1]) owed_failed[id] = 1;
        if (owed_beat[id] == owed_beats[id]) begin
          owed[id] = 0;
          done_by_id[id]++;

          // A whole node without an error beat can fill a range entry from now on
          if (owed_beats[id] == 8 && !owed_failed[id]) node_serves[owed_address[id]].push_back(cycle);
        end
      end

      // AR held while stalled, through a reset of rst_n alone too
      if (ar_waiting &&
          (arvalid !== 1'b1 || {arid, araddr, arlen, arsize, arburst, arprot, arcache} !== ar_held)) begin
        fail("AXI AR changed or withdrawn before arready");
      end
      if ($isunknown(arvalid) && core_run) fail("AXI arvalid unknown");

      // AR accepted
      if (arvalid === 1'b1 && arready) begin
        check_ar();
        id = int'(arid);
        if (owed[id]) begin
          fail($sformatf("AXI read on ID %0d at %h while ID still owes a read of %h", id, araddr,
                         owed_address[id]));
        end
        owed[id] = 1;
        ar_by_id[id]++;
        owed_address[id] = longint'(araddr);
        owed_beats[id] = int'(arlen) + 1;
        owed_beat[id] = 0;
        owed_failed[id] = 0;
        owed_due[id] = cycle + rand_range(latency_min, latency_max);
        owed_order[id] = ar_count++;
        // Page walks read one PTE at a time; range-table nodes come as bursts
        if (arlen == 0) reads++;
        else bursts++;
        address = longint'(araddr);
        reads_at[address] = reads_of(address) + 1;
        // A single read may take its data when its address is accepted
        owed_data[id] = cpt_model_mem_read(address);
      end
      ar_waiting = arvalid === 1'b1 && !arready;
      if (ar_waiting) ar_stalls++;
      ar_held = {arid, araddr, arlen, arsize, arburst, arprot, arcache};

      // Next R beat; beats of different IDs interleave
      if (!(rvalid && rready !== 1'b1)) begin
        for (int i = 0; i < NUM_AXI_IDS; i++) begin
          if (owed[i] && owed_due[i] <= cycle) candidates.push_back(i);
        end
        if (candidates.size() > 0 && (chance(r_percent) || r_gap >= r_gap_max)) begin
          id = candidates[rand_range(0, candidates.size() - 1)];
          for (int i = 0; i < NUM_AXI_IDS; i++) begin
            if (owed[i] && owed_order[i] < owed_order[id] && owed_beat[id] == 0) begin
              reordered_beats++;
              break;
            end
          end
          address = owed_address[id] + 8 * owed_beat[id];
          rvalid <= 1;
          rid <= AXI_ID_W'(id);
          rdata <= (data_at_ar && owed_beats[id] == 1) ? owed_data[id] : cpt_model_mem_read(address);
          rresp <= 2'(cpt_model_mem_error(address));
          rlast <= owed_beat[id] == owed_beats[id] - 1;
          if (cpt_model_mem_error(address) != 0) error_beats++;
          r_gap = 0;
        end else begin
          junk = rng_next();
          rvalid <= 0;
          rid <= junk[AXI_ID_W-1:0];
          rdata <= rng_next();
          rresp <= junk[3:2];
          rlast <= junk[4];
          if (candidates.size() > 0) r_gap++;
        end
      end

      // AR backpressure with a bounded stall
      if (chance(ar_ready_percent) || ar_stall >= ar_stall_max) begin
        arready <= 1;
        ar_stall = 0;
      end else begin
        arready <= 0;
        ar_stall++;
      end
    end
  end

endmodule
