// Range TLB unit testbench

module tb_range_tlb;
  import cpt_pkg::*;

  localparam int unsigned CYCLE_LIMIT = 200_000;
  localparam int unsigned RANDOM_CYCLES = 60_000;
  localparam int unsigned RESET_INTERVAL = 9_000;
  localparam logic [VPN_W-1:0] TOP_PAGE = '1;
  localparam logic [PN_W-1:0] FIRST_HIGH_PAGE = PN_W'(1) << VPN_W;
  localparam pte_perm_t PERM_RWX = 7'b1101111;
  localparam pte_perm_t PERM_GLOBAL = 7'b1111111;
  localparam pte_perm_t PERM_G_STAGE = 7'b1101111;

  // Directed contexts: V=0 current is 1, V=1 current is 2, and the VMID
  // masks group {0, 1} and {2, 3}
  localparam logic [CTX_W-1:0] CTX_S = 3'd1;
  localparam logic [CTX_W-1:0] CTX_S_OTHER = 3'd0;
  localparam logic [CTX_W-1:0] CTX_V = 3'd2;
  localparam logic [CTX_W-1:0] CTX_V_OTHER_VMID = 3'd4;

  logic                                             clk;
  logic                                             rst_n;

  logic                                             lookup_tlb_valid_s1;
  lookup_key_t                                      lookup_tlb_key_s1;
  logic         [            PN_W-1:0]              lookup_tlb_page_s2;
  logic         [RANGE_KEY_COPIES-1:0][   PN_W-1:0] lookup_rtlb_page_s1;
  logic         [                 1:0]              ctx_cur_valid;
  logic         [                 1:0][  CTX_W-1:0] ctx_cur_idx;
  logic         [                 1:0][NUM_CTX-1:0] ctx_cur_vm_mask;
  logic                                             rtlb_lookup_hit_s2;
  hit_t                                             rtlb_lookup_hit_data_s2;
  logic                                             rwalk_rtlb_fill_valid;
  logic                                             rtlb_rwalk_fill_ready;
  range_entry_t                                     rwalk_rtlb_fill;
  logic                                             ctx_evict_valid;
  logic         [           CTX_W-1:0]              ctx_evict_idx;
  logic                                             sd_rtlb_inv_valid;
  cmd_t                                             sd_rtlb_inv_cmd;
  logic         [         NUM_CTX-1:0]              sd_rtlb_ctx_match;
  logic         [         NUM_CTX-1:0]              sd_rtlb_ctx_vm_match;
  logic                                             rtlb_sd_inv_done;

  cpt_range_tlb dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .lookup_tlb_valid_s1    (lookup_tlb_valid_s1),
      .lookup_tlb_key_s1      (lookup_tlb_key_s1),
      .lookup_tlb_page_s2     (lookup_tlb_page_s2),
      .lookup_rtlb_page_s1    (lookup_rtlb_page_s1),
      .ctx_cur_valid          (ctx_cur_valid),
      .ctx_cur_idx            (ctx_cur_idx),
      .ctx_cur_vm_mask        (ctx_cur_vm_mask),
      .rtlb_lookup_hit_s2     (rtlb_lookup_hit_s2),
      .rtlb_lookup_hit_data_s2(rtlb_lookup_hit_data_s2),
      .rwalk_rtlb_fill_valid  (rwalk_rtlb_fill_valid),
      .rtlb_rwalk_fill_ready  (rtlb_rwalk_fill_ready),
      .rwalk_rtlb_fill        (rwalk_rtlb_fill),
      .ctx_evict_valid        (ctx_evict_valid),
      .ctx_evict_idx          (ctx_evict_idx),
      .sd_rtlb_inv_valid      (sd_rtlb_inv_valid),
      .sd_rtlb_inv_cmd        (sd_rtlb_inv_cmd),
      .sd_rtlb_ctx_match      (sd_rtlb_ctx_match),
      .sd_rtlb_ctx_vm_match   (sd_rtlb_ctx_vm_match),
      .rtlb_sd_inv_done       (rtlb_sd_inv_done)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  // The front end's stage-2 copy of the key page, a plain flop
  always @(posedge clk) lookup_tlb_page_s2 <= lookup_tlb_key_s1.page;

  // The front end loads its key page copies with the key
  assign lookup_rtlb_page_s1 = {RANGE_KEY_COPIES{lookup_tlb_key_s1.page}};

  // Checks and watchdog
  int unsigned cycle_count;
  int unsigned check_count;

  function automatic void fail(input string what);
    $fatal(1, "cycle %0d: %s", cycle_count, what);
  endfunction

  function automatic void check(input logic ok, input string what);
    check_count++;
    if (ok !== 1'b1) fail(what);
  endfunction

  always @(posedge clk) begin
    cycle_count <= cycle_count + 1;
    if (cycle_count > CYCLE_LIMIT) begin
      $fatal(1, "watchdog: no end after %0d cycles", CYCLE_LIMIT);
    end
  end

  // Reference model. The replacement tree keeps, per level and path prefix,
  // the half that was touched last, and the victim walks the other halves.
  range_entry_t               model_entry            [RANGE_ENTRIES];
  logic                       model_side             [  RANGE_IDX_W] [RANGE_ENTRIES];
  logic                       model_hit_s2;
  int unsigned                model_index_s2;
  hit_t                       model_hit_data_s2;
  logic                       model_done;
  logic                       model_open;
  logic                       model_apply;
  cmd_t                       model_cmd;
  logic         [NUM_CTX-1:0] model_ctx_match;
  logic         [NUM_CTX-1:0] model_vm_match;

  // Events that the random phase must reach
  int unsigned                count_hit;
  int unsigned                count_multi_hit;
  int unsigned                count_fill_on_hit;
  int unsigned                count_fill_replace;
  int unsigned                count_top_hit;
  int unsigned                count_high_page;
  int unsigned                count_evict_clear;
  int unsigned                count_evict_fill;
  int unsigned                count_fill_refused;
  int unsigned                count_fill_in_reset;
  int unsigned                count_fill_after_reset;
  int unsigned                count_sd_clear         [            8];

  function automatic void model_reset();
    for (int i = 0; i < RANGE_ENTRIES; i++) begin
      model_entry[i] = '0;
    end
    for (int level = 0; level < RANGE_IDX_W; level++) begin
      for (int prefix = 0; prefix < RANGE_ENTRIES; prefix++) begin
        model_side[level][prefix] = 1'b1;
      end
    end
    model_hit_s2 = 1'b0;
    model_index_s2 = 0;
    model_hit_data_s2 = '0;
    model_done = 1'b0;
    model_open = 1'b0;
    model_apply = 1'b0;
  endfunction

  function automatic void model_touch(input int unsigned index);
    for (int level = 0; level < RANGE_IDX_W; level++) begin
      model_side[level][index>>(RANGE_IDX_W-level)] = index[RANGE_IDX_W-1-level];
    end
  endfunction

  function automatic int unsigned model_victim();
    int unsigned prefix;
    for (int i = 0; i < RANGE_ENTRIES; i++) begin
      if (!model_entry[i].valid) begin
        return i;
      end
    end
    prefix = 0;
    for (int level = 0; level < RANGE_IDX_W; level++) begin
      prefix = 2 * prefix + (model_side[level][prefix] ? 0 : 1);
    end
    return prefix;
  endfunction

  function automatic logic model_matches(input range_entry_t entry, input lookup_key_t key);
    int unsigned virt;
    logic context_ok;
    virt = (key.stage != STAGE_S) ? 1 : 0;
    // G-stage entries match every context of their VMID, like global ones
    if (entry.perm_s1.g || (entry.stage == STAGE_G)) begin
      context_ok = ctx_cur_vm_mask[virt][entry.ctx];
    end else begin
      context_ok = ctx_cur_valid[virt] && (entry.ctx == ctx_cur_idx[virt]);
    end
    return entry.valid && (entry.stage == key.stage) && context_ok &&
        (PN_W'(entry.base) <= key.page) && (key.page <= PN_W'(entry.limit));
  endfunction

  function automatic logic model_covers(input range_entry_t entry, input cmd_t cmd,
                                        input logic [NUM_CTX-1:0] ctx_match,
                                        input logic [NUM_CTX-1:0] vm_match);
    logic overlap;
    logic stage_named;
    logic asid_named;
    overlap = (PN_W'(entry.base) <= cmd.last_page) && (cmd.first_page <= PN_W'(entry.limit));
    if (cmd.stage_vs) begin
      stage_named = (entry.stage == STAGE_VS) || (entry.stage == STAGE_VSG);
    end else begin
      stage_named = entry.stage == STAGE_S;
    end
    if (cmd.asid_all) begin
      asid_named = vm_match[entry.ctx];
    end else begin
      asid_named = ctx_match[entry.ctx] && !entry.perm_s1.g;
    end
    if (!entry.valid) begin
      return 1'b0;
    end
    case (cmd.op)
      OP_NONE: return 1'b0;
      OP_INV_RANGE: return stage_named && asid_named && overlap;
      OP_INV_ASID: return stage_named && asid_named;
      OP_INV_GPA:
      return vm_match[entry.ctx] &&
          ((entry.stage == STAGE_VSG) || ((entry.stage == STAGE_G) && overlap));
      OP_INV_VMID: return vm_match[entry.ctx] && (entry.stage != STAGE_S);
      default: return 1'b1;
    endcase
  endfunction

  // One rising edge of the model: check this cycle's outputs, then advance
  function automatic void model_cycle();
    logic               next_hit;
    int unsigned        next_index;
    int unsigned        match_count;
    int unsigned        victim;
    logic               fill_accept;
    logic               covered;
    logic               evicted;
    hit_t               next_hit_data;
    logic        [63:0] sum;

    check_count++;
    if (rtlb_lookup_hit_s2 !== model_hit_s2) begin
      fail($sformatf("hit_s2 %b, expected %b", rtlb_lookup_hit_s2, model_hit_s2));
    end
    if (model_hit_s2) begin
      check_count++;
      if (rtlb_lookup_hit_data_s2 !== model_hit_data_s2) begin
        fail($sformatf("hit data %h, expected %h", rtlb_lookup_hit_data_s2, model_hit_data_s2));
      end
    end
    check(rtlb_sd_inv_done === model_done, "done pulse");
    check(rtlb_rwalk_fill_ready === (model_open && !sd_rtlb_inv_valid && !model_apply),
          "fill ready");

    // The shootdown owns the key register: last page, then first page
    if (sd_rtlb_inv_valid) begin
      check(lookup_tlb_key_s1.page === sd_rtlb_inv_cmd.last_page,
            "testbench: last page in the key");
    end
    if (model_apply) begin
      check(lookup_tlb_key_s1.page === model_cmd.first_page, "testbench: first page in the key");
    end

    // Stage 1 lookup on the state before this edge
    next_hit = 1'b0;
    next_index = 0;
    match_count = 0;
    next_hit_data = '0;
    if (lookup_tlb_valid_s1) begin
      if (lookup_tlb_key_s1.page >= FIRST_HIGH_PAGE) begin
        count_high_page++;
      end
      for (int i = RANGE_ENTRIES - 1; i >= 0; i--) begin
        if (model_matches(model_entry[i], lookup_tlb_key_s1)) begin
          next_hit   = 1'b1;
          next_index = i;
          match_count++;
        end
      end
      if (next_hit) begin
        sum = 64'(lookup_tlb_key_s1.page) + 64'(model_entry[next_index].offset);
        next_hit_data.ppn = sum[PPN_W-1:0];
        next_hit_data.size = SIZE_4K;
        next_hit_data.perm_s1 = model_entry[next_index].perm_s1;
        next_hit_data.perm_g = model_entry[next_index].perm_g;
        count_hit++;
        if (match_count > 1) count_multi_hit++;
        if (model_entry[next_index].limit == TOP_PAGE) count_top_hit++;
      end
    end

    // Replacement: the stage-2 hit, then the fill
    victim = model_victim();
    fill_accept = rwalk_rtlb_fill_valid && model_open && !sd_rtlb_inv_valid && !model_apply;
    if (rwalk_rtlb_fill_valid && (sd_rtlb_inv_valid || model_apply)) count_fill_refused++;
    if (rwalk_rtlb_fill_valid && !model_open) count_fill_after_reset++;
    if (model_hit_s2) model_touch(model_index_s2);
    if (fill_accept) model_touch(victim);

    // Invalidation, then the fill, which wins over an eviction
    for (int i = 0; i < RANGE_ENTRIES; i++) begin
      covered = model_apply &&
          model_covers(model_entry[i], model_cmd, model_ctx_match, model_vm_match);
      evicted = ctx_evict_valid && model_entry[i].valid && (model_entry[i].ctx == ctx_evict_idx);
      if (covered) count_sd_clear[model_cmd.op]++;
      if (evicted && !(fill_accept && (victim == i))) count_evict_clear++;
      if (covered || evicted) model_entry[i].valid = 1'b0;
    end
    if (fill_accept) begin
      if (next_hit && (victim == next_index)) count_fill_on_hit++;
      if (model_entry[victim].valid) count_fill_replace++;
      if (ctx_evict_valid && (rwalk_rtlb_fill.ctx == ctx_evict_idx)) count_evict_fill++;
      model_entry[victim] = rwalk_rtlb_fill;
      model_entry[victim].valid = 1'b1;
    end

    model_hit_s2 = next_hit;
    model_index_s2 = next_index;
    model_hit_data_s2 = next_hit_data;
    model_done = model_apply;
    model_apply = sd_rtlb_inv_valid;
    if (sd_rtlb_inv_valid) begin
      model_cmd = sd_rtlb_inv_cmd;
      model_ctx_match = sd_rtlb_ctx_match;
      model_vm_match = sd_rtlb_ctx_vm_match;
    end
    model_open = 1'b1;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_reset();
    end else begin
      model_cycle();
    end
  end

  // Fill ready stays low in reset, at every edge and right after reset rises
  always @(posedge clk) begin
    if (!rst_n && cycle_count > 0) begin
      check(rtlb_rwalk_fill_ready === 1'b0, "fill ready low in reset");
      if (rwalk_rtlb_fill_valid) count_fill_in_reset++;
    end
  end

  always @(negedge rst_n) begin
    #1;
    if (cycle_count > 0) check(rtlb_rwalk_fill_ready === 1'b0, "fill ready drops with reset");
  end

  // Entry state against the model, between edges
  always @(negedge clk) begin
    for (int i = 0; i < RANGE_ENTRIES && cycle_count > 0; i++) begin
      check_count++;
      if (dut.valid_q[i] !== model_entry[i].valid) begin
        fail($sformatf("entry %0d valid %b, expected %b", i, dut.valid_q[i], model_entry[i].valid));
      end
      if (model_entry[i].valid && (dut.entry[i] !== model_entry[i])) begin
        fail($sformatf("entry %0d holds %h, expected %h", i, dut.entry[i], model_entry[i]));
      end
    end
  end

  // Stimulus. Inputs change after a falling edge and hold over the next
  // rising edge.
  task automatic tick();
    @(negedge clk);
    lookup_tlb_valid_s1 = 1'b0;
    rwalk_rtlb_fill_valid = 1'b0;
    ctx_evict_valid = 1'b0;
    sd_rtlb_inv_valid = 1'b0;
  endtask

  task automatic set_directed_context();
    ctx_cur_valid = 2'b11;
    ctx_cur_idx[0] = CTX_S;
    ctx_cur_idx[1] = CTX_V;
    ctx_cur_vm_mask[0] = 8'b0000_0011;
    ctx_cur_vm_mask[1] = 8'b0000_1100;
  endtask

  function automatic range_entry_t make_entry(
      input stage_e stage, input logic [CTX_W-1:0] ctx, input logic [VPN_W-1:0] base,
      input logic [VPN_W-1:0] limit, input logic [PPN_W-1:0] offset, input pte_perm_t perm_s1,
      input pte_perm_t perm_g);
    range_entry_t entry;
    // The valid field is ignored by the unit, so it is left random
    entry.valid = 1'($urandom);
    entry.stage = stage;
    entry.ctx = ctx;
    entry.base = base;
    entry.limit = limit;
    entry.offset = offset;
    // As the walker fills them: one stage's bits only, and A set at each
    // stage held, U at the G stage
    entry.perm_s1 = (stage == STAGE_G) ? '0 : perm_s1 | 7'b010_0000;
    entry.perm_g = (stage inside {STAGE_S, STAGE_VS}) ? '0 : perm_g | 7'b010_1000;
    return entry;
  endfunction

  // Fill one entry and return the slot the model placed it in
  task automatic fill(input range_entry_t entry, output int unsigned slot);
    slot = model_victim();
    rwalk_rtlb_fill_valid = 1'b1;
    rwalk_rtlb_fill = entry;
    tick();
  endtask

  task automatic fill_s(input logic [VPN_W-1:0] base, input logic [VPN_W-1:0] limit,
                        input logic [PPN_W-1:0] offset, output int unsigned slot);
    fill(make_entry(STAGE_S, CTX_S, base, limit, offset, PERM_RWX, '0), slot);
  endtask

  task automatic shootdown(input cmd_op_e op, input logic stage_vs, input logic asid_all,
                           input logic [PN_W-1:0] first_page, input logic [PN_W-1:0] last_page,
                           input logic [NUM_CTX-1:0] ctx_match, input logic [NUM_CTX-1:0] vm_match);
    sd_rtlb_inv_valid = 1'b1;
    sd_rtlb_inv_cmd = '0;
    sd_rtlb_inv_cmd.op = op;
    sd_rtlb_inv_cmd.stage_vs = stage_vs;
    sd_rtlb_inv_cmd.asid_all = asid_all;
    sd_rtlb_inv_cmd.first_page = first_page;
    sd_rtlb_inv_cmd.last_page = last_page;
    sd_rtlb_ctx_match = ctx_match;
    sd_rtlb_ctx_vm_match = vm_match;
    lookup_tlb_key_s1.page = last_page;
    tick();
    lookup_tlb_key_s1.page = first_page;
    check(rtlb_sd_inv_done === 1'b0, "no done in the apply cycle");
    tick();
    check(rtlb_sd_inv_done === 1'b1, "done one cycle after the apply");
    tick();
    check(rtlb_sd_inv_done === 1'b0, "done lasts one cycle");
  endtask

  task automatic flush();
    shootdown(OP_INV_ALL, 1'b0, 1'b0, '0, '0, '0, '0);
  endtask

  // Look up one page and compare the stage-2 result with a hand expectation
  task automatic expect_lookup(input stage_e stage, input logic [PN_W-1:0] page, input logic hit,
                               input logic [PPN_W-1:0] ppn, input string what);
    lookup_tlb_valid_s1 = 1'b1;
    lookup_tlb_key_s1 = '0;
    lookup_tlb_key_s1.stage = stage;
    lookup_tlb_key_s1.page = page;
    lookup_tlb_key_s1.asid = 16'($urandom);
    lookup_tlb_key_s1.vmid = 14'($urandom);
    tick();
    check(rtlb_lookup_hit_s2 === hit, $sformatf(
          "%s: hit %b, expected %b", what, rtlb_lookup_hit_s2, hit));
    if (hit) begin
      check(rtlb_lookup_hit_data_s2.ppn === ppn, $sformatf(
            "%s: ppn %h, expected %h", what, rtlb_lookup_hit_data_s2.ppn, ppn));
      check(rtlb_lookup_hit_data_s2.size === SIZE_4K, $sformatf("%s: size", what));
    end
  endtask

  task automatic expect_valid_mask(input logic [7:0] mask, input string what);
    check(dut.valid_q[7:0] === mask, $sformatf(
          "%s: valid %b, expected %b", what, dut.valid_q[7:0], mask));
  endtask

  // Directed cases
  task automatic test_basic();
    int unsigned slot;
    flush();
    fill_s(36'h100, 36'h1ff, 44'h5000, slot);
    expect_lookup(STAGE_S, 38'h100, 1'b1, 44'h5100, "base");
    expect_lookup(STAGE_S, 38'h1ff, 1'b1, 44'h51ff, "limit");
    expect_lookup(STAGE_S, 38'h0ff, 1'b0, '0, "below base");
    expect_lookup(STAGE_S, 38'h200, 1'b0, '0, "above limit");
    expect_lookup(STAGE_VS, 38'h150, 1'b0, '0, "other stage");
    ctx_cur_idx[0] = CTX_S_OTHER;
    expect_lookup(STAGE_S, 38'h150, 1'b0, '0, "other context");
    ctx_cur_idx[0]   = CTX_S;
    ctx_cur_valid[0] = 1'b0;
    expect_lookup(STAGE_S, 38'h150, 1'b0, '0, "no current context");
    set_directed_context();

    // A global entry of another ASID in the same VMID
    fill(make_entry(STAGE_S, CTX_S_OTHER, 36'h400, 36'h4ff, 44'h9000, PERM_GLOBAL, '0), slot);
    expect_lookup(STAGE_S, 38'h410, 1'b1, 44'h9410, "global entry");
    ctx_cur_vm_mask[0] = 8'b0000_0010;
    expect_lookup(STAGE_S, 38'h410, 1'b0, '0, "global entry outside the VMID");
    set_directed_context();

    // G stage: a page with bit 36 or 37 set is above every range
    fill(make_entry(STAGE_G, CTX_V, '0, TOP_PAGE, 44'h0, 7'b0, PERM_G_STAGE), slot);
    expect_lookup(STAGE_G, 38'h0_1234_5678, 1'b1, 44'h0_1234_5678, "G range");
    expect_lookup(STAGE_G, FIRST_HIGH_PAGE, 1'b0, '0, "GPA page bit 36");
    expect_lookup(STAGE_G, 38'h20_0000_0005, 1'b0, '0, "GPA page bit 37");
  endtask

  task automatic test_top_of_space();
    int unsigned slot;
    flush();
    fill_s(36'hf_ffff_f000, TOP_PAGE, 44'hfff_0000_0000, slot);
    expect_lookup(STAGE_S, 38'hf_ffff_ffff, 1'b1, 44'h00e_ffff_ffff, "top page");
    expect_lookup(STAGE_S, 38'hf_ffff_f000, 1'b1, 44'h00e_ffff_f000, "top range base");
    expect_lookup(STAGE_S, FIRST_HIGH_PAGE, 1'b0, '0, "one past the top");

    // Spans above the 48-bit space never reach the entry
    shootdown(OP_INV_RANGE, 1'b0, 1'b0, FIRST_HIGH_PAGE, 38'h3f_ffff_ffff, 8'b0000_0010, '0);
    expect_lookup(STAGE_S, 38'hf_ffff_ffff, 1'b1, 44'h00e_ffff_ffff, "span above the space");
    shootdown(OP_INV_RANGE, 1'b0, 1'b0, 38'hf_ffff_ffff, 38'h3f_ffff_ffff, 8'b0000_0010, '0);
    expect_lookup(STAGE_S, 38'hf_ffff_ffff, 1'b0, '0, "span from the top page up");
  endtask

  // Command spans against the entry [0x1000, 0x1fff]
  typedef struct {
    logic [PN_W-1:0] first;
    logic [PN_W-1:0] last;
    logic            overlap;
    string           name;
  } span_case_t;

  task automatic test_overlap_boundaries();
    span_case_t  spans[10];
    int unsigned slot;
    spans[0] = '{38'h1000, 38'h1000, 1'b1, "equal base"};
    spans[1] = '{38'h1fff, 38'h1fff, 1'b1, "equal limit"};
    spans[2] = '{38'h1100, 38'h1200, 1'b1, "inside"};
    spans[3] = '{38'h0800, 38'h2800, 1'b1, "covering"};
    spans[4] = '{38'h1000, 38'h1fff, 1'b1, "same span"};
    spans[5] = '{38'h0800, 38'h0fff, 1'b0, "adjacent below"};
    spans[6] = '{38'h2000, 38'h2800, 1'b0, "adjacent above"};
    spans[7] = '{38'h0800, 38'h1000, 1'b1, "ends on the base"};
    spans[8] = '{38'h1fff, 38'h2800, 1'b1, "starts on the limit"};
    spans[9] = '{38'h0fff, 38'h0fff, 1'b0, "one page below"};
    for (int n = 0; n < 10; n++) begin
      flush();
      fill_s(36'h1000, 36'h1fff, 44'h40000, slot);
      shootdown(OP_INV_RANGE, 1'b0, 1'b0, spans[n].first, spans[n].last, 8'b0000_0010, '0);
      expect_lookup(STAGE_S, 38'h1800, !spans[n].overlap, 44'h41800, spans[n].name);
    end
  endtask

  task automatic test_multiple_hits();
    int unsigned slot;
    flush();
    fill_s(36'h3000, 36'h3fff, 44'h100000, slot);
    fill_s(36'h3800, 36'h47ff, 44'h200000, slot);
    expect_lookup(STAGE_S, 38'h3900, 1'b1, 44'h103900, "lower index of two");
    expect_lookup(STAGE_S, 38'h4000, 1'b1, 44'h204000, "only the upper one");
    flush();
    fill_s(36'h3800, 36'h47ff, 44'h200000, slot);
    fill_s(36'h3000, 36'h3fff, 44'h100000, slot);
    expect_lookup(STAGE_S, 38'h3900, 1'b1, 44'h203900, "lower index, order swapped");
  endtask

  function automatic logic [VPN_W-1:0] ladder_base(input int unsigned i);
    return VPN_W'(i + 1) << 16;
  endfunction

  function automatic logic [PPN_W-1:0] ladder_offset(input int unsigned i);
    return PPN_W'(i + 1) << 24;
  endfunction

  // Fill all 32 entries, then follow the replacement order by hand. After
  // fills of 0 to 31 in order every node points at its lower half.
  task automatic test_same_cycle_fill_and_plru();
    int unsigned slot;
    int unsigned expected[5];
    flush();
    for (int i = 0; i < RANGE_ENTRIES; i++) begin
      fill_s(ladder_base(i), ladder_base(i) + 36'hff, ladder_offset(i), slot);
      check(slot == i, "fills take the free entries in order");
    end

    // A lookup matches entry 0 while a fill replaces it in the same cycle
    check(model_victim() == 0, "first victim");
    rwalk_rtlb_fill_valid = 1'b1;
    rwalk_rtlb_fill =
        make_entry(STAGE_S, CTX_S, 36'h700_0000, 36'h700_00ff, 44'habc_0000_0000, PERM_RWX, '0);
    expect_lookup(STAGE_S, 38'(ladder_base(0)) + 38'h5, 1'b1, PPN_W'(ladder_base(0
                  )) + 44'h5 + ladder_offset(0), "hit during its own refill");
    expect_lookup(STAGE_S, 38'(ladder_base(0)) + 38'h5, 1'b0, '0, "refilled range gone");
    expect_lookup(STAGE_S, 38'h700_0010, 1'b1, 44'habc_0700_0010, "refill in place");

    // Victims after entry 0 was touched: 16, 8, then 4 once 24 is hit, then 20
    expected = '{16, 8, 4, 20, 0};
    for (int n = 0; n < 4; n++) begin
      logic [VPN_W-1:0] base;
      base = 36'h800_0000 + (VPN_W'(n) << 12);
      if (n == 2) begin
        expect_lookup(STAGE_S, 38'(ladder_base(24)), 1'b1, PPN_W'(ladder_base(24)) + ladder_offset(
                      24), "touch entry 24");
        // The hit touches the tree in stage 2, one cycle before a fill can see it
        tick();
      end
      fill_s(base, base + 36'hf, 44'h0, slot);
      check(slot == expected[n], $sformatf("victim %0d, expected %0d", slot, expected[n]));
      expect_lookup(STAGE_S, 38'(ladder_base(expected[n])), 1'b0, '0, "replaced range");
      expect_lookup(STAGE_S, 38'(base), 1'b1, PPN_W'(base), "new range");
    end
  endtask

  task automatic test_context_eviction();
    int unsigned slot;
    flush();
    fill(make_entry(STAGE_S, 3'd5, 36'h100, 36'h1ff, 44'h1000, PERM_RWX, '0), slot);
    fill(make_entry(STAGE_VS, 3'd5, 36'h100, 36'h1ff, 44'h2000, PERM_RWX, '0), slot);
    fill(make_entry(STAGE_S, CTX_S, 36'h200, 36'h2ff, 44'h3000, PERM_RWX, '0), slot);
    expect_valid_mask(8'b0000_0111, "before eviction");
    ctx_evict_valid = 1'b1;
    ctx_evict_idx   = 3'd5;
    tick();
    expect_valid_mask(8'b0000_0100, "context 5 evicted");
    ctx_cur_idx[0] = 3'd5;
    expect_lookup(STAGE_S, 38'h150, 1'b0, '0, "evicted entry");
    set_directed_context();
    expect_lookup(STAGE_S, 38'h250, 1'b1, 44'h3250, "other context kept");

    // The entry filled with the evicted index in the same cycle survives
    ctx_evict_valid = 1'b1;
    ctx_evict_idx   = 3'd1;
    fill(make_entry(STAGE_S, CTX_S, 36'h300, 36'h3ff, 44'h4000, PERM_RWX, '0), slot);
    check(slot == 0, "fill into the first free entry");
    expect_valid_mask(8'b0000_0001, "eviction and fill");
    expect_lookup(STAGE_S, 38'h350, 1'b1, 44'h4350, "fill beside its eviction");
    expect_lookup(STAGE_S, 38'h250, 1'b0, '0, "evicted in the fill cycle");
  endtask

  // Eight entries in slots 0 to 7, then each command kind on a fresh copy
  task automatic fill_command_table();
    int unsigned slot;
    flush();
    fill(make_entry(STAGE_S, CTX_S, 36'h100, 36'h1ff, 44'h0, PERM_RWX, '0), slot);
    fill(make_entry(STAGE_S, CTX_S, 36'h100, 36'h1ff, 44'h0, PERM_GLOBAL, '0), slot);
    fill(make_entry(STAGE_S, CTX_S_OTHER, 36'h100, 36'h1ff, 44'h0, PERM_RWX, '0), slot);
    fill(make_entry(STAGE_VS, CTX_V, 36'h100, 36'h1ff, 44'h0, PERM_RWX, '0), slot);
    fill(make_entry(STAGE_VSG, CTX_V, 36'h5000, 36'h5fff, 44'h0, PERM_RWX, PERM_G_STAGE), slot);
    fill(make_entry(STAGE_G, CTX_V, 36'h100, 36'h1ff, 44'h0, 7'b0, PERM_G_STAGE), slot);
    fill(make_entry(STAGE_G, CTX_V_OTHER_VMID, 36'h100, 36'h1ff, 44'h0, 7'b0, PERM_G_STAGE), slot);
    fill(make_entry(STAGE_VS, CTX_V, 36'h100, 36'h1ff, 44'h0, PERM_GLOBAL, '0), slot);
    expect_valid_mask(8'hff, "command table");
  endtask

  // One command on the eight-entry table and the entries it must keep
  typedef struct {
    cmd_op_e            op;
    logic               stage_vs;
    logic               asid_all;
    logic [PN_W-1:0]    first;
    logic [PN_W-1:0]    last;
    logic [NUM_CTX-1:0] ctx_match;
    logic [NUM_CTX-1:0] vm_match;
    logic [7:0]         kept;
    string              name;
  } command_case_t;

  task automatic test_command_kinds();
    command_case_t cases[14];
    cases[0]  = '{OP_INV_RANGE, 0, 0, 38'h180, 38'h180, 8'h02, 8'h03, 8'hfe, "range S one ASID"};
    cases[1]  = '{OP_INV_RANGE, 0, 1, 38'h180, 38'h180, 8'h02, 8'h03, 8'hf8, "range S all ASIDs"};
    cases[2]  = '{OP_INV_RANGE, 0, 0, 38'h300, 38'h400, 8'h02, 8'h03, 8'hff, "range S apart"};
    cases[3]  = '{OP_INV_RANGE, 1, 0, 38'h180, 38'h180, 8'h04, 8'h0c, 8'hf7, "range VS one ASID"};
    cases[4]  = '{OP_INV_RANGE, 1, 0, 38'h5000, 38'h5000, 8'h04, 8'h0c, 8'hef, "range VS+G"};
    cases[5]  = '{OP_INV_RANGE, 1, 1, 38'h0, 38'h5000, 8'h04, 8'h0c, 8'h67, "range VS all ASIDs"};
    cases[6]  = '{OP_INV_ASID, 1, 0, 38'h0, 38'h0, 8'h04, 8'h0c, 8'he7, "ASID VS"};
    cases[7]  = '{OP_INV_ASID, 1, 1, 38'h0, 38'h0, 8'h04, 8'h0c, 8'h67, "ASID VS all ASIDs"};
    cases[8]  = '{OP_INV_ASID, 0, 0, 38'h0, 38'h0, 8'h01, 8'h03, 8'hfb, "ASID S other ASID"};
    cases[9]  = '{OP_INV_GPA, 0, 0, 38'h180, 38'h180, 8'h00, 8'h0c, 8'hcf, "GPA overlapping"};
    cases[10] = '{OP_INV_GPA, 0, 0, 38'h300, 38'h300, 8'h00, 8'h0c, 8'hef, "GPA apart"};
    cases[11] = '{OP_INV_VMID, 0, 0, 38'h0, 38'h0, 8'h00, 8'h0c, 8'h47, "VMID"};
    cases[12] = '{OP_INV_VMID, 0, 0, 38'h0, 38'h0, 8'h00, 8'h10, 8'hbf, "VMID other"};
    cases[13] = '{OP_NONE, 0, 0, 38'h0, 38'h3f_ffff_ffff, 8'hff, 8'hff, 8'hff, "no operation"};
    for (int n = 0; n < 14; n++) begin
      fill_command_table();
      shootdown(cases[n].op, cases[n].stage_vs, cases[n].asid_all, cases[n].first, cases[n].last,
                cases[n].ctx_match, cases[n].vm_match);
      expect_valid_mask(cases[n].kept, cases[n].name);
    end
    fill_command_table();
    flush();
    expect_valid_mask(8'h00, "all");
  endtask

  // A fill offered during a shootdown waits through both of its cycles and
  // lands the cycle after
  task automatic test_fill_during_shootdown();
    int unsigned slot;
    flush();
    rwalk_rtlb_fill_valid = 1'b1;
    rwalk_rtlb_fill = make_entry(STAGE_S, CTX_S, 36'h900, 36'h9ff, 44'h0, PERM_RWX, '0);
    sd_rtlb_inv_valid = 1'b1;
    sd_rtlb_inv_cmd = '0;
    sd_rtlb_inv_cmd.op = OP_INV_ALL;
    lookup_tlb_key_s1.page = sd_rtlb_inv_cmd.last_page;
    #1;
    check(rtlb_rwalk_fill_ready === 1'b0, "fill refused in the compare cycle");
    tick();
    rwalk_rtlb_fill_valid  = 1'b1;
    lookup_tlb_key_s1.page = sd_rtlb_inv_cmd.first_page;
    #1;
    check(rtlb_rwalk_fill_ready === 1'b0, "fill refused in the apply cycle");
    tick();
    expect_valid_mask(8'h00, "refused fill not written");
    fill(rwalk_rtlb_fill, slot);
    expect_valid_mask(8'h01, "fill after the match");
  endtask

  // The overlap test uses the key page of each cycle, so an entry that only
  // the first page or only the last page would reach is judged on both
  task automatic test_two_cycle_span();
    int unsigned slot;
    flush();
    fill_s(36'h1000, 36'h1fff, 44'h40000, slot);
    fill_s(36'h3000, 36'h3fff, 44'h50000, slot);
    // Last page below entry 1's base, first page above entry 0's limit
    shootdown(OP_INV_RANGE, 1'b0, 1'b0, 38'h2000, 38'h2fff, 8'b0000_0010, '0);
    expect_valid_mask(8'h03, "span between two entries");
    shootdown(OP_INV_RANGE, 1'b0, 1'b0, 38'h1fff, 38'h3000, 8'b0000_0010, '0);
    expect_valid_mask(8'h00, "span touching both entries");
  endtask

  // A fill held through a reset is taken only in the second cycle after it,
  // and a lookup in the first cycle misses
  task automatic test_fill_across_reset();
    int unsigned  slot;
    range_entry_t entry;
    flush();
    fill_s(36'h100, 36'h1ff, 44'h5000, slot);
    entry = make_entry(STAGE_S, CTX_S, 36'h900, 36'h9ff, 44'h7000, PERM_RWX, '0);
    @(negedge clk);
    rwalk_rtlb_fill_valid = 1'b1;
    rwalk_rtlb_fill = entry;
    #2;
    rst_n = 1'b0;
    #1;
    check(rtlb_rwalk_fill_ready === 1'b0, "fill ready low as reset is asserted");
    repeat (3) @(posedge clk);
    @(negedge clk);
    check(dut.valid_q == '0, "no entry written in reset");
    rst_n = 1'b1;
    #1;
    check(rtlb_rwalk_fill_ready === 1'b0, "fill ready low until the first edge after reset");
    lookup_tlb_valid_s1 = 1'b1;
    lookup_tlb_key_s1 = '0;
    lookup_tlb_key_s1.stage = STAGE_S;
    lookup_tlb_key_s1.page = 38'h150;
    @(negedge clk);
    lookup_tlb_valid_s1 = 1'b0;
    check(rtlb_lookup_hit_s2 === 1'b0, "first lookup after reset misses");
    check(dut.valid_q == '0, "fill refused in the first cycle after reset");
    check(rtlb_rwalk_fill_ready === 1'b1, "fill ready in the second cycle");
    tick();
    expect_valid_mask(8'h01, "fill taken in the second cycle");
    expect_lookup(STAGE_S, 38'h950, 1'b1, 44'h7950, "fill across reset");
  endtask

  // Random traffic
  function automatic logic [VPN_W-1:0] random_page();
    case ($urandom_range(
        3
    ))
      0: return VPN_W'($urandom_range(16'hffff));
      1: return TOP_PAGE - VPN_W'($urandom_range(16'hffff));
      2: return {4'($urandom), $urandom};
      default: return VPN_W'($urandom_range(12'hfff));
    endcase
  endfunction

  function automatic logic [CTX_W-1:0] random_ctx();
    return ($urandom_range(3) == 0) ? CTX_W'($urandom) : CTX_W'($urandom_range(1, 2));
  endfunction

  function automatic range_entry_t random_entry();
    logic [VPN_W-1:0] base;
    logic [63:0] limit;
    range_entry_t entry;
    base = random_page();
    case ($urandom_range(
        4
    ))
      0: limit = 64'(base);
      1: limit = 64'(base) + 64'($urandom_range(63));
      2: limit = 64'(base) + 64'($urandom_range(16'hffff));
      3: limit = 64'(TOP_PAGE);
      default: limit = 64'(base) + {28'h0, 4'($urandom), $urandom};
    endcase
    if (limit > 64'(TOP_PAGE)) limit = 64'(TOP_PAGE);
    entry = make_entry(
        stage_e'($urandom_range(
            3
        )),
        random_ctx(),
        base,
        limit[VPN_W-1:0],
        {
          12'($urandom), $urandom
        },
        pte_perm_t'($urandom),
        pte_perm_t'($urandom)
    );
    return entry;
  endfunction

  // A page near a valid entry's bounds, or anywhere
  function automatic logic [PN_W-1:0] random_lookup_page(output int target);
    int unsigned  start;
    range_entry_t entry;
    target = -1;
    start  = $urandom_range(RANGE_ENTRIES - 1);
    for (int n = 0; n < RANGE_ENTRIES; n++) begin
      if (model_entry[(start+n)%RANGE_ENTRIES].valid) begin
        target = (start + n) % RANGE_ENTRIES;
        break;
      end
    end
    if (target < 0 || $urandom_range(9) == 0) begin
      target = -1;
      return ($urandom_range(15) == 0) ? {2'($urandom), random_page()} : PN_W'(random_page());
    end
    entry = model_entry[target];
    case ($urandom_range(
        5
    ))
      0: return PN_W'(entry.base);
      1: return PN_W'(entry.limit);
      2: return PN_W'(entry.base) - PN_W'(1);
      3: return PN_W'(entry.limit) + PN_W'(1);
      default:
      return PN_W'(entry.base) + PN_W'($urandom_range(int'(entry.limit - entry.base) & 32'hfff));
    endcase
  endfunction

  task automatic drive_random_lookup();
    int target;
    int unsigned virt;
    lookup_tlb_valid_s1 = 1'b1;
    lookup_tlb_key_s1 = '0;
    lookup_tlb_key_s1.asid = 16'($urandom);
    lookup_tlb_key_s1.vmid = 14'($urandom);
    lookup_tlb_key_s1.page = random_lookup_page(target);
    lookup_tlb_key_s1.stage = stage_e'($urandom_range(3));
    if (target >= 0 && $urandom_range(4) != 0) begin
      lookup_tlb_key_s1.stage = model_entry[target].stage;
      virt = (model_entry[target].stage != STAGE_S) ? 1 : 0;
      if (model_entry[target].perm_s1.g) begin
        ctx_cur_vm_mask[virt][model_entry[target].ctx] = 1'b1;
      end else begin
        ctx_cur_valid[virt] = 1'b1;
        ctx_cur_idx[virt]   = model_entry[target].ctx;
      end
    end
  endtask

  task automatic drive_random_shootdown();
    int target;
    logic [PN_W-1:0] first;
    logic [PN_W-1:0] last;
    sd_rtlb_inv_valid = 1'b1;
    sd_rtlb_inv_cmd   = '0;
    lookup_tlb_key_s1 = '0;
    case ($urandom_range(
        19
    ))
      0: sd_rtlb_inv_cmd.op = OP_INV_ALL;
      1: sd_rtlb_inv_cmd.op = OP_NONE;
      2, 3: sd_rtlb_inv_cmd.op = OP_INV_ASID;
      4, 5, 6: sd_rtlb_inv_cmd.op = OP_INV_VMID;
      7, 8, 9, 10: sd_rtlb_inv_cmd.op = OP_INV_GPA;
      default: sd_rtlb_inv_cmd.op = OP_INV_RANGE;
    endcase
    sd_rtlb_inv_cmd.stage_vs = 1'($urandom);
    sd_rtlb_inv_cmd.asid_all = 1'($urandom);
    sd_rtlb_inv_cmd.vmid_all = 1'($urandom);
    sd_rtlb_inv_cmd.asid = 16'($urandom);
    sd_rtlb_inv_cmd.vmid = 14'($urandom);
    first = random_lookup_page(target);
    last = random_lookup_page(target);
    if (first > last) begin
      sd_rtlb_inv_cmd.first_page = last;
      sd_rtlb_inv_cmd.last_page  = first;
    end else begin
      sd_rtlb_inv_cmd.first_page = first;
      sd_rtlb_inv_cmd.last_page  = last;
    end
    sd_rtlb_ctx_match = NUM_CTX'($urandom);
    sd_rtlb_ctx_vm_match = NUM_CTX'($urandom);
    lookup_tlb_key_s1.page = sd_rtlb_inv_cmd.last_page;
    lookup_tlb_key_s1.stage = stage_e'($urandom_range(3));
  endtask

  task automatic random_traffic(input int unsigned cycles);
    logic fill_waiting;
    logic apply_next;
    int unsigned reset_at;
    fill_waiting = 1'b0;
    apply_next = 1'b0;
    reset_at = $urandom_range(RESET_INTERVAL / 2, RESET_INTERVAL);
    for (int unsigned n = 0; n < cycles; n++) begin
      if ($urandom_range(15) == 0) begin
        ctx_cur_valid   = 2'($urandom);
        ctx_cur_idx[0]  = random_ctx();
        ctx_cur_idx[1]  = random_ctx();
        ctx_cur_vm_mask = 16'($urandom);
      end

      // A refused fill is held or withdrawn
      if (fill_waiting && $urandom_range(3) != 0) begin
        rwalk_rtlb_fill_valid = 1'b1;
      end else if ($urandom_range(2) == 0) begin
        rwalk_rtlb_fill_valid = 1'b1;
        rwalk_rtlb_fill = random_entry();
      end else begin
        rwalk_rtlb_fill = random_entry();
      end

      if ($urandom_range(29) == 0) begin
        ctx_evict_valid = 1'b1;
        ctx_evict_idx = ($urandom_range(1) == 0 && rwalk_rtlb_fill_valid) ? rwalk_rtlb_fill.ctx :
            CTX_W'($urandom);
      end else begin
        ctx_evict_idx = CTX_W'($urandom);
      end

      // The front end is held for both cycles of a command, and the key
      // register holds its first page in the second
      if (apply_next) begin
        lookup_tlb_key_s1.page = sd_rtlb_inv_cmd.first_page;
        apply_next = 1'b0;
      end else if ($urandom_range(15) == 0) begin
        drive_random_shootdown();
        apply_next = 1'b1;
      end else if ($urandom_range(9) < 7) begin
        drive_random_lookup();
      end

      fill_waiting = rwalk_rtlb_fill_valid && (sd_rtlb_inv_valid || dut.sd_apply_q);

      // Reset in mid-traffic, asserted between edges
      if (n == reset_at) begin
        #2;
        rst_n = 1'b0;
        repeat ($urandom_range(1, 3)) @(posedge clk);
        @(negedge clk);
        rst_n = 1'b1;
        fill_waiting = 1'b0;
        apply_next = 1'b0;
        sd_rtlb_inv_valid = 1'b0;
        reset_at = n + $urandom_range(RESET_INTERVAL / 2, RESET_INTERVAL);
      end
      tick();
    end
  endtask

  // Main sequence
  int unsigned seed;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_range_tlb: seed %0d", seed);

    rst_n = 1'b0;
    lookup_tlb_valid_s1 = 1'b0;
    lookup_tlb_key_s1 = '0;
    rwalk_rtlb_fill_valid = 1'b0;
    rwalk_rtlb_fill = '0;
    ctx_evict_valid = 1'b0;
    ctx_evict_idx = '0;
    sd_rtlb_inv_valid = 1'b0;
    sd_rtlb_inv_cmd = '0;
    sd_rtlb_ctx_match = '0;
    sd_rtlb_ctx_vm_match = '0;
    set_directed_context();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    test_basic();
    test_top_of_space();
    test_overlap_boundaries();
    test_multiple_hits();
    test_same_cycle_fill_and_plru();
    test_context_eviction();
    test_command_kinds();
    test_fill_during_shootdown();
    test_two_cycle_span();
    test_fill_across_reset();
    $display("tb_range_tlb: directed cases done after %0d checks", check_count);

    random_traffic(RANDOM_CYCLES);
    tick();
    tick();

    $display("tb_range_tlb: hits %0d, multiple hits %0d, fills on a matched entry %0d", count_hit,
             count_multi_hit, count_fill_on_hit);
    $display("tb_range_tlb: replacements %0d, top-of-space hits %0d, high pages %0d",
             count_fill_replace, count_top_hit, count_high_page);
    $display("tb_range_tlb: evictions %0d, evictions beside their fill %0d, refused fills %0d",
             count_evict_clear, count_evict_fill, count_fill_refused);
    $display("tb_range_tlb: fills offered in reset %0d, in the first cycle after it %0d",
             count_fill_in_reset, count_fill_after_reset);
    $display("tb_range_tlb: entries cleared by RANGE %0d, ASID %0d, GPA %0d, VMID %0d, ALL %0d",
             count_sd_clear[OP_INV_RANGE], count_sd_clear[OP_INV_ASID], count_sd_clear[OP_INV_GPA],
             count_sd_clear[OP_INV_VMID], count_sd_clear[OP_INV_ALL]);
    check(count_hit > 1000, "random hits reached");
    check(count_multi_hit > 50, "random multiple hits reached");
    check(count_fill_on_hit > 0, "random fill of a matched entry reached");
    check(count_fill_replace > 100, "random replacements reached");
    check(count_top_hit > 10, "random top-of-space hits reached");
    check(count_high_page > 10, "random high pages reached");
    check(count_evict_clear > 10, "random evictions reached");
    check(count_evict_fill > 0, "random eviction beside its fill reached");
    check(count_fill_refused > 10, "random refused fills reached");
    check(count_fill_in_reset > 0, "random fills offered in reset reached");
    check(count_fill_after_reset > 0, "random fills in the first cycle after reset reached");
    for (int op = int'(OP_INV_RANGE); op <= int'(OP_INV_ALL); op++) begin
      check(count_sd_clear[op] > 10, $sformatf("random clears by opcode %0d reached", op));
    end

    $display("tb_range_tlb: %0d checks in %0d cycles", check_count, cycle_count);
    $display("TEST PASSED");
    $finish;
  end

endmodule
