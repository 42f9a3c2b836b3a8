// Fill and shootdown race over the page TLB
//
// A ghost flag follows every walk attempt, the queued fill and every page-TLB
// entry (each SRAM row of each way, and each 1 GiB entry). It is set when the
// data comes from an attempt that was live at a bump. Once a command is done,
// no valid entry may carry it, and no fill handshake may offer such data.

// The lint tool counts rst_n in disable iff as a synchronous use of an
// asynchronous reset, which is intended here.
/* verilator lint_off SYNCASYNCNET */

module cpt_fill_race_checker
  import cpt_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Commands
    input logic fence_done,
    input logic sd_ring_done,
    input logic sd_walker_bump,

    // Walker attempts and its fill queue
    input logic [NUM_WALKS-1:0][2:0] walk_state,
    input logic                      event_valid,
    input logic                      event_start,
    input logic [   WALK_W-1:0]      event_walk,
    input logic                      fill_write,
    input logic                      fill_queued,
    input logic                      walker_ptlb_fill_valid,
    input logic                      ptlb_walker_fill_ready,

    // Page-TLB writes and valid bits
    input logic [   PTLB_WAYS-1:0]                 ram_we,
    input logic [   PTLB_WAYS-1:0][PTLB_SET_W-1:0] ram_addr,
    input logic [             3:0][ PTLB_WAYS-2:0] small_groups[PTLB_SETS/4],
    input logic [             3:0]                 large_groups[PTLB_SETS/4],
    input logic [GIGA_ENTRIES-1:0]                 giga_set,
    input logic [GIGA_ENTRIES-1:0]                 giga_valid
);

  // Checks start after the first reset
  logic reset_seen;

  cpt_reset_seen u_reset_seen (
      .clk       (clk),
      .rst_n     (rst_n),
      .reset_seen(reset_seen)
  );

  logic up_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      up_q <= 1'b0;
    end else begin
      up_q <= 1'b1;
    end
  end

  // Queued fill from an attempt live at a bump
  logic queue_old_q;
  logic write_old;

  cpt_bump_ghost u_bump_ghost (
      .clk           (clk),
      .rst_n         (rst_n),
      .sd_walker_bump(sd_walker_bump),
      .walk_state    (walk_state),
      .event_valid   (event_valid),
      .event_start   (event_start),
      .event_walk    (event_walk),
      .fill_write    (fill_write),
      .attempt_old   (),
      .fill_old      (queue_old_q)
  );

  // Data written into the page TLB in a bump cycle counts as old
  assign write_old = queue_old_q || sd_walker_bump;

  // Entries
  logic [   PTLB_WAYS-1:0][PTLB_SETS-1:0] row_old_q;
  logic [GIGA_ENTRIES-1:0]                giga_old_q;
  logic                                   old_left;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_old_q  <= '0;
      giga_old_q <= '0;
    end else begin
      for (int w = 0; w < PTLB_WAYS; w++) begin
        if (ram_we[w]) begin
          row_old_q[w][ram_addr[w]] <= write_old;
        end
      end
      for (int i = 0; i < GIGA_ENTRIES; i++) begin
        if (giga_set[i]) begin
          giga_old_q[i] <= write_old;
        end
      end
    end
  end

  // Valid bits, kept in groups of four rows
  logic [PTLB_WAYS-1:0][PTLB_SETS-1:0] row_valid;

  always_comb begin
    for (int s = 0; s < PTLB_SETS; s++) begin
      for (int w = 0; w < PTLB_WAYS - 1; w++) begin
        row_valid[w][s] = small_groups[s>>2][s%4][w];
      end
      row_valid[PTLB_WAYS-1][s] = large_groups[s>>2][s%4];
    end
  end

  assign old_left = |(row_old_q & row_valid) || |(giga_old_q & giga_valid);

  a_done_row_clean :
  assert property (@(posedge clk) disable iff (!reset_seen || !up_q || !rst_n)
    fence_done || sd_ring_done |-> !old_left);

  a_row_fill_fresh :
  assert property (@(posedge clk) disable iff (!reset_seen || !up_q || !rst_n)
    walker_ptlb_fill_valid && ptlb_walker_fill_ready |-> !write_old);

  // A fill queued before the bump and still waiting in the bump cycle
  c_fill_at_bump :
  cover property (@(posedge clk) disable iff (!reset_seen || !up_q || !rst_n) sd_walker_bump && fill_queued);

endmodule

bind cpt_top cpt_fill_race_checker u_fill_race_checker (
    .clk(clk),
    .rst_n(core_rst_n),
    .fence_done(fence_done),
    .sd_ring_done(sd_ring_done),
    .sd_walker_bump(u_shootdown.sd_walker_bump),
    .walk_state(u_page_walker.walk_state_q),
    .event_valid(u_page_walker.event_valid),
    .event_start(u_page_walker.event_start),
    .event_walk(u_page_walker.event_walk),
    .fill_write(u_page_walker.u_fill_queue.entry_write),
    .fill_queued           (u_page_walker.u_fill_queue.entry_valid_q &&
                            !u_page_walker.u_fill_queue.entry_stale),
    .walker_ptlb_fill_valid(walker_ptlb_fill_valid),
    .ptlb_walker_fill_ready(ptlb_walker_fill_ready),
    .ram_we(u_page_tlb.ram_we),
    .ram_addr(u_page_tlb.ram_addr),
    .small_groups(u_page_tlb.u_small_valid.stored),
    .large_groups(u_page_tlb.u_large_valid.stored),
    .giga_set(u_page_tlb.u_giga.fill_set),
    .giga_valid(u_page_tlb.u_giga.valid_q)
);
