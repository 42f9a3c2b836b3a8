// Walk cache assertions

// The lint tool counts rst_n in disable iff as a synchronous use of an
// asynchronous reset, which is intended here.
/* verilator lint_off SYNCASYNCNET */

module cpt_walk_cache_checker
  import cpt_pkg::*;
#(
    parameter int unsigned ENTRIES = WALK_CACHE_ENTRIES,
    parameter int unsigned DATA_W = PPN_W,
    parameter int unsigned MIN_LEVEL = 0,
    parameter int unsigned PAGE_W = PN_W
) (
    input logic clk,
    input logic rst_n,

    input logic               walker_wc_lookup_valid,
    input logic [  CTX_W-1:0] walker_wc_lookup_ctx,
    input logic [   PN_W-1:0] walker_wc_lookup_page,
    input logic               wc_walker_hit,
    input logic [LEVEL_W-1:0] wc_walker_hit_level,
    input logic [ DATA_W-1:0] wc_walker_hit_data,

    input logic               walker_wc_fill_valid,
    input logic [  CTX_W-1:0] walker_wc_fill_ctx,
    input logic [LEVEL_W-1:0] walker_wc_fill_level,

    input logic               sd_wc_inv_valid,
    input logic [NUM_CTX-1:0] sd_wc_inv_ctx,

    input logic             ctx_evict_valid,
    input logic [CTX_W-1:0] ctx_evict_idx,

    input logic [ENTRIES-1:0] valid_q,
    input logic [ENTRIES-1:0] fill_set,
    input logic [ENTRIES-1:0] lookup_select,
    input logic [ENTRIES-1:0][CTX_W+LEVEL_W+PAGE_W+DATA_W-1:0] entry
);

  // Checks start after the first reset
  logic reset_seen;

  cpt_reset_seen u_reset_seen (
      .clk       (clk),
      .rst_n     (rst_n),
      .reset_seen(reset_seen)
  );

  localparam int unsigned LEVEL_BITS = 9;

  typedef struct packed {
    logic [CTX_W-1:0]   ctx;
    logic [LEVEL_W-1:0] level;
    logic [PAGE_W-1:0]  page;
    logic [DATA_W-1:0]  data;
  } entry_t;

  entry_t [ENTRIES-1:0] stored;

  assign stored = entry;

  // Stored pages widened to the lookup page
  logic [ENTRIES-1:0][PN_W-1:0] wide_page;

  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      wide_page[i] = '0;
      wide_page[i][PAGE_W-1:0] = stored[i].page;
    end
  end

  function automatic logic same_prefix(input logic [PN_W-1:0] stored_page,
                                       input logic [PN_W-1:0] page,
                                       input logic [LEVEL_W-1:0] level);
    for (int b = 0; b < PN_W; b++) begin
      if (int'(b / LEVEL_BITS) >= int'(level) && stored_page[b] != page[b]) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Expected pick among the entries that this cycle's clears leave in place:
  // the deepest level that matches, and at that level the lowest index
  logic               expect_hit;
  logic [ENTRIES-1:0] expect_select;
  logic [LEVEL_W-1:0] expect_level;
  logic [ DATA_W-1:0] expect_data;

  always_comb begin
    logic [ENTRIES-1:0] in_place;
    for (int i = 0; i < ENTRIES; i++) begin
      logic cleared;
      cleared = (sd_wc_inv_valid && sd_wc_inv_ctx[stored[i].ctx]) ||
          (ctx_evict_valid && (stored[i].ctx == ctx_evict_idx));
      in_place[i] = valid_q[i] && !cleared && (stored[i].ctx == walker_wc_lookup_ctx) &&
          same_prefix(wide_page[i], walker_wc_lookup_page, stored[i].level);
    end
    expect_hit    = 1'b0;
    expect_select = '0;
    expect_level  = '0;
    expect_data   = '0;
    for (int level = 0; level < LEVELS; level++) begin
      for (int i = 0; i < ENTRIES; i++) begin
        if (!expect_hit && in_place[i] && (stored[i].level == LEVEL_W'(level))) begin
          expect_hit       = 1'b1;
          expect_select[i] = 1'b1;
          expect_level     = stored[i].level;
          expect_data      = stored[i].data;
        end
      end
    end
    expect_hit = expect_hit && walker_wc_lookup_valid;
  end

  // Contexts invalidated and lookup expected in the last cycle
  logic [NUM_CTX-1:0] inv_ctx_q;
  logic               lookup_valid_q;
  logic               expect_hit_q;
  logic [LEVEL_W-1:0] expect_level_q;
  logic [ DATA_W-1:0] expect_data_q;
  logic               result_expected;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inv_ctx_q      <= '0;
      lookup_valid_q <= 1'b0;
      expect_hit_q   <= 1'b0;
      expect_level_q <= '0;
      expect_data_q  <= '0;
    end else begin
      inv_ctx_q      <= sd_wc_inv_valid ? sd_wc_inv_ctx : '0;
      lookup_valid_q <= walker_wc_lookup_valid;
      expect_hit_q   <= expect_hit;
      expect_level_q <= expect_level;
      expect_data_q  <= expect_data;
    end
  end

  assign result_expected = (wc_walker_hit == expect_hit_q) &&
      (!expect_hit_q || ((wc_walker_hit_level == expect_level_q) &&
                         (wc_walker_hit_data == expect_data_q)));

  // Lookup result
  a_hit_picked :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) lookup_valid_q |-> result_expected)
  else $fatal(1, "hit differs from the picked entry");

  a_pick_order :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n)
      expect_hit |-> lookup_select == expect_select)
  else $fatal(1, "pick is not the deepest level at its lowest index");

  a_hit_after_lookup :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) wc_walker_hit |-> lookup_valid_q)
  else $fatal(1, "hit without a lookup");

  // Fill
  logic fill_drop;

  assign fill_drop = sd_wc_inv_valid && sd_wc_inv_ctx[walker_wc_fill_ctx];

  // Page bits below the shallowest level are not stored
  a_fill_level :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n)
      walker_wc_fill_valid |-> int'(walker_wc_fill_level) >= int'(MIN_LEVEL))
  else $fatal(1, "fill below the shallowest stored level");

  a_fill_one_entry :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) $onehot0(fill_set))
  else $fatal(1, "fill writes more than one entry");

  a_fill_written :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n)
      (fill_set != '0) == (walker_wc_fill_valid && !fill_drop))
  else $fatal(1, "fill written or dropped wrongly");

  // A fill goes to an entry of its own level, and replaces a valid one only
  // when that level has none free. Deeper levels sit at lower indices.
  logic [ENTRIES-1:0] fill_level_group;

  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      fill_level_group[i] = stored[i].level == walker_wc_fill_level;
    end
  end

  a_fill_own_level :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) (fill_set & ~fill_level_group) == '0)
  else $fatal(1, "fill written to an entry of another level");

  a_fill_free_first :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n)
      (fill_set & valid_q) != '0 |-> (valid_q | ~fill_level_group) == '1)
  else $fatal(1, "valid entry replaced while one of its level is free");

  for (genvar i = 1; i < ENTRIES; i++) begin : g_order
    a_level_order :
    assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) stored[i].level >= stored[i-1].level)
    else $fatal(1, "a deeper level above a shallower one");
  end

  for (genvar i = 0; i < ENTRIES; i++) begin : g_tag
    a_tag_only :
    assert property (@(posedge clk) disable iff (!reset_seen || !rst_n)
        (wide_page[i] & ((PN_W'(1) << (LEVEL_BITS * stored[i].level)) - PN_W'(1))) == '0)
    else $fatal(1, "page bits below an entry's level stored");
  end

  for (genvar i = 0; i < ENTRIES; i++) begin : g_entry
    a_fill_valid :
    assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) fill_set[i] |=> valid_q[i])
    else $fatal(1, "filled entry not valid");

    // Invalidated contexts leave nothing behind
    a_inv_cleared :
    assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) !(valid_q[i] && inv_ctx_q[stored[i].ctx]))
    else $fatal(1, "invalidated context still cached");

    a_evict_cleared :
    assert property (@(posedge clk) disable iff (!reset_seen || !rst_n)
        ctx_evict_valid && valid_q[i] && (stored[i].ctx == ctx_evict_idx) && !fill_set[i]
        |=> !valid_q[i])
    else $fatal(1, "evicted context still cached");
  end

endmodule

bind cpt_walk_cache cpt_walk_cache_checker #(
    .ENTRIES  (ENTRIES),
    .DATA_W   (DATA_W),
    .MIN_LEVEL(MIN_LEVEL),
    .PAGE_W   (PAGE_W)
) u_walk_cache_checker (.*);
