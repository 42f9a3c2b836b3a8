// 1 GiB page array of the page TLB
//
// Eight fully associative entries in flops, tagged by context index. A lookup
// compares and selects in stage 1 and registers the chosen hit into stage 2,
// so a fill or invalidation that lands at the end of stage 1 cannot change a
// hit already selected. Fills take an invalid or same-key entry first and
// otherwise replace round-robin. An invalidation command matches one entry
// per cycle, entry k in its k-th read cycle, while nothing else can reach the
// array.

module cpt_giga_array
  import cpt_pkg::*;
#(
    localparam int unsigned GIGA_IDX_W = $clog2(GIGA_ENTRIES),
    localparam int unsigned GIGA_BITS  = 18
) (
    input logic clk,
    input logic rst_n,

    // Lookup
    input  stage_e                                   lookup_stage_s1,
    input  logic   [PN_W-GIGA_BITS-1:0]              lookup_page_s1,
    input  logic   [               1:0]              ctx_cur_valid,
    input  logic   [               1:0][  CTX_W-1:0] ctx_cur_idx,
    input  logic   [               1:0][NUM_CTX-1:0] ctx_cur_vm_mask,
    input  logic   [     GIGA_BITS-1:0]              lookup_offset_s2,
    output logic                                     giga_hit_s2,
    output hit_t                                     giga_hit_data_s2,

    // Fill and context eviction. The fill's stage and page come in as the
    // lookup key in its slot cycle.
    input logic              fill_slot,
    input logic              giga_fill_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // Size and context were resolved by the page TLB, the epoch by the walker
    input fill_t             giga_fill,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic  [CTX_W-1:0] ctx_alloc_idx,
    input logic              ctx_evict_valid,
    input logic  [CTX_W-1:0] ctx_evict_idx,

    // Invalidation
    input  logic [GIGA_ENTRIES-1:0] inv_giga_pick,
    input  logic                    inv_clear_all,
    /* verilator lint_off UNUSEDSIGNAL */
    // ASID and VMID arrive as context masks
    input  cmd_t                    inv_cmd,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [     NUM_CTX-1:0] inv_ctx_match,
    input  logic [     NUM_CTX-1:0] inv_ctx_vm_match,
    output logic                    giga_split_left
);

  localparam int unsigned PAYLOAD_W = $bits(giga_entry_t) - 1;

  logic        [GIGA_ENTRIES-1:0] valid_q;
  giga_entry_t [GIGA_ENTRIES-1:0] entry;
  logic        [  GIGA_IDX_W-1:0] rr_q;

  // Lookup compare and select
  typedef struct packed {
    logic [PPN_W-GIGA_BITS-1:0] ppn;
    pte_perm_t                  perm_s1;
    pte_perm_t                  perm_g;
  } giga_hit_t;

  logic                         key_virt;
  logic      [       CTX_W-1:0] key_ctx;
  logic                         key_ctx_valid;
  logic                         key_global;
  logic      [GIGA_ENTRIES-1:0] lookup_match;
  logic      [GIGA_ENTRIES-1:0] lookup_select;
  giga_hit_t                    lookup_hit_data;
  giga_hit_t                    hit_data_s2_q;

  // In a fill slot the same compare finds the fill's duplicates, with the
  // fill's own context index and its global bit.
  assign key_virt = lookup_stage_s1 != STAGE_S;
  assign key_ctx = fill_slot ? ctx_alloc_idx : ctx_cur_idx[key_virt];
  assign key_ctx_valid = fill_slot || ctx_cur_valid[key_virt];
  assign key_global = fill_slot && giga_fill.perm_s1.g;

  // G-stage entries belong to a VMID, not to an address space, so they match
  // every context of that VMID the way global entries do.
  always_comb begin
    for (int i = 0; i < GIGA_ENTRIES; i++) begin
      logic own;
      own = key_ctx_valid && (entry[i].ctx == key_ctx);
      lookup_match[i] = entry[i].valid &&
          (entry[i].stage == lookup_stage_s1) &&
          (entry[i].page == lookup_page_s1) &&
          ((entry[i].perm_s1.g || (entry[i].stage == STAGE_G) || key_global) ?
              (ctx_cur_vm_mask[key_virt][entry[i].ctx] || (fill_slot && own)) : own);
    end
  end

  // Lowest index wins if a stale duplicate ever survives
  assign lookup_select = lookup_match & ~(lookup_match - GIGA_ENTRIES'(1));

  always_comb begin
    lookup_hit_data = '0;
    for (int i = 0; i < GIGA_ENTRIES; i++) begin
      if (lookup_select[i]) begin
        lookup_hit_data.ppn = entry[i].ppn;
        lookup_hit_data.perm_s1 = entry[i].perm_s1;
        lookup_hit_data.perm_g = entry[i].perm_g;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      giga_hit_s2 <= 1'b0;
    end else begin
      giga_hit_s2 <= |lookup_match;
    end
  end

  always_ff @(posedge clk) begin
    hit_data_s2_q <= lookup_hit_data;
  end

  // The page offset comes from the page TLB's own stage-2 key
  always_comb begin
    giga_hit_data_s2.ppn = {hit_data_s2_q.ppn, lookup_offset_s2};
    giga_hit_data_s2.size = SIZE_1G;
    giga_hit_data_s2.perm_s1 = hit_data_s2_q.perm_s1;
    giga_hit_data_s2.perm_g = hit_data_s2_q.perm_g;
  end

  // Fill placement
  logic        [GIGA_ENTRIES-1:0] fill_duplicate;
  logic        [GIGA_ENTRIES-1:0] fill_free;
  logic        [GIGA_ENTRIES-1:0] fill_free_first;
  logic        [  GIGA_IDX_W-1:0] fill_victim;
  logic        [GIGA_ENTRIES-1:0] fill_set;
  /* verilator lint_off UNUSEDSIGNAL */
  // The valid field is held in valid_q
  giga_entry_t                    fill_entry;
  /* verilator lint_on UNUSEDSIGNAL */

  assign fill_duplicate = lookup_match;

  assign fill_free = ~valid_q | fill_duplicate;
  assign fill_free_first = fill_free & ~(fill_free - GIGA_ENTRIES'(1));

  always_comb begin
    fill_victim = rr_q;
    for (int i = GIGA_ENTRIES - 1; i >= 0; i--) begin
      if (fill_free_first[i]) begin
        fill_victim = GIGA_IDX_W'(i);
      end
    end
  end

  always_comb begin
    for (int i = 0; i < GIGA_ENTRIES; i++) begin
      fill_set[i] = giga_fill_valid && (fill_victim == GIGA_IDX_W'(i));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rr_q <= '0;
    end else if (giga_fill_valid && (fill_free == '0)) begin
      rr_q <= rr_q + GIGA_IDX_W'(1);
    end
  end

  always_comb begin
    fill_entry = '0;
    fill_entry.stage = giga_fill.stage;
    fill_entry.ctx = ctx_alloc_idx;
    fill_entry.page = giga_fill.page[PN_W-1:GIGA_BITS];
    fill_entry.leaf_size = giga_fill.leaf_size;
    fill_entry.ppn = giga_fill.ppn[PPN_W-1:GIGA_BITS];
    fill_entry.perm_s1 = giga_fill.perm_s1;
    fill_entry.perm_g = giga_fill.perm_g;
  end

  // Payload behind a clock gate. The valid bit lives in its own reset flop.
  for (genvar i = 0; i < GIGA_ENTRIES; i++) begin : g_entry
    logic                 payload_clk;
    logic [PAYLOAD_W-1:0] payload_q;

    cpt_clock_gate u_payload_gate (
        .clk      (clk),
        .enable   (fill_set[i]),
        .gated_clk(payload_clk)
    );

    always_ff @(posedge payload_clk) begin
      payload_q <= fill_entry[PAYLOAD_W-1:0];
    end

    assign entry[i] = giga_entry_t'({valid_q[i], payload_q});
  end

  // Invalidation match of the entry picked for this cycle
  /* verilator lint_off UNUSEDSIGNAL */
  // The match reads the key fields only
  giga_entry_t inv_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        inv_match;

  always_comb begin
    inv_entry = '0;
    for (int i = 0; i < GIGA_ENTRIES; i++) begin
      inv_entry = inv_entry | (inv_giga_pick[i] ? entry[i] : '0);
    end
  end

  cpt_page_tlb_inv_match u_match (
      .cmd_op          (inv_cmd.op),
      .cmd_stage_vs    (inv_cmd.stage_vs),
      .cmd_asid_all    (inv_cmd.asid_all),
      .cmd_first_page  (inv_cmd.first_page),
      .cmd_last_page   (inv_cmd.last_page),
      .entry_stage     (inv_entry.stage),
      .entry_page      ({inv_entry.page, GIGA_BITS'(0)}),
      .entry_leaf_size (inv_entry.leaf_size),
      .entry_global    (inv_entry.perm_s1.g),
      .entry_asid_equal(inv_ctx_match[inv_entry.ctx]),
      .entry_vmid_equal(inv_ctx_vm_match[inv_entry.ctx]),
      .entry_match     (inv_match)
  );

  assign giga_split_left = |(inv_giga_pick & valid_q) && !inv_match &&
      (inv_entry.stage == STAGE_VSG) && (inv_entry.leaf_size > SIZE_1G);

  // Valid bits. A fill wins over an eviction of its own context index.
  logic [GIGA_ENTRIES-1:0] evict_clear;
  logic [GIGA_ENTRIES-1:0] valid_d;

  always_comb begin
    for (int i = 0; i < GIGA_ENTRIES; i++) begin
      evict_clear[i] = ctx_evict_valid && (entry[i].ctx == ctx_evict_idx);
    end
  end

  always_comb begin
    valid_d = valid_q;
    if (giga_fill_valid) begin
      valid_d = valid_d & ~fill_duplicate;
    end
    valid_d = valid_d & ~evict_clear;
    if (inv_match) begin
      valid_d = valid_d & ~inv_giga_pick;
    end
    valid_d = valid_d | fill_set;
    if (inv_clear_all) begin
      valid_d = '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= valid_d;
    end
  end

endmodule
