// Copertino-TLB top level

module cpt_top
  import cpt_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic axi_rst_n,

    // ITLB port
    input  logic     itlb_req_valid,
    output logic     itlb_req_ready,
    input  l1_req_t  itlb_req,
    output logic     itlb_resp_valid,
    input  logic     itlb_resp_ready,
    output l1_resp_t itlb_resp,

    // DTLB port
    input  logic     dtlb_req_valid,
    output logic     dtlb_req_ready,
    input  l1_req_t  dtlb_req,
    output logic     dtlb_resp_valid,
    input  logic     dtlb_resp_ready,
    output l1_resp_t dtlb_resp,

    // Context levels and node strap
    input context_t              ctx,
    input logic     [NODE_W-1:0] node_id,

    // Fence sideband
    input  logic       fence_valid,
    output logic       fence_ready,
    input  fence_req_t fence_req,
    output logic       fence_done,

    // L1 invalidate
    output logic l1_inv_valid,
    output cmd_t l1_inv,
    input  logic itlb_inv_ack,
    input  logic dtlb_inv_ack,

    // AXI4 read master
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
    input  logic                  axi_rlast,

    // APB4 slave
    input  logic                  psel,
    input  logic                  penable,
    input  logic                  pwrite,
    input  logic [APB_ADDR_W-1:0] paddr,
    input  logic [APB_DATA_W-1:0] pwdata,
    input  logic [           3:0] pstrb,
    input  logic [           2:0] pprot,
    output logic [APB_DATA_W-1:0] prdata,
    output logic                  pready,
    output logic                  pslverr,

    // Ring
    input  logic              ring_in_valid,
    output logic              ring_in_ready,
    input  logic [FLIT_W-1:0] ring_in_flit,
    input  logic              ring_in_start,
    output logic              ring_out_valid,
    input  logic              ring_out_ready,
    output logic [FLIT_W-1:0] ring_out_flit,
    output logic              ring_out_start,

    output logic irq
);

  logic                                             core_rst_n;
  logic                                             link_rst_n;
  logic                                             marker_rst_n;

  // Front end and context
  snapshot_t                                        lookup_snapshot;
  logic                                             lookup_snapshot_load;
  logic                                             lookup_tlb_valid_s1;
  lookup_key_t                                      lookup_tlb_key_s1;
  logic         [            PN_W-1:0]              lookup_tlb_page_s2;
  logic         [RANGE_KEY_COPIES-1:0][   PN_W-1:0] lookup_rtlb_page_s1;
  logic                                             sd_lookup_key_load;
  logic         [            PN_W-1:0]              sd_lookup_key_page;
  logic                                             ptlb_lookup_hit_s2;
  hit_t                                             ptlb_lookup_hit_data_s2;
  logic                                             ptlb_lookup_block;
  logic                                             rtlb_lookup_hit_s2;
  hit_t                                             rtlb_lookup_hit_data_s2;
  logic                                             lookup_sd_idle;
  logic         [       NUM_SLOTS-1:0]              lookup_sd_resp_pending;
  logic                                             sd_lookup_hold;

  logic         [                 1:0]              ctx_cur_valid;
  logic         [                 1:0][  CTX_W-1:0] ctx_cur_idx;
  logic         [                 1:0][NUM_CTX-1:0] ctx_cur_vm_mask;
  logic                                             ptlb_ctx_alloc_valid;
  logic                                             ptlb_ctx_alloc_virt;
  logic         [          ASID_W-1:0]              ptlb_ctx_alloc_asid;
  logic         [          VMID_W-1:0]              ptlb_ctx_alloc_vmid;
  logic         [           CTX_W-1:0]              ctx_alloc_idx;
  logic                                             ctx_evict_valid;
  logic         [           CTX_W-1:0]              ctx_evict_idx;
  cmd_t                                             sd_ctx_cmd;
  logic         [         NUM_CTX-1:0]              ctx_sd_match;
  logic         [         NUM_CTX-1:0]              ctx_sd_vm_match;

  // Walker
  logic                                             lookup_walker_req_valid;
  logic                                             walker_lookup_req_ready;
  walk_req_t                                        lookup_walker_req;
  logic                                             walker_lookup_ans_valid;
  logic         [       NUM_SLOTS-1:0]              walker_lookup_ans_slots;
  walk_result_t                                     walker_lookup_ans;
  logic                                             walker_lookup_idle;
  logic                                             walker_ptlb_fill_valid;
  logic                                             ptlb_walker_fill_ready;
  fill_t                                            walker_ptlb_fill;
  logic                                             sd_walker_bump;
  cmd_t                                             sd_walker_cmd;
  logic                                             walker_rwalk_trigger_valid;
  fill_t                                            walker_rwalk_trigger;

  // Shootdown engine
  logic                                             sd_walker_wc_inv_valid;
  logic         [         NUM_CTX-1:0]              sd_walker_wc_inv_ctx;
  logic                                             sd_rtlb_inv_valid;
  cmd_t                                             sd_rtlb_inv_cmd;
  logic         [         NUM_CTX-1:0]              sd_rtlb_ctx_match;
  logic         [         NUM_CTX-1:0]              sd_rtlb_ctx_vm_match;
  logic                                             rtlb_sd_inv_done;
  logic                                             ring_sd_cmd_valid;
  logic                                             sd_ring_cmd_ready;
  cmd_t                                             ring_sd_cmd;
  logic                                             sd_ring_done;

  // Ring node and registers
  logic                                             regs_ring_push_valid;
  logic                                             ring_regs_push_ready;
  cmd_t                                             regs_ring_push_cmd;
  logic         [           SEQ_W-1:0]              regs_ring_push_seq;
  logic         [     RING_TIME_W-1:0]              regs_ring_timeout;
  logic                                             ring_regs_retire_valid;
  logic         [           SEQ_W-1:0]              ring_regs_retire_seq;
  logic                                             ring_regs_retire_failed;
  logic         [                 2:0]              ring_regs_queue_count;
  logic                                             ring_regs_in_flight;
  logic                                             ring_regs_purging;
  logic         [                 1:0]              ring_regs_error;
  logic         [                 2:0]              rwalk_regs_error;

  // Range TLB fill
  logic                                             rwalk_rtlb_fill_valid;
  logic                                             rtlb_rwalk_fill_ready;
  range_entry_t                                     rwalk_rtlb_fill;

  // Page TLB invalidation
  logic                                             sd_ptlb_inv_valid;
  logic                                             ptlb_sd_inv_ready;
  ptlb_inv_t                                        sd_ptlb_inv;
  logic                                             ptlb_sd_inv_done;
  logic                                             ptlb_sd_split_possible;

  // AXI master users
  logic                                             walker_axi_req_valid;
  logic                                             axi_walker_req_ready;
  logic         [          WALK_W-1:0]              walker_axi_req_walk;
  logic         [            PA_W-1:0]              walker_axi_req_addr;
  logic                                             axi_walker_resp_valid;
  logic         [          WALK_W-1:0]              axi_walker_resp_walk;
  logic         [      AXI_DATA_W-1:0]              axi_walker_resp_data;
  logic                                             axi_walker_resp_err;
  logic         [       NUM_WALKS-1:0]              walker_axi_active;
  logic                                             rwalk_axi_req_valid;
  logic                                             axi_rwalk_req_ready;
  logic         [            PA_W-1:0]              rwalk_axi_req_addr;
  logic                                             axi_rwalk_beat_valid;
  logic         [      AXI_DATA_W-1:0]              axi_rwalk_beat_data;
  logic                                             axi_rwalk_beat_last;
  logic                                             axi_rwalk_beat_err;
  logic                                             rwalk_lookup_idle;

  // Resets
  cpt_reset_sync #(
      .SYNC_ASSERT(1'b1)
  ) u_core_reset (
      .clk      (clk),
      .rst_in_n (rst_n),
      .rst_out_n(core_rst_n)
  );

  // The AXI side of the link reset acts at once, with the L2's own reset. The
  // marker count faces running ring neighbours, so its copy waits for an edge.
  cpt_reset_sync u_link_reset (
      .clk      (clk),
      .rst_in_n (axi_rst_n),
      .rst_out_n(link_rst_n)
  );

  cpt_reset_sync #(
      .SYNC_ASSERT(1'b1)
  ) u_marker_reset (
      .clk      (clk),
      .rst_in_n (axi_rst_n),
      .rst_out_n(marker_rst_n)
  );

  // Front end
  cpt_lookup u_lookup (
      .clk                    (clk),
      .rst_n                  (core_rst_n),
      .l1_req_valid           ({dtlb_req_valid, itlb_req_valid}),
      .l1_req_ready           ({dtlb_req_ready, itlb_req_ready}),
      .l1_req                 ({dtlb_req, itlb_req}),
      .l1_resp_valid          ({dtlb_resp_valid, itlb_resp_valid}),
      .l1_resp_ready          ({dtlb_resp_ready, itlb_resp_ready}),
      .l1_resp                ({dtlb_resp, itlb_resp}),
      .ctx_in                 (ctx),
      .lookup_snapshot        (lookup_snapshot),
      .lookup_snapshot_load   (lookup_snapshot_load),
      .walker_lookup_idle     (walker_lookup_idle),
      .rwalk_lookup_idle      (rwalk_lookup_idle),
      .lookup_tlb_valid_s1    (lookup_tlb_valid_s1),
      .lookup_tlb_key_s1      (lookup_tlb_key_s1),
      .lookup_tlb_page_s2     (lookup_tlb_page_s2),
      .lookup_rtlb_page_s1    (lookup_rtlb_page_s1),
      .ptlb_lookup_hit_s2     (ptlb_lookup_hit_s2),
      .ptlb_lookup_hit_data_s2(ptlb_lookup_hit_data_s2),
      .ptlb_lookup_block      (ptlb_lookup_block),
      .rtlb_lookup_hit_s2     (rtlb_lookup_hit_s2),
      .rtlb_lookup_hit_data_s2(rtlb_lookup_hit_data_s2),
      .lookup_walker_req_valid(lookup_walker_req_valid),
      .walker_lookup_req_ready(walker_lookup_req_ready),
      .lookup_walker_req      (lookup_walker_req),
      .walker_lookup_ans_valid(walker_lookup_ans_valid),
      .walker_lookup_ans_slots(walker_lookup_ans_slots),
      .walker_lookup_ans      (walker_lookup_ans),
      .sd_lookup_hold         (sd_lookup_hold),
      .sd_lookup_key_load     (sd_lookup_key_load),
      .sd_lookup_key_page     (sd_lookup_key_page),
      .lookup_sd_idle         (lookup_sd_idle),
      .lookup_sd_resp_pending (lookup_sd_resp_pending)
  );

  cpt_context_table u_context_table (
      .clk                 (clk),
      .rst_n               (core_rst_n),
      .lookup_snapshot     (lookup_snapshot),
      .lookup_snapshot_load(lookup_snapshot_load),
      .alloc_valid         (ptlb_ctx_alloc_valid),
      .alloc_virt          (ptlb_ctx_alloc_virt),
      .alloc_asid          (ptlb_ctx_alloc_asid),
      .alloc_vmid          (ptlb_ctx_alloc_vmid),
      .ctx_alloc_idx       (ctx_alloc_idx),
      .ctx_evict_valid     (ctx_evict_valid),
      .ctx_evict_idx       (ctx_evict_idx),
      .ctx_cur_valid       (ctx_cur_valid),
      .ctx_cur_idx         (ctx_cur_idx),
      .ctx_cur_vm_mask     (ctx_cur_vm_mask),
      .sd_ctx_cmd          (sd_ctx_cmd),
      .ctx_sd_match        (ctx_sd_match),
      .ctx_sd_vm_match     (ctx_sd_vm_match)
  );

  // Page TLB
  cpt_page_tlb u_page_tlb (
      .clk                    (clk),
      .rst_n                  (core_rst_n),
      .lookup_tlb_valid_s1    (lookup_tlb_valid_s1),
      .lookup_tlb_key_s1      (lookup_tlb_key_s1),
      .ptlb_lookup_hit_s2     (ptlb_lookup_hit_s2),
      .ptlb_lookup_hit_data_s2(ptlb_lookup_hit_data_s2),
      .ptlb_lookup_block      (ptlb_lookup_block),
      .ctx_cur_valid          (ctx_cur_valid),
      .ctx_cur_idx            (ctx_cur_idx),
      .ctx_cur_vm_mask        (ctx_cur_vm_mask),
      .walker_ptlb_fill_valid (walker_ptlb_fill_valid),
      .ptlb_walker_fill_ready (ptlb_walker_fill_ready),
      .walker_ptlb_fill       (walker_ptlb_fill),
      .ptlb_ctx_alloc_valid   (ptlb_ctx_alloc_valid),
      .ptlb_ctx_alloc_virt    (ptlb_ctx_alloc_virt),
      .ptlb_ctx_alloc_asid    (ptlb_ctx_alloc_asid),
      .ptlb_ctx_alloc_vmid    (ptlb_ctx_alloc_vmid),
      .ctx_alloc_idx          (ctx_alloc_idx),
      .ctx_evict_valid        (ctx_evict_valid),
      .ctx_evict_idx          (ctx_evict_idx),
      .sd_ptlb_inv_valid      (sd_ptlb_inv_valid),
      .ptlb_sd_inv_ready      (ptlb_sd_inv_ready),
      .sd_ptlb_inv            (sd_ptlb_inv),
      .ptlb_sd_inv_done       (ptlb_sd_inv_done),
      .ptlb_sd_split_possible (ptlb_sd_split_possible)
  );

  // Page walker
  cpt_page_walker u_page_walker (
      .clk                       (clk),
      .rst_n                     (core_rst_n),
      .lookup_snapshot           (lookup_snapshot),
      .lookup_walker_req_valid   (lookup_walker_req_valid),
      .walker_lookup_req_ready   (walker_lookup_req_ready),
      .lookup_walker_req         (lookup_walker_req),
      .walker_lookup_ans_valid   (walker_lookup_ans_valid),
      .walker_lookup_ans_slots   (walker_lookup_ans_slots),
      .walker_lookup_ans         (walker_lookup_ans),
      .walker_lookup_idle        (walker_lookup_idle),
      .walker_ptlb_fill_valid    (walker_ptlb_fill_valid),
      .ptlb_walker_fill_ready    (ptlb_walker_fill_ready),
      .walker_ptlb_fill          (walker_ptlb_fill),
      .walker_axi_req_valid      (walker_axi_req_valid),
      .axi_walker_req_ready      (axi_walker_req_ready),
      .walker_axi_req_walk       (walker_axi_req_walk),
      .walker_axi_req_addr       (walker_axi_req_addr),
      .axi_walker_resp_valid     (axi_walker_resp_valid),
      .axi_walker_resp_walk      (axi_walker_resp_walk),
      .axi_walker_resp_data      (axi_walker_resp_data),
      .axi_walker_resp_err       (axi_walker_resp_err),
      .walker_axi_active         (walker_axi_active),
      .sd_walker_bump            (sd_walker_bump),
      .sd_walker_cmd             (sd_walker_cmd),
      .walker_rwalk_trigger_valid(walker_rwalk_trigger_valid),
      .walker_rwalk_trigger      (walker_rwalk_trigger),
      .ctx_cur_valid             (ctx_cur_valid),
      .ctx_cur_idx               (ctx_cur_idx),
      .ctx_evict_valid           (ctx_evict_valid),
      .ctx_evict_idx             (ctx_evict_idx),
      .sd_walker_wc_inv_valid    (sd_walker_wc_inv_valid),
      .sd_walker_wc_inv_ctx      (sd_walker_wc_inv_ctx)
  );

  // AXI read master
  cpt_axi_read u_axi_read (
      .clk                  (clk),
      .rst_n                (core_rst_n),
      .link_rst_n           (link_rst_n),
      .walker_axi_req_valid (walker_axi_req_valid),
      .axi_walker_req_ready (axi_walker_req_ready),
      .walker_axi_req_walk  (walker_axi_req_walk),
      .walker_axi_req_addr  (walker_axi_req_addr),
      .axi_walker_resp_valid(axi_walker_resp_valid),
      .axi_walker_resp_walk (axi_walker_resp_walk),
      .axi_walker_resp_data (axi_walker_resp_data),
      .axi_walker_resp_err  (axi_walker_resp_err),
      .walker_axi_active    (walker_axi_active),
      .rwalk_axi_req_valid  (rwalk_axi_req_valid),
      .axi_rwalk_req_ready  (axi_rwalk_req_ready),
      .rwalk_axi_req_addr   (rwalk_axi_req_addr),
      .axi_rwalk_beat_valid (axi_rwalk_beat_valid),
      .axi_rwalk_beat_data  (axi_rwalk_beat_data),
      .axi_rwalk_beat_last  (axi_rwalk_beat_last),
      .axi_rwalk_beat_err   (axi_rwalk_beat_err),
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
      .axi_rdata            (axi_rdata),
      .axi_rresp            (axi_rresp),
      .axi_rlast            (axi_rlast)
  );

  // Range TLB
  cpt_range_tlb u_range_tlb (
      .clk                    (clk),
      .rst_n                  (core_rst_n),
      .lookup_tlb_valid_s1    (lookup_tlb_valid_s1),
      .lookup_tlb_key_s1      (lookup_tlb_key_s1),
      .lookup_tlb_page_s2     (lookup_tlb_page_s2),
      .lookup_rtlb_page_s1    (lookup_rtlb_page_s1),
      .ctx_cur_valid          (ctx_cur_valid),
      .ctx_cur_idx            (ctx_cur_idx),
      .ctx_cur_vm_mask        (ctx_cur_vm_mask),
      .rtlb_lookup_hit_s2     (rtlb_lookup_hit_s2),
      .rtlb_lookup_hit_data_s2(rtlb_lookup_hit_data_s2),
      .rwalk_rtlb_fill_valid  (rwalk_rtlb_fill_valid),
      .rtlb_rwalk_fill_ready  (rtlb_rwalk_fill_ready),
      .rwalk_rtlb_fill        (rwalk_rtlb_fill),
      .ctx_evict_valid        (ctx_evict_valid),
      .ctx_evict_idx          (ctx_evict_idx),
      .sd_rtlb_inv_valid      (sd_rtlb_inv_valid),
      .sd_rtlb_inv_cmd        (sd_rtlb_inv_cmd),
      .sd_rtlb_ctx_match      (sd_rtlb_ctx_match),
      .sd_rtlb_ctx_vm_match   (sd_rtlb_ctx_vm_match),
      .rtlb_sd_inv_done       (rtlb_sd_inv_done)
  );

  // Range walker
  cpt_range_walker u_range_walker (
      .clk                       (clk),
      .rst_n                     (core_rst_n),
      .lookup_snapshot           (lookup_snapshot),
      .ctx_cur_valid             (ctx_cur_valid),
      .ctx_cur_idx               (ctx_cur_idx),
      .walker_rwalk_trigger_valid(walker_rwalk_trigger_valid),
      .walker_rwalk_trigger      (walker_rwalk_trigger),
      .sd_walker_bump            (sd_walker_bump),
      .rwalk_axi_req_valid       (rwalk_axi_req_valid),
      .axi_rwalk_req_ready       (axi_rwalk_req_ready),
      .rwalk_axi_req_addr        (rwalk_axi_req_addr),
      .axi_rwalk_beat_valid      (axi_rwalk_beat_valid),
      .axi_rwalk_beat_data       (axi_rwalk_beat_data),
      .axi_rwalk_beat_last       (axi_rwalk_beat_last),
      .axi_rwalk_beat_err        (axi_rwalk_beat_err),
      .rwalk_rtlb_fill_valid     (rwalk_rtlb_fill_valid),
      .rtlb_rwalk_fill_ready     (rtlb_rwalk_fill_ready),
      .rwalk_rtlb_fill           (rwalk_rtlb_fill),
      .rwalk_lookup_idle         (rwalk_lookup_idle),
      .rwalk_regs_error          (rwalk_regs_error)
  );

  // Shootdown engine
  cpt_shootdown u_shootdown (
      .clk                   (clk),
      .rst_n                 (core_rst_n),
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

  // Ring node
  cpt_ring_node u_ring_node (
      .clk                    (clk),
      .rst_n                  (core_rst_n),
      .link_rst_n             (marker_rst_n),
      .node_id                (node_id),
      .ring_in_valid          (ring_in_valid),
      .ring_in_ready          (ring_in_ready),
      .ring_in_flit           (ring_in_flit),
      .ring_in_start          (ring_in_start),
      .ring_out_valid         (ring_out_valid),
      .ring_out_ready         (ring_out_ready),
      .ring_out_flit          (ring_out_flit),
      .ring_out_start         (ring_out_start),
      .regs_ring_push_valid   (regs_ring_push_valid),
      .ring_regs_push_ready   (ring_regs_push_ready),
      .regs_ring_push_cmd     (regs_ring_push_cmd),
      .regs_ring_push_seq     (regs_ring_push_seq),
      .regs_ring_timeout      (regs_ring_timeout),
      .ring_regs_retire_valid (ring_regs_retire_valid),
      .ring_regs_retire_seq   (ring_regs_retire_seq),
      .ring_regs_retire_failed(ring_regs_retire_failed),
      .ring_regs_queue_count  (ring_regs_queue_count),
      .ring_regs_in_flight    (ring_regs_in_flight),
      .ring_regs_purging      (ring_regs_purging),
      .ring_regs_error        (ring_regs_error),
      .ring_sd_cmd_valid      (ring_sd_cmd_valid),
      .sd_ring_cmd_ready      (sd_ring_cmd_ready),
      .ring_sd_cmd            (ring_sd_cmd),
      .sd_ring_done           (sd_ring_done)
  );

  // Registers
  cpt_regs u_regs (
      .clk                    (clk),
      .rst_n                  (core_rst_n),
      .psel                   (psel),
      .penable                (penable),
      .pwrite                 (pwrite),
      .paddr                  (paddr),
      .pwdata                 (pwdata),
      .pstrb                  (pstrb),
      .pprot                  (pprot),
      .prdata                 (prdata),
      .pready                 (pready),
      .pslverr                (pslverr),
      .node_id                (node_id),
      .regs_ring_push_valid   (regs_ring_push_valid),
      .ring_regs_push_ready   (ring_regs_push_ready),
      .regs_ring_push_cmd     (regs_ring_push_cmd),
      .regs_ring_push_seq     (regs_ring_push_seq),
      .regs_ring_timeout      (regs_ring_timeout),
      .ring_regs_retire_valid (ring_regs_retire_valid),
      .ring_regs_retire_seq   (ring_regs_retire_seq),
      .ring_regs_retire_failed(ring_regs_retire_failed),
      .ring_regs_queue_count  (ring_regs_queue_count),
      .ring_regs_in_flight    (ring_regs_in_flight),
      .ring_regs_purging      (ring_regs_purging),
      .rwalk_regs_error       (rwalk_regs_error),
      .ring_regs_error        (ring_regs_error),
      .irq                    (irq)
  );

endmodule
