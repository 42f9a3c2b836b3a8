// Shootdown engine against the hold, drain and completion rules

module cpt_shootdown_formal
  import cpt_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input context_t                       ctx,
    input logic                           fence_valid,
    input fence_req_t                     fence_req,
    input logic                           ring_sd_cmd_valid,
    input cmd_t                           ring_sd_cmd,
    input logic                           lookup_sd_idle,
    input logic           [NUM_SLOTS-1:0] lookup_sd_resp_pending,
    input logic           [  NUM_CTX-1:0] ctx_sd_match,
    input logic           [  NUM_CTX-1:0] ctx_sd_vm_match,
    input logic                           ptlb_sd_inv_ready,
    input logic                           ptlb_sd_inv_done,
    input logic                           ptlb_sd_split_possible,
    input logic                           rtlb_sd_inv_done,
    input logic                           itlb_inv_ack,
    input logic                           dtlb_inv_ack
);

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
  ptlb_inv_t                sd_ptlb_inv;
  logic                     sd_rtlb_inv_valid;
  cmd_t                     sd_rtlb_inv_cmd;
  logic       [NUM_CTX-1:0] sd_rtlb_ctx_match;
  logic       [NUM_CTX-1:0] sd_rtlb_ctx_vm_match;
  logic                     l1_inv_valid;
  cmd_t                     l1_inv;

  cpt_shootdown u_shootdown (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .ctx                   (ctx),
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

  // Reset in the first cycle only
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    assume (rst_n == started_q);
  end

  logic cmd_accept;
  logic done;

  assign cmd_accept = (fence_valid && fence_ready) || (ring_sd_cmd_valid && sd_ring_cmd_ready);
  assign done = fence_done || sd_ring_done;

  // Command record: open from the cycle after the accept to the done, the
  // bump, the pre-bump responses and each answer of step 3
  logic                 open_q;
  logic                 bumped_q;
  logic [NUM_SLOTS-1:0] pre_bump_q;
  logic                 ptlb_taken_q;
  logic                 ptlb_seen_q;
  logic                 rtlb_sent_q;
  logic                 rtlb_seen_q;
  logic                 itlb_seen_q;
  logic                 dtlb_seen_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_q       <= 1'b0;
      bumped_q     <= 1'b0;
      pre_bump_q   <= '0;
      ptlb_taken_q <= 1'b0;
      ptlb_seen_q  <= 1'b0;
      rtlb_sent_q  <= 1'b0;
      rtlb_seen_q  <= 1'b0;
      itlb_seen_q  <= 1'b0;
      dtlb_seen_q  <= 1'b0;
    end else begin
      pre_bump_q <= sd_walker_bump ? lookup_sd_resp_pending : pre_bump_q & lookup_sd_resp_pending;
      if (cmd_accept) begin
        open_q       <= 1'b1;
        bumped_q     <= 1'b0;
        ptlb_taken_q <= 1'b0;
        ptlb_seen_q  <= 1'b0;
        rtlb_sent_q  <= 1'b0;
        rtlb_seen_q  <= 1'b0;
        itlb_seen_q  <= 1'b0;
        dtlb_seen_q  <= 1'b0;
      end else begin
        if (done) begin
          open_q <= 1'b0;
        end
        if (sd_walker_bump) begin
          bumped_q <= 1'b1;
        end
        if (bumped_q && sd_ptlb_inv_valid && ptlb_sd_inv_ready) begin
          ptlb_taken_q <= 1'b1;
        end
        if (ptlb_sd_inv_done) begin
          ptlb_seen_q <= 1'b1;
        end
        if (bumped_q && sd_rtlb_inv_valid) begin
          rtlb_sent_q <= 1'b1;
        end
        if (rtlb_sd_inv_done) begin
          rtlb_seen_q <= 1'b1;
        end
        if (bumped_q && l1_inv_valid && itlb_inv_ack) begin
          itlb_seen_q <= 1'b1;
        end
        if (bumped_q && l1_inv_valid && dtlb_inv_ack) begin
          dtlb_seen_q <= 1'b1;
        end
      end
    end
  end

  // The TLBs answer once, and only a request they have taken
  always_comb begin
    if (rst_n) begin
      assume (!ptlb_sd_inv_done || (open_q && ptlb_taken_q && !ptlb_seen_q));
      assume (!rtlb_sd_inv_done || (open_q && rtlb_sent_q && !rtlb_seen_q));
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      // The hold covers the command from the cycle after its accept to its done
      a_hold : assert (!open_q || sd_lookup_hold);

      // L1 invalidate only once the responses held at the bump have gone
      a_l1_after_drain : assert (!l1_inv_valid || (open_q && bumped_q && (pre_bump_q == '0)));

      // Done after the page TLB, the range TLB and both L1 acknowledges
      a_done_after_all :
      assert (!done || (open_q && ptlb_seen_q && rtlb_seen_q && itlb_seen_q && dtlb_seen_q));
    end
  end

endmodule
