// Walk cache
//
// A small fully associative cache of page-walk steps, kept in flops. Every
// entry belongs to one level, fixed by its index, and holds a context index,
// the page-number bits from 9*level upward and the payload the walker stored
// for that step. Deeper levels sit at lower indices, so the lowest matching
// index is the deepest match, and the lookup returns it one cycle later. A fill
// takes a free entry of its level, or the tree-PLRU victim among them, without
// looking for a copy of its step. Shootdowns and context evictions clear
// entries by context index in one cycle.

module cpt_walk_cache
  import cpt_pkg::*;
#(
    parameter int unsigned ENTRIES = WALK_CACHE_ENTRIES,
    parameter int unsigned DATA_W = PPN_W,
    // Shallowest level that a fill can have. Each level has a quarter of the
    // entries, and this level also takes the quarters of the levels below it.
    parameter int unsigned MIN_LEVEL = 0,
    // Page-number bits that can be set; the stage-1 cache has 36 and a marker
    parameter int unsigned PAGE_W = PN_W
) (
    input logic clk,
    input logic rst_n,

    // Lookup
    input  logic               walker_wc_lookup_valid,
    input  logic [  CTX_W-1:0] walker_wc_lookup_ctx,
    // Bits above PAGE_W are always clear
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [   PN_W-1:0] walker_wc_lookup_page,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic               wc_walker_hit,
    output logic [LEVEL_W-1:0] wc_walker_hit_level,
    output logic [ DATA_W-1:0] wc_walker_hit_data,

    // Fill
    input logic               walker_wc_fill_valid,
    input logic [  CTX_W-1:0] walker_wc_fill_ctx,
    input logic [LEVEL_W-1:0] walker_wc_fill_level,
    // Bits below the level's prefix and above PAGE_W are not stored
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [   PN_W-1:0] walker_wc_fill_page,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [ DATA_W-1:0] walker_wc_fill_data,

    // Invalidation by context
    input logic               sd_wc_inv_valid,
    input logic [NUM_CTX-1:0] sd_wc_inv_ctx,

    // Context eviction
    input logic             ctx_evict_valid,
    input logic [CTX_W-1:0] ctx_evict_idx
);

  localparam int unsigned INDEX_W = $clog2(ENTRIES);
  localparam int unsigned LEVEL_BITS = 9;
  localparam int unsigned NODES = ENTRIES - 1;
  localparam int unsigned QUARTER = ENTRIES / LEVELS;
  localparam int unsigned DEEPEST_ENTRIES = QUARTER * (MIN_LEVEL + 1);

  if (ENTRIES != (1 << INDEX_W) || ENTRIES < 2 * LEVELS) begin : g_entries_check
    $error("cpt_walk_cache: ENTRIES must be a power of two, at least 8");
  end

  // Every level's group must be a power of two for its PLRU subtree
  if (MIN_LEVEL > 1) begin : g_level_check
    $error("cpt_walk_cache: MIN_LEVEL must be 0 or 1");
  end

  typedef struct packed {
    logic [CTX_W-1:0]   ctx;
    logic [LEVEL_W-1:0] level;
    logic [PAGE_W-1:0]  page;
    logic [DATA_W-1:0]  data;
  } entry_t;

  typedef struct packed {
    logic [INDEX_W-1:0] index;
    logic [LEVEL_W-1:0] level;
    logic [DATA_W-1:0]  data;
  } hit_pick_t;

  // Lowest set bit as a one-hot vector, by a prefix OR of log depth
  function automatic logic [ENTRIES-1:0] lowest_one(input logic [ENTRIES-1:0] bits);
    logic [ENTRIES-1:0] below;
    below = bits << 1;
    for (int shift = 1; shift < ENTRIES; shift = shift * 2) begin
      below = below | (below << shift);
    end
    return bits & ~below;
  endfunction

  function automatic logic [NODES-1:0] touch(input logic [NODES-1:0] tree,
                                             input logic [INDEX_W-1:0] index);
    logic [NODES-1:0] touched;
    int unsigned node;
    touched = tree;
    node = 0;
    for (int level = 0; level < INDEX_W; level++) begin
      touched[node] = !index[INDEX_W-1-level];
      node = 2 * node + 1 + int'(index[INDEX_W-1-level]);
    end
    return touched;
  endfunction

  function automatic logic [INDEX_W-1:0] encode(input logic [ENTRIES-1:0] one_hot);
    logic [INDEX_W-1:0] index;
    index = '0;
    for (int i = 0; i < ENTRIES; i++) begin
      index = index | (INDEX_W'(i) & {INDEX_W{one_hot[i]}});
    end
    return index;
  endfunction

  // Level of an entry, fixed by its index
  function automatic int unsigned entry_level(input int unsigned index);
    return (index < DEEPEST_ENTRIES) ? MIN_LEVEL : index / QUARTER;
  endfunction

  // First entry and size of a level's group
  function automatic int unsigned group_base(input int unsigned level);
    return (level == MIN_LEVEL) ? 0 : QUARTER * level;
  endfunction

  function automatic int unsigned group_size(input int unsigned level);
    return (level == MIN_LEVEL) ? DEEPEST_ENTRIES : QUARTER;
  endfunction

  // Entries. Each stores only the tag bits of its own level, and the page
  // below the tag reads as zero.
  logic   [ENTRIES-1:0] valid_q;
  entry_t [ENTRIES-1:0] entry;
  logic   [ENTRIES-1:0] fill_set;
  logic   [ENTRIES-1:0] lookup_match;

  for (genvar i = 0; i < ENTRIES; i++) begin : g_entry
    localparam int unsigned LEVEL = entry_level(i);
    localparam int unsigned TAG_LOW = LEVEL_BITS * LEVEL;

    logic                    entry_clk;
    logic [       CTX_W-1:0] ctx_q;
    logic [PAGE_W-1:TAG_LOW] tag_q;
    logic [      DATA_W-1:0] data_q;

    cpt_clock_gate u_entry_gate (
        .clk      (clk),
        .enable   (fill_set[i]),
        .gated_clk(entry_clk)
    );

    always_ff @(posedge entry_clk) begin
      ctx_q  <= walker_wc_fill_ctx;
      tag_q  <= walker_wc_fill_page[PAGE_W-1:TAG_LOW];
      data_q <= walker_wc_fill_data;
    end

    always_comb begin
      entry[i] = '0;
      entry[i].ctx = ctx_q;
      entry[i].level = LEVEL_W'(LEVEL);
      entry[i].page[PAGE_W-1:TAG_LOW] = tag_q;
      entry[i].data = data_q;
    end

    assign lookup_match[i] = valid_q[i] && (ctx_q == walker_wc_lookup_ctx) &&
        (tag_q == walker_wc_lookup_page[PAGE_W-1:TAG_LOW]);
  end

  // Clears by context, first per context and then looked up by each entry
  logic [NUM_CTX-1:0] clear_ctx;
  logic [ENTRIES-1:0] clear_hit;

  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      clear_ctx[c] = (sd_wc_inv_valid && sd_wc_inv_ctx[c]) ||
          (ctx_evict_valid && (ctx_evict_idx == CTX_W'(c)));
    end
    for (int i = 0; i < ENTRIES; i++) begin
      clear_hit[i] = clear_ctx[entry[i].ctx];
    end
  end

  // Lookup. Every match has the lookup's context, so a clear of that context
  // in this cycle removes all of them: it only gates the hit, which keeps the
  // clear inputs off the compare and pick. The walker then never starts from a
  // step that a shootdown in the same cycle removed. The pick register loads
  // on a lookup alone. The lowest matching index is the deepest level, and
  // among copies of a step the lowest index.
  logic                    lookup_cleared;
  logic      [ENTRIES-1:0] lookup_select;
  logic                    lookup_hit;
  hit_pick_t               lookup_pick;

  assign lookup_cleared = clear_ctx[walker_wc_lookup_ctx];
  assign lookup_select  = lowest_one(lookup_match);

  always_comb begin
    lookup_pick = '0;
    for (int i = 0; i < ENTRIES; i++) begin
      lookup_pick.data = lookup_pick.data | (entry[i].data & {DATA_W{lookup_select[i]}});
    end
    for (int i = 0; i < ENTRIES; i++) begin
      lookup_pick.level = lookup_pick.level | (entry[i].level & {LEVEL_W{lookup_select[i]}});
    end
    lookup_pick.index = encode(lookup_select);
  end

  assign lookup_hit = walker_wc_lookup_valid && !lookup_cleared && (lookup_match != '0);

  // Result register
  logic      hit_q;
  logic      hit_pick_clk;
  hit_pick_t hit_pick_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hit_q <= 1'b0;
    end else begin
      hit_q <= lookup_hit;
    end
  end

  cpt_clock_gate u_hit_pick_gate (
      .clk      (clk),
      .enable   (walker_wc_lookup_valid),
      .gated_clk(hit_pick_clk)
  );

  always_ff @(posedge hit_pick_clk) begin
    hit_pick_q <= lookup_pick;
  end

  assign wc_walker_hit       = hit_q;
  assign wc_walker_hit_level = hit_pick_q.level;
  assign wc_walker_hit_data  = hit_pick_q.data;

  // Fill placement, within the fill's level. A fill for a context that is
  // being invalidated is dropped, because its walk may have read tables that
  // the shootdown covers. A step that is already cached is written again to
  // another entry, and lookups then take the copy with the lower index.
  logic                            fill_drop;
  logic                            fill_accept;
  logic [ LEVELS-1:0][ENTRIES-1:0] level_target;
  logic [ENTRIES-1:0]              fill_target;
  logic [INDEX_W-1:0]              fill_index;

  assign fill_drop = sd_wc_inv_valid && sd_wc_inv_ctx[walker_wc_fill_ctx];
  assign fill_accept = walker_wc_fill_valid && !fill_drop;
  assign fill_target = level_target[walker_wc_fill_level];

  assign fill_index = encode(fill_target);
  assign fill_set = fill_accept ? fill_target : '0;

  // Replacement: tree PLRU, one bit per internal node. A touched entry turns
  // every node on its path away from itself. A hit touches the tree from the
  // result register, which keeps the tree off the compare path. A fill's touch
  // waits in a register and is applied in the next cycle ahead of that cycle's
  // hit, which keeps the late fill strobe off the tree. The victim is taken
  // from the tree with the waiting touch applied, so the order of touches is
  // the same as if each fill touched at once, after the hit of its own cycle.
  logic [  NODES-1:0] tree_q;
  logic [  NODES-1:0] tree_seen;
  logic [  NODES-1:0] tree_d;
  logic               touch_valid_q;
  logic [INDEX_W-1:0] touch_index_q;

  assign tree_seen = touch_valid_q ? touch(tree_q, touch_index_q) : tree_q;
  assign tree_d    = hit_q ? touch(tree_seen, hit_pick_q.index) : tree_seen;

  // Each level's group is one subtree of the tree, so its victim follows the
  // tree down from the subtree's root. The free entries and the victims of all
  // levels are ready before the fill's level selects one.
  always_comb begin
    level_target = '0;
    for (int level = int'(MIN_LEVEL); level < LEVELS; level++) begin
      logic        [ENTRIES-1:0] group;
      logic        [INDEX_W-1:0] base;
      logic        [INDEX_W-1:0] victim;
      int unsigned               top_depth;
      int unsigned               node;
      group = '0;
      for (int i = 0; i < ENTRIES; i++) begin
        group[i] = entry_level(i) == level;
      end
      base = INDEX_W'(group_base(level));
      top_depth = INDEX_W - $clog2(group_size(level));
      node = 0;
      victim = base;
      for (int depth = 0; depth < INDEX_W; depth++) begin
        if (depth < top_depth) begin
          node = 2 * node + 1 + int'(base[INDEX_W-1-depth]);
        end else begin
          victim[INDEX_W-1-depth] = tree_seen[node];
          node = 2 * node + 1 + int'(tree_seen[node]);
        end
      end
      if ((group & ~valid_q) != '0) begin
        level_target[level] = lowest_one(group & ~valid_q);
      end else begin
        level_target[level] = ENTRIES'(1) << victim;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tree_q <= '0;
      touch_valid_q <= 1'b0;
    end else begin
      if (touch_valid_q || hit_q) begin
        tree_q <= tree_d;
      end
      touch_valid_q <= fill_accept;
    end
  end

  always_ff @(posedge clk) begin
    if (fill_accept) begin
      touch_index_q <= fill_index;
    end
  end

  // Valid bits. A fill wins over an eviction of its own context index.
  logic [ENTRIES-1:0] valid_d;

  assign valid_d = fill_set | (valid_q & ~clear_hit);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= valid_d;
    end
  end

endmodule
