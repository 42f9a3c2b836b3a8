// Page TLB
//
// Four single-port SRAM ways hold 4 KiB pages (ways 0 to 2, set page[7:0])
// and 4 KiB or 2 MiB pages (way 3, set page[16:9]); their valid bits are
// flops. A lookup reads all four ways in stage 1 and compares in stage 2,
// next to the 1 GiB array, whose hit wins. Fills and invalidations borrow the
// SRAM by holding the front end for a cycle first. A 4 KiB fill writes its
// victim and reads the other three candidates in the same cycle. Valid bits
// change only in stage 2: the victim's is set there, in the same write that
// drops any other candidate holding the same key.

module cpt_page_tlb
  import cpt_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Lookup
    input  logic        lookup_tlb_valid_s1,
    input  lookup_key_t lookup_tlb_key_s1,
    output logic        ptlb_lookup_hit_s2,
    output hit_t        ptlb_lookup_hit_data_s2,
    output logic        ptlb_lookup_block,

    // Current contexts
    input logic [1:0]              ctx_cur_valid,
    input logic [1:0][  CTX_W-1:0] ctx_cur_idx,
    input logic [1:0][NUM_CTX-1:0] ctx_cur_vm_mask,

    // Fill
    input  logic  walker_ptlb_fill_valid,
    output logic  ptlb_walker_fill_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    // The walker drops stale fills itself, so the epoch is not looked at here
    input  fill_t walker_ptlb_fill,
    /* verilator lint_on UNUSEDSIGNAL */

    // Context allocation for 1 GiB fills
    output logic              ptlb_ctx_alloc_valid,
    output logic              ptlb_ctx_alloc_virt,
    output logic [ASID_W-1:0] ptlb_ctx_alloc_asid,
    output logic [VMID_W-1:0] ptlb_ctx_alloc_vmid,
    input  logic [ CTX_W-1:0] ctx_alloc_idx,
    input  logic              ctx_evict_valid,
    input  logic [ CTX_W-1:0] ctx_evict_idx,

    // Invalidation
    input  logic      sd_ptlb_inv_valid,
    output logic      ptlb_sd_inv_ready,
    input  ptlb_inv_t sd_ptlb_inv,
    output logic      ptlb_sd_inv_done,
    output logic      ptlb_sd_split_possible
);

  localparam int unsigned LARGE_WAY = PTLB_WAYS - 1;
  localparam int unsigned SMALL_WAYS = PTLB_WAYS - 1;
  localparam int unsigned WAY_W = $clog2(PTLB_WAYS);
  localparam int unsigned MEGA_BITS = 9;
  localparam int unsigned GIGA_BITS = 18;
  localparam int unsigned ENTRY_W = $bits(ptlb_entry_t);
  localparam int unsigned PAD_W = PTLB_ROW_W - ENTRY_W;
  localparam int unsigned LFSR_W = 16;
  localparam logic [LFSR_W-1:0] LFSR_TAPS = 16'hB400;
  localparam logic [LFSR_W-1:0] LFSR_SEED = 16'hACE1;

  typedef struct packed {
    stage_e            stage;
    logic [ASID_W-1:0] asid;
    logic [VMID_W-1:0] vmid;
    logic [PN_W-1:0]   page;
    logic              any_asid;
  } compare_key_t;

  // Row addressing
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the set bits of the page are looked at
  function automatic logic [PTLB_SET_W-1:0] way_set(input int unsigned way,
                                                    input logic [PN_W-1:0] page);
    if (way == LARGE_WAY) begin
      return page[MEGA_BITS+:PTLB_SET_W];
    end
    return page[PTLB_SET_W-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [PTLB_TAG_W-1:0] way_tag(input int unsigned way,
                                                    input logic [PN_W-1:0] page);
    if (way == LARGE_WAY) begin
      return {page[PN_W-1:MEGA_BITS+PTLB_SET_W], page[MEGA_BITS-1:0]};
    end
    return page[PN_W-1:PTLB_SET_W];
  endfunction

  function automatic logic [PN_W-1:0] way_page(
      input int unsigned way, input logic [PTLB_SET_W-1:0] set, input logic [PTLB_TAG_W-1:0] tag);
    if (way == LARGE_WAY) begin
      return {tag[PTLB_TAG_W-1:MEGA_BITS], set, tag[MEGA_BITS-1:0]};
    end
    return {tag, set};
  endfunction

  // Invalidation sequencer
  logic                                     inv_idle;
  logic                                     inv_block;
  logic                                     inv_read;
  logic        [        PN_W-1:0]           inv_read_page;
  cmd_t                                     inv_cmd;
  logic        [     NUM_CTX-1:0]           inv_ctx_match;
  logic        [     NUM_CTX-1:0]           inv_ctx_vm_match;
  logic                                     inv_reading;
  logic        [GIGA_ENTRIES-1:0]           inv_giga_pick;
  logic                                     inv_clear_all;
  logic        [   PTLB_WAYS-1:0]           inv_clear;
  ptlb_entry_t [   PTLB_WAYS-1:0]           way_entry;
  logic        [   PTLB_WAYS-1:0][PN_W-1:0] way_entry_page;
  logic        [   PTLB_WAYS-1:0]           row_valid;
  logic                                     split_fill;
  logic                                     giga_split_left;

  cpt_page_tlb_inv u_inv (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .sd_ptlb_inv_valid     (sd_ptlb_inv_valid),
      .ptlb_sd_inv_ready     (ptlb_sd_inv_ready),
      .sd_ptlb_inv           (sd_ptlb_inv),
      .ptlb_sd_inv_done      (ptlb_sd_inv_done),
      .ptlb_sd_split_possible(ptlb_sd_split_possible),
      .inv_idle              (inv_idle),
      .inv_block             (inv_block),
      .inv_read              (inv_read),
      .inv_reading           (inv_reading),
      .inv_read_page         (inv_read_page),
      .inv_cmd               (inv_cmd),
      .inv_ctx_match         (inv_ctx_match),
      .inv_ctx_vm_match      (inv_ctx_vm_match),
      .inv_giga_pick         (inv_giga_pick),
      .inv_clear_all         (inv_clear_all),
      .way_entry             (way_entry),
      .way_page              (way_entry_page),
      .way_valid             (row_valid),
      .inv_clear             (inv_clear),
      .split_fill            (split_fill),
      .giga_split_left       (giga_split_left)
  );

  // Fill slot: hold the front end in one cycle, write in the next
  logic fill_arm_q;
  logic fill_slot_q;
  logic fill_accept;
  logic fill_giga;
  logic fill_large;
  logic fill_sram;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_arm_q  <= 1'b0;
      fill_slot_q <= 1'b0;
    end else begin
      fill_arm_q <= walker_ptlb_fill_valid && inv_idle && !sd_ptlb_inv_valid &&
          !fill_arm_q && !fill_slot_q;
      fill_slot_q <= fill_arm_q;
    end
  end

  assign ptlb_lookup_block = fill_arm_q || inv_block;
  assign ptlb_walker_fill_ready = fill_slot_q;
  assign fill_accept = walker_ptlb_fill_valid && fill_slot_q;
  assign fill_giga = (walker_ptlb_fill.size == SIZE_1G) || (walker_ptlb_fill.size == SIZE_512G);
  assign fill_large = walker_ptlb_fill.size == SIZE_2M;
  assign fill_sram = fill_accept && !fill_giga;
  assign split_fill = fill_accept && (walker_ptlb_fill.stage == STAGE_VSG) &&
      (walker_ptlb_fill.size < walker_ptlb_fill.leaf_size);

  assign ptlb_ctx_alloc_valid = fill_accept && fill_giga;
  assign ptlb_ctx_alloc_virt = walker_ptlb_fill.stage != STAGE_S;
  assign ptlb_ctx_alloc_asid = walker_ptlb_fill.asid;
  assign ptlb_ctx_alloc_vmid = walker_ptlb_fill.vmid;

  // Victim: first invalid candidate, otherwise lfsr_q[1:0]. The LFSR steps on
  // every 4 KiB fill.
  logic [   LFSR_W-1:0] lfsr_q;
  logic [PTLB_WAYS-1:0] fill_candidate_valid;
  logic [PTLB_WAYS-1:0] read_valid;
  logic [    WAY_W-1:0] fill_victim;

  assign fill_candidate_valid = read_valid;

  always_comb begin
    fill_victim = lfsr_q[WAY_W-1:0];
    for (int w = PTLB_WAYS - 1; w >= 0; w--) begin
      if (!fill_candidate_valid[w]) begin
        fill_victim = WAY_W'(w);
      end
    end
    if (fill_large) begin
      fill_victim = WAY_W'(LARGE_WAY);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lfsr_q <= LFSR_SEED;
    end else if (fill_sram && !fill_large) begin
      lfsr_q <= (lfsr_q >> 1) ^ (lfsr_q[0] ? LFSR_TAPS : '0);
    end
  end

  // Fill rows. A 2 MiB entry keeps page[8:0] of its tag at zero.
  ptlb_entry_t            fill_entry;
  ptlb_entry_t            fill_entry_large;
  logic        [PN_W-1:0] fill_large_page;

  assign fill_large_page = fill_large ?
      {walker_ptlb_fill.page[PN_W-1:MEGA_BITS], MEGA_BITS'(0)} : walker_ptlb_fill.page;

  always_comb begin
    fill_entry.tag = way_tag(0, walker_ptlb_fill.page);
    fill_entry.stage = walker_ptlb_fill.stage;
    fill_entry.asid = walker_ptlb_fill.asid;
    fill_entry.vmid = walker_ptlb_fill.vmid;
    fill_entry.size = walker_ptlb_fill.size;
    fill_entry.leaf_size = walker_ptlb_fill.leaf_size;
    fill_entry.ppn = walker_ptlb_fill.ppn;
    fill_entry.perm_s1 = walker_ptlb_fill.perm_s1;
    fill_entry.perm_g = walker_ptlb_fill.perm_g;
    fill_entry_large = fill_entry;
    fill_entry_large.tag = way_tag(LARGE_WAY, fill_large_page);
  end

  // SRAM users by priority: invalidation, fill, lookup
  logic                                   lookup_read;
  logic   [     PN_W-1:0]                 read_page;
  stage_e                                 read_stage;
  logic   [PTLB_WAYS-1:0]                 ram_ce;
  logic   [PTLB_WAYS-1:0]                 ram_we;
  logic   [PTLB_WAYS-1:0][PTLB_SET_W-1:0] ram_addr;
  logic   [PTLB_WAYS-1:0][PTLB_ROW_W-1:0] ram_wdata;
  /* verilator lint_off UNUSEDSIGNAL */
  // The pad bits above the entry are written as zero and never read
  logic   [PTLB_WAYS-1:0][PTLB_ROW_W-1:0] ram_rdata;
  /* verilator lint_on UNUSEDSIGNAL */

  assign lookup_read = lookup_tlb_valid_s1 && !inv_reading && !fill_slot_q;

  always_comb begin
    if (inv_reading) begin
      read_page = inv_read_page;
    end else if (fill_slot_q) begin
      read_page = walker_ptlb_fill.page;
    end else begin
      read_page = lookup_tlb_key_s1.page;
    end
  end

  assign read_stage = fill_slot_q ? walker_ptlb_fill.stage : lookup_tlb_key_s1.stage;

  for (genvar w = 0; w < PTLB_WAYS; w++) begin : g_way
    assign ram_addr[w] = way_set(w, read_page);
    assign ram_we[w] = fill_sram && (fill_victim == WAY_W'(w));
    assign ram_ce[w] = inv_read || lookup_read || (fill_sram && (!fill_large || (w == LARGE_WAY)));
    assign ram_wdata[w] = {PAD_W'(0), (w == LARGE_WAY) ? fill_entry_large : fill_entry};

    cpt_ram_1rw #(
        .DEPTH(PTLB_SETS),
        .WIDTH(PTLB_ROW_W)
    ) u_ram (
        .clk  (clk),
        .ce   (ram_ce[w]),
        .we   (ram_we[w]),
        .addr (ram_addr[w]),
        .wdata(ram_wdata[w]),
        .rdata(ram_rdata[w])
    );
  end

  // Stage 2 registers. The compare key serves both a lookup and the
  // duplicate check of a fill.
  compare_key_t                 compare_key_q;
  logic                         lookup_valid_s2_q;
  logic                         dedup_valid_q;
  logic         [PTLB_WAYS-1:0] dedup_ways_q;
  logic         [PTLB_WAYS-1:0] fill_set_q;
  logic                         valid_write_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_valid_s2_q <= 1'b0;
      dedup_valid_q <= 1'b0;
      dedup_ways_q <= '0;
      fill_set_q <= '0;
      valid_write_q <= 1'b0;
    end else begin
      lookup_valid_s2_q <= lookup_read;
      dedup_valid_q <= fill_sram && !fill_large;
      dedup_ways_q <= ~(PTLB_WAYS'(1) << fill_victim);
      fill_set_q <= ram_we;
      valid_write_q <= fill_sram || inv_read;
    end
  end

  always_ff @(posedge clk) begin
    compare_key_q.page <= read_page;
    if (fill_slot_q) begin
      compare_key_q.stage <= walker_ptlb_fill.stage;
      compare_key_q.asid <= walker_ptlb_fill.asid;
      compare_key_q.vmid <= walker_ptlb_fill.vmid;
      compare_key_q.any_asid <= walker_ptlb_fill.perm_s1.g;
    end else begin
      compare_key_q.stage <= lookup_tlb_key_s1.stage;
      compare_key_q.asid <= lookup_tlb_key_s1.asid;
      compare_key_q.vmid <= lookup_tlb_key_s1.vmid;
      compare_key_q.any_asid <= 1'b0;
    end
  end

  // Stage 2 compare. A valid bit cleared in this cycle still counts here.
  logic [PTLB_WAYS-1:0][PTLB_SET_W-1:0] row_set;
  logic [PTLB_WAYS-1:0]                 way_hit;
  logic [PTLB_WAYS-1:0]                 way_mega;
  logic [PTLB_WAYS-1:0]                 way_select;
  logic [PTLB_WAYS-1:0]                 dedup_clear;
  hit_t                                 sram_hit_data;

  for (genvar w = 0; w < PTLB_WAYS; w++) begin : g_compare
    logic [PTLB_TAG_W-1:0] key_tag;
    logic                  tag_hit;
    logic                  asid_hit;
    logic                  vmid_hit;
    logic                  context_hit;

    assign way_entry[w] = ptlb_entry_t'(ram_rdata[w][ENTRY_W-1:0]);
    assign row_set[w] = way_set(w, compare_key_q.page);
    assign way_entry_page[w] = way_page(w, row_set[w], way_entry[w].tag);
    assign key_tag = way_tag(w, compare_key_q.page);
    assign way_mega[w] = (w == LARGE_WAY) && (way_entry[w].size == SIZE_2M);
    assign tag_hit = (way_entry[w].tag[PTLB_TAG_W-1:MEGA_BITS] == key_tag[PTLB_TAG_W-1:MEGA_BITS]) &&
        (way_mega[w] || (way_entry[w].tag[MEGA_BITS-1:0] == key_tag[MEGA_BITS-1:0]));
    assign asid_hit = (way_entry[w].asid == compare_key_q.asid) || way_entry[w].perm_s1.g ||
        compare_key_q.any_asid;
    assign vmid_hit = way_entry[w].vmid == compare_key_q.vmid;

    always_comb begin
      unique case (compare_key_q.stage)
        STAGE_S: context_hit = asid_hit;
        STAGE_G: context_hit = vmid_hit;
        default: context_hit = vmid_hit && asid_hit;
      endcase
    end

    assign way_hit[w] = row_valid[w] && (way_entry[w].stage == compare_key_q.stage) && tag_hit &&
        context_hit;
    assign dedup_clear[w] = dedup_valid_q && dedup_ways_q[w] && way_hit[w];
  end

  // Lowest way wins if a 4 KiB page and its 2 MiB page both hit
  assign way_select = way_hit & ~(way_hit - PTLB_WAYS'(1));

  always_comb begin
    sram_hit_data = '0;
    for (int unsigned w = 0; w < PTLB_WAYS; w++) begin
      if (way_select[w]) begin
        sram_hit_data.ppn = way_mega[w] ?
            {way_entry[w].ppn[PPN_W-1:MEGA_BITS], compare_key_q.page[MEGA_BITS-1:0]} :
            way_entry[w].ppn;
        sram_hit_data.size = way_mega[w] ? SIZE_2M : SIZE_4K;
        sram_hit_data.perm_s1 = way_entry[w].perm_s1;
        sram_hit_data.perm_g = way_entry[w].perm_g;
      end
    end
  end

  // 1 GiB array
  logic giga_hit_s2;
  hit_t giga_hit_data_s2;

  cpt_giga_array u_giga (
      .clk             (clk),
      .rst_n           (rst_n),
      .lookup_stage_s1 (read_stage),
      .lookup_page_s1  (read_page[PN_W-1:GIGA_BITS]),
      .lookup_offset_s2(compare_key_q.page[GIGA_BITS-1:0]),
      .ctx_cur_valid   (ctx_cur_valid),
      .ctx_cur_idx     (ctx_cur_idx),
      .ctx_cur_vm_mask (ctx_cur_vm_mask),
      .giga_hit_s2     (giga_hit_s2),
      .giga_hit_data_s2(giga_hit_data_s2),
      .fill_slot       (fill_slot_q),
      .giga_fill_valid (fill_accept && fill_giga),
      .giga_fill       (walker_ptlb_fill),
      .ctx_alloc_idx   (ctx_alloc_idx),
      .ctx_evict_valid (ctx_evict_valid),
      .ctx_evict_idx   (ctx_evict_idx),
      .inv_giga_pick   (inv_giga_pick),
      .inv_clear_all   (inv_clear_all),
      .inv_cmd         (inv_cmd),
      .inv_ctx_match   (inv_ctx_match),
      .inv_ctx_vm_match(inv_ctx_vm_match),
      .giga_split_left (giga_split_left)
  );

  assign ptlb_lookup_hit_s2 = lookup_valid_s2_q && (giga_hit_s2 || (|way_hit));
  assign ptlb_lookup_hit_data_s2 = giga_hit_s2 ? giga_hit_data_s2 : sram_hit_data;

  // Valid bits, one array per row index. Every write is in stage 2, at the
  // row read in stage 1, and a fill, its duplicate clears and invalidation
  // clears never share a cycle.
  logic [PTLB_WAYS-1:0] valid_clear;

  assign valid_clear = dedup_clear | inv_clear;

  cpt_page_tlb_valid #(
      .WAYS(SMALL_WAYS)
  ) u_small_valid (
      .clk         (clk),
      .rst_n       (rst_n),
      .read_row    (ram_addr[0]),
      .read_valid  (read_valid[SMALL_WAYS-1:0]),
      .row_s2      (row_set[0]),
      .row_valid_s2(row_valid[SMALL_WAYS-1:0]),
      .write_s2    (valid_write_q),
      .set_s2      (fill_set_q[SMALL_WAYS-1:0]),
      .clear_s2    (valid_clear[SMALL_WAYS-1:0]),
      .clear_all   (inv_clear_all)
  );

  cpt_page_tlb_valid #(
      .WAYS(1)
  ) u_large_valid (
      .clk         (clk),
      .rst_n       (rst_n),
      .read_row    (ram_addr[LARGE_WAY]),
      .read_valid  (read_valid[LARGE_WAY]),
      .row_s2      (row_set[LARGE_WAY]),
      .row_valid_s2(row_valid[LARGE_WAY]),
      .write_s2    (valid_write_q),
      .set_s2      (fill_set_q[LARGE_WAY]),
      .clear_s2    (valid_clear[LARGE_WAY]),
      .clear_all   (inv_clear_all)
  );

endmodule
