// AXI4 read slave over the testbench memory

module tb_axi_memory
  import tb_page_walker_pkg::*;
(
    input  logic        clk,
    input  logic        link_rst_n,
    input  logic        axi_arvalid,
    output logic        axi_arready,
    input  logic [ 1:0] axi_arid,
    input  logic [55:0] axi_araddr,
    input  logic [ 7:0] axi_arlen,
    output logic        axi_rvalid,
    input  logic        axi_rready,
    output logic [ 1:0] axi_rid,
    output logic [63:0] axi_rdata,
    output logic [ 1:0] axi_rresp,
    output logic        axi_rlast
);

  localparam int IDS = 4;

  // Knobs, set by the test
  int unsigned ar_ready_percent = 70;
  int unsigned r_gap_percent = 20;
  int unsigned latency_min = 2;
  int unsigned latency_max = 12;
  int unsigned next_latency = 0;  // nonzero: the next read gets exactly this
  bit hold_r = 0;  // no new beat starts while set
  bit decerr = 0;  // errors answer DECERR instead of SLVERR

  // Reads on the link
  bit pending[IDS];
  longint unsigned pending_addr[IDS];
  int unsigned pending_len[IDS];
  int unsigned pending_beat[IDS];
  longint unsigned pending_due[IDS];
  longint unsigned cycle = 0;
  int unsigned ar_count = 0;
  int unsigned protocol_errors = 0;

  longint unsigned ar_log[$];

  function automatic int unsigned count_reads_at(input longint unsigned addr);
    int unsigned n = 0;
    foreach (ar_log[i]) if (ar_log[i] == addr) n++;
    return n;
  endfunction

  always @(posedge clk or negedge link_rst_n) begin
    if (!link_rst_n) begin
      for (int id = 0; id < IDS; id++) pending[id] = 0;
      axi_arready <= 1'b0;
      axi_rvalid  <= 1'b0;
      axi_rid     <= '0;
      axi_rdata   <= '0;
      axi_rresp   <= '0;
      axi_rlast   <= 1'b0;
    end else begin
      automatic bit busy;
      cycle++;

      // Address channel
      if (axi_arvalid && axi_arready) begin
        automatic int unsigned latency;
        if (pending[axi_arid]) begin
          $error("tb_axi_memory: second read on ID %0d", axi_arid);
          protocol_errors++;
        end
        latency = (next_latency != 0) ? next_latency :
            latency_min + rand_below(latency_max - latency_min + 1);
        next_latency = 0;
        pending[axi_arid] = 1;
        pending_addr[axi_arid] = longint'(axi_araddr);
        pending_len[axi_arid] = 32'(axi_arlen);
        pending_beat[axi_arid] = 0;
        pending_due[axi_arid] = cycle + 64'(latency);
        ar_log.push_back(longint'(axi_araddr));
        ar_count++;
      end
      axi_arready <= chance(ar_ready_percent);

      // Data channel: a beat that was taken frees the bus, a waiting beat stays
      busy = axi_rvalid && !axi_rready;
      if (axi_rvalid && axi_rready) begin
        if (axi_rlast) pending[axi_rid] = 0;
        else pending_beat[axi_rid]++;
        axi_rvalid <= 1'b0;
      end
      if (!busy && !hold_r && !chance(r_gap_percent)) begin
        automatic int ready_ids[$];
        for (int id = 0; id < IDS; id++) begin
          if (pending[id] && pending_due[id] <= cycle) ready_ids.push_back(id);
        end
        if (ready_ids.size() != 0) begin
          automatic int id = ready_ids[rand_below(ready_ids.size())];
          automatic longint unsigned addr = pending_addr[id] + 8 * pending_beat[id];
          axi_rvalid <= 1'b1;
          axi_rid    <= 2'(id);
          axi_rdata  <= mem_read(addr);
          axi_rresp  <= mem_error(addr) ? (decerr ? 2'b11 : 2'b10) : 2'b00;
          axi_rlast  <= pending_beat[id] == pending_len[id];
        end
      end
    end
  end

endmodule
