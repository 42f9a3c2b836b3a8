// Persist-ordering controller ingress
//
// Each AW is checked against the line and burst rules, classified against the
// persistent windows, stamped with the current epoch and given the lowest free
// slot. Accepted AWs wait in order for their W beats, which go one per cycle
// into the data buffer at slot*4 + beat, and the last beat marks the slot
// filled. A malformed write also takes a slot, but its AWLEN+1 beats are
// dropped.

module cpt_persist_ingress
  import cpt_persist_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             l2_awvalid,
    output logic                             l2_awready,
    input  paxi_aw_t                         l2_aw,
    input  logic                             l2_wvalid,
    output logic                             l2_wready,
    // WLAST is checked against AWLEN in the checker, never used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  paxi_w_t                          l2_w,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                             regs_ingress_order_enable,
    input  window_t      [  NUM_WINDOWS-1:0] regs_ingress_windows,
    output logic                             ingress_regs_malformed,
    output logic                             ingress_regs_persist_write,
    input  logic         [     PEPOCH_W-1:0] epoch_ingress_current,
    output logic                             ingress_epoch_persist_valid,
    output logic         [     PEPOCH_W-1:0] ingress_epoch_persist_epoch,
    input  logic         [   NUM_PSLOTS-1:0] slots_ingress_free,
    output logic                             ingress_slots_alloc_valid,
    output logic         [      PSLOT_W-1:0] ingress_slots_alloc_slot,
    output pslot_write_t                     ingress_slots_alloc_write,
    output logic                             ingress_slots_filled_valid,
    output logic         [      PSLOT_W-1:0] ingress_slots_filled_slot,
    output logic                             ingress_buffer_write_valid,
    output logic         [BUFFER_ADDR_W-1:0] ingress_buffer_write_addr,
    output logic         [ BEAT_STORE_W-1:0] ingress_buffer_write_data
);

  localparam int unsigned QUEUE_PTR_W = PSLOT_W + 1;
  localparam int unsigned SIZE_W = 3;
  localparam int unsigned SPAN_W = LINE_OFFSET_W + 1;
  localparam logic [SIZE_W-1:0] MAX_SIZE = SIZE_W'(4);
  localparam logic [PAXI_LEN_W-1:0] MAX_LEN = PAXI_LEN_W'(BEATS_PER_LINE - 1);

  localparam int unsigned CHUNK_W = 15;
  localparam int unsigned CHUNKS = (PAGE_NUM_W + CHUNK_W - 1) / CHUNK_W;

  // One accepted AW waiting for its W beats
  typedef struct packed {
    logic [PSLOT_W-1:0]    slot;
    logic [PAXI_LEN_W-1:0] len;
    logic                  malformed;
  } wait_entry_t;

  logic aw_fire;
  logic w_fire;
  logic w_last;
  logic slot_found;
  logic [PSLOT_W-1:0] free_slot;

  logic burst_bad;
  logic size_bad;
  logic len_bad;
  logic [LINE_OFFSET_W-1:0] size_mask;
  logic [LINE_OFFSET_W-1:0] start_offset;
  logic [BEAT_W:0] burst_beats;
  logic [SPAN_W-1:0] burst_bytes;
  logic [SPAN_W-1:0] end_offset;
  logic incr_crosses;
  logic wrap_bad;
  logic malformed;
  logic [NUM_WINDOWS-1:0] window_hit;
  logic [PAGE_NUM_W-1:0] page;
  logic persistent;
  pslot_write_t alloc_write;

  wait_entry_t wait_q[NUM_PSLOTS];
  logic [QUEUE_PTR_W-1:0] wait_head_q;
  logic [QUEUE_PTR_W-1:0] wait_tail_q;
  logic wait_empty;
  wait_entry_t wait_head;
  logic [PAXI_LEN_W-1:0] beat_q;

  // A 44-bit ripple from the port misses the epoch unit's flops, so the page
  // is compared in chunks of 15 bits joined by a tree. The lowest chunk's
  // ripple starts as equal, so it gives >= and needs no equal term.
  function automatic logic page_at_least(input logic [PAGE_NUM_W-1:0] page_value,
                                         input logic [PAGE_NUM_W-1:0] bound);
    logic [CHUNKS-1:0] greater;
    logic [CHUNKS-1:0] equal;
    logic result;
    for (int c = 0; c < CHUNKS; c++) begin
      greater[c] = c == 0;
      equal[c]   = 1'b1;
      for (int b = c * CHUNK_W; b < (c + 1) * CHUNK_W && b < PAGE_NUM_W; b++) begin
        greater[c] = (page_value[b] && !bound[b]) || (page_value[b] == bound[b] && greater[c]);
        equal[c]   = equal[c] && page_value[b] == bound[b];
      end
    end
    result = greater[0];
    for (int c = 1; c < CHUNKS; c++) begin
      result = greater[c] || (equal[c] && result);
    end
    return result;
  endfunction

  // Lowest free slot
  always_comb begin
    slot_found = 1'b0;
    free_slot  = '0;
    for (int s = NUM_PSLOTS - 1; s >= 0; s--) begin
      if (slots_ingress_free[s]) begin
        slot_found = 1'b1;
        free_slot  = PSLOT_W'(s);
      end
    end
  end

  assign l2_awready = slot_found;
  assign aw_fire = l2_awvalid && l2_awready;

  // Line and burst checks
  assign burst_bad = (l2_aw.burst == BURST_FIXED) || (l2_aw.burst == BURST_RSVD);
  assign size_bad = l2_aw.size > MAX_SIZE;
  assign len_bad = l2_aw.len > MAX_LEN;
  assign size_mask = LINE_OFFSET_W'((1 << l2_aw.size) - 1);
  assign start_offset = l2_aw.addr[LINE_OFFSET_W-1:0] & ~size_mask;
  assign burst_beats = {1'b0, l2_aw.len[BEAT_W-1:0]} + 1'b1;
  assign burst_bytes = SPAN_W'(burst_beats) << l2_aw.size;
  assign end_offset = SPAN_W'(start_offset) + burst_bytes - SPAN_W'(1);
  assign incr_crosses = end_offset[LINE_OFFSET_W];
  assign wrap_bad = (l2_aw.len != PAXI_LEN_W'(1) && l2_aw.len != PAXI_LEN_W'(3))
      || ((l2_aw.addr[LINE_OFFSET_W-1:0] & size_mask) != '0);

  always_comb begin
    malformed = burst_bad || size_bad || len_bad;
    if (!malformed && l2_aw.burst == BURST_INCR) begin
      malformed = incr_crosses;
    end else if (!malformed && l2_aw.burst == BURST_WRAP) begin
      malformed = wrap_bad;
    end
  end

  // Window classification
  assign page = l2_aw.addr[PAXI_ADDR_W-1:PAGE_OFFSET_W];

  always_comb begin
    for (int w = 0; w < NUM_WINDOWS; w++) begin
      window_hit[w] = regs_ingress_windows[w].enable && page_at_least(
          page, regs_ingress_windows[w].base) && page_at_least(regs_ingress_windows[w].limit, page);
    end
  end

  assign persistent = regs_ingress_order_enable && !malformed && (|window_hit);

  // Slot allocation
  always_comb begin
    alloc_write            = '0;
    alloc_write.aw         = l2_aw;
    alloc_write.epoch      = epoch_ingress_current;
    alloc_write.persistent = persistent;
    alloc_write.malformed  = malformed;
  end

  assign ingress_slots_alloc_valid = aw_fire;
  assign ingress_slots_alloc_slot = free_slot;
  assign ingress_slots_alloc_write = alloc_write;

  assign ingress_epoch_persist_valid = aw_fire && persistent;
  assign ingress_epoch_persist_epoch = epoch_ingress_current;
  assign ingress_regs_persist_write = aw_fire && persistent;
  assign ingress_regs_malformed = aw_fire && malformed;

  // AWs waiting for W, in AW order
  assign wait_empty = wait_head_q == wait_tail_q;
  assign wait_head = wait_q[wait_head_q[PSLOT_W-1:0]];

  always_ff @(posedge clk) begin
    if (aw_fire) begin
      wait_q[wait_tail_q[PSLOT_W-1:0]] <= '{
          slot: free_slot,
          len: l2_aw.len,
          malformed: malformed
      };
    end
  end

  assign l2_wready = !wait_empty;
  assign w_fire = l2_wvalid && l2_wready;
  assign w_last = beat_q == wait_head.len;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_tail_q <= '0;
    end else if (aw_fire) begin
      wait_tail_q <= wait_tail_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_head_q <= '0;
    end else if (w_fire && w_last) begin
      wait_head_q <= wait_head_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_q <= '0;
    end else if (w_fire) begin
      beat_q <= w_last ? '0 : beat_q + 1'b1;
    end
  end

  // Beats into the buffer, last beat fills the slot
  assign ingress_buffer_write_valid = w_fire && !wait_head.malformed;
  assign ingress_buffer_write_addr  = {wait_head.slot, beat_q[BEAT_W-1:0]};
  assign ingress_buffer_write_data  = {l2_w.data, l2_w.strb};

  assign ingress_slots_filled_valid = w_fire && w_last;
  assign ingress_slots_filled_slot  = wait_head.slot;

endmodule
