// Assertions for cpt_range_walker

module cpt_range_walker_checker
  import cpt_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input snapshot_t               lookup_snapshot,
    input logic                    walker_rwalk_trigger_valid,
    // Only the stage of the trigger decides whether a search starts
    /* verilator lint_off UNUSEDSIGNAL */
    input fill_t                   walker_rwalk_trigger,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                    sd_walker_bump,
    input logic                    rwalk_axi_req_valid,
    input logic                    axi_rwalk_req_ready,
    input logic         [PA_W-1:0] rwalk_axi_req_addr,
    input logic                    axi_rwalk_beat_valid,
    input logic                    axi_rwalk_beat_last,
    input logic                    rwalk_rtlb_fill_valid,
    input logic                    rtlb_rwalk_fill_ready,
    input range_entry_t            rwalk_rtlb_fill,
    input logic                    rwalk_lookup_idle,
    input logic         [     2:0] rwalk_regs_error,

    // Internal: the kept G range
    input logic start,
    input logic grange_valid_q,
    input logic vs_node_covered
);

  // Checks start after the first reset
  logic reset_seen;

  cpt_reset_seen u_reset_seen (
      .clk       (clk),
      .rst_n     (rst_n),
      .reset_seen(reset_seen)
  );

  logic core_up_q;
  logic req_fire;
  logic burst_open_q;
  logic [2:0] beat_count_q;
  logic search_stale_q;
  logic trigger_starts;

  assign req_fire = rwalk_axi_req_valid && axi_rwalk_req_ready;

  always_comb begin
    case (walker_rwalk_trigger.stage)
      STAGE_S: trigger_starts = lookup_snapshot.range_root_s.enable;
      STAGE_G: trigger_starts = lookup_snapshot.range_root_g.enable;
      STAGE_VS: trigger_starts = lookup_snapshot.range_root_vs.enable;
      default:
      trigger_starts = lookup_snapshot.range_root_vs.enable && lookup_snapshot.range_root_g.enable;
    endcase
  end

  // Burst bookkeeping and whether the running search went stale
  // The disables also name the reset itself. From a random start with the
  // synchronized reset already low, this flop sees no reset edge and keeps its
  // start value until the first clock.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      core_up_q <= 1'b0;
      burst_open_q <= 1'b0;
      beat_count_q <= '0;
      search_stale_q <= 1'b0;
    end else begin
      core_up_q <= 1'b1;
      if (req_fire) begin
        burst_open_q <= 1'b1;
        beat_count_q <= '0;
      end else if (axi_rwalk_beat_valid) begin
        beat_count_q <= beat_count_q + 1'b1;
        if (axi_rwalk_beat_last) burst_open_q <= 1'b0;
      end
      if (rwalk_lookup_idle && walker_rwalk_trigger_valid) begin
        search_stale_q <= sd_walker_bump;
      end else if (sd_walker_bump) begin
        search_stale_q <= 1'b1;
      end
    end
  end

  // One burst at a time, each drained to its eighth beat
  a_one_burst :
  assert property (@(posedge clk) disable iff (!reset_seen || !core_up_q || !rst_n) req_fire |-> !burst_open_q);

  a_beat_expected :
  assert property (@(posedge clk) disable iff (!reset_seen || !core_up_q || !rst_n) axi_rwalk_beat_valid |-> burst_open_q);

  a_last_beat :
  assert property (@(posedge clk) disable iff (!reset_seen || !core_up_q || !rst_n)
    axi_rwalk_beat_valid |-> axi_rwalk_beat_last == (beat_count_q == 3'd7));

  a_drained :
  assert property (@(posedge clk) disable iff (!reset_seen || !core_up_q || !rst_n) burst_open_q |-> !rwalk_lookup_idle);

  a_req_stable :
  assert property (@(posedge clk) disable iff (!reset_seen || !core_up_q || !rst_n)
    rwalk_axi_req_valid && !axi_rwalk_req_ready |=> rwalk_axi_req_valid && $stable(
      rwalk_axi_req_addr
  ));

  a_req_aligned :
  assert property (@(posedge clk) disable iff (!reset_seen || !core_up_q || !rst_n)
    rwalk_axi_req_valid |-> rwalk_axi_req_addr[5:0] == '0);

  // Fills
  a_fill_fresh :
  assert property (@(posedge clk) disable iff (!reset_seen || !core_up_q || !rst_n)
    rwalk_rtlb_fill_valid |-> !search_stale_q && !sd_walker_bump);

  a_fill_range :
  assert property (@(posedge clk) disable iff (!reset_seen || !core_up_q || !rst_n)
    rwalk_rtlb_fill_valid |-> rwalk_rtlb_fill.valid && rwalk_rtlb_fill.base <= rwalk_rtlb_fill.limit);

  // No fill whose every access faults, which is what lets the range TLB drop
  // these bits
  a_fill_accessible :
  assert property (@(posedge clk) disable iff (!reset_seen || !core_up_q || !rst_n)
    rwalk_rtlb_fill_valid |->
      (rwalk_rtlb_fill.stage == STAGE_G || rwalk_rtlb_fill.perm_s1.a) &&
      (rwalk_rtlb_fill.stage inside {STAGE_S, STAGE_VS} ||
       rwalk_rtlb_fill.perm_g.a && rwalk_rtlb_fill.perm_g.u));

  // A fill is withdrawn only because its search went stale
  a_fill_stable :
  assert property (@(posedge clk) disable iff (!reset_seen || !core_up_q || !rst_n)
    rwalk_rtlb_fill_valid && !rtlb_rwalk_fill_ready |=>
      (rwalk_rtlb_fill_valid && $stable(
      rwalk_rtlb_fill
  )) || sd_walker_bump);

  // The kept G range never outlives its search, so no shootdown, VMID switch
  // or table change can leave a stale one behind
  a_g_range_cleared :
  assert property (@(posedge clk) disable iff (!reset_seen || !core_up_q || !rst_n) start |=> !grange_valid_q);

  // A G range just found covers the page it was searched for, which is what
  // keeps COVER from starting the same G search twice
  a_g_range_covers :
  assert property (@(posedge clk) disable iff (!reset_seen || !core_up_q || !rst_n) $rose(
      grange_valid_q
  ) |-> vs_node_covered);

  // Error pulses
  a_error_onehot :
  assert property (@(posedge clk) disable iff (!reset_seen || !core_up_q || !rst_n) $onehot0(
      rwalk_regs_error
  ));

  a_error_pulse :
  assert property (@(posedge clk) disable iff (!reset_seen || !core_up_q || !rst_n)
    rwalk_regs_error != '0 |=> rwalk_regs_error == '0);

  a_error_fresh :
  assert property (@(posedge clk) disable iff (!reset_seen || !core_up_q || !rst_n)
    rwalk_regs_error != '0 |-> !search_stale_q);

  // Idle and start
  a_idle_quiet :
  assert property (@(posedge clk) disable iff (!reset_seen || !core_up_q || !rst_n)
    rwalk_lookup_idle |-> !rwalk_rtlb_fill_valid && !rwalk_axi_req_valid && !burst_open_q);

  a_trigger_starts :
  assert property (@(posedge clk) disable iff (!reset_seen || !core_up_q || !rst_n)
    rwalk_lookup_idle && walker_rwalk_trigger_valid && trigger_starts |=> !rwalk_lookup_idle);

  a_trigger_ignored :
  assert property (@(posedge clk) disable iff (!reset_seen || !core_up_q || !rst_n)
    rwalk_lookup_idle && !(walker_rwalk_trigger_valid && trigger_starts) |=> rwalk_lookup_idle);

  // The front end loads no snapshot while a search runs
  a_snapshot_held :
  assert property (@(posedge clk) disable iff (!reset_seen || !core_up_q || !rst_n) !rwalk_lookup_idle |-> $stable(
      lookup_snapshot
  ));

  a_quiet_in_reset :
  assert property (@(posedge clk) reset_seen && !core_up_q |->
    !rwalk_axi_req_valid && !rwalk_rtlb_fill_valid && rwalk_regs_error == '0 && rwalk_lookup_idle);

  c_fill_vsg :
  cover property (@(posedge clk) disable iff (!reset_seen || !core_up_q || !rst_n)
    rwalk_rtlb_fill_valid && rtlb_rwalk_fill_ready && rwalk_rtlb_fill.stage == STAGE_VSG);

  c_fill_withdrawn :
  cover property (@(posedge clk) disable iff (!reset_seen || !core_up_q || !rst_n)
    rwalk_rtlb_fill_valid && !rtlb_rwalk_fill_ready ##1 !rwalk_rtlb_fill_valid);

  c_error_axi :
  cover property (@(posedge clk) disable iff (!reset_seen || !core_up_q || !rst_n) rwalk_regs_error[1]);

  c_error_depth :
  cover property (@(posedge clk) disable iff (!reset_seen || !core_up_q || !rst_n) rwalk_regs_error[2]);

endmodule

bind cpt_range_walker cpt_range_walker_checker u_range_walker_checker (
    .clk                       (clk),
    .rst_n                     (rst_n),
    .lookup_snapshot           (lookup_snapshot),
    .walker_rwalk_trigger_valid(walker_rwalk_trigger_valid),
    .walker_rwalk_trigger      (walker_rwalk_trigger),
    .sd_walker_bump            (sd_walker_bump),
    .rwalk_axi_req_valid       (rwalk_axi_req_valid),
    .axi_rwalk_req_ready       (axi_rwalk_req_ready),
    .rwalk_axi_req_addr        (rwalk_axi_req_addr),
    .axi_rwalk_beat_valid      (axi_rwalk_beat_valid),
    .axi_rwalk_beat_last       (axi_rwalk_beat_last),
    .rwalk_rtlb_fill_valid     (rwalk_rtlb_fill_valid),
    .rtlb_rwalk_fill_ready     (rtlb_rwalk_fill_ready),
    .rwalk_rtlb_fill           (rwalk_rtlb_fill),
    .rwalk_lookup_idle         (rwalk_lookup_idle),
    .rwalk_regs_error          (rwalk_regs_error),
    .start                     (start),
    .grange_valid_q            (grange_valid_q),
    .vs_node_covered           (vs_node_covered)
);
