// Walker, fill queue, shootdown engine and a one-row page TLB

module cpt_fill_race_formal
  import cpt_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input context_t                       lookup_snapshot,
    input logic                           lookup_walker_req_valid,
    input walk_req_t                      lookup_walker_req,
    input logic                           row_fill_ready,
    input logic                           axi_walker_req_ready,
    input logic                           axi_walker_resp_valid,
    input logic      [    WALK_W-1:0]     axi_walker_resp_walk,
    input logic      [AXI_DATA_W-1:0]     axi_walker_resp_data,
    input logic                           axi_walker_resp_err,
    input logic      [           1:0]     ctx_cur_valid,
    input logic      [1:0][CTX_W-1:0]     ctx_cur_idx,
    input logic                           ctx_evict_valid,
    input logic      [     CTX_W-1:0]     ctx_evict_idx,

    input logic                           fence_valid,
    input fence_req_t                     fence_req,
    input logic                           ring_sd_cmd_valid,
    input cmd_t                           ring_sd_cmd,
    input logic                           lookup_sd_idle,
    input logic           [NUM_SLOTS-1:0] lookup_sd_resp_pending,
    input logic           [  NUM_CTX-1:0] ctx_sd_match,
    input logic           [  NUM_CTX-1:0] ctx_sd_vm_match,
    input logic                           ptlb_sd_split_possible,
    input logic                           rtlb_sd_inv_done,
    input logic                           itlb_inv_ack,
    input logic                           dtlb_inv_ack
);

  // Engine
  logic                     fence_ready;
  logic                     fence_done;
  logic                     sd_ring_cmd_ready;
  logic                     sd_ring_done;
  logic                     sd_lookup_hold;
  logic                     sd_lookup_key_load;
  logic [PN_W-1:0]          sd_lookup_key_page;
  logic                     sd_walker_bump;
  cmd_t                     sd_walker_cmd;
  logic                     sd_walker_wc_inv_valid;
  logic       [NUM_CTX-1:0] sd_walker_wc_inv_ctx;
  cmd_t                     sd_ctx_cmd;
  logic                     sd_ptlb_inv_valid;
  logic                     ptlb_sd_inv_ready;
  ptlb_inv_t                sd_ptlb_inv;
  logic                     ptlb_sd_inv_done;
  logic                     sd_rtlb_inv_valid;
  cmd_t                     sd_rtlb_inv_cmd;
  logic       [NUM_CTX-1:0] sd_rtlb_ctx_match;
  logic       [NUM_CTX-1:0] sd_rtlb_ctx_vm_match;
  logic                     l1_inv_valid;
  cmd_t                     l1_inv;

  cpt_shootdown u_shootdown (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .ctx                   (lookup_snapshot),
      .fence_valid           (fence_valid),
      .fence_ready           (fence_ready),
      .fence_req             (fence_req),
      .fence_done            (fence_done),
      .ring_sd_cmd_valid     (ring_sd_cmd_valid),
      .sd_ring_cmd_ready     (sd_ring_cmd_ready),
      .ring_sd_cmd           (ring_sd_cmd),
      .sd_ring_done          (sd_ring_done),
      .sd_lookup_hold        (sd_lookup_hold),
      .lookup_sd_idle        (lookup_sd_idle),
      .lookup_sd_resp_pending(lookup_sd_resp_pending),
      .sd_lookup_key_load    (sd_lookup_key_load),
      .sd_lookup_key_page    (sd_lookup_key_page),
      .sd_walker_bump        (sd_walker_bump),
      .sd_walker_cmd         (sd_walker_cmd),
      .sd_walker_wc_inv_valid(sd_walker_wc_inv_valid),
      .sd_walker_wc_inv_ctx  (sd_walker_wc_inv_ctx),
      .sd_ctx_cmd            (sd_ctx_cmd),
      .ctx_sd_match          (ctx_sd_match),
      .ctx_sd_vm_match       (ctx_sd_vm_match),
      .sd_ptlb_inv_valid     (sd_ptlb_inv_valid),
      .ptlb_sd_inv_ready     (ptlb_sd_inv_ready),
      .sd_ptlb_inv           (sd_ptlb_inv),
      .ptlb_sd_inv_done      (ptlb_sd_inv_done),
      .ptlb_sd_split_possible(ptlb_sd_split_possible),
      .sd_rtlb_inv_valid     (sd_rtlb_inv_valid),
      .sd_rtlb_inv_cmd       (sd_rtlb_inv_cmd),
      .sd_rtlb_ctx_match     (sd_rtlb_ctx_match),
      .sd_rtlb_ctx_vm_match  (sd_rtlb_ctx_vm_match),
      .rtlb_sd_inv_done      (rtlb_sd_inv_done),
      .l1_inv_valid          (l1_inv_valid),
      .l1_inv                (l1_inv),
      .itlb_inv_ack          (itlb_inv_ack),
      .dtlb_inv_ack          (dtlb_inv_ack)
  );

  // Walker with its own input rules and properties
  logic  walker_ptlb_fill_valid;
  fill_t walker_ptlb_fill;
  logic  fill_old;
  logic  ptlb_walker_fill_ready;

  snapshot_t walker_snapshot;

  assign walker_snapshot = context_snapshot(lookup_snapshot);

  cpt_walker_formal u_walker_formal (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .lookup_snapshot        (walker_snapshot),
      .lookup_walker_req_valid(lookup_walker_req_valid),
      .lookup_walker_req      (lookup_walker_req),
      .ptlb_walker_fill_ready (ptlb_walker_fill_ready),
      .axi_walker_req_ready   (axi_walker_req_ready),
      .axi_walker_resp_valid  (axi_walker_resp_valid),
      .axi_walker_resp_walk   (axi_walker_resp_walk),
      .axi_walker_resp_data   (axi_walker_resp_data),
      .axi_walker_resp_err    (axi_walker_resp_err),
      .sd_walker_bump         (sd_walker_bump),
      .sd_walker_cmd          (sd_walker_cmd),
      .ctx_cur_valid          (ctx_cur_valid),
      .ctx_cur_idx            (ctx_cur_idx),
      .ctx_evict_valid        (ctx_evict_valid),
      .ctx_evict_idx          (ctx_evict_idx),
      .sd_walker_wc_inv_valid (sd_walker_wc_inv_valid),
      .sd_walker_wc_inv_ctx   (sd_walker_wc_inv_ctx),
      .walker_ptlb_fill_valid (walker_ptlb_fill_valid),
      .walker_ptlb_fill       (walker_ptlb_fill),
      .fill_old               (fill_old)
  );

  // One-row page TLB. Every command clears the row, and the invalidate takes
  // the port ahead of a fill, as in the page TLB.
  logic row_valid_q;
  logic row_old_q;
  logic row_done_q;
  logic inv_take;
  logic fill_take;

  assign ptlb_sd_inv_ready = 1'b1;
  assign inv_take = sd_ptlb_inv_valid && ptlb_sd_inv_ready;
  assign ptlb_walker_fill_ready = row_fill_ready && !sd_ptlb_inv_valid;
  assign fill_take = walker_ptlb_fill_valid && ptlb_walker_fill_ready;
  assign ptlb_sd_inv_done = row_done_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_valid_q <= 1'b0;
      row_old_q   <= 1'b0;
      row_done_q  <= 1'b0;
    end else begin
      row_done_q <= inv_take;
      if (inv_take) begin
        row_valid_q <= 1'b0;
        row_old_q   <= 1'b0;
      end else if (fill_take) begin
        row_valid_q <= 1'b1;
        row_old_q   <= fill_old;
      end else if (sd_walker_bump && row_valid_q) begin
        row_old_q <= 1'b1;
      end
    end
  end

  // The range TLB answers once, and only a request it has taken
  logic rtlb_sent_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rtlb_sent_q <= 1'b0;
    end else if (sd_rtlb_inv_valid) begin
      rtlb_sent_q <= 1'b1;
    end else if (rtlb_sd_inv_done) begin
      rtlb_sent_q <= 1'b0;
    end
  end

  always_comb begin
    if (rst_n) begin
      assume (!rtlb_sd_inv_done || rtlb_sent_q);
    end
  end

  // Once a command is done, the row holds nothing from before its bump
  always @(posedge clk) begin
    if (rst_n) begin
      a_done_row_clean : assert (!(fence_done || sd_ring_done) || !(row_valid_q && row_old_q));
      a_row_fill_fresh : assert (!fill_take || !fill_old);
    end
  end

  // Induction helpers: an old row lives only until the first apply cycle
  logic engine_apply;

  assign engine_apply = u_shootdown.state_q == 3'd3;

  always @(posedge clk) begin
    if (rst_n) begin
      h_row_old : assert (!(row_valid_q && row_old_q) || (engine_apply && sd_ptlb_inv_valid));
      h_inv_in_apply : assert (!sd_ptlb_inv_valid || engine_apply);
      h_row_done : assert (!row_done_q || (engine_apply && !sd_ptlb_inv_valid));
      h_done_after_take : assert (!(engine_apply && u_shootdown.ptlb_done_q) || !sd_ptlb_inv_valid);
    end
  end

endmodule
