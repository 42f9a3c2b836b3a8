// AXI4 read slave over the range-walker testbench memory

module tb_range_memory
  import tb_range_walker_pkg::*;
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
  int unsigned ar_ready_percent = 60;
  int unsigned r_gap_percent = 25;
  int unsigned latency_min = 1;
  int unsigned latency_max = 20;
  bit decerr = 0;

  bit pending[IDS];
  longint unsigned pending_addr[IDS];
  int unsigned pending_len[IDS];
  int unsigned pending_beat[IDS];
  longint unsigned pending_due[IDS];
  longint unsigned cycle = 0;
  int unsigned protocol_errors = 0;

  always @(posedge clk or negedge link_rst_n) begin
    if (!link_rst_n) begin
      for (int id = 0; id < IDS; id++) pending[id] = 0;
      link_pending = 0;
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
        if (pending[axi_arid]) begin
          $error("tb_range_memory: second read on ID %0d", axi_arid);
          protocol_errors++;
        end
        pending[axi_arid] = 1;
        pending_addr[axi_arid] = longint'(axi_araddr);
        pending_len[axi_arid] = 32'(axi_arlen);
        pending_beat[axi_arid] = 0;
        pending_due[axi_arid] = cycle +
            64'(latency_min + rand_below(latency_max - latency_min + 1));
        if (axi_arlen == 8'd7) burst_log.push_back(longint'(axi_araddr));
      end
      axi_arready <= chance(ar_ready_percent);

      // Data channel
      busy = axi_rvalid && !axi_rready;
      if (axi_rvalid && axi_rready) begin
        if (axi_rlast) pending[axi_rid] = 0;
        else pending_beat[axi_rid]++;
        axi_rvalid <= 1'b0;
      end
      if (!busy && !chance(r_gap_percent)) begin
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
      link_pending = 0;
      for (int id = 0; id < IDS; id++) if (pending[id]) link_pending++;
    end
  end

endmodule
