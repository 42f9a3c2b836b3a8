// Assertions for cpt_persist_top

module cpt_persist_top_checker
  import cpt_persist_pkg::*;
(
    input logic                         clk,
    input logic                         core_rst_n,
    input logic                         l2_awvalid,
    // Only the IDs of the AXI payloads are checked here
    /* verilator lint_off UNUSEDSIGNAL */
    input paxi_aw_t                     l2_aw,
    input logic                         l2_bready,
    input paxi_b_t                      l2_b,
    input logic                         mem_awready,
    input paxi_aw_t                     mem_aw,
    input logic                         mem_bvalid,
    input paxi_b_t                      mem_b,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                         egress_regs_unexpected_b,
    input logic     [    PAXI_ID_W-1:0] egress_regs_unexpected_b_id,
    input logic                         l2_awready,
    input logic                         l2_wready,
    input logic                         l2_bvalid,
    input logic                         mem_awvalid,
    input logic                         mem_wvalid,
    input logic                         mem_wready,
    input logic                         mem_bready,
    input logic                         barrier_ready,
    input logic                         barrier_resp_valid,
    input logic                         pready,
    input logic                         irq,
    input logic                         ingress_slots_alloc_valid,
    input logic     [      PSLOT_W-1:0] ingress_slots_alloc_slot,
    input logic                         ingress_buffer_write_valid,
    input logic     [BUFFER_ADDR_W-1:0] ingress_buffer_write_addr,
    input logic                         egress_buffer_read_valid,
    input logic     [BUFFER_ADDR_W-1:0] egress_buffer_read_addr
);

  logic up_q;
  logic [BUFFER_DEPTH-1:0] written_q;
  logic [BUFFER_DEPTH-1:0] read_q;
  logic [BUFFER_DEPTH-1:0] alloc_clear;
  logic last_read_valid_q;
  logic [BUFFER_ADDR_W-1:0] last_read_addr_q;
  logic read_again;

  // Writes owed a B, per ID, upstream (accepted) and downstream (forwarded)
  localparam int unsigned OWED_W = 7;
  logic [OWED_W-1:0] up_owed_q[NUM_PAXI_IDS];
  logic [OWED_W-1:0] down_owed_q[NUM_PAXI_IDS];
  logic [OWED_W-1:0] up_total_q;
  logic l2_aw_fire;
  logic l2_b_fire;
  logic mem_aw_fire;
  logic mem_b_fire;
  logic mem_b_unowed;

  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      up_q <= 1'b0;
    end else begin
      up_q <= 1'b1;
    end
  end

  // Beat positions of a slot start empty at its allocation
  always_comb begin
    alloc_clear = '0;
    if (ingress_slots_alloc_valid) begin
      for (int b = 0; b < BEATS_PER_LINE; b++) begin
        alloc_clear[{ingress_slots_alloc_slot, BEAT_W'(b)}] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      written_q <= '0;
      read_q <= '0;
    end else begin
      written_q <= written_q & ~alloc_clear;
      read_q <= read_q & ~alloc_clear;
      if (ingress_buffer_write_valid) begin
        written_q[ingress_buffer_write_addr] <= 1'b1;
      end
      if (egress_buffer_read_valid) begin
        read_q[egress_buffer_read_addr] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      last_read_valid_q <= 1'b0;
      last_read_addr_q  <= '0;
    end else begin
      last_read_valid_q <= egress_buffer_read_valid;
      if (egress_buffer_read_valid) begin
        last_read_addr_q <= egress_buffer_read_addr;
      end
    end
  end

  // The W beat on the port was read in the previous cycle and is read again
  // while it waits for WREADY
  assign read_again = last_read_valid_q && last_read_addr_q == egress_buffer_read_addr
      && mem_wvalid && !mem_wready;

  // Buffer: one write per beat position, read only after it, and once but
  // for a stalled beat's repeat
  a_buffer_write_once :
  assert property (@(posedge clk) disable iff (!up_q || !core_rst_n)
    ingress_buffer_write_valid |-> !written_q[ingress_buffer_write_addr]);

  a_buffer_read_written :
  assert property (@(posedge clk) disable iff (!up_q || !core_rst_n)
    egress_buffer_read_valid |->
      written_q[egress_buffer_read_addr] && (!read_q[egress_buffer_read_addr] || read_again));

  a_buffer_no_collision :
  assert property (@(posedge clk) disable iff (!up_q || !core_rst_n)
    ingress_buffer_write_valid && egress_buffer_read_valid |->
      ingress_buffer_write_addr != egress_buffer_read_addr);

  // One B per write, counted at the ports
  assign l2_aw_fire  = l2_awvalid && l2_awready;
  assign l2_b_fire   = l2_bvalid && l2_bready;
  assign mem_aw_fire = mem_awvalid && mem_awready;
  assign mem_b_fire  = mem_bvalid && mem_bready;

  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      for (int id = 0; id < NUM_PAXI_IDS; id++) begin
        up_owed_q[id]   <= '0;
        down_owed_q[id] <= '0;
      end
    end else begin
      for (int id = 0; id < NUM_PAXI_IDS; id++) begin
        up_owed_q[id] <= up_owed_q[id]
            + OWED_W'(l2_aw_fire && l2_aw.id == PAXI_ID_W'(id))
            - OWED_W'(l2_b_fire && l2_b.id == PAXI_ID_W'(id));
        down_owed_q[id] <= down_owed_q[id]
            + OWED_W'(mem_aw_fire && mem_aw.id == PAXI_ID_W'(id))
            - OWED_W'(mem_b_fire && mem_b.id == PAXI_ID_W'(id) && down_owed_q[id] != '0);
      end
    end
  end

  assign mem_b_unowed = mem_b_fire && down_owed_q[mem_b.id] == '0;

  a_upstream_b_owed :
  assert property (@(posedge clk) disable iff (!up_q || !core_rst_n)
    l2_b_fire |-> up_owed_q[l2_b.id] != '0);

  // Every write in the block holds a slot or a tracker, or waits in the
  // upstream B register, which takes it out of its tracker
  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      up_total_q <= '0;
    end else begin
      up_total_q <= up_total_q + OWED_W'(l2_aw_fire) - OWED_W'(l2_b_fire);
    end
  end

  a_upstream_owed_bound :
  assert property (@(posedge clk) disable iff (!up_q || !core_rst_n)
    up_total_q <= OWED_W'(NUM_PSLOTS + NUM_TRACKERS + 1));

  a_unexpected_b_flagged :
  assert property (@(posedge clk) disable iff (!up_q || !core_rst_n)
    mem_b_unowed |=>
      egress_regs_unexpected_b && egress_regs_unexpected_b_id == $past(
      mem_b.id
  ));

  a_unexpected_b_only_unowed :
  assert property (@(posedge clk) disable iff (!up_q || !core_rst_n)
    egress_regs_unexpected_b |-> $past(
      mem_b_unowed
  ));

  c_unexpected_b :
  cover property (@(posedge clk) disable iff (!up_q || !core_rst_n) egress_regs_unexpected_b);

  // Every valid and ready output low until the synchronizer releases
  a_quiet_in_reset :
  assert property (@(posedge clk) !core_rst_n |->
    !l2_awready && !l2_wready && !l2_bvalid && !mem_awvalid && !mem_wvalid && !mem_bready &&
      !barrier_ready && !barrier_resp_valid && !pready && !irq);

endmodule

bind cpt_persist_top cpt_persist_top_checker u_top_checker (.*);
