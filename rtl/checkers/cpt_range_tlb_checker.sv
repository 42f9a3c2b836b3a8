// Range TLB assertions

// The lint tool counts rst_n in disable iff as a synchronous use of an
// asynchronous reset, which is intended here.
/* verilator lint_off SYNCASYNCNET */

module cpt_range_tlb_checker
  import cpt_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic lookup_tlb_valid_s1,
    input logic rtlb_lookup_hit_s2,

    input logic         rwalk_rtlb_fill_valid,
    input logic         rtlb_rwalk_fill_ready,
    // Only the stage and permissions of a fill are checked here
    /* verilator lint_off UNUSEDSIGNAL */
    input range_entry_t rwalk_rtlb_fill,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic             ctx_evict_valid,
    input logic [CTX_W-1:0] ctx_evict_idx,

    input logic sd_rtlb_inv_valid,
    input logic sd_apply_q,
    input logic rtlb_sd_inv_done,

    input logic         [RANGE_ENTRIES-1:0] valid_q,
    input range_entry_t [RANGE_ENTRIES-1:0] entry,
    input logic         [RANGE_ENTRIES-1:0] fill_set,
    input logic         [  RANGE_IDX_W-1:0] fill_victim,
    input logic         [RANGE_ENTRIES-1:0] sd_hit,
    // Only the key's stage is checked here
    /* verilator lint_off UNUSEDSIGNAL */
    input lookup_key_t                      lookup_tlb_key_s1,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic         [RANGE_ENTRIES-1:0] lookup_match_s1
);

  // Checks start after the first reset
  logic reset_seen;

  cpt_reset_seen u_reset_seen (
      .clk       (clk),
      .rst_n     (rst_n),
      .reset_seen(reset_seen)
  );

  // Fill handshake
  a_fill_ready :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n)
      rtlb_rwalk_fill_ready |-> !sd_rtlb_inv_valid && !sd_apply_q);

  a_fill_closed_in_reset :
  assert property (@(posedge clk) reset_seen && !rst_n |-> !rtlb_rwalk_fill_ready);

  a_fill_open_after_reset :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) rst_n && $past(
      rst_n
  ) && !sd_rtlb_inv_valid && !sd_apply_q |-> rtlb_rwalk_fill_ready);

  // The walker fills no range whose every access faults, so A is set at each
  // stage and U at the G stage, and these bits are not stored
  a_fill_accessible :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n)
      rwalk_rtlb_fill_valid |->
      (rwalk_rtlb_fill.stage == STAGE_G || rwalk_rtlb_fill.perm_s1.a) &&
      (rwalk_rtlb_fill.stage inside {STAGE_S, STAGE_VS} ||
       rwalk_rtlb_fill.perm_g.a && rwalk_rtlb_fill.perm_g.u));

  a_fill_one_entry :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) $onehot0(fill_set));

  a_fill_written :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n)
      (fill_set != '0) == (rwalk_rtlb_fill_valid && rtlb_rwalk_fill_ready));

  // An invalid entry is taken before any valid one
  a_victim_free_first :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) !(&valid_q) |-> !valid_q[fill_victim]);

  // Shootdown timing and effect: the compare against the last page, the
  // apply against the first page, then done
  a_apply_follows :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) sd_rtlb_inv_valid |=> sd_apply_q);

  a_done_follows :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) sd_apply_q |=> rtlb_sd_inv_done);

  a_done_only_after :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) rtlb_sd_inv_done |-> $past(
      sd_apply_q
  ));

  // The shootdown owns the key register for both cycles, so the front end
  // holds lookups, and a new command never starts in the apply cycle
  a_no_lookup_in_match :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n)
      !(lookup_tlb_valid_s1 && (sd_rtlb_inv_valid || sd_apply_q)));

  a_one_command :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) !(sd_rtlb_inv_valid && sd_apply_q));

  a_hit_after_lookup :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) rtlb_lookup_hit_s2 |-> $past(
      lookup_tlb_valid_s1
  ));

  for (genvar i = 0; i < RANGE_ENTRIES; i++) begin : g_entry
    // A hit reports A and U from the key's stage, which must be the entry's
    a_match_stage :
    assert property (@(posedge clk) disable iff (!reset_seen || !rst_n)
        lookup_match_s1[i] |-> entry[i].stage == lookup_tlb_key_s1.stage);

    a_base_not_above_limit :
    assert property (@(posedge clk) disable iff (!reset_seen || !rst_n)
        valid_q[i] |-> entry[i].base <= entry[i].limit);

    a_sd_cleared :
    assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) sd_hit[i] |=> !valid_q[i]);

    a_evict_cleared :
    assert property (@(posedge clk) disable iff (!reset_seen || !rst_n)
        ctx_evict_valid && valid_q[i] && (entry[i].ctx == ctx_evict_idx) && !fill_set[i]
        |=> !valid_q[i]);

    a_fill_valid :
    assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) fill_set[i] |=> valid_q[i]);
  end

endmodule

bind cpt_range_tlb cpt_range_tlb_checker u_range_tlb_checker (.*);
