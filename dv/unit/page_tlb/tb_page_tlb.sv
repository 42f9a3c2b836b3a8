// Unit testbench for cpt_page_tlb

module tb_page_tlb;
  import cpt_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 400000;
  localparam int unsigned RANDOM_CYCLES = 20000;
  localparam int unsigned CLEAR_LATENCY = 2;
  localparam int unsigned SCAN_LATENCY = PTLB_SETS + 2;
  localparam int unsigned PROBE_EXTRA = 2;
  localparam logic [15:0] LFSR_SEED = 16'hACE1;
  localparam logic [15:0] LFSR_TAPS = 16'hB400;
  localparam logic [PN_W-1:0] TOP_PAGE = '1;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #5 clk = ~clk;

  // Ports
  logic                                  lookup_tlb_valid_s1 = 1'b0;
  lookup_key_t                           lookup_tlb_key_s1 = '0;
  logic                                  ptlb_lookup_hit_s2;
  hit_t                                  ptlb_lookup_hit_data_s2;
  logic                                  ptlb_lookup_block;
  logic        [       1:0]              ctx_cur_valid = '0;
  logic        [       1:0][  CTX_W-1:0] ctx_cur_idx = '0;
  logic        [       1:0][NUM_CTX-1:0] ctx_cur_vm_mask = '0;
  logic                                  walker_ptlb_fill_valid = 1'b0;
  logic                                  ptlb_walker_fill_ready;
  fill_t                                 walker_ptlb_fill = '0;
  logic                                  ptlb_ctx_alloc_valid;
  logic                                  ptlb_ctx_alloc_virt;
  logic        [ASID_W-1:0]              ptlb_ctx_alloc_asid;
  logic        [VMID_W-1:0]              ptlb_ctx_alloc_vmid;
  logic        [ CTX_W-1:0]              ctx_alloc_idx;
  logic                                  ctx_evict_valid;
  logic        [ CTX_W-1:0]              ctx_evict_idx;
  logic                                  sd_ptlb_inv_valid = 1'b0;
  logic                                  ptlb_sd_inv_ready;
  ptlb_inv_t                             sd_ptlb_inv = '0;
  logic                                  ptlb_sd_inv_done;
  logic                                  ptlb_sd_split_possible;

  cpt_page_tlb dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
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

  int unsigned errors = 0;
  int unsigned cycle = 0;
  int unsigned lookups_checked = 0;
  int unsigned hits_checked = 0;
  int unsigned fills_seen = 0;
  int unsigned invs_seen = 0;
  int unsigned dedups_seen = 0;
  int unsigned evictions_seen = 0;

  function automatic void fail(string what);
    errors++;
    $error("cycle %0d: %s", cycle, what);
  endfunction

  // Watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: %0d cycles", cycle);
    end
  end

  // ---------------------------------------------------------------------
  // Context table model
  // ---------------------------------------------------------------------

  typedef struct packed {
    logic              valid;
    logic              virt;
    logic [ASID_W-1:0] asid;
    logic [VMID_W-1:0] vmid;
  } ctx_entry_t;

  ctx_entry_t               ctx_table            [NUM_CTX];
  int unsigned              ctx_rr = 0;
  logic        [ASID_W-1:0] snap_asid_s = 16'd1;
  logic        [ASID_W-1:0] snap_asid_vs = 16'd3;
  logic        [VMID_W-1:0] snap_vmid = 14'd3;

  function automatic logic ctx_is_current(ctx_entry_t c);
    if (!c.valid) return 1'b0;
    if (!c.virt) return (c.asid == snap_asid_s) && (c.vmid == '0);
    return (c.asid == snap_asid_vs) && (c.vmid == snap_vmid);
  endfunction

  // Allocation answers in the same cycle
  logic        alloc_found;
  int unsigned alloc_victim;

  always_comb begin
    alloc_found = 1'b0;
    alloc_victim = 0;
    ctx_alloc_idx = '0;
    ctx_evict_valid = 1'b0;
    ctx_evict_idx = '0;
    if (ptlb_ctx_alloc_valid) begin
      for (int i = 0; i < NUM_CTX; i++) begin
        if (!alloc_found && ctx_table[i].valid && (ctx_table[i].virt == ptlb_ctx_alloc_virt) &&
            (ctx_table[i].asid == ptlb_ctx_alloc_asid) &&
            (ctx_table[i].vmid == ptlb_ctx_alloc_vmid)) begin
          alloc_found   = 1'b1;
          ctx_alloc_idx = CTX_W'(i);
        end
      end
      if (!alloc_found) begin
        alloc_victim = NUM_CTX;
        for (int i = NUM_CTX - 1; i >= 0; i--) begin
          if (!ctx_table[i].valid) alloc_victim = i;
        end
        if (alloc_victim == NUM_CTX) begin
          for (int k = NUM_CTX - 1; k >= 0; k--) begin
            if (!ctx_is_current(ctx_table[(ctx_rr+k)%NUM_CTX])) begin
              alloc_victim = (ctx_rr + k) % NUM_CTX;
            end
          end
        end
        ctx_alloc_idx   = CTX_W'(alloc_victim);
        ctx_evict_valid = ctx_table[alloc_victim].valid;
        ctx_evict_idx   = CTX_W'(alloc_victim);
      end
    end
  end

  function automatic logic [NUM_CTX-1:0] ctx_vm_mask_of(logic virt, logic [VMID_W-1:0] vmid);
    logic [NUM_CTX-1:0] mask = '0;
    for (int i = 0; i < NUM_CTX; i++) begin
      mask[i] = ctx_table[i].valid && (ctx_table[i].virt == virt) && (ctx_table[i].vmid == vmid);
    end
    return mask;
  endfunction

  // Registered current-context outputs
  task automatic ctx_update_current();
    ctx_entry_t want[2];
    logic [1:0] cur_valid = '0;
    logic [1:0][CTX_W-1:0] cur_idx = '0;
    want[0] = '{valid: 1'b1, virt: 1'b0, asid: snap_asid_s, vmid: '0};
    want[1] = '{valid: 1'b1, virt: 1'b1, asid: snap_asid_vs, vmid: snap_vmid};
    for (int v = 0; v < 2; v++) begin
      for (int i = 0; i < NUM_CTX; i++) begin
        if (ctx_table[i] == want[v]) begin
          cur_valid[v] = 1'b1;
          cur_idx[v]   = CTX_W'(i);
        end
      end
    end
    ctx_cur_valid <= cur_valid;
    ctx_cur_idx <= cur_idx;
    ctx_cur_vm_mask <= {ctx_vm_mask_of(1'b1, snap_vmid), ctx_vm_mask_of(1'b0, '0)};
  endtask

  // ---------------------------------------------------------------------
  // Contents model
  // ---------------------------------------------------------------------

  typedef struct packed {
    logic              valid;
    stage_e            stage;
    logic [ASID_W-1:0] asid;
    logic [VMID_W-1:0] vmid;
    logic [PN_W-1:0]   page;
    page_size_e        size;
    page_size_e        leaf_size;
    logic [PPN_W-1:0]  ppn;
    pte_perm_t         perm_s1;
    pte_perm_t         perm_g;
    logic [CTX_W-1:0]  ctx;
  } model_entry_t;

  model_entry_t        model_ram              [int];
  model_entry_t        model_giga             [GIGA_ENTRIES];
  int unsigned         model_giga_rr = 0;
  logic         [15:0] model_lfsr = LFSR_SEED;
  logic                model_split = 1'b0;

  function automatic int model_set(int way, logic [PN_W-1:0] page);
    return (way == 3) ? int'(page[16:9]) : int'(page[7:0]);
  endfunction

  function automatic int model_key(int way, int set);
    return way * PTLB_SETS + set;
  endfunction

  function automatic model_entry_t model_row(int way, int set);
    model_entry_t none = '0;
    if (model_ram.exists(model_key(way, set))) return model_ram[model_key(way, set)];
    return none;
  endfunction

  function automatic logic [PN_W-1:0] size_mask(page_size_e size);
    case (size)
      SIZE_4K: return '0;
      SIZE_2M: return PN_W'(20'h001ff);
      SIZE_1G: return PN_W'(20'h3ffff);
      default: return PN_W'(28'h7ffffff);
    endcase
  endfunction

  // Lookup rule of an SRAM entry
  function automatic logic model_sram_hits(model_entry_t e, stage_e stage, logic [ASID_W-1:0] asid,
                                           logic [VMID_W-1:0] vmid, logic [PN_W-1:0] page,
                                           logic any_asid);
    logic asid_ok;
    logic vmid_ok;
    if (!e.valid || (e.stage != stage)) return 1'b0;
    if ((e.page & ~size_mask(e.size)) != (page & ~size_mask(e.size))) return 1'b0;
    asid_ok = (e.asid == asid) || e.perm_s1.g || any_asid;
    vmid_ok = e.vmid == vmid;
    case (stage)
      STAGE_S: return asid_ok;
      STAGE_G: return vmid_ok;
      default: return asid_ok && vmid_ok;
    endcase
  endfunction

  // Lookup rule of a 1 GiB entry
  function automatic logic model_giga_hits(model_entry_t e, stage_e stage, logic [PN_W-1:0] page,
                                           logic [1:0] cur_valid, logic [1:0][CTX_W-1:0] cur_idx,
                                           logic [1:0][NUM_CTX-1:0] cur_vm_mask);
    int v = (stage != STAGE_S) ? 1 : 0;
    if (!e.valid || (e.stage != stage) || (e.page[PN_W-1:18] != page[PN_W-1:18])) return 1'b0;
    // G-stage entries match every context of their VMID, like global ones
    if (e.perm_s1.g || (e.stage == STAGE_G)) return cur_vm_mask[v][e.ctx];
    return cur_valid[v] && (cur_idx[v] == e.ctx);
  endfunction

  function automatic hit_t model_hit_data(model_entry_t e, logic [PN_W-1:0] page);
    hit_t h;
    logic [PPN_W-1:0] offset_mask = PPN_W'(size_mask(e.size));
    h.ppn = (e.ppn & ~offset_mask) | (PPN_W'(page) & offset_mask);
    h.size = e.size;
    h.perm_s1 = e.perm_s1;
    h.perm_g = e.perm_g;
    return h;
  endfunction

  // Every allowed answer: the 1 GiB hits if any, otherwise any SRAM hit
  function automatic void model_lookup(lookup_key_t key, logic [1:0] cur_valid,
                                       logic [1:0][CTX_W-1:0] cur_idx,
                                       logic [1:0][NUM_CTX-1:0] cur_vm_mask, ref hit_t answers[$]);
    answers.delete();
    for (int i = 0; i < GIGA_ENTRIES; i++) begin
      if (model_giga_hits(
              model_giga[i], key.stage, key.page, cur_valid, cur_idx, cur_vm_mask
          )) begin
        answers.push_back(model_hit_data(model_giga[i], key.page));
      end
    end
    if (answers.size() != 0) return;
    for (int w = 0; w < PTLB_WAYS; w++) begin
      model_entry_t e = model_row(w, model_set(w, key.page));
      if (model_sram_hits(e, key.stage, key.asid, key.vmid, key.page, 1'b0)) begin
        answers.push_back(model_hit_data(e, key.page));
      end
    end
  endfunction

  function automatic model_entry_t entry_of_fill(fill_t f, logic [CTX_W-1:0] ctx);
    model_entry_t e;
    e.valid = 1'b1;
    e.stage = f.stage;
    e.asid = f.asid;
    e.vmid = f.vmid;
    e.page = f.page & ~size_mask(f.size);
    e.size = (f.size == SIZE_512G) ? SIZE_1G : f.size;
    e.leaf_size = f.leaf_size;
    e.ppn = f.ppn;
    e.perm_s1 = f.perm_s1;
    e.perm_g = f.perm_g;
    e.ctx = ctx;
    return e;
  endfunction

  function automatic logic model_is_split(model_entry_t e);
    return e.valid && (e.stage == STAGE_VSG) && (e.size < e.leaf_size);
  endfunction

  function automatic void model_fill(fill_t f, logic [CTX_W-1:0] alloc_idx, logic evict_valid,
                                     logic [CTX_W-1:0] evict_idx,
                                     logic [1:0][NUM_CTX-1:0] cur_vm_mask);
    if (f.stage == STAGE_VSG && f.size < f.leaf_size) model_split = 1'b1;

    if (f.size >= SIZE_1G) begin
      int victim = -1;
      int v = (f.stage != STAGE_S) ? 1 : 0;
      logic [GIGA_ENTRIES-1:0] same;
      for (int i = 0; i < GIGA_ENTRIES; i++) begin
        model_entry_t e = model_giga[i];
        same[i] = e.valid && (e.stage == f.stage) && (e.page[PN_W-1:18] == f.page[PN_W-1:18]) &&
            ((e.ctx == alloc_idx) || ((e.perm_s1.g || f.perm_s1.g || (f.stage == STAGE_G)) && cur_vm_mask[v][e.ctx]));
      end
      for (int i = GIGA_ENTRIES - 1; i >= 0; i--) begin
        if (!model_giga[i].valid || same[i]) victim = i;
      end
      if (victim < 0) begin
        victim = model_giga_rr;
        model_giga_rr = (model_giga_rr + 1) % GIGA_ENTRIES;
      end
      for (int i = 0; i < GIGA_ENTRIES; i++) begin
        if (same[i]) begin
          model_giga[i].valid = 1'b0;
          dedups_seen++;
        end
        if (evict_valid && model_giga[i].ctx == evict_idx) model_giga[i].valid = 1'b0;
      end
      model_giga[victim] = entry_of_fill(f, alloc_idx);
      if (evict_valid) evictions_seen++;
      return;
    end

    if (f.size == SIZE_2M) begin
      model_ram[model_key(3, model_set(3, f.page))] = entry_of_fill(f, '0);
      return;
    end

    begin
      int victim = -1;
      for (int w = PTLB_WAYS - 1; w >= 0; w--) begin
        if (!model_row(w, model_set(w, f.page)).valid) victim = w;
      end
      if (victim < 0) victim = int'(model_lfsr[1:0]);
      model_lfsr = (model_lfsr >> 1) ^ (model_lfsr[0] ? LFSR_TAPS : 16'h0);
      for (int w = 0; w < PTLB_WAYS; w++) begin
        model_entry_t e = model_row(w, model_set(w, f.page));
        if (w != victim && model_sram_hits(e, f.stage, f.asid, f.vmid, f.page, f.perm_s1.g)) begin
          e.valid = 1'b0;
          model_ram[model_key(w, model_set(w, f.page))] = e;
          dedups_seen++;
        end
      end
      model_ram[model_key(victim, model_set(victim, f.page))] = entry_of_fill(f, '0);
    end
  endfunction

  // Shootdown rule, written out per command
  function automatic logic model_cmd_match(cmd_t c, model_entry_t e, logic is_giga,
                                           logic [NUM_CTX-1:0] ctx_match,
                                           logic [NUM_CTX-1:0] ctx_vm_match);
    logic [PN_W-1:0] first = e.page & ~size_mask(e.leaf_size);
    logic [PN_W-1:0] last = e.page | size_mask(e.leaf_size);
    logic overlap = (first <= c.last_page) && (c.first_page <= last);
    logic vs = (e.stage == STAGE_VS) || (e.stage == STAGE_VSG);
    logic vmid_ok;
    logic asid_ok;
    if (!e.valid) return 1'b0;
    if (is_giga) begin
      vmid_ok = ctx_vm_match[e.ctx];
      asid_ok = c.asid_all ? 1'b1 : (!e.perm_s1.g && ctx_match[e.ctx]);
    end else begin
      vmid_ok = c.vmid_all || (e.vmid == c.vmid);
      asid_ok = c.asid_all || ((e.asid == c.asid) && !e.perm_s1.g);
    end
    case (c.op)
      OP_INV_RANGE:
      return c.stage_vs ? (vs && vmid_ok && overlap && asid_ok) :
          ((e.stage == STAGE_S) && overlap && asid_ok);
      OP_INV_ASID:
      return c.stage_vs ? (vs && vmid_ok && asid_ok) : ((e.stage == STAGE_S) && asid_ok);
      OP_INV_GPA: return vmid_ok && (((e.stage == STAGE_G) && overlap) || (e.stage == STAGE_VSG));
      OP_INV_VMID: return vmid_ok && (e.stage != STAGE_S);
      OP_INV_ALL: return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  function automatic void model_invalidate(ptlb_inv_t inv);
    for (int i = 0; i < GIGA_ENTRIES; i++) begin
      if (inv.mode == PTLB_INV_CLEAR || model_cmd_match(
              inv.cmd, model_giga[i], 1'b1, inv.ctx_match, inv.ctx_vm_match
          )) begin
        model_giga[i].valid = 1'b0;
      end
    end
    foreach (model_ram[k]) begin
      model_entry_t e = model_ram[k];
      int way = k / PTLB_SETS;
      int set = k % PTLB_SETS;
      logic probed = 1'b0;
      if (inv.mode == PTLB_INV_PROBE) begin
        for (logic [PN_W-1:0] p = inv.cmd.first_page;; p++) begin
          if (model_set(way, p) == set) probed = 1'b1;
          if (p == inv.cmd.last_page) break;
        end
      end else begin
        probed = 1'b1;
      end
      if (inv.mode == PTLB_INV_CLEAR || (probed && model_cmd_match(
              inv.cmd, e, 1'b0, inv.ctx_match, inv.ctx_vm_match
          ))) begin
        e.valid = 1'b0;
        model_ram[k] = e;
      end
    end
    if (inv.mode == PTLB_INV_SCAN) begin
      model_split = 1'b0;
      foreach (model_ram[k]) if (model_is_split(model_ram[k])) model_split = 1'b1;
      for (int i = 0; i < GIGA_ENTRIES; i++) if (model_is_split(model_giga[i])) model_split = 1'b1;
    end
  endfunction

  function automatic void model_reset();
    model_ram.delete();
    for (int i = 0; i < GIGA_ENTRIES; i++) model_giga[i] = '0;
    model_giga_rr = 0;
    model_lfsr = LFSR_SEED;
    model_split = 1'b0;
  endfunction

  // ---------------------------------------------------------------------
  // Monitor and scoreboard
  // ---------------------------------------------------------------------

  logic                           s2_pending = 1'b0;
  lookup_key_t                    s2_key;
  logic        [1:0]              s2_cur_valid;
  logic        [1:0][  CTX_W-1:0] s2_cur_idx;
  logic        [1:0][NUM_CTX-1:0] s2_cur_vm_mask;
  logic                           inv_open = 1'b0;
  ptlb_inv_t                      inv_open_cmd;
  int unsigned                    inv_open_cycle;
  int unsigned                    inv_expected_latency;
  int unsigned                    done_count = 0;

  function automatic int unsigned probe_pages(cmd_t c);
    return int'(c.last_page - c.first_page) + 1;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_reset();
      for (int i = 0; i < NUM_CTX; i++) ctx_table[i] <= '0;
      ctx_rr <= 0;
      s2_pending <= 1'b0;
      inv_open <= 1'b0;
      ctx_cur_valid <= '0;
      ctx_cur_idx <= '0;
      ctx_cur_vm_mask <= '0;
    end else begin
      hit_t answers[$];

      // Invalidation finished
      if (ptlb_sd_inv_done) begin
        done_count++;
        if (!inv_open) begin
          fail("done without a command");
        end else begin
          if (cycle - inv_open_cycle != inv_expected_latency) begin
            fail($sformatf(
                 "done after %0d cycles, expected %0d", cycle - inv_open_cycle, inv_expected_latency
                 ));
          end
          model_invalidate(inv_open_cmd);
          inv_open = 1'b0;
        end
      end

      // Stage 2 of the lookup presented in the previous cycle
      if (s2_pending) begin
        model_lookup(s2_key, s2_cur_valid, s2_cur_idx, s2_cur_vm_mask, answers);
        lookups_checked++;
        if (ptlb_lookup_hit_s2 !== (answers.size() != 0)) begin
          fail($sformatf(
               "lookup stage %0d page %h asid %h vmid %h: hit %b, expected %b",
               s2_key.stage,
               s2_key.page,
               s2_key.asid,
               s2_key.vmid,
               ptlb_lookup_hit_s2,
               answers.size() != 0
               ));
        end else if (ptlb_lookup_hit_s2) begin
          automatic logic any_equal = 1'b0;
          hits_checked++;
          foreach (answers[i]) if (answers[i] == ptlb_lookup_hit_data_s2) any_equal = 1'b1;
          if (!any_equal) begin
            fail($sformatf(
                 "lookup page %h: data %p, expected %p",
                 s2_key.page,
                 ptlb_lookup_hit_data_s2,
                 answers[0]
                 ));
          end
        end
      end else if (ptlb_lookup_hit_s2 !== 1'b0) begin
        fail("hit without a lookup");
      end

      if (ptlb_sd_split_possible !== model_split) begin
        fail($sformatf("split flag %b, expected %b", ptlb_sd_split_possible, model_split));
      end

      // Fill written in this cycle
      if (walker_ptlb_fill_valid && ptlb_walker_fill_ready) begin
        fills_seen++;
        if ((walker_ptlb_fill.size >= SIZE_1G) !== ptlb_ctx_alloc_valid) begin
          fail("context allocation does not follow the fill size");
        end
        if (ptlb_ctx_alloc_valid) begin
          if (ptlb_ctx_alloc_virt !== (walker_ptlb_fill.stage != STAGE_S) ||
              ptlb_ctx_alloc_asid !== walker_ptlb_fill.asid ||
              ptlb_ctx_alloc_vmid !== walker_ptlb_fill.vmid) begin
            fail("context allocation carries the wrong context");
          end
          model_fill(walker_ptlb_fill, ctx_alloc_idx, ctx_evict_valid, ctx_evict_idx,
                     ctx_cur_vm_mask);
          // Nonblocking, because the table feeds the allocation answer
          ctx_table[ctx_alloc_idx] <= '{
              valid: 1'b1,
              virt: ptlb_ctx_alloc_virt,
              asid: ptlb_ctx_alloc_asid,
              vmid: ptlb_ctx_alloc_vmid
          };
          if (!alloc_found && alloc_victim == ctx_rr) ctx_rr <= (ctx_rr + 1) % NUM_CTX;
        end else begin
          model_fill(walker_ptlb_fill, '0, 1'b0, '0, ctx_cur_vm_mask);
        end
      end else if (ptlb_ctx_alloc_valid) begin
        fail("context allocation without a fill");
      end

      // Invalidation accepted in this cycle
      if (sd_ptlb_inv_valid && ptlb_sd_inv_ready) begin
        invs_seen++;
        if (inv_open) fail("second command before done");
        inv_open = 1'b1;
        inv_open_cmd = sd_ptlb_inv;
        inv_open_cycle = cycle;
        case (sd_ptlb_inv.mode)
          PTLB_INV_CLEAR: inv_expected_latency = CLEAR_LATENCY;
          // The 1 GiB array takes eight read cycles, one entry each
          PTLB_INV_PROBE:
          inv_expected_latency = ((probe_pages(sd_ptlb_inv.cmd) < GIGA_ENTRIES) ?
              GIGA_ENTRIES : probe_pages(sd_ptlb_inv.cmd)) + PROBE_EXTRA;
          default:        inv_expected_latency = SCAN_LATENCY;
        endcase
      end

      // Stage 1 of this cycle
      s2_pending <= lookup_tlb_valid_s1;
      s2_key <= lookup_tlb_key_s1;
      s2_cur_valid <= ctx_cur_valid;
      s2_cur_idx <= ctx_cur_idx;
      s2_cur_vm_mask <= ctx_cur_vm_mask;

      ctx_update_current();
    end
  end

  // White-box comparison of valid bits and rows, only while idle
  function automatic logic [PTLB_ROW_W-1:0] dut_row(int way, int set);
    case (way)
      0: return dut.g_way[0].u_ram.mem_q[set];
      1: return dut.g_way[1].u_ram.mem_q[set];
      2: return dut.g_way[2].u_ram.mem_q[set];
      default: return dut.g_way[3].u_ram.mem_q[set];
    endcase
  endfunction

  // Valid bit of one row as stored, in groups of four rows
  function automatic logic dut_valid(int way, int set);
    if (way == 3) return dut.u_large_valid.stored[set/4][set%4][0];
    return dut.u_small_valid.stored[set/4][set%4][way];
  endfunction

  function automatic logic dut_any_valid();
    for (int w = 0; w < PTLB_WAYS; w++) begin
      for (int s = 0; s < PTLB_SETS; s++) begin
        if (dut_valid(w, s) !== 1'b0) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic void compare_contents(string where);
    int mismatches = 0;
    for (int w = 0; w < PTLB_WAYS; w++) begin
      for (int s = 0; s < PTLB_SETS; s++) begin
        model_entry_t e = model_row(w, s);
        if (dut_valid(w, s) !== e.valid) begin
          mismatches++;
          if (mismatches < 5)
            fail(
                $sformatf(
                "%s: way %0d set %0d valid %b, expected %b", where, w, s, dut_valid(w, s), e.valid
                ));
        end else if (e.valid) begin
          ptlb_entry_t row = ptlb_entry_t'(dut_row(w, s) [$bits(ptlb_entry_t)-1:0]);
          logic [PN_W-1:0] page = (w == 3) ?
              {row.tag[29:9], 8'(s), row.tag[8:0]} : {row.tag, 8'(s)};
          if (page != e.page || row.stage != e.stage || row.asid != e.asid ||
              row.vmid != e.vmid || row.size != e.size || row.leaf_size != e.leaf_size ||
              row.ppn != e.ppn || row.perm_s1 != e.perm_s1 || row.perm_g != e.perm_g) begin
            mismatches++;
            if (mismatches < 5)
              fail($sformatf("%s: way %0d set %0d holds another entry", where, w, s));
          end
        end
      end
    end
    for (int i = 0; i < GIGA_ENTRIES; i++) begin
      if (dut.u_giga.valid_q[i] !== model_giga[i].valid) begin
        fail($sformatf(
             "%s: 1 GiB entry %0d valid %b, expected %b",
             where,
             i,
             dut.u_giga.valid_q[i],
             model_giga[i].valid
             ));
      end else if (model_giga[i].valid) begin
        giga_entry_t g = dut.u_giga.entry[i];
        if (g.stage != model_giga[i].stage || g.ctx != model_giga[i].ctx ||
            g.page != model_giga[i].page[PN_W-1:18] || g.leaf_size != model_giga[i].leaf_size ||
            g.ppn != model_giga[i].ppn[PPN_W-1:18] || g.perm_s1 != model_giga[i].perm_s1 ||
            g.perm_g != model_giga[i].perm_g) begin
          fail($sformatf("%s: 1 GiB entry %0d holds another entry", where, i));
        end
      end
    end
  endfunction

  // ---------------------------------------------------------------------
  // Stimulus helpers
  // ---------------------------------------------------------------------

  logic lookups_busy = 1'b0;

  task automatic tick(int n = 1);
    repeat (n) @(posedge clk);
  endtask

  task automatic do_reset();
    rst_n <= 1'b0;
    lookup_tlb_valid_s1 <= 1'b0;
    walker_ptlb_fill_valid <= 1'b0;
    sd_ptlb_inv_valid <= 1'b0;
    tick(3);
    rst_n <= 1'b1;
    tick(3);
  endtask

  function automatic lookup_key_t key_for(stage_e stage, logic [PN_W-1:0] page);
    lookup_key_t k;
    k.stage = stage;
    k.page  = page;
    k.asid  = (stage == STAGE_S) ? snap_asid_s : (stage == STAGE_G) ? '0 : snap_asid_vs;
    k.vmid  = (stage == STAGE_S) ? '0 : snap_vmid;
    return k;
  endfunction

  // Present one lookup in stage 1 of the next cycle the front end may use
  task automatic lookup(lookup_key_t k);
    @(posedge clk);
    while (ptlb_lookup_block) begin
      lookup_tlb_valid_s1 <= 1'b0;
      @(posedge clk);
    end
    lookup_tlb_valid_s1 <= 1'b1;
    lookup_tlb_key_s1   <= k;
    @(posedge clk);
    lookup_tlb_valid_s1 <= 1'b0;
  endtask

  // Look up and return what stage 2 said
  task automatic probe_key(lookup_key_t k, output logic hit, output hit_t data);
    lookup(k);
    @(posedge clk);
    hit  = ptlb_lookup_hit_s2;
    data = ptlb_lookup_hit_data_s2;
  endtask

  task automatic expect_hit(lookup_key_t k, logic want, string what);
    logic hit;
    hit_t data;
    probe_key(k, hit, data);
    if (hit !== want) fail($sformatf("%s: hit %b, expected %b", what, hit, want));
  endtask

  function automatic pte_perm_t random_perm(logic is_global);
    pte_perm_t p = pte_perm_t'($urandom);
    p.a = 1'b1;
    p.g = is_global;
    return p;
  endfunction

  function automatic fill_t make_fill(stage_e stage, logic [PN_W-1:0] page, page_size_e size,
                                      page_size_e leaf, logic is_global);
    fill_t f = '0;
    f.stage = stage;
    f.asid = (stage == STAGE_S) ? snap_asid_s : snap_asid_vs;
    f.vmid = (stage == STAGE_S) ? '0 : snap_vmid;
    f.page = page;
    f.size = size;
    f.leaf_size = leaf;
    f.ppn = PPN_W'({$urandom, $urandom});
    f.perm_s1 = (stage == STAGE_G) ? '0 : random_perm(is_global);
    f.perm_g = (stage == STAGE_S || stage == STAGE_VS) ? '0 : random_perm(1'b0);
    return f;
  endfunction

  // Offer a fill and wait for it to be written; returns the cycles to ready
  task automatic fill(fill_t f, output int unsigned wait_cycles);
    walker_ptlb_fill_valid <= 1'b1;
    walker_ptlb_fill <= f;
    wait_cycles = 0;
    @(posedge clk);
    while (!ptlb_walker_fill_ready) begin
      wait_cycles++;
      @(posedge clk);
    end
    // Return a cycle later so that the next fill never drives valid in the
    // same time step as this release
    walker_ptlb_fill_valid <= 1'b0;
    @(posedge clk);
  endtask

  task automatic fill_now(fill_t f);
    int unsigned wait_cycles;
    fill(f, wait_cycles);
  endtask

  task automatic invalidate(ptlb_inv_mode_e mode, cmd_t c);
    ptlb_inv_t inv;
    logic virt = (c.op == OP_INV_GPA || c.op == OP_INV_VMID) ? 1'b1 : c.stage_vs;
    inv.mode = mode;
    inv.cmd  = c;
    for (int i = 0; i < NUM_CTX; i++) begin
      inv.ctx_vm_match[i] = ctx_table[i].valid && (ctx_table[i].virt == virt) &&
          (c.vmid_all || ctx_table[i].vmid == c.vmid);
      inv.ctx_match[i] = inv.ctx_vm_match[i] && (c.asid_all || ctx_table[i].asid == c.asid);
    end
    sd_ptlb_inv_valid <= 1'b1;
    sd_ptlb_inv <= inv;
    @(posedge clk);
    while (!ptlb_sd_inv_ready) @(posedge clk);
    sd_ptlb_inv_valid <= 1'b0;
    while (!ptlb_sd_inv_done) @(posedge clk);
  endtask

  function automatic cmd_t make_cmd(cmd_op_e op, logic stage_vs, logic [ASID_W-1:0] asid,
                                    logic asid_all, logic [VMID_W-1:0] vmid, logic vmid_all,
                                    logic [PN_W-1:0] first, logic [PN_W-1:0] last);
    cmd_t c;
    c.op = op;
    c.stage_vs = stage_vs;
    c.asid = asid;
    c.asid_all = asid_all;
    c.vmid = vmid;
    c.vmid_all = vmid_all;
    c.first_page = first;
    c.last_page = last;
    return c;
  endfunction

  task automatic settle(string where);
    tick(4);
    compare_contents(where);
  endtask

  // ---------------------------------------------------------------------
  // Directed tests
  // ---------------------------------------------------------------------

  // Wrappers on their own
  logic         wrap_ce = 1'b0;
  logic         wrap_we = 1'b0;
  logic [  7:0] wrap_addr = '0;
  logic [127:0] wrap_wdata = '0;
  logic [127:0] wrap_rdata;
  logic         sync_in_n = 1'b0;
  logic         sync_out_n;

  cpt_ram_1rw #(
      .DEPTH(256),
      .WIDTH(128)
  ) u_wrap_ram (
      .clk  (clk),
      .ce   (wrap_ce),
      .we   (wrap_we),
      .addr (wrap_addr),
      .wdata(wrap_wdata),
      .rdata(wrap_rdata)
  );

  cpt_reset_sync u_wrap_sync (
      .clk      (clk),
      .rst_in_n (sync_in_n),
      .rst_out_n(sync_out_n)
  );

  task automatic test_wrappers();
    wrap_ce <= 1'b1;
    wrap_we <= 1'b1;
    wrap_addr <= 8'h12;
    wrap_wdata <= 128'h1111;
    tick();
    wrap_addr  <= 8'h34;
    wrap_wdata <= 128'h2222;
    tick();
    wrap_we   <= 1'b0;
    wrap_addr <= 8'h12;
    tick();
    wrap_ce <= 1'b0;
    tick();
    if (wrap_rdata !== 128'h1111) fail("RAM read");
    tick(2);
    if (wrap_rdata !== 128'h1111) fail("RAM read data not held over idle cycles");
    // A write leaves the read data unknown, as the macro does: X in four
    // states, a random value in two
    wrap_ce <= 1'b1;
    wrap_we <= 1'b1;
    wrap_addr <= 8'h12;
    wrap_wdata <= 128'h3333;
    tick();
    wrap_ce <= 1'b0;
    tick();
    if (wrap_rdata === 128'h1111 || wrap_rdata === 128'h3333) begin
      fail("RAM read data still good after a write");
    end
    wrap_ce <= 1'b1;
    wrap_we <= 1'b0;
    tick();
    wrap_ce <= 1'b0;
    tick();
    if (wrap_rdata !== 128'h3333) fail("RAM write");

    if (sync_out_n !== 1'b0) fail("reset synchronizer left reset early");
    sync_in_n <= 1'b1;
    tick();
    #1;
    if (sync_out_n !== 1'b0) fail("reset synchronizer released after one flop");
    tick();
    #1;
    if (sync_out_n !== 1'b1) fail("reset synchronizer did not release after two flops");
    sync_in_n <= 1'b0;
    #1;
    if (sync_out_n !== 1'b0) fail("reset synchronizer did not assert asynchronously");
  endtask

  // 4 KiB, 2 MiB and 1 GiB fills, hit data with the page offset filled in
  task automatic test_fill_sizes();
    fill_t f4k = make_fill(STAGE_S, 38'h00_1234_5678, SIZE_4K, SIZE_4K, 1'b0);
    fill_t f2m = make_fill(STAGE_S, 38'h00_2345_6789, SIZE_2M, SIZE_2M, 1'b0);
    fill_t f1g = make_fill(STAGE_S, 38'h00_3456_789a, SIZE_1G, SIZE_1G, 1'b0);
    int unsigned wait_cycles;
    logic hit;
    hit_t data;

    fill(f4k, wait_cycles);
    if (wait_cycles != 2) fail($sformatf("fill ready after %0d waits, expected 2", wait_cycles));
    fill_now(f2m);
    fill_now(f1g);
    tick(3);

    probe_key(key_for(STAGE_S, f4k.page), hit, data);
    if (!hit || data.size != SIZE_4K || data.ppn != f4k.ppn) fail("4 KiB hit");
    probe_key(key_for(STAGE_S, f2m.page ^ 38'h0_0000_01ab), hit, data);
    if (!hit || data.size != SIZE_2M || data.ppn != {f2m.ppn[43:9], f2m.page[8:0] ^ 9'h1ab})
      fail("2 MiB hit");
    probe_key(key_for(STAGE_S, f1g.page ^ 38'h0_0003_cdef), hit, data);
    if (!hit || data.size != SIZE_1G || data.ppn != {f1g.ppn[43:18], f1g.page[17:0] ^ 18'h3cdef})
      fail("1 GiB hit");
    expect_hit(key_for(STAGE_S, f4k.page + 1), 1'b0, "neighbour of a 4 KiB page");
    expect_hit(key_for(STAGE_VS, f4k.page), 1'b0, "4 KiB page under another stage");
    settle("fill sizes");
  endtask

  // Five 4 KiB fills on one candidate set: invalid ways first, then the LFSR
  task automatic test_placement();
    logic [PN_W-1:0] base = 38'h01_0000_4c21;
    for (int i = 0; i < 7; i++) begin
      fill_now(make_fill(STAGE_S, base + (38'(i) << 17), SIZE_4K, SIZE_4K, 1'b0));
      // The valid bits are written two cycles after the slot
      tick(2);
      compare_contents($sformatf("placement %0d", i));
    end
    for (int i = 0; i < 7; i++) begin
      logic hit;
      hit_t data;
      probe_key(key_for(STAGE_S, base + (38'(i) << 17)), hit, data);
    end
  endtask

  // Same key twice, a global entry from another ASID, a 4 KiB page inside
  // a cached 2 MiB page
  task automatic test_dedup();
    logic [PN_W-1:0] page = 38'h02_0000_1a2b;
    fill_t first = make_fill(STAGE_S, page, SIZE_4K, SIZE_4K, 1'b0);
    fill_t again = make_fill(STAGE_S, page, SIZE_4K, SIZE_4K, 1'b0);
    logic hit;
    hit_t data;

    fill_now(first);
    fill_now(again);
    settle("dedup same key");
    probe_key(key_for(STAGE_S, page), hit, data);
    if (!hit || data.ppn != again.ppn) fail("dedup: the newer fill must answer");

    snap_asid_s = 16'd2;
    tick(3);
    fill_now(make_fill(STAGE_S, page, SIZE_4K, SIZE_4K, 1'b1));
    settle("dedup global");
    snap_asid_s = 16'd1;
    tick(3);

    fill_now(make_fill(STAGE_VS, 38'h02_0040_0000, SIZE_2M, SIZE_2M, 1'b0));
    fill_now(make_fill(STAGE_VS, 38'h02_0040_0033, SIZE_4K, SIZE_4K, 1'b0));
    settle("dedup 2 MiB by 4 KiB");
    expect_hit(key_for(STAGE_VS, 38'h02_0040_0034), 1'b0, "2 MiB page dropped by a 4 KiB fill");

    fill_now(make_fill(STAGE_G, 38'h02_8000_0000, SIZE_1G, SIZE_1G, 1'b0));
    fill_now(make_fill(STAGE_G, 38'h02_8000_0000, SIZE_1G, SIZE_1G, 1'b0));
    settle("dedup 1 GiB");
  endtask

  // A lookup just before the fill slot and one just after, on the same set.
  // The one before must miss and the one after must see the new entry.
  task automatic test_adjacent();
    logic [PN_W-1:0] page = 38'h03_0000_5a5a;
    fill_t f = make_fill(STAGE_S, page, SIZE_4K, SIZE_4K, 1'b0);
    lookup_key_t k = key_for(STAGE_S, page);
    logic [9:0] ready_seen = '0;
    logic [9:0] stage1_seen = '0;
    logic [9:0] hit_seen = '0;
    int slot = -1;

    // Offer the fill and present a lookup of the same page whenever allowed
    walker_ptlb_fill_valid <= 1'b1;
    walker_ptlb_fill <= f;
    for (int i = 0; i < 10; i++) begin
      @(posedge clk);
      ready_seen[i] = ptlb_walker_fill_ready;
      stage1_seen[i] = lookup_tlb_valid_s1;
      hit_seen[i] = ptlb_lookup_hit_s2;
      if (ptlb_walker_fill_ready) walker_ptlb_fill_valid <= 1'b0;
      lookup_tlb_valid_s1 <= !ptlb_lookup_block && (i < 7);
      lookup_tlb_key_s1   <= k;
    end
    for (int i = 0; i < 10; i++) if (ready_seen[i] && slot < 0) slot = i;
    if (slot < 1 || slot > 6) begin
      fail("adjacent: fill slot not found");
    end else begin
      if (!stage1_seen[slot-1] || stage1_seen[slot] || !stage1_seen[slot+1]) begin
        fail($sformatf("adjacent: stage 1 around the slot %b", stage1_seen));
      end
      if (hit_seen[slot] || !hit_seen[slot+2]) begin
        fail($sformatf("adjacent: hits around the slot %b", hit_seen));
      end
    end
    tick(3);
  endtask

  // A stale fill withdrawn in its block cycle is not written
  task automatic test_withdraw();
    fill_t f = make_fill(STAGE_S, 38'h04_0000_0101, SIZE_4K, SIZE_4K, 1'b0);
    walker_ptlb_fill_valid <= 1'b1;
    walker_ptlb_fill <= f;
    @(posedge clk);
    @(posedge clk);
    if (!ptlb_lookup_block) fail("withdraw: no block for the fill");
    walker_ptlb_fill_valid <= 1'b0;
    tick(4);
    expect_hit(key_for(STAGE_S, f.page), 1'b0, "withdrawn fill");
    settle("withdraw");
  endtask

  // A population over every stage, used by the invalidation tests
  fill_t population[$];

  task automatic populate(logic [PN_W-1:0] base);
    population.delete();
    for (int i = 0; i < 4; i++) begin
      stage_e stage = stage_e'(i);
      population.push_back(make_fill(stage, base + 38'h05, SIZE_4K, SIZE_4K, 1'b0));
      population.push_back(make_fill(stage, base + 38'h06, SIZE_4K, SIZE_4K, 1'b1));
      population.push_back(make_fill(stage, base + 38'h1207, SIZE_2M, SIZE_2M, 1'b0));
      population.push_back(make_fill(stage, base + 38'h4_0000, SIZE_1G, SIZE_1G, 1'b0));
    end
    // Split combined entries and a 1 GiB piece of a 512 GiB leaf
    population.push_back(make_fill(STAGE_VSG, base + 38'h209, SIZE_4K, SIZE_2M, 1'b0));
    population.push_back(make_fill(STAGE_VSG, base + 38'h8_0000, SIZE_1G, SIZE_512G, 1'b0));
    population.push_back(make_fill(STAGE_S, base + 38'h10_0000, SIZE_1G, SIZE_512G, 1'b1));
    // Pages at the top of the address space
    population.push_back(make_fill(STAGE_S, TOP_PAGE, SIZE_4K, SIZE_4K, 1'b0));
    population.push_back(make_fill(STAGE_VS, TOP_PAGE, SIZE_2M, SIZE_2M, 1'b0));
    population.push_back(make_fill(STAGE_G, TOP_PAGE, SIZE_1G, SIZE_1G, 1'b0));
    for (int i = 0; i < population.size(); i++) fill_now(population[i]);
    tick(3);
  endtask

  task automatic lookup_population();
    for (int i = 0; i < population.size(); i++) begin
      logic hit;
      hit_t data;
      probe_key(key_for(population[i].stage, population[i].page), hit, data);
      probe_key(key_for(population[i].stage, population[i].page | 38'h1ff), hit, data);
    end
  endtask

  task automatic run_inv(string name, ptlb_inv_mode_e mode, cmd_t c, logic [PN_W-1:0] base);
    do_reset();
    populate(base);
    compare_contents({name, " before"});
    invalidate(mode, c);
    settle(name);
    lookup_population();
  endtask

  task automatic test_invalidations();
    logic [  PN_W-1:0] base = 38'h05_0000_0000;
    logic [ASID_W-1:0] sa = 16'd1;
    logic [ASID_W-1:0] va = 16'd3;
    logic [VMID_W-1:0] vm = 14'd3;

    run_inv("range s scan", PTLB_INV_SCAN, make_cmd(
            OP_INV_RANGE, 1'b0, sa, 1'b0, '0, 1'b0, base, base + 38'h3_ffff), base);
    run_inv("range s all asids", PTLB_INV_SCAN, make_cmd(
            OP_INV_RANGE, 1'b0, '0, 1'b1, '0, 1'b0, base, base + 38'h1207), base);
    run_inv("range s probe", PTLB_INV_PROBE, make_cmd(
            OP_INV_RANGE, 1'b0, sa, 1'b0, '0, 1'b0, base + 38'h1, base + 38'h6), base);
    run_inv("range s probe 2m", PTLB_INV_PROBE, make_cmd(
            OP_INV_RANGE, 1'b0, sa, 1'b0, '0, 1'b0, base + 38'h1000, base + 38'h100f), base);
    run_inv("range vs scan", PTLB_INV_SCAN, make_cmd(
            OP_INV_RANGE, 1'b1, va, 1'b0, vm, 1'b0, base, base + 38'h3_ffff), base);
    run_inv("range vs all vmids", PTLB_INV_SCAN, make_cmd(
            OP_INV_RANGE, 1'b1, '0, 1'b1, '0, 1'b1, base, base + 38'h4_0000), base);
    run_inv("range vs other vmid", PTLB_INV_SCAN, make_cmd(
            OP_INV_RANGE, 1'b1, va, 1'b0, 14'd5, 1'b0, base, base + 38'h3_ffff), base);
    // The split piece at base+0x209 has a 2 MiB leaf from base+0x200
    run_inv("vs split on leaf span", PTLB_INV_SCAN, make_cmd(
            OP_INV_RANGE, 1'b1, va, 1'b0, vm, 1'b0, base + 38'h200, base + 38'h200), base);
    run_inv("vs split probe", PTLB_INV_PROBE, make_cmd(
            OP_INV_RANGE, 1'b1, va, 1'b0, vm, 1'b0, base + 38'h200, base + 38'h200), base);
    // A 1 GiB piece of a 512 GiB leaf matches anywhere in the leaf
    run_inv("512g piece", PTLB_INV_SCAN, make_cmd(
            OP_INV_RANGE, 1'b1, va, 1'b0, vm, 1'b0, base + 38'h30_0000, base + 38'h30_0000), base);
    run_inv("512g piece s", PTLB_INV_PROBE, make_cmd(
            OP_INV_RANGE, 1'b0, sa, 1'b1, '0, 1'b0, base + 38'h7_0000, base + 38'h7_0000), base);
    run_inv("asid s", PTLB_INV_SCAN, make_cmd(OP_INV_ASID, 1'b0, sa, 1'b0, '0, 1'b0, '0, '0), base);
    run_inv("asid vs", PTLB_INV_SCAN, make_cmd(OP_INV_ASID, 1'b1, va, 1'b0, vm, 1'b0, '0, '0),
            base);
    run_inv("gpa", PTLB_INV_SCAN, make_cmd(
            OP_INV_GPA, 1'b1, '0, 1'b1, vm, 1'b0, base + 38'h5, base + 38'h5), base);
    run_inv("gpa all vmids", PTLB_INV_SCAN, make_cmd(
            OP_INV_GPA, 1'b1, '0, 1'b1, '0, 1'b1, base + 38'h4_0000, base + 38'h4_0000), base);
    run_inv("vmid", PTLB_INV_SCAN, make_cmd(OP_INV_VMID, 1'b1, '0, 1'b1, vm, 1'b0, '0, '0), base);
    run_inv("vmid other", PTLB_INV_SCAN, make_cmd(OP_INV_VMID, 1'b1, '0, 1'b1, 14'd5, 1'b0, '0, '0),
            base);
    run_inv("all scan", PTLB_INV_SCAN, make_cmd(OP_INV_ALL, 1'b0, '0, 1'b1, '0, 1'b1, '0, '0),
            base);
    run_inv("all clear", PTLB_INV_CLEAR, make_cmd(OP_INV_ALL, 1'b0, '0, 1'b1, '0, 1'b1, '0, '0),
            base);
    // Spans that end at the top of the address space
    run_inv("top s", PTLB_INV_PROBE, make_cmd(
            OP_INV_RANGE, 1'b0, sa, 1'b0, '0, 1'b0, TOP_PAGE - 38'd15, TOP_PAGE), base);
    run_inv("top vs", PTLB_INV_SCAN, make_cmd(
            OP_INV_RANGE, 1'b1, va, 1'b1, vm, 1'b0, TOP_PAGE, TOP_PAGE), base);
    run_inv("top gpa", PTLB_INV_SCAN, make_cmd(
            OP_INV_GPA, 1'b1, '0, 1'b1, vm, 1'b0, TOP_PAGE - 38'h100, TOP_PAGE), base);
  endtask

  // Split flag set by a split fill, kept by a scan that leaves one, cleared
  // by a scan that takes the last
  task automatic test_split_flag();
    logic [PN_W-1:0] page = 38'h06_0000_0203;
    do_reset();
    if (ptlb_sd_split_possible !== 1'b0) fail("split flag after reset");
    fill_now(make_fill(STAGE_VSG, page, SIZE_4K, SIZE_4K, 1'b0));
    tick(2);
    if (ptlb_sd_split_possible !== 1'b0) fail("split flag set by an unsplit fill");
    fill_now(make_fill(STAGE_VSG, page + 38'h1, SIZE_4K, SIZE_2M, 1'b0));
    tick(2);
    if (ptlb_sd_split_possible !== 1'b1) fail("split flag not set");
    invalidate(PTLB_INV_CLEAR, make_cmd(OP_INV_ALL, 1'b0, '0, 1'b1, '0, 1'b1, '0, '0));
    tick(2);
    fill_now(make_fill(STAGE_VSG, page + 38'h1, SIZE_4K, SIZE_2M, 1'b0));
    invalidate(PTLB_INV_SCAN, make_cmd(OP_INV_VMID, 1'b1, '0, 1'b1, 14'd5, 1'b0, '0, '0));
    tick(2);
    if (ptlb_sd_split_possible !== 1'b1) fail("split flag cleared with a split entry left");
    invalidate(PTLB_INV_PROBE, make_cmd(
               OP_INV_RANGE, 1'b1, '0, 1'b1, '0, 1'b1, page + 38'h1, page + 38'h1));
    tick(2);
    if (ptlb_sd_split_possible !== 1'b1) fail("split flag cleared by a probe");
    invalidate(PTLB_INV_SCAN, make_cmd(OP_INV_ALL, 1'b0, '0, 1'b1, '0, 1'b1, '0, '0));
    tick(2);
    if (ptlb_sd_split_possible !== 1'b0) fail("split flag kept after a scan that emptied the TLB");
    fill_now(make_fill(STAGE_VSG, 38'h06_8000_0000, SIZE_1G, SIZE_512G, 1'b0));
    tick(2);
    if (ptlb_sd_split_possible !== 1'b1) fail("split flag not set by a 1 GiB piece");
    invalidate(PTLB_INV_SCAN, make_cmd(
               OP_INV_RANGE, 1'b1, '0, 1'b1, '0, 1'b1, 38'h06_8000_0000, 38'h06_8000_0000));
    tick(2);
    if (ptlb_sd_split_possible !== 1'b0) fail("split flag kept after the 1 GiB piece went");
  endtask

  // More contexts than the table holds: 1 GiB entries of an evicted context
  // index go with it
  task automatic test_context_eviction();
    do_reset();
    for (int i = 0; i < 12; i++) begin
      snap_asid_s = ASID_W'(16'h100 + i);
      tick(3);
      fill_now(make_fill(STAGE_S, 38'h09_0000_0000 + (38'(i) << 18), SIZE_1G, SIZE_1G, 1'b0));
      fill_now(make_fill(STAGE_VS, 38'h09_8000_0000 + (38'(i) << 18), SIZE_1G, SIZE_1G, 1'b1));
      tick(3);
      for (int j = 0; j <= i; j++) begin
        logic hit;
        hit_t data;
        probe_key(key_for(STAGE_S, 38'h09_0000_0000 + (38'(j) << 18)), hit, data);
        probe_key(key_for(STAGE_VS, 38'h09_8000_0000 + (38'(j) << 18)), hit, data);
      end
      compare_contents($sformatf("context %0d", i));
    end
    snap_asid_s = 16'd1;
    tick(3);
  endtask

  // CLEAR empties everything in one cycle
  task automatic test_clear();
    do_reset();
    populate(38'h07_0000_0000);
    invalidate(PTLB_INV_CLEAR, make_cmd(OP_INV_VMID, 1'b1, '0, 1'b1, 14'd3, 1'b0, '0, '0));
    if (dut_any_valid() || dut.u_giga.valid_q !== '0) fail("CLEAR left valid bits");
    settle("clear");
  endtask

  // CLEAR in the stage-2 cycle of a fill whose slot is the handshake cycle,
  // and CLEAR straight after a scan that leaves entries behind. Nothing may
  // survive either.
  task automatic test_clear_races();
    fill_t f = make_fill(STAGE_S, 38'h0a_0000_0077, SIZE_4K, SIZE_4K, 1'b0);
    ptlb_inv_t inv = '0;
    int slot_cycle = -1;
    int accept_cycle = -1;
    logic fill_open = 1'b1;
    logic inv_open_here = 1'b1;

    do_reset();
    populate(38'h0a_0000_0000);
    inv.mode = PTLB_INV_CLEAR;
    inv.cmd = make_cmd(OP_INV_ALL, 1'b0, '0, 1'b1, '0, 1'b1, '0, '0);

    // Fill offered one cycle ahead of the command
    walker_ptlb_fill_valid <= 1'b1;
    walker_ptlb_fill <= f;
    @(posedge clk);
    sd_ptlb_inv_valid <= 1'b1;
    sd_ptlb_inv <= inv;
    while (fill_open || inv_open_here) begin
      @(posedge clk);
      if (fill_open && ptlb_walker_fill_ready) begin
        slot_cycle = cycle;
        fill_open = 1'b0;
        walker_ptlb_fill_valid <= 1'b0;
      end
      if (inv_open_here && ptlb_sd_inv_ready) begin
        accept_cycle = cycle;
        inv_open_here = 1'b0;
        sd_ptlb_inv_valid <= 1'b0;
      end
    end
    if (slot_cycle != accept_cycle) begin
      fail($sformatf("clear race: fill slot in cycle %0d, handshake in %0d", slot_cycle,
                     accept_cycle));
    end
    while (!ptlb_sd_inv_done) @(posedge clk);
    settle("clear after a fill slot");
    if (dut_any_valid()) fail("clear after a fill slot left valid bits");
    expect_hit(key_for(STAGE_S, f.page), 1'b0, "fill slot in the handshake cycle of CLEAR");

    // A scan of another VMID keeps everything, then CLEAR at once
    populate(38'h0a_0000_0000);
    invalidate(PTLB_INV_SCAN, make_cmd(OP_INV_VMID, 1'b1, '0, 1'b1, 14'd5, 1'b0, '0, '0));
    invalidate(PTLB_INV_CLEAR, inv.cmd);
    if (dut_any_valid() || dut.u_giga.valid_q !== '0) fail("clear after a scan left valid bits");
    settle("clear after a scan");
    lookup_population();
  endtask

  // Reset in the middle of a scan, then traffic in the first cycle after it
  task automatic test_reset_mid_scan();
    ptlb_inv_t inv;
    do_reset();
    populate(38'h08_0000_0000);
    inv = '0;
    inv.mode = PTLB_INV_SCAN;
    inv.cmd = make_cmd(OP_INV_ALL, 1'b0, '0, 1'b1, '0, 1'b1, '0, '0);
    sd_ptlb_inv_valid <= 1'b1;
    sd_ptlb_inv <= inv;
    @(posedge clk);
    while (!ptlb_sd_inv_ready) @(posedge clk);
    sd_ptlb_inv_valid <= 1'b0;
    tick(100);
    rst_n <= 1'b0;
    tick(2);
    if (ptlb_sd_inv_done || ptlb_sd_inv_ready || ptlb_lookup_block || ptlb_walker_fill_ready) begin
      fail("outputs active in reset");
    end
    // Release with a lookup and a fill already waiting
    rst_n <= 1'b1;
    lookup_tlb_valid_s1 <= 1'b1;
    lookup_tlb_key_s1 <= key_for(STAGE_S, 38'h08_0000_0005);
    walker_ptlb_fill_valid <= 1'b1;
    walker_ptlb_fill <= make_fill(STAGE_S, 38'h08_0000_0005, SIZE_4K, SIZE_4K, 1'b0);
    @(posedge clk);
    lookup_tlb_valid_s1 <= 1'b0;
    @(posedge clk);
    while (!ptlb_walker_fill_ready) @(posedge clk);
    walker_ptlb_fill_valid <= 1'b0;
    tick(3);
    if (done_count != 0) fail("done pulsed for a command cut by reset");
    expect_hit(key_for(STAGE_S, 38'h08_0000_0005), 1'b1, "fill after reset");
    expect_hit(key_for(STAGE_S, 38'h08_0000_0006), 1'b0, "entry from before reset");
    invalidate(PTLB_INV_PROBE, make_cmd(
               OP_INV_RANGE, 1'b0, '0, 1'b1, '0, 1'b0, 38'h08_0000_0005, 38'h08_0000_0005));
    settle("after reset");
  endtask

  // ---------------------------------------------------------------------
  // Random traffic
  // ---------------------------------------------------------------------

  fill_t recent[$];
  logic random_running = 1'b0;

  function automatic logic [PN_W-1:0] random_page();
    logic [20:0] high;
    logic [ 7:0] mid;
    logic [ 7:0] low;
    case ($urandom_range(
        0, 3
    ))
      0: high = '0;
      1: high = 21'h1;
      2: high = '1;
      default: high = 21'($urandom);
    endcase
    case ($urandom_range(
        0, 3
    ))
      0: mid = 8'h00;
      1: mid = 8'h5a;
      2: mid = 8'hff;
      default: mid = 8'($urandom);
    endcase
    case ($urandom_range(
        0, 3
    ))
      0: low = 8'h00;
      1: low = 8'h5a;
      2: low = 8'hff;
      default: low = 8'h33;
    endcase
    return {high, mid, 1'($urandom), low};
  endfunction

  function automatic fill_t random_fill();
    stage_e stage = stage_e'($urandom_range(0, 3));
    int pick = $urandom_range(0, 99);
    page_size_e size = (pick < 60) ? SIZE_4K : (pick < 85) ? SIZE_2M : SIZE_1G;
    page_size_e leaf = size;
    if (stage == STAGE_VSG && $urandom_range(0, 2) == 0) begin
      leaf = page_size_e'($urandom_range(int'(size), 3));
    end else if (size == SIZE_1G && $urandom_range(0, 3) == 0) begin
      leaf = SIZE_512G;
    end
    if (recent.size() != 0 && $urandom_range(0, 4) == 0) begin
      fill_t old = recent[$urandom_range(0, recent.size()-1)];
      return make_fill(old.stage, old.page, old.size, old.leaf_size, $urandom_range(0, 3) == 0);
    end
    return make_fill(stage, random_page(), size, leaf, $urandom_range(0, 4) == 0);
  endfunction

  task automatic random_lookups(int unsigned cycles);
    repeat (cycles) begin
      @(posedge clk);
      if (ptlb_lookup_block || $urandom_range(0, 3) == 0) begin
        lookup_tlb_valid_s1 <= 1'b0;
      end else begin
        lookup_key_t k;
        if (recent.size() != 0 && $urandom_range(0, 2) != 0) begin
          fill_t f = recent[$urandom_range(0, recent.size()-1)];
          k = key_for(f.stage, f.page ^ (PN_W'($urandom) & size_mask(f.size)));
        end else begin
          k = key_for(stage_e'($urandom_range(0, 3)), random_page());
        end
        lookup_tlb_valid_s1 <= 1'b1;
        lookup_tlb_key_s1   <= k;
      end
    end
    @(posedge clk);
    lookup_tlb_valid_s1 <= 1'b0;
  endtask

  task automatic random_fills();
    while (random_running) begin
      tick($urandom_range(1, 6));
      if (random_running) begin
        automatic fill_t f = random_fill();
        walker_ptlb_fill_valid <= 1'b1;
        walker_ptlb_fill <= f;
        @(posedge clk);
        while (!ptlb_walker_fill_ready) begin
          if ($urandom_range(0, 19) == 0) break;
          @(posedge clk);
        end
        walker_ptlb_fill_valid <= 1'b0;
        recent.push_back(f);
        if (recent.size() > 48) void'(recent.pop_front());
      end
    end
  endtask

  task automatic random_invalidations();
    while (random_running) begin
      tick($urandom_range(20, 200));
      if (random_running) begin
        cmd_op_e op = cmd_op_e'($urandom_range(1, 5));
        logic stage_vs = 1'($urandom);
        logic [PN_W-1:0] first = random_page();
        logic [PN_W-1:0] last;
        ptlb_inv_mode_e mode;
        int pick = $urandom_range(0, 9);
        if (recent.size() != 0 && $urandom_range(0, 1) == 0) begin
          first = recent[$urandom_range(0, recent.size()-1)].page - 38'($urandom_range(0, 3));
        end
        if (op inside {OP_INV_RANGE} && pick < 5) begin
          mode = PTLB_INV_PROBE;
          last = first + 38'($urandom_range(0, PROBE_MAX_PAGES - 1));
          if (last < first) last = TOP_PAGE;
        end else begin
          mode = (pick == 9) ? PTLB_INV_CLEAR : PTLB_INV_SCAN;
          last = ($urandom_range(0, 3) == 0) ? TOP_PAGE : first + 38'($urandom_range(0, 5000));
          if (last < first) last = TOP_PAGE;
        end
        invalidate(mode, make_cmd(
                   op,
                   stage_vs,
                   stage_vs ? snap_asid_vs : snap_asid_s,
                   $urandom_range(
                       0, 3
                   ) == 0,
                   stage_vs ? snap_vmid : '0,
                   $urandom_range(
                       0, 5
                   ) == 0,
                   first,
                   last
                   ));
      end
    end
  endtask

  task automatic test_random(int unsigned cycles);
    automatic logic [ASID_W-1:0] s_pool [5] = '{16'd1, 16'd2, 16'h2a, 16'd7, 16'd9};
    automatic logic [ASID_W-1:0] vs_pool[3] = '{16'd3, 16'h2a, 16'd4};
    automatic logic [VMID_W-1:0] vm_pool[2] = '{14'd3, 14'd5};
    do_reset();
    for (int phase = 0; phase < 16; phase++) begin
      // A new snapshot only while everything is idle, as the front end does
      snap_asid_s = s_pool[$urandom_range(0, 4)];
      snap_asid_vs = vs_pool[$urandom_range(0, 2)];
      snap_vmid = vm_pool[$urandom_range(0, 1)];
      recent.delete();
      tick(3);
      random_running = 1'b1;
      fork
        begin
          random_lookups(cycles / 16);
          random_running = 1'b0;
        end
        random_fills();
        random_invalidations();
      join
      settle($sformatf("random phase %0d", phase));
    end
  endtask

  // ---------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------

  initial begin
    automatic int unsigned seed = 1;
    automatic int unsigned random_cycles = RANDOM_CYCLES;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("cycles=%d", random_cycles));
    void'($urandom(seed));
    $display("tb_page_tlb: seed %0d", seed);
    #1 rst_n = 1'b0;

    $display("tb_page_tlb: wrappers");
    test_wrappers();
    do_reset();
    $display("tb_page_tlb: fill sizes");
    test_fill_sizes();
    $display("tb_page_tlb: placement");
    test_placement();
    $display("tb_page_tlb: dedup");
    test_dedup();
    $display("tb_page_tlb: adjacent");
    test_adjacent();
    $display("tb_page_tlb: withdraw");
    test_withdraw();
    settle("directed fills");
    $display("tb_page_tlb: invalidations");
    test_invalidations();
    $display("tb_page_tlb: split flag");
    test_split_flag();
    $display("tb_page_tlb: context eviction");
    test_context_eviction();
    $display("tb_page_tlb: clear");
    test_clear();
    done_count = 0;
    $display("tb_page_tlb: clear races");
    test_clear_races();
    done_count = 0;
    $display("tb_page_tlb: reset mid scan");
    test_reset_mid_scan();
    $display("tb_page_tlb: random");
    test_random(random_cycles);

    $display(
        "tb_page_tlb: %0d lookups (%0d hits), %0d fills, %0d invalidations, %0d duplicates, %0d evictions",
        lookups_checked, hits_checked, fills_seen, invs_seen, dedups_seen, evictions_seen);
    if (errors != 0) begin
      $fatal(1, "tb_page_tlb: %0d errors", errors);
    end
    if (lookups_checked == 0 || hits_checked == 0 || invs_seen == 0 || dedups_seen == 0 ||
        evictions_seen == 0) begin
      $fatal(1, "tb_page_tlb: stimulus did not reach every case");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
