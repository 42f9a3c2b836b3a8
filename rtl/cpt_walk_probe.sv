// Walk-cache probe and fill pipeline
//
// The page walker's side of its two walk caches. A walker event registers a
// probe with the walk's stage-1 page and the GPA to translate, the caches
// compare in the next cycle, and the hit is turned into the walk's new step
// one cycle after that. Fills are registered at the event and written one
// cycle later, unless a bump, an invalidation or an eviction of their context
// index meets them in that cycle.

module cpt_walk_probe
  import cpt_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Probe from the walker event
    input logic                 walker_probe_valid,
    input logic                 walker_probe_s1,
    input logic                 walker_probe_g,
    input logic [NUM_WALKS-1:0] walker_probe_walk,
    input logic [    CTX_W-1:0] walker_probe_ctx,
    input logic [     PN_W-1:0] walker_probe_s1_page,
    input logic [     PN_W-1:0] walker_probe_gpa,

    // Fills from the walker event
    input logic                    walker_s1_fill_valid,
    input logic                    walker_g_fill_valid,
    input logic      [  CTX_W-1:0] walker_fill_ctx,
    input logic      [EPOCH_W-1:0] walker_fill_epoch,
    input logic      [LEVEL_W-1:0] walker_s1_fill_level,
    input logic      [   PN_W-1:0] walker_s1_fill_page,
    input logic      [  PPN_W-1:0] walker_s1_fill_ppn,
    input logic      [LEVEL_W-1:0] walker_g_fill_level,
    input logic      [   PN_W-1:0] walker_g_fill_page,
    input logic      [  PPN_W-1:0] walker_g_fill_ppn,
    // A and U of a cached leaf equal its R
    /* verilator lint_off UNUSEDSIGNAL */
    input pte_perm_t               walker_g_fill_perm,
    /* verilator lint_on UNUSEDSIGNAL */

    // Walk fields that the applied hit reads
    input logic [NUM_WALKS-1:0][   PN_W-1:0] walk_page,
    input logic [NUM_WALKS-1:0][   PN_W-1:0] walk_gpa,
    input logic [NUM_WALKS-1:0][LEVEL_W-1:0] walk_s1_level,
    input logic [NUM_WALKS-1:0][LEVEL_W-1:0] walk_g_level,

    // Applied hit: the walk and its new step
    output logic                 probe_walker_apply_valid,
    output logic [NUM_WALKS-1:0] probe_walker_apply_walk,
    output logic                 probe_walker_s1_hit,
    output logic                 probe_walker_g_hit,
    output logic                 probe_walker_replay,
    output logic [     PA_W-1:0] probe_walker_pte_addr,
    output logic [  LEVEL_W-1:0] probe_walker_s1_level,
    output logic [  LEVEL_W-1:0] probe_walker_g_level,

    // Epoch, shootdown and context table
    input logic [EPOCH_W-1:0] walker_epoch,
    input logic               sd_walker_bump,
    input logic               sd_walker_wc_inv_valid,
    input logic [NUM_CTX-1:0] sd_walker_wc_inv_ctx,
    input logic               ctx_evict_valid,
    input logic [  CTX_W-1:0] ctx_evict_idx
);

  // G-stage cache payload: next table or leaf PPN, and the leaf bits. Only a
  // leaf that passed an implicit read is cached, so R, A and U are set exactly
  // for leaves and stored as one bit. A leaf's size is the entry's level.
  localparam int unsigned G_CACHE_W = PPN_W + 5;

  typedef struct packed {
    logic [PPN_W-1:0] ppn;
    logic             leaf;
    logic             d;
    logic             g;
    logic             x;
    logic             w;
  } g_cache_data_t;

  logic                          probe_valid_q;
  logic                          probe_s1_q;
  logic                          probe_g_q;
  logic          [NUM_WALKS-1:0] probe_walk_q;
  logic          [    CTX_W-1:0] probe_s1_ctx_q;
  logic          [    CTX_W-1:0] probe_g_ctx_q;
  logic          [     PN_W-1:0] probe_s1_page_q;
  logic          [     PN_W-1:0] probe_gpa_q;
  logic                          apply_valid_q;
  logic                          apply_s1_q;
  logic                          apply_g_q;
  logic          [NUM_WALKS-1:0] apply_walk_q;

  logic                          s1_lookup_valid;
  logic                          g_lookup_valid;
  logic                          s1_cache_hit;
  logic          [  LEVEL_W-1:0] s1_cache_hit_level;
  logic          [    PPN_W-1:0] s1_cache_hit_ppn;
  logic                          g_cache_hit;
  logic          [  LEVEL_W-1:0] g_cache_hit_level;
  g_cache_data_t                 g_cache_hit_data;
  pte_perm_t                     g_cache_hit_perm;

  logic                          s1_fill_q;
  logic                          g_fill_q;
  logic          [    CTX_W-1:0] fill_ctx_q;
  logic          [  EPOCH_W-1:0] fill_epoch_q;
  logic          [  LEVEL_W-1:0] s1_fill_level_q;
  logic          [     PN_W-1:0] s1_fill_page_q;
  logic          [    PPN_W-1:0] s1_fill_ppn_q;
  logic          [  LEVEL_W-1:0] g_fill_level_q;
  logic          [     PN_W-1:0] g_fill_page_q;
  g_cache_data_t                 g_fill_data;
  g_cache_data_t                 g_fill_data_q;
  logic                          fill_current;
  logic                          s1_fill_write;
  logic                          g_fill_write;

  logic          [     PN_W-1:0] apply_page;
  logic          [     PN_W-1:0] apply_gpa;
  logic          [  LEVEL_W-1:0] apply_s1_level;
  logic          [  LEVEL_W-1:0] apply_g_level;
  logic                          s1_hit;
  logic                          g_hit;
  logic          [  LEVEL_W-1:0] next_level;

  // Probe pipeline. A walk waits in its probe state from the event until its
  // hit is applied, so no event writes its position meanwhile. Each cache has
  // its own copy of the context index, which halves the load on the compare's
  // first net.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      probe_valid_q <= 1'b0;
      apply_valid_q <= 1'b0;
    end else begin
      probe_valid_q <= walker_probe_valid;
      apply_valid_q <= probe_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (walker_probe_valid && walker_probe_s1) begin
      probe_s1_ctx_q  <= walker_probe_ctx;
      probe_s1_page_q <= walker_probe_s1_page;
    end
    if (walker_probe_valid && walker_probe_g) begin
      probe_g_ctx_q <= walker_probe_ctx;
      probe_gpa_q   <= walker_probe_gpa;
    end
    if (walker_probe_valid) begin
      probe_s1_q   <= walker_probe_s1;
      probe_g_q    <= walker_probe_g;
      probe_walk_q <= walker_probe_walk;
    end
    if (probe_valid_q) begin
      apply_s1_q   <= probe_s1_q;
      apply_g_q    <= probe_g_q;
      apply_walk_q <= probe_walk_q;
    end
  end

  assign s1_lookup_valid = probe_valid_q & probe_s1_q;
  assign g_lookup_valid  = probe_valid_q & probe_g_q;

  // Fill register. A walk-cache fill is written one cycle after its event, so
  // the read return and the PTE checks never reach the caches' valid bits and
  // clock-gate enables in one cycle. The fill keeps its epoch and is dropped by
  // a bump in its write cycle. An eviction of its context index in that cycle
  // also drops it, because the index may then name another context.
  assign g_fill_data.ppn  = walker_g_fill_ppn;
  assign g_fill_data.leaf = walker_g_fill_perm.r;
  assign g_fill_data.d    = walker_g_fill_perm.d;
  assign g_fill_data.g    = walker_g_fill_perm.g;
  assign g_fill_data.x    = walker_g_fill_perm.x;
  assign g_fill_data.w    = walker_g_fill_perm.w;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_fill_q <= 1'b0;
      g_fill_q  <= 1'b0;
    end else begin
      s1_fill_q <= walker_s1_fill_valid;
      g_fill_q  <= walker_g_fill_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (walker_s1_fill_valid || walker_g_fill_valid) begin
      fill_ctx_q   <= walker_fill_ctx;
      fill_epoch_q <= walker_fill_epoch;
    end
    if (walker_s1_fill_valid) begin
      s1_fill_level_q <= walker_s1_fill_level;
      s1_fill_page_q  <= walker_s1_fill_page;
      s1_fill_ppn_q   <= walker_s1_fill_ppn;
    end
    if (walker_g_fill_valid) begin
      g_fill_level_q <= walker_g_fill_level;
      g_fill_page_q  <= walker_g_fill_page;
      g_fill_data_q  <= g_fill_data;
    end
  end

  assign fill_current = (fill_epoch_q == walker_epoch) & !sd_walker_bump &
      !(ctx_evict_valid & (ctx_evict_idx == fill_ctx_q));
  assign s1_fill_write = s1_fill_q & fill_current;
  assign g_fill_write = g_fill_q & fill_current;

  // Caches
  cpt_walk_cache #(
      .ENTRIES  (WALK_CACHE_ENTRIES),
      .DATA_W   (PPN_W),
      .MIN_LEVEL(1),
      .PAGE_W   (VPN_W + 1)
  ) u_s1_cache (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .walker_wc_lookup_valid(s1_lookup_valid),
      .walker_wc_lookup_ctx  (probe_s1_ctx_q),
      .walker_wc_lookup_page (probe_s1_page_q),
      .wc_walker_hit         (s1_cache_hit),
      .wc_walker_hit_level   (s1_cache_hit_level),
      .wc_walker_hit_data    (s1_cache_hit_ppn),
      .walker_wc_fill_valid  (s1_fill_write),
      .walker_wc_fill_ctx    (fill_ctx_q),
      .walker_wc_fill_level  (s1_fill_level_q),
      .walker_wc_fill_page   (s1_fill_page_q),
      .walker_wc_fill_data   (s1_fill_ppn_q),
      .sd_wc_inv_valid       (sd_walker_wc_inv_valid),
      .sd_wc_inv_ctx         (sd_walker_wc_inv_ctx),
      .ctx_evict_valid       (ctx_evict_valid),
      .ctx_evict_idx         (ctx_evict_idx)
  );

  cpt_walk_cache #(
      .ENTRIES  (WALK_CACHE_ENTRIES),
      .DATA_W   (G_CACHE_W),
      .MIN_LEVEL(0)
  ) u_g_cache (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .walker_wc_lookup_valid(g_lookup_valid),
      .walker_wc_lookup_ctx  (probe_g_ctx_q),
      .walker_wc_lookup_page (probe_gpa_q),
      .wc_walker_hit         (g_cache_hit),
      .wc_walker_hit_level   (g_cache_hit_level),
      .wc_walker_hit_data    (g_cache_hit_data),
      .walker_wc_fill_valid  (g_fill_write),
      .walker_wc_fill_ctx    (fill_ctx_q),
      .walker_wc_fill_level  (g_fill_level_q),
      .walker_wc_fill_page   (g_fill_page_q),
      .walker_wc_fill_data   (g_fill_data_q),
      .sd_wc_inv_valid       (sd_walker_wc_inv_valid),
      .sd_wc_inv_ctx         (sd_walker_wc_inv_ctx),
      .ctx_evict_valid       (ctx_evict_valid),
      .ctx_evict_idx         (ctx_evict_idx)
  );

  always_comb begin
    g_cache_hit_perm.d = g_cache_hit_data.d;
    g_cache_hit_perm.a = g_cache_hit_data.leaf;
    g_cache_hit_perm.g = g_cache_hit_data.g;
    g_cache_hit_perm.u = g_cache_hit_data.leaf;
    g_cache_hit_perm.x = g_cache_hit_data.x;
    g_cache_hit_perm.w = g_cache_hit_data.w;
    g_cache_hit_perm.r = g_cache_hit_data.leaf;
  end

  // Walk fields of the applied probe
  always_comb begin
    apply_page = '0;
    apply_gpa = '0;
    apply_s1_level = '0;
    apply_g_level = '0;
    for (int w = 0; w < NUM_WALKS; w++) begin
      apply_page = apply_page | (walk_page[w] & {PN_W{apply_walk_q[w]}});
      apply_gpa = apply_gpa | (walk_gpa[w] & {PN_W{apply_walk_q[w]}});
      apply_s1_level = apply_s1_level | (walk_s1_level[w] & {LEVEL_W{apply_walk_q[w]}});
      apply_g_level = apply_g_level | (walk_g_level[w] & {LEVEL_W{apply_walk_q[w]}});
    end
  end

  // Hit applied. A stage-1 hit skips the G-stage translation that was also
  // probed, and a G-stage probe always comes with the walk's G stage active.
  assign s1_hit = apply_valid_q & apply_s1_q & s1_cache_hit;
  assign g_hit = apply_valid_q & apply_g_q & g_cache_hit;
  assign next_level = s1_hit ? s1_cache_hit_level - 1'b1 : g_cache_hit_level - 1'b1;

  // A miss leaves the step fields alone, so the defaults serve the hits only
  always_comb begin
    probe_walker_pte_addr = {s1_cache_hit_ppn, apply_page[next_level*9+:9], 3'b000};
    probe_walker_s1_level = apply_s1_level;
    probe_walker_g_level  = apply_g_level;
    probe_walker_replay   = 1'b0;
    if (s1_hit) begin
      probe_walker_s1_level = next_level;
    end else if (g_hit && g_cache_hit_data.leaf) begin
      probe_walker_replay   = 1'b1;
      probe_walker_g_level  = g_cache_hit_level;
      probe_walker_pte_addr = PA_W'({g_cache_hit_data.ppn, g_cache_hit_perm});
    end else if (g_hit) begin
      probe_walker_g_level  = next_level;
      probe_walker_pte_addr = {g_cache_hit_data.ppn, apply_gpa[next_level*9+:9], 3'b000};
    end
  end

  assign probe_walker_apply_valid = apply_valid_q;
  assign probe_walker_apply_walk = apply_walk_q;
  assign probe_walker_s1_hit = s1_hit;
  assign probe_walker_g_hit = g_hit;

endmodule
