// Assertions for cpt_page_tlb

module cpt_page_tlb_checker
  import cpt_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic lookup_tlb_valid_s1,
    input logic ptlb_lookup_block,
    input logic ptlb_lookup_hit_s2,

    input logic  walker_ptlb_fill_valid,
    input logic  ptlb_walker_fill_ready,
    input fill_t walker_ptlb_fill,
    input logic  ptlb_ctx_alloc_valid,

    input logic      sd_ptlb_inv_valid,
    input logic      ptlb_sd_inv_ready,
    input ptlb_inv_t sd_ptlb_inv,
    input logic      ptlb_sd_inv_done,
    input logic      ptlb_sd_split_possible,

    // Internal
    input logic                    inv_read,
    input logic                    fill_sram,
    input logic                    inv_compare,
    input logic                    inv_clear_all,
    input logic                    dedup_valid,
    input logic                    valid_write,
    input logic                    lookup_valid_s2,
    input logic [   PTLB_WAYS-1:0] way_hit,
    input logic [   PTLB_WAYS-1:0] way_mega,
    input logic [   PTLB_WAYS-1:0] dedup_clear,
    input logic [   PTLB_WAYS-1:0] inv_clear,
    input logic [GIGA_ENTRIES-1:0] giga_lookup_match
);

  // Checks start after the first reset
  logic reset_seen;

  cpt_reset_seen u_reset_seen (
      .clk       (clk),
      .rst_n     (rst_n),
      .reset_seen(reset_seen)
  );

  localparam int unsigned DONE_BOUND = 300;

  logic fill_accept;
  logic inv_accept;
  logic split_fill;

  assign fill_accept = walker_ptlb_fill_valid && ptlb_walker_fill_ready;
  assign inv_accept = sd_ptlb_inv_valid && ptlb_sd_inv_ready;
  assign split_fill = fill_accept && (walker_ptlb_fill.stage == STAGE_VSG) &&
      (walker_ptlb_fill.size < walker_ptlb_fill.leaf_size);

  // Open command tracking
  logic                 inv_open_q;
  ptlb_inv_mode_e       inv_mode_q;
  logic           [8:0] inv_cycles_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inv_open_q   <= 1'b0;
      inv_mode_q   <= PTLB_INV_PROBE;
      inv_cycles_q <= '0;
    end else begin
      if (inv_accept) begin
        inv_open_q   <= 1'b1;
        inv_mode_q   <= sd_ptlb_inv.mode;
        inv_cycles_q <= '0;
      end else if (ptlb_sd_inv_done) begin
        inv_open_q <= 1'b0;
      end else if (inv_open_q) begin
        inv_cycles_q <= inv_cycles_q + 9'd1;
      end
    end
  end

  // Front end hold
  a_block_empties_stage1 :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) ptlb_lookup_block |=> !lookup_tlb_valid_s1);

  a_one_sram_user :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) $onehot0(
      {inv_read, fill_sram, lookup_tlb_valid_s1}
  ));

  // Fill handshake. The walker may withdraw a stale fill, so only a fill that
  // is still offered must keep its payload.
  a_fill_payload_stable :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n)
      walker_ptlb_fill_valid && !ptlb_walker_fill_ready ##1 walker_ptlb_fill_valid
      |-> $stable(
      walker_ptlb_fill
  ));

  a_fill_ready_after_block :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) ptlb_walker_fill_ready |-> $past(
      ptlb_lookup_block
  ));

  a_fill_not_during_inv :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n)
      ptlb_walker_fill_ready |-> !inv_read && !inv_compare && !inv_clear_all);

  a_alloc_only_on_fill :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) ptlb_ctx_alloc_valid |-> fill_accept);

  // Invalidation handshake and done
  a_inv_valid_held :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n)
      sd_ptlb_inv_valid && !ptlb_sd_inv_ready |=> sd_ptlb_inv_valid && $stable(
      sd_ptlb_inv
  ));

  a_inv_one_at_a_time :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) inv_accept |-> !inv_open_q);

  a_done_after_accept :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) ptlb_sd_inv_done |-> inv_open_q);

  a_done_pulse :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) ptlb_sd_inv_done |=> !ptlb_sd_inv_done);

  a_done_bound :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) inv_open_q |-> inv_cycles_q < 9'(DONE_BOUND));

  a_probe_span :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n)
      inv_accept && (sd_ptlb_inv.mode == PTLB_INV_PROBE)
      |-> (sd_ptlb_inv.cmd.last_page >= sd_ptlb_inv.cmd.first_page) &&
          (sd_ptlb_inv.cmd.last_page - sd_ptlb_inv.cmd.first_page < PN_W'(PROBE_MAX_PAGES)));

  a_clears_never_meet :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) !(dedup_valid && inv_compare));

  // The victim is picked from stored valid bits, so no valid-bit change may
  // be in stage 2 during a fill slot, and fill slots are at least three
  // cycles apart
  a_no_change_in_fill_slot :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) !(valid_write && fill_sram));

  a_fill_slots_apart :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) fill_sram |=> !fill_sram [* 2]);

  // Stage 2 decides only on data read in the cycle before. The RAM model
  // leaves X behind any other enabled cycle, so these fail in four-state runs
  // if a decision ever rests on stale read data.
  a_hit_from_read_data :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) lookup_valid_s2 |-> !$isunknown(
      way_hit
  ));

  a_dedup_from_read_data :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) dedup_valid |-> !$isunknown(
      dedup_clear
  ));

  a_inv_from_read_data :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) inv_compare |-> !$isunknown(
      inv_clear
  ));

  // At most one hit per key
  a_one_small_hit :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) lookup_valid_s2 |-> $onehot0(
      way_hit & ~way_mega
  ));

  a_one_giga_hit :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) lookup_tlb_valid_s1 |-> $onehot0(
      giga_lookup_match
  ));

  a_hit_only_on_lookup :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) ptlb_lookup_hit_s2 |-> lookup_valid_s2);

  // Split flag: set by a split fill, cleared only as a scan finishes
  a_split_set :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) split_fill |=> ptlb_sd_split_possible);

  a_split_clear_by_scan :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) $fell(
      ptlb_sd_split_possible
  ) |-> ptlb_sd_inv_done && (inv_mode_q == PTLB_INV_SCAN));

  // Outputs in reset
  a_reset_quiet :
  assert property (@(posedge clk) reset_seen && !rst_n |-> !ptlb_walker_fill_ready && !ptlb_sd_inv_ready && !ptlb_sd_inv_done &&
                 !ptlb_lookup_hit_s2 && !ptlb_sd_split_possible && !ptlb_lookup_block);

  c_fill_dedup :
  cover property (@(posedge clk) disable iff (!reset_seen || !rst_n) dedup_valid && |way_hit);

  c_split_cleared :
  cover property (@(posedge clk) disable iff (!reset_seen || !rst_n) $fell(ptlb_sd_split_possible));

  c_fill_after_block :
  cover property (@(posedge clk) disable iff (!reset_seen || !rst_n) fill_accept && $past(
      lookup_tlb_valid_s1, 2
  ));

