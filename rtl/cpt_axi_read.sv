// AXI4 read master for page and range walks
//
// Walk reads (one 8-byte beat) and range-node reads (one 8-beat burst) share
// a pool of four IDs, with walks first. A request takes a free ID, waits in
// the AR register until ARREADY, and its R beats are registered once and
// routed back by the ID's owner. Beats that a core reset orphaned are drained
// and dropped.

module cpt_axi_read
  import cpt_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  link_rst_n,
    input  logic                  walker_axi_req_valid,
    output logic                  axi_walker_req_ready,
    input  logic [    WALK_W-1:0] walker_axi_req_walk,
    input  logic [      PA_W-1:0] walker_axi_req_addr,
    output logic                  axi_walker_resp_valid,
    output logic [    WALK_W-1:0] axi_walker_resp_walk,
    output logic [AXI_DATA_W-1:0] axi_walker_resp_data,
    output logic                  axi_walker_resp_err,
    input  logic [ NUM_WALKS-1:0] walker_axi_active,
    input  logic                  rwalk_axi_req_valid,
    output logic                  axi_rwalk_req_ready,
    input  logic [      PA_W-1:0] rwalk_axi_req_addr,
    output logic                  axi_rwalk_beat_valid,
    output logic [AXI_DATA_W-1:0] axi_rwalk_beat_data,
    output logic                  axi_rwalk_beat_last,
    output logic                  axi_rwalk_beat_err,
    output logic                  axi_arvalid,
    input  logic                  axi_arready,
    output logic [  AXI_ID_W-1:0] axi_arid,
    output logic [AXI_ADDR_W-1:0] axi_araddr,
    output logic [ AXI_LEN_W-1:0] axi_arlen,
    output logic [           2:0] axi_arsize,
    output logic [           1:0] axi_arburst,
    output logic [           2:0] axi_arprot,
    output logic [           3:0] axi_arcache,
    input  logic                  axi_rvalid,
    output logic                  axi_rready,
    input  logic [  AXI_ID_W-1:0] axi_rid,
    input  logic [AXI_DATA_W-1:0] axi_rdata,
    input  logic [           1:0] axi_rresp,
    input  logic                  axi_rlast
);

  localparam logic [AXI_LEN_W-1:0] PTE_LEN = AXI_LEN_W'(0);
  localparam logic [AXI_LEN_W-1:0] NODE_LEN = AXI_LEN_W'(7);
  localparam logic [2:0] BEAT_SIZE = 3'd3;
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [2:0] PROT_PRIV_DATA = 3'b001;
  localparam logic [3:0] CACHE_WB_ALLOC = 4'b1111;

  typedef struct packed {
    logic [AXI_ID_W-1:0]   id;
    logic [AXI_ADDR_W-1:0] addr;
    logic                  burst;
  } ar_entry_t;

  logic core_up_q;
  logic link_up_q;

  logic [NUM_AXI_IDS-1:0] owner_valid_q;
  logic [NUM_AXI_IDS-1:0] owner_range_q;
  logic [NUM_AXI_IDS-1:0][WALK_W-1:0] owner_walk_q;
  logic [NUM_AXI_IDS-1:0] owes_q;

  logic [NUM_AXI_IDS-1:0] id_free;
  logic [NUM_AXI_IDS-1:0] ar_held_id;
  logic [AXI_ID_W-1:0] free_id;
  logic range_holds_id;
  logic ar_space;
  logic take_walk;
  logic take_range;
  logic ar_write;
  logic ar_fire;
  logic ar_valid_q;
  ar_entry_t ar_new;
  ar_entry_t ar_q;
  logic ar_clk;

  logic r_fire;
  logic r_error;
  logic r_deliver;
  logic beat_load;
  logic beat_valid_q;
  logic beat_range_q;
  logic [WALK_W-1:0] beat_walk_q;
  logic beat_last_q;
  logic beat_err_q;
  logic [AXI_DATA_W-1:0] beat_data_q;
  logic beat_data_clk;

  // Out of reset: one flop per domain, so neither reset is used as data
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      core_up_q <= 1'b0;
    end else begin
      core_up_q <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge link_rst_n) begin
    if (!link_rst_n) begin
      link_up_q <= 1'b0;
    end else begin
      link_up_q <= 1'b1;
    end
  end

  // ID pool
  // The ID of an address still held on AR is never free. After a core reset
  // it has no owner yet, and it owes data only once ARREADY takes it.
  assign id_free = ~owner_valid_q & ~owes_q & ~({NUM_AXI_IDS{ar_valid_q}} & ar_held_id);
  assign range_holds_id = |(owner_valid_q & owner_range_q);

  always_comb begin
    free_id = '0;
    for (int id = NUM_AXI_IDS - 1; id >= 0; id--) begin
      if (id_free[id]) free_id = AXI_ID_W'(id);
    end
  end

  // Request acceptance: walks first, a range read only while a walk slot is
  // idle and the range walker holds no ID
  assign ar_fire = axi_arvalid & axi_arready;
  assign ar_space = core_up_q & link_up_q & (!ar_valid_q | ar_fire) & (|id_free);
  assign axi_walker_req_ready = ar_space;
  assign axi_rwalk_req_ready = ar_space & !walker_axi_req_valid & !(&walker_axi_active) &
      !range_holds_id;
  assign take_walk = walker_axi_req_valid & axi_walker_req_ready;
  assign take_range = rwalk_axi_req_valid & axi_rwalk_req_ready;
  assign ar_write = take_walk | take_range;

  assign ar_new.id = free_id;
  assign ar_new.addr = take_walk ? walker_axi_req_addr : rwalk_axi_req_addr;
  assign ar_new.burst = !take_walk;

  // An address already presented stays valid through a core reset, because
  // AXI lets ARVALID fall only after ARREADY. Its data is then owed and drained.
  always_ff @(posedge clk or negedge link_rst_n) begin
    if (!link_rst_n) begin
      ar_valid_q <= 1'b0;
    end else if (ar_write) begin
      ar_valid_q <= 1'b1;
    end else if (ar_fire) begin
      ar_valid_q <= 1'b0;
    end
  end

  cpt_clock_gate u_ar_gate (
      .clk      (clk),
      .enable   (ar_write),
      .gated_clk(ar_clk)
  );

  always_ff @(posedge ar_clk) begin
    ar_q <= ar_new;
  end

  always_comb begin
    ar_held_id = '0;
    ar_held_id[ar_q.id] = 1'b1;
  end

  assign axi_arvalid = ar_valid_q & link_up_q;
  assign axi_arid = ar_q.id;
  assign axi_araddr = ar_q.addr;
  assign axi_arlen = ar_q.burst ? NODE_LEN : PTE_LEN;
  assign axi_arsize = BEAT_SIZE;
  assign axi_arburst = BURST_INCR;
  assign axi_arprot = PROT_PRIV_DATA;
  assign axi_arcache = CACHE_WB_ALLOC;

  // R channel
  assign axi_rready = core_up_q & link_up_q;
  assign r_fire = axi_rvalid & axi_rready;
  assign r_error = (axi_rresp == AXI_RESP_SLVERR) | (axi_rresp == AXI_RESP_DECERR);
  // An owned ID has no older read left on the link, because an ID that still
  // owes data is never handed out.
  assign r_deliver = owner_valid_q[axi_rid];

  assign beat_load = r_fire & r_deliver;

  // Ownership, cleared by the core reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owner_valid_q <= '0;
      owner_range_q <= '0;
      owner_walk_q  <= '0;
    end else begin
      for (int id = 0; id < NUM_AXI_IDS; id++) begin
        if (ar_write && free_id == AXI_ID_W'(id)) begin
          owner_valid_q[id] <= 1'b1;
          owner_range_q[id] <= take_range;
          owner_walk_q[id]  <= walker_axi_req_walk;
        end else if (beat_load && axi_rlast && axi_rid == AXI_ID_W'(id)) begin
          owner_valid_q[id] <= 1'b0;
        end
      end
    end
  end

  // Owed data, cleared only by the link reset. A core reset alone must leave
  // these set: the L2 still sends the beats of reads issued before it, and an
  // ID reused early would take those beats as its own data.
  always_ff @(posedge clk or negedge link_rst_n) begin
    if (!link_rst_n) begin
      owes_q <= '0;
    end else begin
      for (int id = 0; id < NUM_AXI_IDS; id++) begin
        if (ar_fire && ar_q.id == AXI_ID_W'(id)) begin
          owes_q[id] <= 1'b1;
        end else if (r_fire && axi_rid == AXI_ID_W'(id) && axi_rlast) begin
          owes_q[id] <= 1'b0;
        end
      end
    end
  end

  // Beat register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid_q <= 1'b0;
      beat_range_q <= 1'b0;
      beat_walk_q  <= '0;
      beat_last_q  <= 1'b0;
      beat_err_q   <= 1'b0;
    end else begin
      beat_valid_q <= beat_load;
      if (beat_load) begin
        beat_range_q <= owner_range_q[axi_rid];
        beat_walk_q  <= owner_walk_q[axi_rid];
        beat_last_q  <= axi_rlast;
        beat_err_q   <= r_error;
      end
    end
  end

  cpt_clock_gate u_beat_gate (
      .clk      (clk),
      .enable   (r_fire),
      .gated_clk(beat_data_clk)
  );

  always_ff @(posedge beat_data_clk) begin
    beat_data_q <= axi_rdata;
  end

  assign axi_walker_resp_valid = beat_valid_q & !beat_range_q;
  assign axi_walker_resp_walk = beat_walk_q;
  assign axi_walker_resp_data = beat_data_q;
  assign axi_walker_resp_err = beat_err_q;

  assign axi_rwalk_beat_valid = beat_valid_q & beat_range_q;
  assign axi_rwalk_beat_data = beat_data_q;
  assign axi_rwalk_beat_last = beat_last_q;
  assign axi_rwalk_beat_err = beat_err_q;

endmodule
