// Page-TLB invalidation sequencer
//
// Takes one command from the shootdown engine at a time. CLEAR drops every
// valid bit in one cycle. PROBE reads the rows of up to sixteen pages and SCAN
// reads all 256 rows, one row of the four ways per cycle, comparing and
// clearing a row in the cycle after its read. The 1 GiB array is matched one
// entry per cycle over the first eight read cycles, so a short probe stays in
// the read state for eight cycles. We hold the front end from the cycle
// before the handshake to the last read cycle, so the SRAM and the 1 GiB
// array are ours throughout. Done follows the handshake by 2 cycles for
// CLEAR, by the page count or 8, whichever is more, plus 2 for PROBE and by
// 258 for SCAN.

module cpt_page_tlb_inv
  import cpt_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Shootdown engine
    input  logic      sd_ptlb_inv_valid,
    output logic      ptlb_sd_inv_ready,
    input  ptlb_inv_t sd_ptlb_inv,
    output logic      ptlb_sd_inv_done,
    output logic      ptlb_sd_split_possible,

    // Sequencing
    output logic                    inv_idle,
    output logic                    inv_block,
    output logic                    inv_read,
    output logic                    inv_reading,
    output logic [        PN_W-1:0] inv_read_page,
    output cmd_t                    inv_cmd,
    output logic [     NUM_CTX-1:0] inv_ctx_match,
    output logic [     NUM_CTX-1:0] inv_ctx_vm_match,
    output logic [GIGA_ENTRIES-1:0] inv_giga_pick,
    output logic                    inv_clear_all,

    // Compare of the row read in the previous cycle
    input  ptlb_entry_t [PTLB_WAYS-1:0]           way_entry,
    input  logic        [PTLB_WAYS-1:0][PN_W-1:0] way_page,
    input  logic        [PTLB_WAYS-1:0]           way_valid,
    output logic        [PTLB_WAYS-1:0]           inv_clear,

    // Split flag inputs
    input logic split_fill,
    input logic giga_split_left
);

  localparam int unsigned STEP_W = PTLB_SET_W;
  localparam int unsigned PROBE_W = $clog2(PROBE_MAX_PAGES);
  localparam int unsigned ROW_PAGE_W = 17;

  typedef enum logic [2:0] {
    INV_IDLE  = 3'd0,
    INV_ARM   = 3'd1,
    INV_CLEAR = 3'd2,
    INV_READ  = 3'd3,
    INV_LAST  = 3'd4
  } inv_state_e;

  ptlb_inv_t               cmd_q;
  inv_state_e              state_q;
  inv_state_e              state_d;
  logic                    accept;
  logic       [STEP_W-1:0] step_q;
  logic       [STEP_W-1:0] step_next;
  logic                    read_last;
  logic                    scan_mode;
  logic                    compare_q;
  logic                    found_q;
  logic                    found_row;
  logic                    split_q;
  logic                    done_q;
  logic                    block_q;
  logic                    clear_q;

  assign accept = sd_ptlb_inv_valid && ptlb_sd_inv_ready;
  assign ptlb_sd_inv_ready = state_q == INV_ARM;
  assign scan_mode = cmd_q.mode != PTLB_INV_PROBE;

  // Command register
  logic cmd_clk;

  cpt_clock_gate u_cmd_gate (
      .clk      (clk),
      .enable   (accept),
      .gated_clk(cmd_clk)
  );

  always_ff @(posedge cmd_clk) begin
    cmd_q <= sd_ptlb_inv;
  end

  // Sequence
  always_comb begin
    state_d = state_q;
    unique case (state_q)
      INV_IDLE: begin
        if (sd_ptlb_inv_valid) begin
          state_d = INV_ARM;
        end
      end
      INV_ARM: begin
        if (!sd_ptlb_inv_valid) begin
          state_d = INV_IDLE;
        end else if (sd_ptlb_inv.mode == PTLB_INV_CLEAR) begin
          state_d = INV_CLEAR;
        end else begin
          state_d = INV_READ;
        end
      end
      INV_CLEAR: state_d = INV_IDLE;
      INV_READ: begin
        if (read_last) begin
          state_d = INV_LAST;
        end
      end
      INV_LAST:  state_d = INV_IDLE;
      default:   state_d = INV_IDLE;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= INV_IDLE;
      block_q <= 1'b0;
      done_q <= 1'b0;
      clear_q <= 1'b0;
      compare_q <= 1'b0;
    end else begin
      state_q <= state_d;
      block_q <= (state_d == INV_ARM) || (state_d == INV_READ);
      done_q <= (state_q == INV_CLEAR) || (state_q == INV_LAST);
      clear_q <= state_d == INV_CLEAR;
      compare_q <= inv_read;
    end
  end

  assign inv_cmd = cmd_q.cmd;
  assign inv_ctx_match = cmd_q.ctx_match;
  assign inv_ctx_vm_match = cmd_q.ctx_vm_match;
  assign inv_idle = state_q == INV_IDLE;
  assign inv_block = block_q;
  assign ptlb_sd_inv_done = done_q;
  // Straight from a flop, because it fans out to every valid bit
  assign inv_clear_all = clear_q;
  assign inv_reading = state_q == INV_READ;

  // 1 GiB entry matched in this cycle, one-hot, over the first eight read
  // cycles
  logic [GIGA_ENTRIES-1:0] giga_pick_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      giga_pick_q <= '0;
    end else if (accept) begin
      giga_pick_q <= GIGA_ENTRIES'(1);
    end else if (inv_reading) begin
      giga_pick_q <= giga_pick_q << 1;
    end
  end

  assign inv_giga_pick = inv_reading ? giga_pick_q : '0;

  // Read position: the step counts rows for a scan and pages for a probe
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_q <= '0;
    end else if (accept) begin
      step_q <= '0;
    end else if (inv_reading) begin
      step_q <= step_next;
    end
  end

  // Only page bits 16:0 pick a row (7:0 for ways 0 to 2, 16:9 for way 3). A
  // probe spans at most sixteen pages, so its last step is the low bits of
  // last minus first.
  logic [ROW_PAGE_W-1:0] read_page_q;
  logic [   PROBE_W-1:0] probe_span;
  logic [   PROBE_W-1:0] probe_end;
  logic                  page_clk;

  assign step_next = step_q + STEP_W'(1);

  cpt_clock_gate u_page_gate (
      .clk      (clk),
      .enable   (accept || inv_reading),
      .gated_clk(page_clk)
  );

  // The page of the next read is ready in a flop, so the SRAM address and the
  // valid-bit read start there. A scan row r reads set r of every way, which
  // is page bits 7:0 for ways 0 to 2 and page bits 16:9 for way 3.
  always_ff @(posedge page_clk) begin
    if (accept) begin
      read_page_q <= (sd_ptlb_inv.mode == PTLB_INV_PROBE) ?
          sd_ptlb_inv.cmd.first_page[ROW_PAGE_W-1:0] : '0;
    end else if (scan_mode) begin
      read_page_q <= {step_next, 1'b0, step_next};
    end else begin
      read_page_q <= read_page_q + ROW_PAGE_W'(1);
    end
  end

  assign probe_span = cmd_q.cmd.last_page[PROBE_W-1:0] - cmd_q.cmd.first_page[PROBE_W-1:0];
  assign probe_end = (probe_span < PROBE_W'(GIGA_ENTRIES - 1)) ? PROBE_W'(GIGA_ENTRIES - 1) : probe_span;

  assign inv_read_page = PN_W'(read_page_q);

  always_comb begin
    if (scan_mode) begin
      inv_read  = inv_reading;
      read_last = step_q == STEP_W'(PTLB_SETS - 1);
    end else begin
      inv_read  = inv_reading && (step_q[PROBE_W-1:0] <= probe_span);
      read_last = step_q[PROBE_W-1:0] == probe_end;
    end
  end

  // Row compare
  logic [PTLB_WAYS-1:0] way_match;
  logic [PTLB_WAYS-1:0] way_split;

  for (genvar w = 0; w < PTLB_WAYS; w++) begin : g_way
    cpt_page_tlb_inv_match u_match (
        .cmd_op          (cmd_q.cmd.op),
        .cmd_stage_vs    (cmd_q.cmd.stage_vs),
        .cmd_asid_all    (cmd_q.cmd.asid_all),
        .cmd_first_page  (cmd_q.cmd.first_page),
        .cmd_last_page   (cmd_q.cmd.last_page),
        .entry_stage     (way_entry[w].stage),
        .entry_page      (way_page[w]),
        .entry_leaf_size (way_entry[w].leaf_size),
        .entry_global    (way_entry[w].perm_s1.g),
        .entry_asid_equal(way_entry[w].asid == cmd_q.cmd.asid),
        .entry_vmid_equal(cmd_q.cmd.vmid_all || (way_entry[w].vmid == cmd_q.cmd.vmid)),
        .entry_match     (way_match[w])
    );

    assign way_split[w] = (way_entry[w].stage == STAGE_VSG) &&
        (way_entry[w].size < way_entry[w].leaf_size);
  end

  assign inv_clear = {PTLB_WAYS{compare_q}} & way_valid & way_match;

  // Split flag. A scan clears it only if no split entry is left anywhere.
  // Fills never land while we are busy, so none can slip past the scan.
  assign found_row = compare_q && |(way_valid & way_split & ~way_match);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      found_q <= 1'b0;
    end else if (accept) begin
      found_q <= 1'b0;
    end else if (found_row || giga_split_left) begin
      found_q <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      split_q <= 1'b0;
    end else if (split_fill) begin
      split_q <= 1'b1;
    end else if ((state_q == INV_LAST) && (cmd_q.mode == PTLB_INV_SCAN)) begin
      split_q <= found_q || found_row;
    end
  end

  assign ptlb_sd_split_possible = split_q;

endmodule