endmodule

bind cpt_page_tlb cpt_page_tlb_checker u_checker (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .lookup_tlb_valid_s1   (lookup_tlb_valid_s1),
    .ptlb_lookup_block     (ptlb_lookup_block),
    .ptlb_lookup_hit_s2    (ptlb_lookup_hit_s2),
    .walker_ptlb_fill_valid(walker_ptlb_fill_valid),
    .ptlb_walker_fill_ready(ptlb_walker_fill_ready),
    .walker_ptlb_fill      (walker_ptlb_fill),
    .ptlb_ctx_alloc_valid  (ptlb_ctx_alloc_valid),
    .sd_ptlb_inv_valid     (sd_ptlb_inv_valid),
    .ptlb_sd_inv_ready     (ptlb_sd_inv_ready),
    .sd_ptlb_inv           (sd_ptlb_inv),
    .ptlb_sd_inv_done      (ptlb_sd_inv_done),
    .ptlb_sd_split_possible(ptlb_sd_split_possible),
    .inv_read              (inv_read),
    .fill_sram             (fill_sram),
    .inv_compare           (u_inv.compare_q),
    .inv_clear_all         (inv_clear_all),
    .dedup_valid           (dedup_valid_q),
    .valid_write           (valid_write_q),
    .lookup_valid_s2       (lookup_valid_s2_q),
    .way_hit               (way_hit),
    .way_mega              (way_mega),
    .dedup_clear           (dedup_clear),
    .inv_clear             (inv_clear),
    .giga_lookup_match     (u_giga.lookup_match)
);
