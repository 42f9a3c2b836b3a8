// Range TLB
//
// Thirty-two fully associative range entries in flops, each with a base and a
// limit comparator against the front end's stage-1 key page, which we read from
// copies of the key register. A lookup compares, picks the lowest matching
// entry and registers it in stage 1, so a fill at the end of stage 1 cannot
// change a hit already taken. Stage 2 only adds the offset. A shootdown runs while the front end is held and takes
// two cycles: the key register first holds its last page, and we keep the base
// compares, then its first page, and the limit compares finish the overlap test.

module cpt_range_tlb
  import cpt_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Lookup
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the key stage is read here. The ASID and VMID are resolved to
    // context indices upstream, and the page comes through the copies below.
    input  lookup_key_t                                     lookup_tlb_key_s1,
    // The key page one cycle later, for the offset add
    input  logic        [            PN_W-1:0]              lookup_tlb_page_s2,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        [RANGE_KEY_COPIES-1:0][   PN_W-1:0] lookup_rtlb_page_s1,
    input  logic                                            lookup_tlb_valid_s1,
    input  logic        [                 1:0]              ctx_cur_valid,
    input  logic        [                 1:0][  CTX_W-1:0] ctx_cur_idx,
    input  logic        [                 1:0][NUM_CTX-1:0] ctx_cur_vm_mask,
    output logic                                            rtlb_lookup_hit_s2,
    output hit_t                                            rtlb_lookup_hit_data_s2,

    // Fill
    input  logic         rwalk_rtlb_fill_valid,
    output logic         rtlb_rwalk_fill_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    // The valid field of a fill is ignored
    input  range_entry_t rwalk_rtlb_fill,
    /* verilator lint_on UNUSEDSIGNAL */

    // Context eviction
    input logic             ctx_evict_valid,
    input logic [CTX_W-1:0] ctx_evict_idx,

    // Shootdown match
    input  logic               sd_rtlb_inv_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // ASID, VMID and their all flags arrive already decoded in the two masks,
    // and the pages through the key register
    input  cmd_t               sd_rtlb_inv_cmd,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [NUM_CTX-1:0] sd_rtlb_ctx_match,
    input  logic [NUM_CTX-1:0] sd_rtlb_ctx_vm_match,
    output logic               rtlb_sd_inv_done
);

  // The walker fills no range whose every access faults, so A is set at each
  // stage an entry holds and U at its G stage. Those three bits are not kept.
  localparam pte_perm_t PERM_S1_KEPT = 7'b101_1111;
  localparam pte_perm_t PERM_G_KEPT = 7'b101_0111;

  typedef struct packed {
    stage_e           stage;
    logic [CTX_W-1:0] ctx;
    logic [VPN_W-1:0] base;
    logic [VPN_W-1:0] limit;
    logic [PPN_W-1:0] offset;
    logic             s1_d;
    logic [4:0]       s1_gux_wr;
    logic             g_d;
    logic [2:0]       g_xwr;
    logic             g_g;
  } payload_t;

  typedef struct packed {
    logic [RANGE_IDX_W-1:0] index;
    stage_e                 stage;
    logic [PPN_W-1:0]       offset;
    pte_perm_t              perm_s1;
    pte_perm_t              perm_g;
  } lookup_pick_t;

  // The valid bit of a fill and the three bits above are not kept
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic payload_t keep(input range_entry_t fill);
    payload_t payload;
    payload.stage = fill.stage;
    payload.ctx = fill.ctx;
    payload.base = fill.base;
    payload.limit = fill.limit;
    payload.offset = fill.offset;
    payload.s1_d = fill.perm_s1.d;
    payload.s1_gux_wr = {
      fill.perm_s1.g, fill.perm_s1.u, fill.perm_s1.x, fill.perm_s1.w, fill.perm_s1.r
    };
    payload.g_d = fill.perm_g.d;
    payload.g_xwr = {fill.perm_g.x, fill.perm_g.w, fill.perm_g.r};
    payload.g_g = fill.perm_g.g;
    return payload;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic range_entry_t restore(input logic valid, input payload_t payload);
    range_entry_t restored;
    logic has_s1;
    logic has_g;
    has_s1 = payload.stage != STAGE_G;
    has_g = payload.stage inside {STAGE_G, STAGE_VSG};
    restored.valid = valid;
    restored.stage = payload.stage;
    restored.ctx = payload.ctx;
    restored.base = payload.base;
    restored.limit = payload.limit;
    restored.offset = payload.offset;
    restored.perm_s1 = '{
        d: payload.s1_d,
        a: has_s1,
        g: payload.s1_gux_wr[4],
        u: payload.s1_gux_wr[3],
        x: payload.s1_gux_wr[2],
        w: payload.s1_gux_wr[1],
        r: payload.s1_gux_wr[0]
    };
    restored.perm_g = '{
        d: payload.g_d,
        a: has_g,
        g: payload.g_g,
        u: has_g,
        x: payload.g_xwr[2],
        w: payload.g_xwr[1],
        r: payload.g_xwr[0]
    };
    return restored;
  endfunction

  // Lowest set bit as a one-hot vector, by a prefix OR of log depth
  function automatic logic [RANGE_ENTRIES-1:0] lowest_one(input logic [RANGE_ENTRIES-1:0] bits);
    logic [RANGE_ENTRIES-1:0] below;
    below = bits << 1;
    for (int shift = 1; shift < RANGE_ENTRIES; shift = shift * 2) begin
      below = below | (below << shift);
    end
    return bits & ~below;
  endfunction

  function automatic logic [RANGE_IDX_W-1:0] encode(input logic [RANGE_ENTRIES-1:0] one_hot);
    logic [RANGE_IDX_W-1:0] index;
    index = '0;
    for (int i = 0; i < RANGE_ENTRIES; i++) begin
      index = index | (RANGE_IDX_W'(i) & {RANGE_IDX_W{one_hot[i]}});
    end
    return index;
  endfunction

  // Entries
  logic         [RANGE_ENTRIES-1:0] valid_q;
  range_entry_t [RANGE_ENTRIES-1:0] entry;
  logic         [RANGE_ENTRIES-1:0] fill_set;

  for (genvar i = 0; i < RANGE_ENTRIES; i++) begin : g_entry
    logic     payload_clk;
    payload_t payload_q;

    cpt_clock_gate u_payload_gate (
        .clk      (clk),
        .enable   (fill_set[i]),
        .gated_clk(payload_clk)
    );

    always_ff @(posedge payload_clk) begin
      payload_q <= keep(rwalk_rtlb_fill);
    end

    assign entry[i] = restore(valid_q[i], payload_q);
  end

  // Comparators. Both sides of an entry take the key page copy of its block,
  // which the front end loads exactly as the stage-1 key. Entries end below
  // 2^36 pages, so a page with bit 36 or 37 set is above every limit and at or
  // above every base.
  localparam int unsigned COPY_ENTRIES = RANGE_ENTRIES / RANGE_KEY_COPIES;

  logic [RANGE_ENTRIES-1:0] key_above_space;
  logic [RANGE_ENTRIES-1:0] base_at_or_below;
  logic [RANGE_ENTRIES-1:0] limit_at_or_above;
  logic [RANGE_ENTRIES-1:0] span_hit;

  always_comb begin
    for (int i = 0; i < RANGE_ENTRIES; i++) begin
      logic [PN_W-1:0] key_page;
      key_page = lookup_rtlb_page_s1[i/COPY_ENTRIES];
      key_above_space[i] = |key_page[PN_W-1:VPN_W];
      base_at_or_below[i] = entry[i].base <= key_page[VPN_W-1:0];
      limit_at_or_above[i] = key_page[VPN_W-1:0] <= entry[i].limit;
      span_hit[i] = !key_above_space[i] && base_at_or_below[i] && limit_at_or_above[i];
    end
  end

  // Shootdown span in two cycles. The front end is held and the shootdown
  // puts its last page in the key register for the valid cycle, then its first
  // page for the apply cycle. The base compare of the first cycle is kept.
  logic                     sd_apply_q;
  logic                     sd_upper_clk;
  logic [RANGE_ENTRIES-1:0] sd_upper_q;
  logic [RANGE_ENTRIES-1:0] sd_span_hit;

  cpt_clock_gate u_sd_upper_gate (
      .clk      (clk),
      .enable   (sd_rtlb_inv_valid),
      .gated_clk(sd_upper_clk)
  );

  always_ff @(posedge sd_upper_clk) begin
    sd_upper_q <= base_at_or_below | key_above_space;
  end

  assign sd_span_hit = sd_upper_q & limit_at_or_above & ~key_above_space;

  // Context masks. A lookup and a shootdown apply never meet, so the two
  // share one pair of per-entry selects. The masks are switched before the
  // select, which keeps the shootdown off the compare path.
  logic               key_virt;
  logic [NUM_CTX-1:0] key_ctx_own;
  logic [NUM_CTX-1:0] own_mask;
  logic [NUM_CTX-1:0] vm_mask;

  assign key_virt = lookup_tlb_key_s1.stage != STAGE_S;

  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      key_ctx_own[c] = ctx_cur_valid[key_virt] && (ctx_cur_idx[key_virt] == CTX_W'(c));
    end
  end

  assign own_mask = sd_apply_q ? sd_rtlb_ctx_match : key_ctx_own;
  assign vm_mask  = sd_apply_q ? sd_rtlb_ctx_vm_match : ctx_cur_vm_mask[key_virt];

  logic [RANGE_ENTRIES-1:0] entry_own;
  logic [RANGE_ENTRIES-1:0] entry_vm;

  always_comb begin
    for (int i = 0; i < RANGE_ENTRIES; i++) begin
      entry_own[i] = own_mask[entry[i].ctx];
      entry_vm[i]  = vm_mask[entry[i].ctx];
    end
  end

  // Stage 1 match and select
  localparam int unsigned TREE_LEVELS = RANGE_IDX_W;

  logic         [RANGE_ENTRIES-1:0]                    lookup_match_s1;
  logic         [    TREE_LEVELS:0][RANGE_ENTRIES-1:0] tree_any;
  lookup_pick_t [    TREE_LEVELS:0][RANGE_ENTRIES-1:0] tree_pick;
  lookup_pick_t                                        lookup_pick_s1;

  // G-stage entries belong to a VMID, not to an address space, so they match
  // every context of that VMID the way global entries do.
  always_comb begin
    for (int i = 0; i < RANGE_ENTRIES; i++) begin
      lookup_match_s1[i] = valid_q[i] && span_hit[i] &&
          (entry[i].stage == lookup_tlb_key_s1.stage) &&
          ((entry[i].perm_s1.g || (entry[i].stage == STAGE_G)) ? entry_vm[i] : entry_own[i]);
    end
  end

  // The lowest match is picked by a tree of two-way selects, in which the lower
  // of two neighbours wins when it matches. Each level's select is the OR of
  // the matches below it, which is ready before the data, so the late match
  // passes one select per level. A one-hot select with an AND-OR missed the
  // clock in synthesis. Without a match the pick is don't-care, because
  // nothing reads it then.
  // The tree is cleared as a whole first, so that the slots no level uses
  // are not left as latches. That clear is 12,480 bits, past the lint tool's
  // limit for a replication.
  /* verilator lint_off WIDTHCONCAT */
  always_comb begin
    tree_any  = '0;
    tree_pick = '0;
    for (int i = 0; i < RANGE_ENTRIES; i++) begin
      tree_any[0][i] = lookup_match_s1[i];
      tree_pick[0][i].index = RANGE_IDX_W'(i);
      tree_pick[0][i].stage = lookup_tlb_key_s1.stage;
      tree_pick[0][i].offset = entry[i].offset;
      tree_pick[0][i].perm_s1 = entry[i].perm_s1 & PERM_S1_KEPT;
      tree_pick[0][i].perm_g = entry[i].perm_g & PERM_G_KEPT;
    end
    for (int level = 1; level <= TREE_LEVELS; level++) begin
      for (int k = 0; k < (RANGE_ENTRIES >> level); k++) begin
        tree_any[level][k] = tree_any[level-1][2*k] || tree_any[level-1][2*k+1];
        tree_pick[level][k] = tree_any[level-1][2*k] ? tree_pick[level-1][2*k] :
            tree_pick[level-1][2*k+1];
      end
    end
  end

  /* verilator lint_on WIDTHCONCAT */

  assign lookup_pick_s1 = tree_pick[TREE_LEVELS][0];

  // Stage 2 offset add
  logic         lookup_hit_s2_q;
  logic         lookup_pick_clk;
  lookup_pick_t lookup_pick_s2_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_hit_s2_q <= 1'b0;
    end else begin
      lookup_hit_s2_q <= lookup_tlb_valid_s1 && (|lookup_match_s1);
    end
  end

  cpt_clock_gate u_pick_gate (
      .clk      (clk),
      .enable   (lookup_tlb_valid_s1),
      .gated_clk(lookup_pick_clk)
  );

  always_ff @(posedge lookup_pick_clk) begin
    lookup_pick_s2_q <= lookup_pick_s1;
  end

  assign rtlb_lookup_hit_s2 = lookup_hit_s2_q;

  always_comb begin
    rtlb_lookup_hit_data_s2.ppn = PPN_W'(lookup_tlb_page_s2[VPN_W-1:0]) + lookup_pick_s2_q.offset;
    rtlb_lookup_hit_data_s2.size = SIZE_4K;
    rtlb_lookup_hit_data_s2.perm_s1 = lookup_pick_s2_q.perm_s1;
    rtlb_lookup_hit_data_s2.perm_g = lookup_pick_s2_q.perm_g;
    rtlb_lookup_hit_data_s2.perm_s1.a = lookup_pick_s2_q.stage != STAGE_G;
    rtlb_lookup_hit_data_s2.perm_g.a = lookup_pick_s2_q.stage inside {STAGE_G, STAGE_VSG};
    rtlb_lookup_hit_data_s2.perm_g.u = lookup_pick_s2_q.stage inside {STAGE_G, STAGE_VSG};
  end

  // Fill placement, an invalid entry first. Fill ready comes from a reset flop,
  // so a fill is refused while we are in reset whatever the walker's reset does.
  logic                     fill_open_q;
  logic                     fill_accept;
  logic                     fill_any_free;
  logic [RANGE_ENTRIES-1:0] fill_free_first;
  logic [  RANGE_IDX_W-1:0] plru_victim;
  logic [  RANGE_IDX_W-1:0] fill_victim;
  logic [RANGE_ENTRIES-1:0] fill_place;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_open_q <= 1'b0;
    end else begin
      fill_open_q <= 1'b1;
    end
  end

  assign rtlb_rwalk_fill_ready = fill_open_q && !sd_rtlb_inv_valid && !sd_apply_q;
  assign fill_accept = rwalk_rtlb_fill_valid && rtlb_rwalk_fill_ready;
  assign fill_any_free = !(&valid_q);
  assign fill_free_first = lowest_one(~valid_q);
  assign fill_victim = fill_any_free ? encode(fill_free_first) : plru_victim;

  always_comb begin
    for (int i = 0; i < RANGE_ENTRIES; i++) begin
      fill_place[i] = fill_any_free ? fill_free_first[i] : (plru_victim == RANGE_IDX_W'(i));
    end
  end

  assign fill_set = fill_place & {RANGE_ENTRIES{fill_accept}};

  // Replacement. A hit touches the tree in stage 2, from registered state, to keep
  // the tree off the stage-1 path. A fill in that same cycle picks its victim
  // before the touch.
  cpt_plru_tree #(
      .ENTRIES(RANGE_ENTRIES),
      .INDEX_W(RANGE_IDX_W)
  ) u_plru (
      .clk         (clk),
      .rst_n       (rst_n),
      .hit_valid   (lookup_hit_s2_q),
      .hit_index   (lookup_pick_s2_q.index),
      .fill_valid  (fill_accept),
      .fill_index  (fill_victim),
      .victim_index(plru_victim)
  );

  // Shootdown match, in the apply cycle
  logic [RANGE_ENTRIES-1:0] sd_hit;

  always_comb begin
    for (int i = 0; i < RANGE_ENTRIES; i++) begin
      logic stage_named;
      stage_named = sd_rtlb_inv_cmd.stage_vs ?
          (entry[i].stage == STAGE_VS) || (entry[i].stage == STAGE_VSG) :
          (entry[i].stage == STAGE_S);
      case (sd_rtlb_inv_cmd.op)
        OP_NONE: sd_hit[i] = 1'b0;
        OP_INV_RANGE, OP_INV_ASID: begin
          sd_hit[i] = stage_named &&
              (sd_rtlb_inv_cmd.asid_all ? entry_vm[i] : entry_own[i] && !entry[i].perm_s1.g) &&
              ((sd_rtlb_inv_cmd.op == OP_INV_ASID) || sd_span_hit[i]);
        end
        OP_INV_GPA: begin
          sd_hit[i] = entry_vm[i] && ((entry[i].stage == STAGE_VSG) ||
                                      ((entry[i].stage == STAGE_G) && sd_span_hit[i]));
        end
        OP_INV_VMID: sd_hit[i] = entry_vm[i] && (entry[i].stage != STAGE_S);
        // INV_ALL, and the two undefined opcodes, which flush everything to stay safe
        default: sd_hit[i] = 1'b1;
      endcase
      sd_hit[i] = sd_hit[i] && sd_apply_q && valid_q[i];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sd_apply_q <= 1'b0;
      rtlb_sd_inv_done <= 1'b0;
    end else begin
      sd_apply_q <= sd_rtlb_inv_valid;
      rtlb_sd_inv_done <= sd_apply_q;
    end
  end

  // Valid bits. A fill wins over an eviction of its own context index.
  logic [RANGE_ENTRIES-1:0] evict_hit;
  logic [RANGE_ENTRIES-1:0] valid_d;

  always_comb begin
    for (int i = 0; i < RANGE_ENTRIES; i++) begin
      evict_hit[i] = ctx_evict_valid && (entry[i].ctx == ctx_evict_idx);
    end
  end

  assign valid_d = fill_set | (valid_q & ~evict_hit & ~sd_hit);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= valid_d;
    end
  end

endmodule
