// Walk cache
//
// A small fully associative cache of page-walk steps, kept in flops. An entry
// holds a context index, a level and the page-number bits from 9*level upward,
// with the payload the walker stored for that step. A lookup returns the
// deepest matching level one cycle later, and among matches at that level the
// lowest index, because a fill takes a free entry or the tree-PLRU victim
// without looking for a copy of its step. Shootdowns and context evictions
// clear entries by context index in one cycle.

module cpt_walk_cache
  import cpt_pkg::*;
#(
    parameter int unsigned ENTRIES = WALK_CACHE_ENTRIES,
    parameter int unsigned DATA_W  = PPN_W,
    // Shallowest level that a fill can have; page bits below it are not kept
    parameter int unsigned MIN_LEVEL = 0
) (
    input logic clk,
    input logic rst_n,

    // Lookup
    input  logic               walker_wc_lookup_valid,
    input  logic [  CTX_W-1:0] walker_wc_lookup_ctx,
    input  logic [   PN_W-1:0] walker_wc_lookup_page,
    output logic               wc_walker_hit,
    output logic [LEVEL_W-1:0] wc_walker_hit_level,
    output logic [ DATA_W-1:0] wc_walker_hit_data,

    // Fill
    input logic               walker_wc_fill_valid,
    input logic [  CTX_W-1:0] walker_wc_fill_ctx,
    input logic [LEVEL_W-1:0] walker_wc_fill_level,
    // Bits below the shallowest level's prefix are not stored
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
  localparam int unsigned PAGE_LOW = LEVEL_BITS * MIN_LEVEL;
  localparam int unsigned NODES = ENTRIES - 1;

  if (ENTRIES != (1 << INDEX_W) || ENTRIES < 2) begin : g_entries_check
    $error("cpt_walk_cache: ENTRIES must be a power of two, at least 2");
  end

  typedef struct packed {
    logic [CTX_W-1:0]   ctx;
    logic [LEVEL_W-1:0] level;
    logic [PN_W-1:0]    page;
    logic [DATA_W-1:0]  data;
  } entry_t;

  typedef struct packed {
    logic [CTX_W-1:0]         ctx;
    logic [LEVEL_W-1:0]       level;
    logic [PN_W-1:PAGE_LOW]   tag;
    logic [DATA_W-1:0]        data;
  } stored_t;

  typedef struct packed {
    logic [INDEX_W-1:0] index;
    logic [LEVEL_W-1:0] level;
    logic [DATA_W-1:0]  data;
  } hit_pick_t;

  // Page-number bits that take part in the compare of a level
  function automatic logic [PN_W-1:0] prefix_mask(input logic [LEVEL_W-1:0] level);
    logic [PN_W-1:0] mask;
    for (int b = 0; b < PN_W; b++) begin
      mask[b] = (b / LEVEL_BITS) >= int'(level);
    end
    return mask;
  endfunction

  function automatic logic prefix_equal(input logic [PN_W-1:0] stored, input logic [PN_W-1:0] page,
                                        input logic [LEVEL_W-1:0] level);
    return ((stored ^ page) & prefix_mask(level)) == '0;
  endfunction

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

  // Entries
  logic   [ENTRIES-1:0] valid_q;
  entry_t [ENTRIES-1:0] entry;
  logic   [ENTRIES-1:0] fill_set;
  stored_t              fill_entry;

  assign fill_entry.ctx   = walker_wc_fill_ctx;
  assign fill_entry.level = walker_wc_fill_level;
  assign fill_entry.tag   = walker_wc_fill_page[PN_W-1:PAGE_LOW];
  assign fill_entry.data  = walker_wc_fill_data;

  for (genvar i = 0; i < ENTRIES; i++) begin : g_entry
    logic   entry_clk;
    stored_t entry_q;

    cpt_clock_gate u_entry_gate (
        .clk      (clk),
        .enable   (fill_set[i]),
        .gated_clk(entry_clk)
    );

    always_ff @(posedge entry_clk) begin
      entry_q <= fill_entry;
    end

    always_comb begin
      entry[i] = '0;
      entry[i].ctx = entry_q.ctx;
      entry[i].level = entry_q.level;
      entry[i].page[PN_W-1:PAGE_LOW] = entry_q.tag;
      entry[i].data = entry_q.data;
    end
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

  // Lookup compare. Every match has the lookup's context, so a clear of that
  // context in this cycle removes all of them: it only gates the hit, which
  // keeps the clear inputs off the compare and pick. The walker then never
  // starts from a step that a shootdown in the same cycle removed. The pick
  // register loads on a lookup alone.
  logic [ENTRIES-1:0] lookup_match;
  logic               lookup_cleared;

  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      lookup_match[i] = valid_q[i] && (entry[i].ctx == walker_wc_lookup_ctx) &&
          prefix_equal(entry[i].page, walker_wc_lookup_page, entry[i].level);
    end
  end

  assign lookup_cleared = clear_ctx[walker_wc_lookup_ctx];

  // Pick: the deepest level with a match, then the lowest index at that level.
  // The matches of the picked level then go through one lowest-one search.
  // The level vectors depend on stored levels only, so they settle while the
  // compares run.
  logic      [ LEVELS-1:0][ENTRIES-1:0] entry_at_level;
  logic      [ LEVELS-1:0]              level_match;
  logic      [ LEVELS-1:0]              level_pick;
  logic      [ LEVELS-1:0]              deeper_match;
  logic      [ENTRIES-1:0]              lookup_select;
  logic                                 lookup_hit;
  hit_pick_t                            lookup_pick;

  always_comb begin
    for (int level = 0; level < LEVELS; level++) begin
      for (int i = 0; i < ENTRIES; i++) begin
        entry_at_level[level][i] = entry[i].level == LEVEL_W'(level);
      end
      level_match[level] = |(lookup_match & entry_at_level[level]);
    end
  end

  always_comb begin
    logic seen;
    seen = 1'b0;
    for (int level = 0; level < LEVELS; level++) begin
      deeper_match[level] = seen;
      seen = seen | level_match[level];
    end
  end

  assign level_pick = level_match & ~deeper_match;

  always_comb begin
    logic [ENTRIES-1:0] picked_level_match;
    picked_level_match = '0;
    for (int level = 0; level < LEVELS; level++) begin
      picked_level_match = picked_level_match |
          (lookup_match & entry_at_level[level] & {ENTRIES{level_pick[level]}});
    end
    lookup_select = lowest_one(picked_level_match);
  end

  always_comb begin
    lookup_pick = '0;
    for (int i = 0; i < ENTRIES; i++) begin
      lookup_pick.data = lookup_pick.data | (entry[i].data & {DATA_W{lookup_select[i]}});
    end
    for (int level = 0; level < LEVELS; level++) begin
      lookup_pick.level = lookup_pick.level | (LEVEL_W'(level) & {LEVEL_W{level_pick[level]}});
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

  // Fill placement. A fill for a context that is being invalidated is dropped,
  // because its walk may have read tables that the shootdown covers. A step
  // that is already cached is written again to another entry, and lookups then
  // take the copy with the lower index.
  logic               fill_drop;
  logic               fill_accept;
  logic [ENTRIES-1:0] fill_target;
  logic [INDEX_W-1:0] fill_index;
  logic [INDEX_W-1:0] plru_victim;

  assign fill_drop   = sd_wc_inv_valid && sd_wc_inv_ctx[walker_wc_fill_ctx];
  assign fill_accept = walker_wc_fill_valid && !fill_drop;

  always_comb begin
    if (&valid_q) begin
      fill_target = ENTRIES'(1) << plru_victim;
    end else begin
      fill_target = lowest_one(~valid_q);
    end
  end

  assign fill_index = encode(fill_target);
  assign fill_set   = fill_accept ? fill_target : '0;

  // Replacement: tree PLRU, one bit per internal node. A touched entry turns
  // every node on its path away from itself. A hit touches the tree from the
  // result register, which keeps the tree off the compare path. A fill's touch
  // waits in a register and is applied in the next cycle ahead of that cycle's
  // hit, which keeps the late fill strobe off the tree. The victim is taken
  // from the tree with the waiting touch applied, so the order of touches is
  // the same as if each fill touched at once, after the hit of its own cycle.
  logic [NODES-1:0]   tree_q;
  logic [NODES-1:0]   tree_seen;
  logic [NODES-1:0]   tree_d;
  logic               touch_valid_q;
  logic [INDEX_W-1:0] touch_index_q;

  assign tree_seen = touch_valid_q ? touch(tree_q, touch_index_q) : tree_q;
  assign tree_d    = hit_q ? touch(tree_seen, hit_pick_q.index) : tree_seen;

  always_comb begin
    int unsigned node;
    node = 0;
    plru_victim = '0;
    for (int level = 0; level < INDEX_W; level++) begin
      plru_victim[INDEX_W-1-level] = tree_seen[node];
      node = 2 * node + 1 + int'(tree_seen[node]);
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
