// Walk cache unit testbench

module tb_walk_cache;
  import cpt_pkg::*;

  localparam int unsigned ENTRIES = WALK_CACHE_ENTRIES;
  localparam int unsigned INDEX_W = $clog2(ENTRIES);
  localparam int unsigned G_DATA_W = PPN_W + 7 + 2;
  localparam int unsigned CYCLE_LIMIT = 200_000;
  localparam int unsigned RANDOM_CYCLES = 60_000;
  localparam int unsigned RESET_INTERVAL = 7_000;
  localparam int unsigned BASE_PAGES = 6;
  localparam logic [PN_W-1:0] PAGE_A = 38'h12_3456_789a;

  typedef logic [G_DATA_W-1:0] data_t;

  logic                clk;
  logic                rst_n;

  logic                walker_wc_lookup_valid;
  logic  [  CTX_W-1:0] walker_wc_lookup_ctx;
  logic  [   PN_W-1:0] walker_wc_lookup_page;
  logic                walker_wc_fill_valid;
  logic  [  CTX_W-1:0] walker_wc_fill_ctx;
  logic  [LEVEL_W-1:0] walker_wc_fill_level;
  logic  [   PN_W-1:0] walker_wc_fill_page;
  data_t               walker_wc_fill_data;
  logic                sd_wc_inv_valid;
  logic  [NUM_CTX-1:0] sd_wc_inv_ctx;
  logic                ctx_evict_valid;
  logic  [  CTX_W-1:0] ctx_evict_idx;

  // Stage-1 cache (next-level table PPN) and G-stage cache (PPN, permissions
  // and size), driven alike
  logic                s1_hit;
  logic  [LEVEL_W-1:0] s1_hit_level;
  logic  [  PPN_W-1:0] s1_hit_data;
  logic                g_hit;
  logic  [LEVEL_W-1:0] g_hit_level;
  data_t               g_hit_data;

  cpt_walk_cache #(
      .ENTRIES(ENTRIES),
      .DATA_W (PPN_W)
  ) dut_s1 (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .walker_wc_lookup_valid(walker_wc_lookup_valid),
      .walker_wc_lookup_ctx  (walker_wc_lookup_ctx),
      .walker_wc_lookup_page (walker_wc_lookup_page),
      .wc_walker_hit         (s1_hit),
      .wc_walker_hit_level   (s1_hit_level),
      .wc_walker_hit_data    (s1_hit_data),
      .walker_wc_fill_valid  (walker_wc_fill_valid),
      .walker_wc_fill_ctx    (walker_wc_fill_ctx),
      .walker_wc_fill_level  (walker_wc_fill_level),
      .walker_wc_fill_page   (walker_wc_fill_page),
      .walker_wc_fill_data   (walker_wc_fill_data[PPN_W-1:0]),
      .sd_wc_inv_valid       (sd_wc_inv_valid),
      .sd_wc_inv_ctx         (sd_wc_inv_ctx),
      .ctx_evict_valid       (ctx_evict_valid),
      .ctx_evict_idx         (ctx_evict_idx)
  );

  cpt_walk_cache #(
      .ENTRIES(ENTRIES),
      .DATA_W (G_DATA_W)
  ) dut_g (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .walker_wc_lookup_valid(walker_wc_lookup_valid),
      .walker_wc_lookup_ctx  (walker_wc_lookup_ctx),
      .walker_wc_lookup_page (walker_wc_lookup_page),
      .wc_walker_hit         (g_hit),
      .wc_walker_hit_level   (g_hit_level),
      .wc_walker_hit_data    (g_hit_data),
      .walker_wc_fill_valid  (walker_wc_fill_valid),
      .walker_wc_fill_ctx    (walker_wc_fill_ctx),
      .walker_wc_fill_level  (walker_wc_fill_level),
      .walker_wc_fill_page   (walker_wc_fill_page),
      .walker_wc_fill_data   (walker_wc_fill_data),
      .sd_wc_inv_valid       (sd_wc_inv_valid),
      .sd_wc_inv_ctx         (sd_wc_inv_ctx),
      .ctx_evict_valid       (ctx_evict_valid),
      .ctx_evict_idx         (ctx_evict_idx)
  );

  // The stage-1 layout (levels 1 to 3, 36 page bits and the marker) sees the
  // same traffic without level-0 fills. Its bound checker compares every hit
  // with its own entries, and the model does not follow its placement.
  localparam logic [PN_W-1:0] S1_PAGE_MASK = (PN_W'(1) << (VPN_W + 1)) - PN_W'(1);

  logic               s1_layout_hit;
  logic [LEVEL_W-1:0] s1_layout_hit_level;
  logic [  PPN_W-1:0] s1_layout_hit_data;

  cpt_walk_cache #(
      .ENTRIES  (ENTRIES),
      .DATA_W   (PPN_W),
      .MIN_LEVEL(1),
      .PAGE_W   (VPN_W + 1)
  ) dut_s1_layout (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .walker_wc_lookup_valid(walker_wc_lookup_valid),
      .walker_wc_lookup_ctx  (walker_wc_lookup_ctx),
      .walker_wc_lookup_page (walker_wc_lookup_page & S1_PAGE_MASK),
      .wc_walker_hit         (s1_layout_hit),
      .wc_walker_hit_level   (s1_layout_hit_level),
      .wc_walker_hit_data    (s1_layout_hit_data),
      .walker_wc_fill_valid  (walker_wc_fill_valid && (walker_wc_fill_level != '0)),
      .walker_wc_fill_ctx    (walker_wc_fill_ctx),
      .walker_wc_fill_level  (walker_wc_fill_level),
      .walker_wc_fill_page   (walker_wc_fill_page & S1_PAGE_MASK),
      .walker_wc_fill_data   (walker_wc_fill_data[PPN_W-1:0]),
      .sd_wc_inv_valid       (sd_wc_inv_valid),
      .sd_wc_inv_ctx         (sd_wc_inv_ctx),
      .ctx_evict_valid       (ctx_evict_valid),
      .ctx_evict_idx         (ctx_evict_idx)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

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
  typedef struct {
    logic               valid;
    logic [CTX_W-1:0]   ctx;
    logic [LEVEL_W-1:0] level;
    logic [PN_W-1:0]    page;
    data_t              data;
  } model_entry_t;

  model_entry_t               model_entry           [ENTRIES];
  logic                       model_side            [INDEX_W] [ENTRIES];
  logic                       model_hit_q;
  int unsigned                model_index_q;
  logic         [LEVEL_W-1:0] model_level_q;
  data_t                      model_data_q;

  // Events that the random phase must reach
  int unsigned                count_hit             [ LEVELS];
  int unsigned                count_multi_level;
  int unsigned                count_duplicate;
  int unsigned                count_tie;
  int unsigned                count_replace;
  int unsigned                count_inv_clear;
  int unsigned                count_evict_clear;
  int unsigned                count_evict_fill;
  int unsigned                count_fill_dropped;
  int unsigned                count_hidden_by_clear;
  int unsigned                count_fill_on_hit;
  int unsigned                count_reset;
  int unsigned                count_s1_layout_hit   [ LEVELS];
  int unsigned                count_s1_layout_full;

  function automatic void model_reset();
    for (int i = 0; i < ENTRIES; i++) begin
      model_entry[i].valid = 1'b0;
    end
    for (int level = 0; level < INDEX_W; level++) begin
      for (int prefix = 0; prefix < ENTRIES; prefix++) begin
        model_side[level][prefix] = 1'b1;
      end
    end
    model_hit_q   = 1'b0;
    model_index_q = 0;
    model_level_q = '0;
    model_data_q  = '0;
  endfunction

  function automatic void model_touch(input int unsigned index);
    for (int level = 0; level < INDEX_W; level++) begin
      model_side[level][index>>(INDEX_W-level)] = index[INDEX_W-1-level];
    end
  endfunction

  // The walk starts at the subtree of the level's quarter
  function automatic int unsigned model_plru_victim(input logic [LEVEL_W-1:0] group);
    int unsigned prefix;
    prefix = int'(group);
    for (int level = 2; level < INDEX_W; level++) begin
      prefix = 2 * prefix + (model_side[level][prefix] ? 0 : 1);
    end
    return prefix;
  endfunction

  // Entries of a level: a quarter each, deepest level at the lowest indices
  function automatic logic model_in_group(input int unsigned i, input logic [LEVEL_W-1:0] level);
    return i / (ENTRIES / LEVELS) == int'(level);
  endfunction

  // Entry that the next fill takes: the lowest free one of its level, else the
  // victim of its level's subtree
  function automatic int unsigned model_slot(input logic [LEVEL_W-1:0] level);
    for (int i = 0; i < ENTRIES; i++) begin
      if (model_in_group(i, level) && !model_entry[i].valid) return i;
    end
    return model_plru_victim(level);
  endfunction

  function automatic logic model_prefix_match(
      input logic [PN_W-1:0] stored, input logic [PN_W-1:0] page, input logic [LEVEL_W-1:0] level);
    int unsigned shift;
    shift = 9 * int'(level);
    return (stored >> shift) == (page >> shift);
  endfunction

  // Page bits that an entry keeps: its level's prefix, zero below
  function automatic logic [PN_W-1:0] model_tag(input model_entry_t stored);
    int unsigned shift;
    shift = 9 * int'(stored.level);
    return (stored.page >> shift) << shift;
  endfunction

  function automatic logic model_holds_fill(input int unsigned i);
    return model_entry[i].ctx == walker_wc_fill_ctx && model_entry[i].level == walker_wc_fill_level &&
        model_prefix_match(model_entry[i].page, walker_wc_fill_page, walker_wc_fill_level);
  endfunction

  function automatic logic model_cleared(input int unsigned i);
    return (sd_wc_inv_valid && sd_wc_inv_ctx[model_entry[i].ctx]) ||
        (ctx_evict_valid && (model_entry[i].ctx == ctx_evict_idx));
  endfunction

  // One rising edge of the model: check this cycle's outputs, then advance
  function automatic void model_cycle();
    logic                      next_hit;
    int unsigned               next_index;
    int unsigned               levels_matched;
    int unsigned               ties;
    int unsigned               slot;
    logic                      fill_accept;
    logic                      hidden;
    logic                      duplicate;
    logic        [LEVEL_W-1:0] next_level;
    data_t                     next_data;
    logic        [ LEVELS-1:0] level_seen;

    check_count++;
    if (s1_hit !== model_hit_q || g_hit !== model_hit_q) begin
      fail($sformatf("hit %b/%b, expected %b", s1_hit, g_hit, model_hit_q));
    end
    if (model_hit_q) begin
      check_count++;
      if (s1_hit_level !== model_level_q || s1_hit_data !== model_data_q[PPN_W-1:0]) begin
        fail($sformatf(
             "stage-1 cache level %0d data %h, expected %0d %h",
             s1_hit_level,
             s1_hit_data,
             model_level_q,
             model_data_q[PPN_W-1:0]
             ));
      end
      check_count++;
      if (g_hit_level !== model_level_q || g_hit_data !== model_data_q) begin
        fail($sformatf(
             "G cache level %0d data %h, expected %0d %h",
             g_hit_level,
             g_hit_data,
             model_level_q,
             model_data_q
             ));
      end
    end

    // Lookup on the state before this edge. The deepest level wins, and
    // among copies of a step at that level the lowest index.
    next_hit = 1'b0;
    next_index = 0;
    level_seen = '0;
    hidden = 1'b0;
    ties = 0;
    if (walker_wc_lookup_valid) begin
      for (int level = 0; level < LEVELS; level++) begin
        for (int i = 0; i < ENTRIES; i++) begin
          if (model_entry[i].valid && model_entry[i].level == LEVEL_W'(level) &&
              model_entry[i].ctx == walker_wc_lookup_ctx &&
              model_prefix_match(
                  model_entry[i].page, walker_wc_lookup_page, model_entry[i].level
              )) begin
            if (model_cleared(i)) begin
              hidden = 1'b1;
            end else begin
              level_seen[level] = 1'b1;
              if (!next_hit) begin
                next_hit   = 1'b1;
                next_index = i;
              end else if (model_entry[next_index].level == LEVEL_W'(level)) begin
                ties++;
              end
            end
          end
        end
      end
      levels_matched = $countones(level_seen);
      if (next_hit) begin
        next_level = model_entry[next_index].level;
        next_data  = model_entry[next_index].data;
        count_hit[next_level]++;
      end
      if (levels_matched > 1) count_multi_level++;
      if (ties > 0) count_tie++;
      if (hidden) count_hidden_by_clear++;
    end

    // Replacement: the registered hit, then the fill
    fill_accept = walker_wc_fill_valid && !(sd_wc_inv_valid && sd_wc_inv_ctx[walker_wc_fill_ctx]);
    slot = model_slot(walker_wc_fill_level);
    if (walker_wc_fill_valid && !fill_accept) count_fill_dropped++;
    if (model_hit_q) model_touch(model_index_q);
    if (fill_accept) model_touch(slot);

    // Clears by context, then the fill, which wins over an eviction
    duplicate = 1'b0;
    for (int i = 0; i < ENTRIES; i++) begin
      if (fill_accept && i != slot && model_entry[i].valid && !model_cleared(i)) begin
        duplicate = duplicate | model_holds_fill(i);
      end
    end
    if (duplicate) count_duplicate++;
    if (fill_accept && model_entry[slot].valid) count_replace++;
    for (int i = 0; i < ENTRIES; i++) begin
      if (model_entry[i].valid && model_cleared(i)) begin
        if (sd_wc_inv_valid && sd_wc_inv_ctx[model_entry[i].ctx]) count_inv_clear++;
        else if (!(fill_accept && slot == i)) count_evict_clear++;
        model_entry[i].valid = 1'b0;
      end
    end
    if (fill_accept) begin
      if (ctx_evict_valid && walker_wc_fill_ctx == ctx_evict_idx) count_evict_fill++;
      if (next_hit && next_index == slot) count_fill_on_hit++;
      model_entry[slot].valid = 1'b1;
      model_entry[slot].ctx   = walker_wc_fill_ctx;
      model_entry[slot].level = walker_wc_fill_level;
      model_entry[slot].page  = walker_wc_fill_page;
      model_entry[slot].data  = walker_wc_fill_data;
    end

    model_hit_q   = next_hit;
    model_index_q = next_index;
    if (next_hit) begin
      model_level_q = next_level;
      model_data_q  = next_data;
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_reset();
    end else begin
      model_cycle();
      if (s1_layout_hit) count_s1_layout_hit[s1_layout_hit_level]++;
      if (&dut_s1_layout.valid_q[7:0]) count_s1_layout_full++;
    end
  end

  // Entry state of both caches against the model, between edges
  always @(negedge clk) begin
    for (int i = 0; i < ENTRIES && cycle_count > 0; i++) begin
      check_count++;
      if (dut_s1.valid_q[i] !== model_entry[i].valid || dut_g.valid_q[i] !== model_entry[i].valid)
      begin
        fail($sformatf(
             "entry %0d valid %b/%b, expected %b",
             i,
             dut_s1.valid_q[i],
             dut_g.valid_q[i],
             model_entry[i].valid
             ));
      end
      if (model_entry[i].valid) begin
        check_count++;
        if (dut_s1.entry[i].ctx !== model_entry[i].ctx ||
            dut_s1.entry[i].level !== model_entry[i].level ||
            dut_s1.entry[i].page !== model_tag(
                model_entry[i]
            ) || dut_s1.entry[i].data !== model_entry[i].data[PPN_W-1:0]) begin
          fail($sformatf("stage-1 cache entry %0d holds %h", i, dut_s1.entry[i]));
        end
        if (dut_g.entry[i].ctx !== model_entry[i].ctx ||
            dut_g.entry[i].level !== model_entry[i].level ||
            dut_g.entry[i].page !== model_tag(
                model_entry[i]
            ) || dut_g.entry[i].data !== model_entry[i].data) begin
          fail($sformatf("G cache entry %0d holds %h", i, dut_g.entry[i]));
        end
      end
    end
  end

  // Stimulus. Inputs change after a falling edge and hold over the next
  // rising edge.
  task automatic tick();
    @(negedge clk);
    walker_wc_lookup_valid = 1'b0;
    walker_wc_fill_valid = 1'b0;
    sd_wc_inv_valid = 1'b0;
    ctx_evict_valid = 1'b0;
  endtask

  function automatic data_t make_data(input int unsigned tag);
    return {9'(tag * 3 + 1), 12'(tag), tag * 32'h9e37_79b9 + 32'h1234_5678};
  endfunction

  task automatic set_fill(input logic [CTX_W-1:0] ctx, input logic [LEVEL_W-1:0] level,
                          input logic [PN_W-1:0] page, input data_t data);
    walker_wc_fill_valid = 1'b1;
    walker_wc_fill_ctx   = ctx;
    walker_wc_fill_level = level;
    walker_wc_fill_page  = page;
    walker_wc_fill_data  = data;
  endtask

  task automatic set_lookup(input logic [CTX_W-1:0] ctx, input logic [PN_W-1:0] page);
    walker_wc_lookup_valid = 1'b1;
    walker_wc_lookup_ctx   = ctx;
    walker_wc_lookup_page  = page;
  endtask

  task automatic fill(input logic [CTX_W-1:0] ctx, input logic [LEVEL_W-1:0] level,
                      input logic [PN_W-1:0] page, input data_t data);
    set_fill(ctx, level, page, data);
    tick();
  endtask

  task automatic invalidate(input logic [NUM_CTX-1:0] ctx_mask);
    sd_wc_inv_valid = 1'b1;
    sd_wc_inv_ctx   = ctx_mask;
    tick();
  endtask

  task automatic flush();
    invalidate('1);
    check(dut_s1.valid_q === '0 && dut_g.valid_q === '0, "flush empties both caches");
  endtask

  // Result of the lookup set up in this cycle, against a hand expectation
  task automatic expect_result(input logic hit, input logic [LEVEL_W-1:0] level, input data_t data,
                               input string what);
    tick();
    check(s1_hit === hit && g_hit === hit, $sformatf(
          "%s: hit %b/%b, expected %b", what, s1_hit, g_hit, hit));
    if (hit) begin
      check(s1_hit_level === level && g_hit_level === level, $sformatf(
            "%s: level %0d/%0d, expected %0d", what, s1_hit_level, g_hit_level, level));
      check(s1_hit_data === data[PPN_W-1:0] && g_hit_data === data, $sformatf(
            "%s: data %h/%h, expected %h", what, s1_hit_data, g_hit_data, data));
    end
  endtask

  task automatic expect_lookup(input logic [CTX_W-1:0] ctx, input logic [PN_W-1:0] page,
                               input logic hit, input logic [LEVEL_W-1:0] level, input data_t data,
                               input string what);
    set_lookup(ctx, page);
    expect_result(hit, level, data, what);
  endtask

  task automatic expect_valid(input logic [ENTRIES-1:0] mask, input string what);
    check(dut_s1.valid_q === mask && dut_g.valid_q === mask, $sformatf(
          "%s: valid %b/%b, expected %b", what, dut_s1.valid_q, dut_g.valid_q, mask));
  endtask

  function automatic logic [PN_W-1:0] flip(input logic [PN_W-1:0] page, input int unsigned bit_n);
    return page ^ (PN_W'(1) << bit_n);
  endfunction

  // Directed cases
  task automatic test_deepest_match();
    flush();
    for (int level = LEVELS - 1; level >= 0; level--) begin
      fill(3'd1, LEVEL_W'(level), PAGE_A, make_data(10 + level));
    end
    expect_valid(16'h1111, "four levels, each in its own quarter");
    expect_lookup(3'd1, PAGE_A, 1'b1, 2'd0, make_data(10), "full page");
    expect_lookup(3'd1, flip(PAGE_A, 0), 1'b1, 2'd1, make_data(11), "bit 0 differs");
    expect_lookup(3'd1, flip(PAGE_A, 8), 1'b1, 2'd1, make_data(11), "bit 8 differs");
    expect_lookup(3'd1, flip(PAGE_A, 9), 1'b1, 2'd2, make_data(12), "bit 9 differs");
    expect_lookup(3'd1, flip(PAGE_A, 17), 1'b1, 2'd2, make_data(12), "bit 17 differs");
    expect_lookup(3'd1, flip(PAGE_A, 18), 1'b1, 2'd3, make_data(13), "bit 18 differs");
    expect_lookup(3'd1, flip(PAGE_A, 26), 1'b1, 2'd3, make_data(13), "bit 26 differs");
    expect_lookup(3'd1, flip(PAGE_A, 27), 1'b0, 2'd0, '0, "bit 27 differs");
    expect_lookup(3'd1, flip(PAGE_A, 37), 1'b0, 2'd0, '0, "bit 37 differs");
    expect_lookup(3'd2, PAGE_A, 1'b0, 2'd0, '0, "other context");

    // Deepest first in index order, then with a level missing
    flush();
    for (int level = 0; level < LEVELS; level++) begin
      fill(3'd3, LEVEL_W'(level), PAGE_A, make_data(20 + level));
    end
    expect_lookup(3'd3, PAGE_A, 1'b1, 2'd0, make_data(20), "deepest in entry 0");
    expect_lookup(3'd3, flip(PAGE_A, 12), 1'b1, 2'd2, make_data(22), "level 2 in entry 8");
    flush();
    fill(3'd3, 2'd3, PAGE_A, make_data(33));
    fill(3'd3, 2'd1, PAGE_A, make_data(31));
    expect_lookup(3'd3, flip(PAGE_A, 4), 1'b1, 2'd1, make_data(31), "level 1 over level 3");
    expect_lookup(3'd3, flip(PAGE_A, 10), 1'b1, 2'd3, make_data(33), "level 2 absent");
  endtask

  task automatic test_prefix_masking();
    logic [PN_W-1:0] below;
    for (int level = 0; level < LEVELS; level++) begin
      flush();
      fill(3'd4, LEVEL_W'(level), PAGE_A, make_data(40 + level));
      for (int b = 0; b < PN_W; b++) begin
        expect_lookup(3'd4, flip(PAGE_A, b), b < 9 * level, LEVEL_W'(level), make_data(40 + level),
                      $sformatf("level %0d, bit %0d flipped", level, b));
      end
      below = (PN_W'(1) << (9 * level)) - PN_W'(1);
      expect_lookup(3'd4, PAGE_A ^ below, 1'b1, LEVEL_W'(level), make_data(40 + level), $sformatf(
                    "level %0d, every bit below the prefix flipped", level));
    end
  endtask

  // A second copy of a step takes its own entry of the same level, and the
  // lookup picks the copy with the lower index whatever the order of the fills
  task automatic test_duplicate();
    int unsigned victim;
    data_t       expected;
    flush();
    fill(3'd2, 2'd2, PAGE_A, make_data(49));
    fill(3'd1, 2'd2, PAGE_A, make_data(50));
    ctx_evict_valid = 1'b1;
    ctx_evict_idx   = 3'd2;
    tick();
    fill(3'd1, 2'd2, PAGE_A ^ 38'h3_ffff, make_data(51));
    expect_valid(16'h0300, "copy in the freed entry");
    check(dut_g.entry[8].page === (PAGE_A & ~38'h3_ffff), "copy keeps its level's prefix only");
    expect_lookup(3'd1, PAGE_A, 1'b1, 2'd2, make_data(51), "newer copy at the lower index");

    // A deeper level still wins over the copies
    fill(3'd1, 2'd1, PAGE_A, make_data(52));
    expect_lookup(3'd1, PAGE_A, 1'b1, 2'd1, make_data(52), "level 1 over two copies");
    expect_lookup(3'd1, flip(PAGE_A, 12), 1'b1, 2'd2, make_data(51), "copies when level 1 misses");

    // Other context and prefix are kept apart, and level 2 is now full
    fill(3'd2, 2'd2, PAGE_A, make_data(53));
    fill(3'd1, 2'd2, flip(PAGE_A, 18), make_data(54));
    expect_valid(16'h0f10, "other context and prefix");
    expect_lookup(3'd2, PAGE_A, 1'b1, 2'd2, make_data(53), "other context kept apart");
    expect_lookup(3'd1, flip(PAGE_A, 18), 1'b1, 2'd2, make_data(54), "other prefix kept apart");

    // In a full level a copy replaces that level's victim like any other
    // fill, while the other levels keep their free entries
    victim   = model_plru_victim(2'd2);
    expected = make_data(55);
    check(victim >= 8 && victim < 12, "victim within level 2");
    fill(3'd1, 2'd2, PAGE_A ^ 38'h1ff, expected);
    expect_valid(16'h0f10, "level 2 still full, the others untouched");
    check(
        dut_s1.entry[victim].data === expected[PPN_W-1:0] && dut_g.entry[victim].data === expected,
        $sformatf("copy written to victim %0d", victim));
    if (victim != 8) expected = make_data(51);
    expect_lookup(3'd1, flip(PAGE_A, 12), 1'b1, 2'd2, expected, "lowest copy in a full level");

    // A fill of another level takes a free entry of its own
    fill(3'd1, 2'd0, PAGE_A, make_data(56));
    expect_valid(16'h0f11, "level 0 fill beside a full level 2");
  endtask

  function automatic logic [PN_W-1:0] ladder_page(input int unsigned i);
    return PN_W'(i + 1) << 12;
  endfunction

  // After fills of entries 0 to 3 of level 0 in order every node of their
  // subtree points at its lower half, and a hit on entry 0 sends the victim to
  // 2. Each fill then turns the nodes on its path away from itself. Fills of
  // other levels in between never move this subtree.
  task automatic test_plru_order();
    int unsigned expected[5];
    flush();
    for (int i = 0; i < ENTRIES / LEVELS; i++) begin
      fill(3'd2, 2'd0, ladder_page(i), make_data(70 + i));
      check(dut_g.valid_q[i] === 1'b1, "free entries taken in order");
    end
    expect_lookup(3'd2, ladder_page(0), 1'b1, 2'd0, make_data(70), "touch entry 0");
    // The hit touches the tree one cycle after the lookup
    tick();
    expected = '{2, 1, 3, 0, 2};
    for (int n = 0; n < 5; n++) begin
      logic [PN_W-1:0] page;
      page = 38'h3_0000_0000 + PN_W'(n);
      check(model_plru_victim(2'd0) == expected[n], "model agrees with the hand order");
      fill(3'd2, 2'd0, page, make_data(90 + n));
      check(dut_s1.entry[expected[n]].page === page && dut_g.entry[expected[n]].page === page,
            $sformatf("victim %0d", expected[n]));
      expect_lookup(3'd2, ladder_page(expected[n]), 1'b0, 2'd0, '0, "replaced step");
      expect_lookup(3'd2, page, 1'b1, 2'd0, make_data(90 + n), "new step");
      fill(3'd2, 2'(1 + n % 3), page, make_data(95 + n));
    end
  endtask

  task automatic test_invalidate();
    localparam logic [NUM_CTX-1:0] INV_MASK = 8'b1010_0101;
    flush();
    for (int c = 0; c < NUM_CTX; c++) begin
      fill(CTX_W'(c), LEVEL_W'(c), PAGE_A, make_data(100 + c));
    end
    fill(3'd5, 2'd3, PAGE_A, make_data(108));

    // A vector without the valid strobe does nothing
    sd_wc_inv_ctx = '1;
    tick();
    expect_valid(16'h7333, "no strobe");

    invalidate(INV_MASK);
    expect_valid(16'h1212, "contexts 0, 2, 5 and 7 cleared");
    for (int c = 0; c < NUM_CTX; c++) begin
      expect_lookup(CTX_W'(c), PAGE_A, !INV_MASK[c], LEVEL_W'(c), make_data(100 + c), $sformatf(
                    "context %0d after the invalidation", c));
    end
    invalidate(8'b0000_0000);
    expect_valid(16'h1212, "empty vector");
  endtask

  task automatic test_evict();
    flush();
    fill(3'd5, 2'd0, PAGE_A, make_data(110));
    fill(3'd5, 2'd2, PAGE_A, make_data(111));
    fill(3'd6, 2'd0, PAGE_A, make_data(112));
    ctx_evict_valid = 1'b1;
    ctx_evict_idx   = 3'd5;
    tick();
    expect_valid(16'h0002, "context 5 evicted");
    expect_lookup(3'd5, PAGE_A, 1'b0, 2'd0, '0, "evicted steps");
    expect_lookup(3'd6, PAGE_A, 1'b1, 2'd0, make_data(112), "context 6 kept");

    // The entry written with the evicted index in that cycle survives
    ctx_evict_valid = 1'b1;
    ctx_evict_idx   = 3'd6;
    fill(3'd6, 2'd1, PAGE_A, make_data(113));
    expect_valid(16'h0010, "new step beside its eviction");
    expect_lookup(3'd6, PAGE_A, 1'b1, 2'd1, make_data(113), "fill beside its eviction");

    // So does a copy of a step written in that cycle, while the older copy goes
    ctx_evict_valid = 1'b1;
    ctx_evict_idx   = 3'd6;
    fill(3'd6, 2'd1, PAGE_A ^ 38'h55, make_data(114));
    expect_valid(16'h0020, "copy beside its eviction");
    expect_lookup(3'd6, PAGE_A, 1'b1, 2'd1, make_data(114), "copy beside its eviction");
  endtask

  task automatic test_fill_and_invalidate();
    flush();

    // A fill of an invalidated context is dropped
    sd_wc_inv_valid = 1'b1;
    sd_wc_inv_ctx   = 8'b0000_1000;
    fill(3'd3, 2'd0, PAGE_A, make_data(120));
    expect_valid(16'h0000, "fill dropped");
    expect_lookup(3'd3, PAGE_A, 1'b0, 2'd0, '0, "dropped fill");

    // Of another context it lands
    sd_wc_inv_valid = 1'b1;
    sd_wc_inv_ctx   = 8'b0001_0000;
    fill(3'd3, 2'd0, PAGE_A, make_data(121));
    expect_valid(16'h0001, "fill beside another context's invalidation");

    // A copy of an invalidated step is dropped, and the step cleared
    sd_wc_inv_valid = 1'b1;
    sd_wc_inv_ctx   = 8'b0000_1000;
    fill(3'd3, 2'd0, PAGE_A, make_data(122));
    expect_valid(16'h0000, "copy dropped");

    // A full level of context 4 and a fill of context 2 that evicts into it
    for (int i = 0; i < ENTRIES / LEVELS; i++) begin
      fill(3'd4, 2'd1, ladder_page(i), make_data(130 + i));
    end
    sd_wc_inv_valid = 1'b1;
    sd_wc_inv_ctx   = 8'b0001_0000;
    fill(3'd2, 2'd1, PAGE_A, make_data(123));
    check($countones(dut_g.valid_q) == 1 && $countones(dut_s1.valid_q) == 1,
          "only the new step is left");
    expect_lookup(3'd2, PAGE_A, 1'b1, 2'd1, make_data(123), "fill into a full level being cleared");

    // A lookup never hits an entry cleared in its own cycle
    fill(3'd6, 2'd0, PAGE_A, make_data(124));
    set_lookup(3'd2, PAGE_A);
    sd_wc_inv_valid = 1'b1;
    sd_wc_inv_ctx   = 8'b0000_0100;
    expect_result(1'b0, 2'd0, '0, "lookup during its invalidation");
    set_lookup(3'd6, PAGE_A);
    sd_wc_inv_valid = 1'b1;
    sd_wc_inv_ctx   = 8'b0000_0100;
    expect_result(1'b1, 2'd0, make_data(124), "lookup during another invalidation");
    set_lookup(3'd6, PAGE_A);
    ctx_evict_valid = 1'b1;
    ctx_evict_idx   = 3'd6;
    expect_result(1'b0, 2'd0, '0, "lookup during its eviction");

    // A lookup beside the fill of a copy returns the older entry, then and
    // after
    fill(3'd6, 2'd0, PAGE_A, make_data(125));
    set_lookup(3'd6, PAGE_A);
    set_fill(3'd6, 2'd0, PAGE_A, make_data(126));
    expect_result(1'b1, 2'd0, make_data(125), "lookup beside the fill of a copy");
    expect_valid(16'h0003, "two copies");
    expect_lookup(3'd6, PAGE_A, 1'b1, 2'd0, make_data(125), "lookup after the fill of a copy");
  endtask

  // Random traffic around a few base pages, so that every level hits
  logic [PN_W-1:0] base_page[BASE_PAGES];

  function automatic logic [CTX_W-1:0] random_ctx();
    return ($urandom_range(3) == 0) ? CTX_W'($urandom) : CTX_W'($urandom_range(1, 3));
  endfunction

  // A page that keeps the bits of a chosen level and above
  function automatic logic [PN_W-1:0] near_page(input logic [PN_W-1:0] page);
    int unsigned keep;
    logic [PN_W-1:0] noise;
    keep  = $urandom_range(4);
    noise = {6'($urandom), $urandom};
    if ($urandom_range(1) == 0) noise = PN_W'(1) << $urandom_range(PN_W - 1);
    return page ^ (noise & ((PN_W'(1) << (9 * keep)) - PN_W'(1)));
  endfunction

  function automatic logic [PN_W-1:0] random_page();
    int unsigned start;
    start = $urandom_range(ENTRIES - 1);
    if ($urandom_range(1) == 0) begin
      for (int n = 0; n < ENTRIES; n++) begin
        if (model_entry[(start+n)%ENTRIES].valid) begin
          return near_page(model_entry[(start+n)%ENTRIES].page);
        end
      end
    end
    if ($urandom_range(19) == 0) return {6'($urandom), $urandom};
    return near_page(base_page[$urandom_range(BASE_PAGES-1)]);
  endfunction

  task automatic random_lookup();
    int unsigned start;
    walker_wc_lookup_valid = 1'b1;
    walker_wc_lookup_ctx = random_ctx();
    walker_wc_lookup_page = random_page();
    start = $urandom_range(ENTRIES - 1);
    if ($urandom_range(2) != 0) begin
      for (int n = 0; n < ENTRIES; n++) begin
        if (model_entry[(start+n)%ENTRIES].valid) begin
          walker_wc_lookup_ctx  = model_entry[(start+n)%ENTRIES].ctx;
          walker_wc_lookup_page = near_page(model_entry[(start+n)%ENTRIES].page);
          break;
        end
      end
    end
  endtask

  task automatic random_traffic(input int unsigned cycles);
    int unsigned reset_at;
    reset_at = $urandom_range(RESET_INTERVAL / 2, RESET_INTERVAL);
    for (int unsigned n = 0; n < cycles; n++) begin
      if ($urandom_range(9) < 7) random_lookup();

      if ($urandom_range(9) < 4) begin
        set_fill(random_ctx(), LEVEL_W'($urandom), random_page(), data_t'({$urandom, $urandom}));
      end

      if ($urandom_range(39) == 0) begin
        sd_wc_inv_valid = 1'b1;
        sd_wc_inv_ctx = ($urandom_range(1) == 0) ? NUM_CTX'(1) << $urandom_range(NUM_CTX - 1) :
            NUM_CTX'($urandom & $urandom);
      end else begin
        sd_wc_inv_ctx = NUM_CTX'($urandom);
      end

      if ($urandom_range(39) == 0) begin
        ctx_evict_valid = 1'b1;
        ctx_evict_idx = ($urandom_range(1) == 0 && walker_wc_fill_valid) ? walker_wc_fill_ctx :
            CTX_W'($urandom);
      end else begin
        ctx_evict_idx = CTX_W'($urandom);
      end

      // Reset in mid-traffic, asserted between edges
      if (n == reset_at) begin
        #2;
        rst_n = 1'b0;
        count_reset++;
        repeat ($urandom_range(1, 3)) @(posedge clk);
        @(negedge clk);
        check(s1_hit === 1'b0 && g_hit === 1'b0, "no hit in reset");
        check(dut_s1.valid_q === '0 && dut_g.valid_q === '0, "empty in reset");
        rst_n = 1'b1;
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
    $display("tb_walk_cache: seed %0d", seed);

    rst_n = 1'b0;
    walker_wc_lookup_valid = 1'b0;
    walker_wc_lookup_ctx = '0;
    walker_wc_lookup_page = '0;
    walker_wc_fill_valid = 1'b0;
    walker_wc_fill_ctx = '0;
    walker_wc_fill_level = '0;
    walker_wc_fill_page = '0;
    walker_wc_fill_data = '0;
    sd_wc_inv_valid = 1'b0;
    sd_wc_inv_ctx = '0;
    ctx_evict_valid = 1'b0;
    ctx_evict_idx = '0;
    for (int i = 0; i < BASE_PAGES; i++) begin
      base_page[i] = {6'($urandom), $urandom};
    end
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    test_deepest_match();
    test_prefix_masking();
    test_duplicate();
    test_plru_order();
    test_invalidate();
    test_evict();
    test_fill_and_invalidate();
    $display("tb_walk_cache: directed cases done after %0d checks", check_count);

    random_traffic(RANDOM_CYCLES);
    tick();
    tick();

    $display("tb_walk_cache: hits at levels 0 to 3: %0d %0d %0d %0d, several levels matched %0d",
             count_hit[0], count_hit[1], count_hit[2], count_hit[3], count_multi_level);
    $display("tb_walk_cache: copies %0d, ties %0d, replacements %0d, fills on a matched entry %0d",
             count_duplicate, count_tie, count_replace, count_fill_on_hit);
    $display(
        "tb_walk_cache: cleared by invalidation %0d, by eviction %0d, fills beside eviction %0d",
        count_inv_clear, count_evict_clear, count_evict_fill);
    $display("tb_walk_cache: dropped fills %0d, lookups hidden by a clear %0d, resets %0d",
             count_fill_dropped, count_hidden_by_clear, count_reset);
    for (int level = 0; level < LEVELS; level++) begin
      check(count_hit[level] > 500, $sformatf("random hits at level %0d reached", level));
    end
    check(count_multi_level > 500, "random lookups matching several levels reached");
    check(count_duplicate > 100, "random copies of a cached step reached");
    check(count_tie > 100, "random lookups matching copies reached");
    check(count_replace > 500, "random replacements reached");
    check(count_fill_on_hit > 20, "random fill of a matched entry reached");
    check(count_inv_clear > 200, "random invalidations reached");
    check(count_evict_clear > 100, "random evictions reached");
    check(count_evict_fill > 100, "random eviction beside its fill reached");
    check(count_fill_dropped > 50, "random dropped fills reached");
    check(count_hidden_by_clear > 20, "random lookups hidden by a clear reached");
    check(count_reset > 4, "random resets reached");
    $display("tb_walk_cache: stage-1 layout hits at levels 1 to 3: %0d %0d %0d, level 1 full %0d",
             count_s1_layout_hit[1], count_s1_layout_hit[2], count_s1_layout_hit[3],
             count_s1_layout_full);
    check(count_s1_layout_hit[0] == 0, "no level-0 hit in the stage-1 layout");
    for (int level = 1; level < LEVELS; level++) begin
      check(count_s1_layout_hit[level] > 200, $sformatf(
            "stage-1 layout hits at level %0d reached", level));
    end
    check(count_s1_layout_full > 1000, "stage-1 layout with level 1 full reached");

    $display("tb_walk_cache: %0d checks in %0d cycles", check_count, cycle_count);
    $display("TEST PASSED");
    $finish;
  end

endmodule
