// Assertions for cpt_axi_read

module cpt_axi_read_checker
  import cpt_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  link_rst_n,
    input logic                  walker_axi_req_valid,
    input logic                  axi_walker_req_ready,
    input logic [    WALK_W-1:0] walker_axi_req_walk,
    input logic [      PA_W-1:0] walker_axi_req_addr,
    input logic                  axi_walker_resp_valid,
    input logic [    WALK_W-1:0] axi_walker_resp_walk,
    input logic [ NUM_WALKS-1:0] walker_axi_active,
    input logic                  rwalk_axi_req_valid,
    input logic                  axi_rwalk_req_ready,
    input logic [      PA_W-1:0] rwalk_axi_req_addr,
    input logic                  axi_rwalk_beat_valid,
    input logic                  axi_rwalk_beat_last,
    input logic                  axi_arvalid,
    input logic                  axi_arready,
    input logic [  AXI_ID_W-1:0] axi_arid,
    input logic [AXI_ADDR_W-1:0] axi_araddr,
    input logic [ AXI_LEN_W-1:0] axi_arlen,
    input logic [           2:0] axi_arsize,
    input logic [           1:0] axi_arburst,
    input logic [           2:0] axi_arprot,
    input logic [           3:0] axi_arcache,
    input logic                  axi_rvalid,
    input logic                  axi_rready,
    input logic [  AXI_ID_W-1:0] axi_rid,
    input logic                  axi_rlast,
    // Internal
    input logic [  AXI_ID_W-1:0] free_id
);

  // Checks start after the first reset
  logic reset_seen;

  cpt_reset_seen u_reset_seen (
      .clk       (clk),
      .rst_n     (rst_n),
      .reset_seen(reset_seen)
  );

  localparam int unsigned BEAT_COUNT_W = 3;

  logic ar_fire;
  logic r_fire;
  logic walk_take;
  logic range_take;
  logic [NUM_AXI_IDS-1:0] owed_q;
  logic [NUM_AXI_IDS-1:0] burst_q;
  logic [NUM_AXI_IDS-1:0][BEAT_COUNT_W-1:0] beats_q;
  logic [NUM_AXI_IDS-1:0] owner_range_q;
  logic [NUM_AXI_IDS-1:0][WALK_W-1:0] owner_walk_q;
  logic delivered_q;
  logic delivered_range_q;
  logic [WALK_W-1:0] delivered_walk_q;
  logic delivered_last_q;
  logic range_busy_q;
  logic core_up_q;
  logic link_up_q;
  logic up_q;

  assign ar_fire = axi_arvalid && axi_arready;
  assign r_fire = axi_rvalid && axi_rready;
  assign walk_take = walker_axi_req_valid && axi_walker_req_ready;
  assign range_take = rwalk_axi_req_valid && axi_rwalk_req_ready;

  // What the link owes, kept across a core reset
  always_ff @(posedge clk or negedge link_rst_n) begin
    if (!link_rst_n) begin
      owed_q  <= '0;
      burst_q <= '0;
      beats_q <= '0;
    end else begin
      if (ar_fire) begin
        owed_q[axi_arid]  <= 1'b1;
        burst_q[axi_arid] <= axi_arlen != '0;
        beats_q[axi_arid] <= '0;
      end
      if (r_fire) begin
        beats_q[axi_rid] <= beats_q[axi_rid] + 1'b1;
        if (axi_rlast) owed_q[axi_rid] <= 1'b0;
      end
    end
  end

  // Who asked, and what was delivered last cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owner_range_q <= '0;
      owner_walk_q <= '0;
      delivered_q <= 1'b0;
      delivered_range_q <= 1'b0;
      delivered_walk_q <= '0;
      delivered_last_q <= 1'b0;
      range_busy_q <= 1'b0;
    end else begin
      if (walk_take || range_take) begin
        owner_range_q[free_id] <= range_take;
        owner_walk_q[free_id]  <= walker_axi_req_walk;
      end
      delivered_q <= r_fire;
      delivered_range_q <= owner_range_q[axi_rid];
      delivered_walk_q <= owner_walk_q[axi_rid];
      delivered_last_q <= axi_rlast;
      // The range walker's ID is free again once its last beat is taken
      if (range_take) begin
        range_busy_q <= 1'b1;
      end else if (r_fire && axi_rlast && owner_range_q[axi_rid]) begin
        range_busy_q <= 1'b0;
      end
    end
  end

  // AR channel
  a_ar_stable :
  assert property (@(posedge clk) disable iff (!reset_seen || !up_q || !rst_n)
    axi_arvalid && !axi_arready |=>
      axi_arvalid && $stable(
      axi_arid
  ) && $stable(
      axi_araddr
  ) && $stable(
      axi_arlen
  ));

  a_ar_fixed :
  assert property (@(posedge clk) disable iff (!reset_seen || !up_q || !rst_n)
    axi_arvalid |-> axi_arsize == 3'd3 && axi_arburst == 2'b01 && axi_arprot == 3'b001 &&
      axi_arcache == 4'b1111);

  a_ar_shape :
  assert property (@(posedge clk) disable iff (!reset_seen || !up_q || !rst_n)
    axi_arvalid |-> (axi_arlen == 8'd0 && axi_araddr[2:0] == '0) ||
      (axi_arlen == 8'd7 && axi_araddr[5:0] == '0));

  a_one_per_id :
  assert property (@(posedge clk) disable iff (!reset_seen || !link_up_q || !link_rst_n) ar_fire |-> !owed_q[axi_arid]);

  // R channel
  a_r_owed :
  assert property (@(posedge clk) disable iff (!reset_seen || !link_up_q || !link_rst_n) r_fire |-> owed_q[axi_rid]);

  a_r_last :
  assert property (@(posedge clk) disable iff (!reset_seen || !link_up_q || !link_rst_n)
    r_fire |-> axi_rlast == (burst_q[axi_rid] ? beats_q[axi_rid] == 3'd7 : 1'b1));

  // Out of reset from the first clock edge after release. Assertions are
  // disabled through these flops, so that the resets stay asynchronous nets.
  // The disables also name the reset itself. From a random start with the
  // synchronized reset already low, this flop sees no reset edge and keeps its
  // start value until the first clock.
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

  assign up_q = core_up_q && link_up_q;

  // Outputs in reset and in the first cycle after it. RREADY is high exactly
  // while both are out of reset.
  a_quiet_in_reset :
  assert property (@(posedge clk) reset_seen && !link_up_q |-> !axi_arvalid);

  // No new address during a core reset; one already presented may finish
  a_no_new_ar_in_reset :
  assert property (@(posedge clk) reset_seen && !core_up_q && !axi_arvalid |=> !axi_arvalid);

  a_ready_in_reset :
  assert property (@(posedge clk) reset_seen && !core_up_q |->
    !axi_walker_req_ready && !axi_rwalk_req_ready && !axi_walker_resp_valid &&
      !axi_rwalk_beat_valid);

  a_rready_up :
  assert property (@(posedge clk) reset_seen |-> axi_rready == up_q);

  // Requesters
  a_walker_req_stable :
  assert property (@(posedge clk) disable iff (!reset_seen || !core_up_q || !rst_n)
    walker_axi_req_valid && !axi_walker_req_ready |=>
      walker_axi_req_valid && $stable(
      walker_axi_req_walk
  ) && $stable(
      walker_axi_req_addr
  ));

  a_rwalk_req_stable :
  assert property (@(posedge clk) disable iff (!reset_seen || !core_up_q || !rst_n)
    rwalk_axi_req_valid && !axi_rwalk_req_ready |=>
      rwalk_axi_req_valid && $stable(
      rwalk_axi_req_addr
  ));

  a_walks_first :
  assert property (@(posedge clk) disable iff (!reset_seen || !core_up_q || !rst_n)
    range_take |-> !walker_axi_req_valid && !(&walker_axi_active) && !range_busy_q);

  // Routing: one registered beat, to the ID's owner
  a_walker_route :
  assert property (@(posedge clk) disable iff (!reset_seen || !core_up_q || !rst_n)
    axi_walker_resp_valid |->
      delivered_q && !delivered_range_q && delivered_walk_q == axi_walker_resp_walk &&
      delivered_last_q);

  a_range_route :
  assert property (@(posedge clk) disable iff (!reset_seen || !core_up_q || !rst_n)
    axi_rwalk_beat_valid |->
      delivered_q && delivered_range_q && axi_rwalk_beat_last == delivered_last_q);

  a_one_beat :
  assert property (@(posedge clk) disable iff (!reset_seen || !core_up_q || !rst_n)
    !(axi_walker_resp_valid && axi_rwalk_beat_valid));

  c_orphan_drop :
  cover property (@(posedge clk) disable iff (!reset_seen || !up_q || !rst_n)
    r_fire ##1 !axi_walker_resp_valid && !axi_rwalk_beat_valid);

  c_interleave :
  cover property (@(posedge clk) disable iff (!reset_seen || !up_q || !rst_n) r_fire && !axi_rlast ##1 r_fire && $changed(
      axi_rid
  ));

endmodule

bind cpt_axi_read cpt_axi_read_checker u_axi_read_checker (
    .clk                  (clk),
    .rst_n                (rst_n),
    .link_rst_n           (link_rst_n),
    .walker_axi_req_valid (walker_axi_req_valid),
    .axi_walker_req_ready (axi_walker_req_ready),
    .walker_axi_req_walk  (walker_axi_req_walk),
    .walker_axi_req_addr  (walker_axi_req_addr),
    .axi_walker_resp_valid(axi_walker_resp_valid),
    .axi_walker_resp_walk (axi_walker_resp_walk),
    .walker_axi_active    (walker_axi_active),
    .rwalk_axi_req_valid  (rwalk_axi_req_valid),
    .axi_rwalk_req_ready  (axi_rwalk_req_ready),
    .rwalk_axi_req_addr   (rwalk_axi_req_addr),
    .axi_rwalk_beat_valid (axi_rwalk_beat_valid),
    .axi_rwalk_beat_last  (axi_rwalk_beat_last),
    .axi_arvalid          (axi_arvalid),
    .axi_arready          (axi_arready),
    .axi_arid             (axi_arid),
    .axi_araddr           (axi_araddr),
    .axi_arlen            (axi_arlen),
    .axi_arsize           (axi_arsize),
    .axi_arburst          (axi_arburst),
    .axi_arprot           (axi_arprot),
    .axi_arcache          (axi_arcache),
    .axi_rvalid           (axi_rvalid),
    .axi_rready           (axi_rready),
    .axi_rid              (axi_rid),
    .axi_rlast            (axi_rlast),
    .free_id              (free_id)
);
