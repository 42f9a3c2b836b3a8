// One-entry walker fill queue
//
// Holds the fill of the last walk that ended with a cacheable leaf until the
// page TLB takes it. A fill that finds the entry taken is dropped. The entry
// is offered only while its epoch is current, and it is discarded once an
// epoch bump has made it stale. We keep a stale bit instead of the epoch.

module cpt_fill_queue
  import cpt_pkg::*;
(
    input  logic                clk,
    input  logic                rst_n,
    input  logic                push_valid,
    input  fill_t               push_fill,
    input  logic  [EPOCH_W-1:0] walker_epoch,
    input  logic                sd_walker_bump,
    output logic                walker_ptlb_fill_valid,
    input  logic                ptlb_walker_fill_ready,
    output fill_t               walker_ptlb_fill,
    output logic                queue_busy
);

  logic  entry_valid_q;
  logic  entry_stale_q;
  logic  entry_stale;
  logic  entry_take;
  logic  entry_free;
  logic  entry_write;
  logic  entry_clk;
  fill_t entry_q;

  assign entry_stale = entry_stale_q;

  // Withdrawn without a handshake in a bump cycle, so a bump and a fill in the
  // same cycle resolve for the bump.
  assign walker_ptlb_fill_valid = entry_valid_q & !entry_stale & !sd_walker_bump;
  always_comb begin
    walker_ptlb_fill = entry_q;
    walker_ptlb_fill.epoch = walker_epoch;
  end

  assign entry_take  = walker_ptlb_fill_valid & ptlb_walker_fill_ready;
  assign entry_free  = !entry_valid_q | entry_take | entry_stale;
  assign entry_write = push_valid & entry_free;
  assign queue_busy  = entry_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_valid_q <= 1'b0;
    end else if (entry_write) begin
      entry_valid_q <= 1'b1;
    end else if (entry_free) begin
      entry_valid_q <= 1'b0;
    end
  end

  // The epoch only counts up and cannot wrap within a fill's wait, so an entry
  // turns stale with the first bump after a push of the current epoch
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_stale_q <= 1'b0;
    end else if (entry_write) begin
      entry_stale_q <= (push_fill.epoch != walker_epoch) | sd_walker_bump;
    end else if (sd_walker_bump) begin
      entry_stale_q <= 1'b1;
    end
  end

  cpt_clock_gate u_entry_gate (
      .clk      (clk),
      .enable   (entry_write),
      .gated_clk(entry_clk)
  );

  always_ff @(posedge entry_clk) begin
    entry_q <= push_fill;
  end

endmodule
