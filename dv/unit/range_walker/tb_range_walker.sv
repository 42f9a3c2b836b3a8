// Unit testbench of cpt_range_walker with cpt_axi_read

module tb_range_walker;
  import cpt_pkg::*;
  import tb_range_walker_pkg::*;

  localparam int CLOCK_PERIOD = 10;
  localparam longint unsigned WATCHDOG_CYCLES = 3_000_000;
  localparam int CASE_CYCLES = 20_000;
  localparam longint unsigned SLOT_PAGES = 64'h800_0000;  // 2^27, 2048 GPA slots
  localparam int GPA_SLOTS = 2048;
  localparam longint unsigned WINDOW_PAGES = 64'h1000;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic link_rst_n = 1'b1;

  // Context levels as set by the tests, and the snapshot the unit reads
  context_t lookup_snapshot;
  snapshot_t unit_snapshot;

  assign unit_snapshot = context_snapshot(lookup_snapshot);
  logic [1:0] ctx_cur_valid;
  logic [1:0][CTX_W-1:0] ctx_cur_idx;
  logic walker_rwalk_trigger_valid;
  fill_t walker_rwalk_trigger;
  logic sd_walker_bump;
  logic rwalk_axi_req_valid;
  logic axi_rwalk_req_ready;
  logic [PA_W-1:0] rwalk_axi_req_addr;
  logic axi_rwalk_beat_valid;
  logic [AXI_DATA_W-1:0] axi_rwalk_beat_data;
  logic axi_rwalk_beat_last;
  logic axi_rwalk_beat_err;
  logic rwalk_rtlb_fill_valid;
  logic rtlb_rwalk_fill_ready;
  range_entry_t rwalk_rtlb_fill;
  logic rwalk_lookup_idle;
  logic [2:0] rwalk_regs_error;

  logic walker_axi_req_valid;
  logic axi_walker_req_ready;
  logic [WALK_W-1:0] walker_axi_req_walk;
  logic [PA_W-1:0] walker_axi_req_addr;
  logic axi_walker_resp_valid;
  logic [WALK_W-1:0] axi_walker_resp_walk;
  logic [AXI_DATA_W-1:0] axi_walker_resp_data;
  logic axi_walker_resp_err;
  logic [NUM_WALKS-1:0] walker_axi_active;
  logic axi_arvalid;
  logic axi_arready;
  logic [AXI_ID_W-1:0] axi_arid;
  logic [AXI_ADDR_W-1:0] axi_araddr;
  logic [AXI_LEN_W-1:0] axi_arlen;
  logic [2:0] axi_arsize;
  logic [1:0] axi_arburst;
  logic [2:0] axi_arprot;
  logic [3:0] axi_arcache;
  logic axi_rvalid;
  logic axi_rready;
  logic [AXI_ID_W-1:0] axi_rid;
  logic [AXI_DATA_W-1:0] axi_rdata;
  logic [1:0] axi_rresp;
  logic axi_rlast;

  always #(CLOCK_PERIOD / 2) clk = !clk;

  cpt_range_walker u_range_walker (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .lookup_snapshot           (unit_snapshot),
      .ctx_cur_valid             (ctx_cur_valid),
      .ctx_cur_idx               (ctx_cur_idx),
      .walker_rwalk_trigger_valid(walker_rwalk_trigger_valid),
      .walker_rwalk_trigger      (walker_rwalk_trigger),
      .sd_walker_bump            (sd_walker_bump),
      .rwalk_axi_req_valid       (rwalk_axi_req_valid),
      .axi_rwalk_req_ready       (axi_rwalk_req_ready),
      .rwalk_axi_req_addr        (rwalk_axi_req_addr),
      .axi_rwalk_beat_valid      (axi_rwalk_beat_valid),
      .axi_rwalk_beat_data       (axi_rwalk_beat_data),
      .axi_rwalk_beat_last       (axi_rwalk_beat_last),
      .axi_rwalk_beat_err        (axi_rwalk_beat_err),
      .rwalk_rtlb_fill_valid     (rwalk_rtlb_fill_valid),
      .rtlb_rwalk_fill_ready     (rtlb_rwalk_fill_ready),
      .rwalk_rtlb_fill           (rwalk_rtlb_fill),
      .rwalk_lookup_idle         (rwalk_lookup_idle),
      .rwalk_regs_error          (rwalk_regs_error)
  );

  cpt_axi_read u_axi_read (
      .clk                  (clk),
      .rst_n                (rst_n),
      .link_rst_n           (link_rst_n),
      .walker_axi_req_valid (walker_axi_req_valid),
      .axi_walker_req_ready (axi_walker_req_ready),
      .walker_axi_req_walk  (walker_axi_req_walk),
      .walker_axi_req_addr  (walker_axi_req_addr),
      .axi_walker_resp_valid(axi_walker_resp_valid),
      .axi_walker_resp_walk (axi_walker_resp_walk),
      .axi_walker_resp_data (axi_walker_resp_data),
      .axi_walker_resp_err  (axi_walker_resp_err),
      .walker_axi_active    (walker_axi_active),
      .rwalk_axi_req_valid  (rwalk_axi_req_valid),
      .axi_rwalk_req_ready  (axi_rwalk_req_ready),
      .rwalk_axi_req_addr   (rwalk_axi_req_addr),
      .axi_rwalk_beat_valid (axi_rwalk_beat_valid),
      .axi_rwalk_beat_data  (axi_rwalk_beat_data),
      .axi_rwalk_beat_last  (axi_rwalk_beat_last),
      .axi_rwalk_beat_err   (axi_rwalk_beat_err),
      .axi_arvalid          (axi_arvalid),
      .axi_arready          (axi_arready),
      .axi_arid             (axi_arid),
      .axi_araddr           (axi_araddr),
      .axi_arlen            (axi_arlen),
      .axi_arsize           (axi_arsize),
      .axi_arburst          (axi_arburst),
      .axi_arprot           (axi_arprot),
      .axi_arcache          (axi_arcache),
      .axi_rvalid           (axi_rvalid),
      .axi_rready           (axi_rready),
      .axi_rid              (axi_rid),
      .axi_rdata            (axi_rdata),
      .axi_rresp            (axi_rresp),
      .axi_rlast            (axi_rlast)
  );

  tb_range_memory u_memory (
      .clk        (clk),
      .link_rst_n (link_rst_n),
      .axi_arvalid(axi_arvalid),
      .axi_arready(axi_arready),
      .axi_arid   (axi_arid),
      .axi_araddr (axi_araddr),
      .axi_arlen  (axi_arlen),
      .axi_rvalid (axi_rvalid),
      .axi_rready (axi_rready),
      .axi_rid    (axi_rid),
      .axi_rdata  (axi_rdata),
      .axi_rresp  (axi_rresp),
      .axi_rlast  (axi_rlast)
  );

  // No page walks here; their activity only gates the range walker's ID
  assign walker_axi_req_valid = 1'b0;
  assign walker_axi_req_walk  = '0;
  assign walker_axi_req_addr  = '0;

  longint unsigned cycle = 0;
  int unsigned errors = 0;
  int unsigned checks = 0;

  // Monitors
  range_entry_t fills[$];
  int unsigned error_pulses[3];
  int unsigned beats_seen = 0;

  always @(posedge clk) begin
    cycle++;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: %0d cycles", cycle);
    if (rst_n) begin
      if (rwalk_rtlb_fill_valid && rtlb_rwalk_fill_ready) fills.push_back(rwalk_rtlb_fill);
      for (int i = 0; i < 3; i++) if (rwalk_regs_error[i]) error_pulses[i]++;
      if (axi_rwalk_beat_valid) beats_seen++;
    end
  end

  // Stimulus knobs
  int unsigned fill_ready_percent = 70;
  int unsigned all_walks_percent = 10;
  int unsigned ctx_invalid_percent = 10;
  // Node windows whose G range does not let the guest read its nodes
  int unsigned window_deny_percent = 0;

  always @(negedge clk) begin
    rtlb_rwalk_fill_ready <= chance(fill_ready_percent);
    walker_axi_active <= chance(all_walks_percent) ? 4'hF : 4'(rand64());
  end

  function automatic void fail(input string what);
    errors++;
    $error("%s", what);
  endfunction

  function automatic void check(input bit ok, input string what);
    checks++;
    if (!ok) fail(what);
  endfunction

  // Coverage of the cases the list asks for; a hole fails the test
  int unsigned cover_fill[4];
  int unsigned cover_outcome[6];
  int unsigned cover_not_started = 0;
  int unsigned cover_top_limit = 0;
  int unsigned cover_depth[int];
  int unsigned cover_uncovered = 0;
  int unsigned cover_g_fresh = 0;
  int unsigned cover_busy_drop = 0;
  int unsigned cover_bump = 0;
  int unsigned cover_withdraw = 0;
  int unsigned cover_reset = 0;
  int unsigned cover_error_beat[3];
  int unsigned cover_malformed_kind[string];

  // Current tables
  bit [50:0] root_s;
  bit [50:0] root_vs;
  bit [50:0] root_g;
  desc_t s_descs[$];
  desc_t vs_descs[$];
  desc_t g_descs[$];

  task automatic set_snapshot();
    lookup_snapshot = context_t'({rand64(), rand64(), rand64(), rand64(), rand64(), rand64()});
    lookup_snapshot.range_root_s = root_s;
    lookup_snapshot.range_root_vs = root_vs;
    lookup_snapshot.range_root_g = root_g;
  endtask

  // Tables in host memory
  function automatic bit [50:0] host_table(output desc_t descs[$], input int depth,
                                           input longint unsigned high);
    longint unsigned root;
    guest_nodes = 0;
    make_descs(descs, descs_for_depth(depth), 0, high);
    root = build_tree(descs, depth);
    return {1'b1, 50'(root >> 6)};
  endfunction

  // VS table in guest memory over a G table. Each VS descriptor has its own
  // GPA slot, where a G descriptor (or none) overlaps its image on a chosen
  // side. Three more slots hold the node windows and one is a hole.
  function automatic void guest_tables(input int vs_depth, input int g_depth_request,
                                       input int unsigned hole, input bit top, input bit bottom);
    int slots[$];
    desc_t by_slot[int];
    int n1;
    longint unsigned root;
    int g_depth;
    for (int i = 0; i < GPA_SLOTS; i++) slots.push_back(i);
    for (int i = GPA_SLOTS - 1; i > 0; i--) begin
      int j = rand_below(i + 1);
      int keep = slots[i];
      slots[i] = slots[j];
      slots[j] = keep;
    end
    n1 = descs_for_depth(vs_depth);
    if (n1 > GPA_SLOTS - 4) n1 = GPA_SLOTS - 4;
    make_descs(vs_descs, n1, 0, VPN_LIMIT);
    if (bottom) vs_descs[0].base = 0;
    if (top) begin
      vs_descs[n1-1].base  = 38'(VPN_LIMIT - rand_range(1, 64'h10_0000));
      vs_descs[n1-1].limit = 38'(VPN_LIMIT - 1);
    end
    for (int i = 0; i < n1; i++) begin
      longint unsigned slot_base = longint'(slots[i]) * SLOT_PAGES;
      longint unsigned image_low = slot_base + 64'h100_0000 + rand_range(0, 64'h10_0000);
      longint unsigned length;
      longint unsigned image_high;
      longint unsigned margin = 64'h40_0000;
      desc_t g;
      int kind;
      if (vs_descs[i].limit - vs_descs[i].base >= 64'h400_0000)
        vs_descs[i].limit = vs_descs[i].base + 64'h3ff_ffff;
      length = longint'(vs_descs[i].limit - vs_descs[i].base) + 1;
      image_high = image_low + length - 1;
      vs_descs[i].offset = 44'((image_low - longint'(vs_descs[i].base)) & PPN_MASK);
      g = random_desc(0, 0);
      kind = (top && i == n1 - 1 || bottom && i == 0) ? 0 : rand_below(5);
      case (kind)
        0: begin
          g.base  = 38'(image_low - rand_range(1, margin));
          g.limit = 38'(image_high + rand_range(1, margin));
        end
        1: begin
          g.base  = 38'(image_low + rand_range(0, (length - 1) / 2));
          g.limit = 38'(image_high - rand_range(0, (length - 1) / 2));
        end
        2: begin
          g.base  = 38'(image_low - rand_range(1, margin));
          g.limit = 38'(image_low + rand_range(0, length - 1));
        end
        3: begin
          g.base  = 38'(image_low + rand_range(0, length - 1));
          g.limit = 38'(image_high + rand_range(1, margin));
        end
        default: g.base = 0;
      endcase
      if (g.base != 0) by_slot[slots[i]] = g;
    end
    node_windows.delete();
    for (int w = 0; w < 3; w++) begin
      window_t window;
      desc_t   g;
      window.gpa_page = longint'(slots[n1+w]) * SLOT_PAGES + rand_range(0, 64'h10_0000);
      window.hpa_page = 64'h20_0000 + longint'(w) * 64'h1_0000 + rand_range(0, 64'hff);
      window.used = 0;
      node_windows.push_back(window);
      g = random_desc(window.gpa_page, window.gpa_page + WINDOW_PAGES - 1);
      g.offset = 44'((window.hpa_page - window.gpa_page) & PPN_MASK);
      if (chance(window_deny_percent)) begin
        if (node_readable(g)) g.perm[rand_below(2) == 0 ? 0 : 3 + 2 * rand_below(2)] = 1'b0;
      end else begin
        g.perm = g.perm | 7'b010_1001;
      end
      by_slot[slots[n1+w]] = g;
    end
    hole_gpa_page = longint'(slots[n1+3]) * SLOT_PAGES + 64'h1000;
    g_descs.delete();
    foreach (by_slot[slot]) g_descs.push_back(by_slot[slot]);

    // G table in host memory, then the VS table through the windows
    guest_nodes = 0;
    g_depth = random_depth_for(g_descs.size());
    if (g_depth_request != 0 && depth_fits(g_descs.size(), g_depth_request)) begin
      g_depth = g_depth_request;
    end
    if (g_depth > DEPTH_MAX) g_depth = random_depth_for(g_descs.size());
    root = build_tree(g_descs, g_depth);
    root_g = {1'b1, 50'(root >> 6)};
    guest_nodes = 1;
    hole_percent = hole;
    root = build_tree(vs_descs, vs_depth);
    root_vs = {1'b1, 50'(root >> 6)};
    guest_nodes = 0;
  endfunction

  function automatic longint unsigned pick_page(input desc_t descs[$], input longint unsigned high);
    desc_t desc = descs[rand_below(descs.size())];
    longint unsigned page;
    int r = rand_below(100);
    if (r < 25) page = desc.base;
    else if (r < 50) page = desc.limit;
    else if (r < 75) page = rand_range(desc.base, desc.limit);
    else if (r < 85) page = desc.limit + 1;
    else if (r < 95) page = desc.base - 1;
    else page = rand_range(0, high - 1);
    if (page >= high) page = high - 1;
    return page;
  endfunction

  // Build the tables of one regime; stage 3 is VS+G
  function automatic void build_regime(input bit [1:0] stage, input int depth);
    mem_clear();
    place_reset();
    root_s  = '0;
    root_vs = '0;
    root_g  = '0;
    case (stage)
      2'd0: root_s = host_table(s_descs, depth, VPN_LIMIT);
      2'd1: root_vs = host_table(vs_descs, depth, VPN_LIMIT);
      2'd2: root_g = host_table(g_descs, depth, chance(70) ? VPN_LIMIT : PN_LIMIT);
      default: guest_tables(depth, 0, chance(20) ? 10 : 0, 1'b0, 1'b0);
    endcase
  endfunction

  function automatic longint unsigned regime_page(input bit [1:0] stage);
    case (stage)
      2'd0: return pick_page(s_descs, VPN_LIMIT);
      2'd1: return pick_page(vs_descs, VPN_LIMIT);
      2'd2: return pick_page(g_descs, PN_LIMIT);
      default: return pick_page(vs_descs, VPN_LIMIT);
    endcase
  endfunction

  function automatic string outcome_name(input outcome_e outcome);
    case (outcome)
      OUT_FOUND: return "found";
      OUT_NONE: return "none";
      OUT_MALFORMED: return "malformed";
      OUT_AXI: return "AXI error";
      OUT_DEEP: return "too deep";
      default: return "?";
    endcase
  endfunction

  task automatic wait_idle(input string name);
    int waited = 0;
    do begin
      @(negedge clk);
      waited++;
    end while ((!rwalk_lookup_idle || link_pending != 0) && waited < CASE_CYCLES);
    if (waited >= CASE_CYCLES) $fatal(1, "%s: no end after %0d cycles", name, waited);
    // The error pulse comes with idle and is counted at the next edge
    repeat (2) @(negedge clk);
  endtask

  task automatic pulse_trigger(input bit [1:0] stage, input longint unsigned page);
    fill_t trigger;
    trigger = fill_t'({rand64(), rand64(), rand64()});
    trigger.stage = stage_e'(stage);
    trigger.page = 38'(page);
    walker_rwalk_trigger <= trigger;
    walker_rwalk_trigger_valid <= 1'b1;
    @(negedge clk);
    walker_rwalk_trigger_valid <= 1'b0;
    walker_rwalk_trigger <= fill_t'({rand64(), rand64(), rand64()});
  endtask

  function automatic void clear_monitors();
    fills.delete();
    burst_log.delete();
    for (int i = 0; i < 3; i++) error_pulses[i] = 0;
    beats_seen = 0;
  endfunction

  // Compare a finished search with the model
  function automatic void compare(input string name, input bit [1:0] stage, input expect_t expected,
                                  input longint unsigned reads[$]);
    int error_bit = -1;
    bit v = stage != 2'd0;
    case (expected.outcome)
      OUT_MALFORMED: error_bit = 0;
      OUT_AXI: error_bit = 1;
      OUT_DEEP: error_bit = 2;
      default: error_bit = -1;
    endcase
    check(burst_log.size() == reads.size(), $sformatf(
          "%s: %0d node reads, expected %0d", name, burst_log.size(), reads.size()));
    for (int i = 0; i < reads.size() && i < burst_log.size(); i++) begin
      check(burst_log[i] == reads[i], $sformatf(
            "%s: read %0d at %h, expected %h", name, i, burst_log[i], reads[i]));
    end
    for (int i = 0; i < 3; i++) begin
      check(error_pulses[i] == ((i == error_bit) ? 1 : 0), $sformatf(
            "%s: %0d pulses of error bit %0d, outcome %s",
            name,
            error_pulses[i],
            i,
            outcome_name(
                expected.outcome
            )
            ));
    end
    if (!expected.fill) begin
      check(fills.size() == 0, $sformatf(
            "%s: unexpected fill (outcome %s)", name, outcome_name(expected.outcome)));
      return;
    end
    check(fills.size() == 1, $sformatf("%s: %0d fills, expected one", name, fills.size()));
    if (fills.size() != 1) return;
    check(
        fills[0].valid && fills[0].stage == stage_e'(stage) && fills[0].ctx == ctx_cur_idx[v] &&
          fills[0].base == expected.base && fills[0].limit == expected.limit &&
          fills[0].offset == expected.offset && fills[0].perm_s1 == expected.perm_s1 &&
          fills[0].perm_g == expected.perm_g,
        $sformatf(
        "%s: fill %h..%h +%h perm %h/%h, expected %h..%h +%h perm %h/%h",
        name,
        fills[0].base,
        fills[0].limit,
        fills[0].offset,
        fills[0].perm_s1,
        fills[0].perm_g,
        expected.base,
        expected.limit,
        expected.offset,
        expected.perm_s1,
        expected.perm_g
        ));
  endfunction

  // One search from trigger to idle
  task automatic run_case(input string name, input bit [1:0] stage, input longint unsigned page,
                          output expect_t expected);
    longint unsigned reads[$];
    bit v = stage != 2'd0;
    set_snapshot();
    ctx_cur_valid <= chance(100 - ctx_invalid_percent) ? 2'b11 : 2'(rand64());
    ctx_cur_idx   <= 6'(rand64());
    @(negedge clk);
    model_counts = 1;
    expected = model_run(stage, page, root_s, root_vs, root_g, ctx_cur_valid[v]);
    model_counts = 0;
    reads = model_reads;
    clear_monitors();
    pulse_trigger(stage, page);
    check(rwalk_lookup_idle == !expected.started, $sformatf(
          "%s: idle %0d after the trigger", name, rwalk_lookup_idle));
    wait_idle(name);
    compare(name, stage, expected, reads);
    if (!expected.started) cover_not_started++;
    else cover_outcome[expected.outcome]++;
    if (expected.fill && fills.size() == 1) cover_fill[stage]++;
  endtask

  // Path of the last model search, as host node addresses
  function automatic void model_path(input bit [1:0] stage, input longint unsigned page,
                                     output longint unsigned path[$]);
    expect_t expected;
    expected = model_run(stage, page, root_s, root_vs, root_g, 1'b1);
    path = model_reads;
  endfunction

  function automatic bit [63:0] node_word(input longint unsigned node, input int index);
    return mem_read(node + 64'(8 * index));
  endfunction

  function automatic void set_word(input longint unsigned node, input int index,
                                   input bit [63:0] value);
    mem_write(node + 64'(8 * index), value);
  endfunction

  // Directed: every depth in every regime, and trees deeper than eight
  task automatic test_depths();
    expect_t expected;
    for (int stage = 0; stage < 4; stage++) begin
      for (int depth = 1; depth <= DEPTH_MAX + 2; depth++) begin
        int tries = 0;
        do begin
          build_regime(2'(stage), depth);
          if (stage == 2) begin
            mem_clear();
            place_reset();
            root_g = host_table(g_descs, depth, VPN_LIMIT);
          end
          run_case($sformatf("depth %0d stage %0d", depth, stage), 2'(stage), inside_page(2'(stage)
                   ), expected);
          tries++;
        end while (expected.outcome != (depth > DEPTH_MAX ? OUT_DEEP : OUT_FOUND) && tries < 20);
        check(expected.outcome == (depth > DEPTH_MAX ? OUT_DEEP : OUT_FOUND), $sformatf(
              "depth %0d stage %0d: no case reached the intended outcome, last %s",
              depth,
              stage,
              outcome_name(
                  expected.outcome
              )
              ));
        cover_depth[depth]++;
      end
    end
  endtask

  function automatic longint unsigned inside_page(input bit [1:0] stage);
    desc_t desc;
    case (stage)
      2'd0: desc = s_descs[rand_below(s_descs.size())];
      2'd2: desc = g_descs[rand_below(g_descs.size())];
      default: desc = vs_descs[rand_below(vs_descs.size())];
    endcase
    return rand_range(desc.base, desc.limit);
  endfunction

  // Directed: a range that ends at the top of the 48-bit space
  task automatic test_top_limit();
    expect_t expected;
    for (int stage = 0; stage < 4; stage++) begin
      longint unsigned page = VPN_LIMIT - 1;
      mem_clear();
      place_reset();
      root_s  = '0;
      root_vs = '0;
      root_g  = '0;
      case (stage)
        0: begin
          make_descs(s_descs, 5, 0, VPN_LIMIT);
          s_descs[4].limit = 38'(VPN_LIMIT - 1);
          root_s = {1'b1, 50'(build_tree(s_descs, 2) >> 6)};
        end
        1: begin
          make_descs(vs_descs, 5, 0, VPN_LIMIT);
          vs_descs[4].limit = 38'(VPN_LIMIT - 1);
          root_vs = {1'b1, 50'(build_tree(vs_descs, 2) >> 6)};
        end
        2: begin
          make_descs(g_descs, 5, 0, VPN_LIMIT);
          g_descs[4].limit = 38'(VPN_LIMIT - 1);
          root_g = {1'b1, 50'(build_tree(g_descs, 2) >> 6)};
        end
        default: begin
          guest_tables(2, 0, 0, 1'b1, 1'b0);
          page = VPN_LIMIT - 1 - rand_range(0, 3);
        end
      endcase
      run_case($sformatf("top limit stage %0d", stage), 2'(stage), page, expected);
      check(expected.outcome == OUT_FOUND && expected.limit == 36'hF_FFFF_FFFF, $sformatf(
            "top limit stage %0d: the model gives %s", stage, outcome_name(expected.outcome)));
      if (expected.fill && fills.size() == 1 && fills[0].limit == 36'hF_FFFF_FFFF)
        cover_top_limit++;
    end
  endtask

  // Directed: a G range that starts below GVA page 0 once moved to GVA space
  task automatic test_bottom_limit();
    expect_t expected;
    for (int i = 0; i < 4; i++) begin
      mem_clear();
      place_reset();
      root_s = '0;
      guest_tables(1 + rand_below(3), 0, 0, 1'b0, 1'b1);
      run_case("bottom limit VS+G", 2'd3, rand_range(0, vs_descs[0].limit), expected);
      check(expected.outcome == OUT_FOUND && expected.base == 0, $sformatf(
            "bottom limit: the model gives %s", outcome_name(expected.outcome)));
    end
  endtask

  // Directed: each malformed kind on a node of the path
  task automatic malformed_case(input string kind, input bit [1:0] stage);
    expect_t expected;
    longint unsigned path[$];
    longint unsigned page;
    for (int tries = 0; tries < 50; tries++) begin
      longint unsigned node;
      bit [63:0] header;
      bit leaf;
      int count;
      bit done = 0;
      build_regime(stage, 1 + rand_below(4));
      page = inside_page(stage);
      model_path(stage, page, path);
      node   = path[rand_below(path.size())];
      header = node_word(node, 0);
      leaf   = header[1];
      count  = int'(header[3:2]);
      case (kind)
        "valid": begin
          set_word(node, 0, header & ~64'd1);
          done = 1;
        end
        "count": begin
          if (leaf) set_word(node, 0, {header[63:4], chance(50) ? 2'd0 : 2'd3, header[1:0]});
          else set_word(node, 0, {header[63:4], 2'd0, header[1:0]});
          done = 1;
        end
        "unsorted": begin
          if (!leaf && count >= 2) begin
            int k = 1 + rand_below(count - 1);
            set_word(node, 1 + k, chance(50) ? node_word(node, k) : node_word(node, k) - 1);
            done = node_word(node, k) != 0 || node_word(node, 1 + k) == 0;
          end
        end
        "limit": begin
          if (leaf) begin
            int d = rand_below(count);
            if (node_word(node, 1 + 3 * d) != 0) begin
              set_word(node, 2 + 3 * d, node_word(node, 1 + 3 * d) - 1);
              done = 1;
            end
          end
        end
        "reserved": begin
          int index;
          int bit_index;
          if (leaf) begin
            index = 1 + rand_below(3 * count);
            if ((index - 1) % 3 == 2) bit_index = chance(50) ? 63 : 44 + rand_below(12);
            else bit_index = 38 + rand_below(26);
          end else begin
            if (chance(50)) begin
              index = 1 + rand_below(count);
              bit_index = 38 + rand_below(26);
            end else begin
              index = 4 + rand_below(count + 1);
              bit_index = chance(50) ? rand_below(6) : 56 + rand_below(8);
            end
          end
          if (chance(20)) begin
            index = 0;
            bit_index = 4 + rand_below(60);
          end
          set_word(node, index, node_word(node, index) ^ (64'd1 << bit_index));
          done = 1;
        end
        default: fail($sformatf("unknown malformed kind %s", kind));
      endcase
      if (done) begin
        run_case($sformatf("malformed %s stage %0d", kind, stage), stage, page, expected);
        if (expected.outcome == OUT_MALFORMED) begin
          cover_malformed_kind[kind]++;
          return;
        end
      end
    end
    fail($sformatf("malformed %s stage %0d: no case reached a malformed node", kind, stage));
  endtask

  // Directed: an AXI error in the first, a middle and the last beat
  task automatic axi_error_case(input int beat, input bit [1:0] stage);
    expect_t expected;
    longint unsigned path[$];
    longint unsigned page;
    longint unsigned node;
    build_regime(stage, 1 + rand_below(5));
    page = inside_page(stage);
    model_path(stage, page, path);
    node = path[rand_below(path.size())];
    error_word[(node>>3)+64'(beat)] = 1'b1;
    // Also break the node elsewhere, which the error must outrank
    if (chance(30)) set_word(node, 0, 64'd0);
    u_memory.decerr = chance(50);
    run_case($sformatf("AXI error beat %0d stage %0d", beat, stage), stage, page, expected);
    check(expected.outcome == OUT_AXI, $sformatf(
          "AXI error beat %0d: the model gives %s", beat, outcome_name(expected.outcome)));
    cover_error_beat[beat==0?0 : beat==7?2 : 1]++;
  endtask

  // Directed: a trigger while busy is dropped
  task automatic test_busy_trigger();
    expect_t expected;
    longint unsigned reads[$];
    bit [1:0] stage = 2'(rand_below(4));
    build_regime(stage, 3 + rand_below(3));
    set_snapshot();
    ctx_cur_valid <= 2'b11;
    ctx_cur_idx   <= 6'(rand64());
    @(negedge clk);
    begin
      longint unsigned page = inside_page(stage);
      expected = model_run(stage, page, root_s, root_vs, root_g, 1'b1);
      reads = model_reads;
      clear_monitors();
      pulse_trigger(stage, page);
      repeat (2 + rand_below(20)) @(negedge clk);
      check(!rwalk_lookup_idle, "busy trigger: the search ended too early for the test");
      pulse_trigger(2'(rand_below(4)), inside_page(stage) ^ 64'h5a5a);
      wait_idle("busy trigger");
      compare("busy trigger", stage, expected, reads);
      cover_busy_drop++;
    end
  endtask

  // Directed: a bump during a search, and one while the fill waits
  task automatic test_bump(input bit during_fill);
    bit [1:0] stage = 2'(rand_below(4));
    longint unsigned page;
    expect_t expected;
    int waited = 0;
    for (int tries = 0; tries < 20; tries++) begin
      build_regime(stage, 2 + rand_below(4));
      page = inside_page(stage);
      expected = model_run(stage, page, root_s, root_vs, root_g, 1'b1);
      if (expected.fill) break;
    end
    set_snapshot();
    ctx_cur_valid <= 2'b11;
    @(negedge clk);
    clear_monitors();
    if (during_fill) fill_ready_percent = 0;
    pulse_trigger(stage, page);
    if (during_fill) begin
      while (!rwalk_rtlb_fill_valid && waited < CASE_CYCLES) begin
        @(negedge clk);
        waited++;
      end
      repeat (rand_below(3)) @(negedge clk);
      check(rwalk_rtlb_fill_valid, "bump during fill: no fill presented");
    end else begin
      while (beats_seen == 0 && waited < CASE_CYCLES) begin
        @(negedge clk);
        waited++;
      end
      repeat (rand_below(4)) @(negedge clk);
    end
    sd_walker_bump <= 1'b1;
    @(negedge clk);
    sd_walker_bump <= 1'b0;
    check(!rwalk_rtlb_fill_valid, "bump: fill still valid after the bump");
    fill_ready_percent = 70;
    wait_idle("bump");
    check(fills.size() == 0, "bump: a stale search filled");
    for (int i = 0; i < 3; i++)
      check(error_pulses[i] == 0, "bump: a stale search reported an error");
    check(beats_seen == 8 * burst_log.size(), $sformatf(
          "bump: %0d beats for %0d bursts", beats_seen, burst_log.size()));
    if (during_fill) cover_withdraw++;
    else cover_bump++;
  endtask

  // Directed: VS node addresses that no G range covers
  task automatic test_uncovered();
    expect_t expected;
    longint unsigned path[$];
    longint unsigned page;
    // Root in the hole
    build_regime(2'd3, 1 + rand_below(3));
    root_vs = {1'b1, 50'((hole_gpa_page << 12) >> 6)};
    run_case("uncovered root", 2'd3, inside_page(2'd3), expected);
    check(expected.outcome == OUT_NONE && expected.started, "uncovered root: the model disagrees");
    cover_uncovered++;

    // Children above the G key space, so no G search is made for them
    for (int tries = 0; tries < 20; tries++) begin
      build_regime(2'd3, 2 + rand_below(3));
      page = inside_page(2'd3);
      model_path(2'd3, page, path);
      // VS nodes sit in the window memory above the host pool
      foreach (path[i]) begin
        bit [63:0] header = node_word(path[i], 0);
        if (!header[1] && header[0] && path[i] >= (64'h20_0000 << 12)) begin
          for (int c = 4; c < 8; c++) set_word(path[i], c, node_word(path[i], c) | (64'h3f << 50));
          break;
        end
      end
      run_case("child above GPA space", 2'd3, page, expected);
      if (expected.outcome == OUT_NONE && expected.started) begin
        cover_uncovered++;
        break;
      end
    end

    // Nodes placed in the hole at random
    for (int i = 0; i < 20; i++) begin
      mem_clear();
      place_reset();
      root_s = '0;
      guest_tables(2 + rand_below(3), 0, 30, 1'b0, 1'b0);
      run_case("nodes in the hole", 2'd3, pick_page(vs_descs, VPN_LIMIT), expected);
    end
  endtask

  // Directed: node windows whose G range denies the node read. The search
  // stops after the G search that found the range, before the node is read.
  task automatic test_g_denied();
    expect_t expected;
    longint unsigned reads[$];
    window_deny_percent = 100;
    for (int i = 0; i < 8; i++) begin
      mem_clear();
      place_reset();
      root_s = '0;
      guest_tables(1 + rand_below(4), 0, 0, 1'b0, 1'b0);
      run_case("G range denies the node read", 2'd3, pick_page(vs_descs, VPN_LIMIT), expected);
      check(expected.started && expected.outcome == OUT_NONE && fills.size() == 0,
            "G range denies the node read: a fill or another outcome");
      foreach (burst_log[r]) begin
        check(burst_log[r] < (64'h20_0000 << 12), $sformatf(
              "G range denies the node read: guest node read at %h", burst_log[r]));
      end
    end
    window_deny_percent = 0;
  endtask

  // Directed: a VS+G search that finds no descriptor keeps the G range of
  // its root node. The G table then changes (its root turns malformed), and
  // a second search for the same page must search the G table again rather
  // than read the root through the range the first one kept.
  task automatic test_g_range_not_kept();
    expect_t expected;
    longint unsigned page;
    longint unsigned g_node;
    bit covered;
    build_regime(2'd3, 1);
    do begin
      page = rand_range(0, VPN_LIMIT - 1);
      covered = 0;
      foreach (vs_descs[d]) begin
        if (longint'(vs_descs[d].base) <= page && page <= longint'(vs_descs[d].limit)) covered = 1;
      end
    end while (covered);
    run_case("first of two searches", 2'd3, page, expected);
    check(expected.outcome == OUT_NONE && burst_log.size() >= 2,
          "first of two searches: the root was not read through a G range");
    g_node = longint'(root_g[49:0]) << 6;
    set_word(g_node, 0, node_word(g_node, 0) & ~64'd1);
    run_case("second of two searches", 2'd3, page, expected);
    check(expected.outcome == OUT_MALFORMED, "second of two searches: the model kept the range");
    cover_g_fresh++;
  endtask

  // Directed: disabled roots
  task automatic test_disabled();
    expect_t expected;
    for (int stage = 0; stage < 4; stage++) begin
      build_regime(2'(stage), 2);
      case (stage)
        0: root_s[50] = 1'b0;
        1: root_vs[50] = 1'b0;
        2: root_g[50] = 1'b0;
        default:
        if (chance(50)) root_g[50] = 1'b0;
        else root_vs[50] = 1'b0;
      endcase
      run_case($sformatf("disabled root stage %0d", stage), 2'(stage), inside_page(2'(stage)),
               expected);
      check(!expected.started, "disabled root: the model started");
    end
  endtask

  // Directed: core reset in mid-burst, then a trigger in the first cycle
  task automatic test_reset();
    expect_t expected;
    longint unsigned reads[$];
    bit [1:0] stage = 2'(rand_below(4));
    longint unsigned page;
    int waited = 0;
    build_regime(stage, 4 + rand_below(4));
    page = inside_page(stage);
    set_snapshot();
    ctx_cur_valid <= 2'b11;
    @(negedge clk);
    clear_monitors();
    pulse_trigger(stage, page);
    while (beats_seen < 1 + rand_below(
        6
    ) && waited < CASE_CYCLES) begin
      @(negedge clk);
      waited++;
    end
    check(link_pending != 0, "reset: no burst in flight");
    rst_n <= 1'b0;
    repeat (2 + rand_below(3)) @(negedge clk);
    check(rwalk_lookup_idle && !rwalk_axi_req_valid && !rwalk_rtlb_fill_valid,
          "reset: outputs not quiet in reset");
    rst_n <= 1'b1;
    expected = model_run(stage, page, root_s, root_vs, root_g, 1'b1);
    reads = model_reads;
    clear_monitors();
    pulse_trigger(stage, page);
    wait_idle("after reset");
    compare("after reset", stage, expected, reads);
    cover_reset++;
  endtask

  initial begin
    static int unsigned seed = 1;
    static int unsigned cases = 400;
    expect_t expected;
    static string kinds[5] = '{"valid", "count", "unsorted", "limit", "reserved"};
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("cases=%d", cases));
    rng_seed(seed);
    $display("tb_range_walker: seed %0d, %0d random cases", seed, cases);

    walker_rwalk_trigger_valid = 1'b0;
    walker_rwalk_trigger = '0;
    sd_walker_bump = 1'b0;
    ctx_cur_valid = 2'b11;
    ctx_cur_idx = '0;
    rtlb_rwalk_fill_ready = 1'b0;
    walker_axi_active = '0;
    root_s = '0;
    root_vs = '0;
    root_g = '0;
    set_snapshot();

    // Both resets see an edge
    #1;
    rst_n = 1'b0;
    link_rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    link_rst_n = 1'b1;
    repeat (2) @(negedge clk);

    test_depths();
    ctx_invalid_percent = 0;
    access_percent = 100;
    test_top_limit();
    test_bottom_limit();
    access_percent = 85;
    ctx_invalid_percent = 10;
    for (int stage = 0; stage < 4; stage++) begin
      foreach (kinds[k]) malformed_case(kinds[k], 2'(stage));
    end
    for (int i = 0; i < 12; i++)
    axi_error_case(i % 3 == 0 ? 0 : i % 3 == 1 ? 3 + rand_below(2) : 7, 2'(i / 3));
    u_memory.decerr = 0;
    for (int i = 0; i < 4; i++) test_busy_trigger();
    for (int i = 0; i < 6; i++) test_bump(i % 2 == 1);
    test_uncovered();
    test_g_denied();
    for (int i = 0; i < 4; i++) test_g_range_not_kept();
    test_disabled();
    window_deny_percent = 10;
    for (int i = 0; i < 4; i++) test_reset();

    // Random regimes, depths, pages and faults
    for (int i = 0; i < cases; i++) begin
      automatic bit [1:0] stage = 2'(rand_below(4));
      automatic longint unsigned page;
      build_regime(stage, 1 + rand_below(6));
      page = regime_page(stage);
      if (chance(8) && built_nodes.size() != 0) begin
        automatic longint unsigned node = built_nodes[rand_below(built_nodes.size())] & ~64'h3f;
        error_word[(node>>3)+64'(rand_below(8))] = 1'b1;
      end
      if (chance(8) && built_nodes.size() != 0) begin
        automatic longint unsigned node = built_nodes[rand_below(built_nodes.size())] & ~64'h3f;
        automatic int index = rand_below(8);
        set_word(node, index, node_word(node, index) ^ (64'd1 << rand_below(64)));
      end
      u_memory.decerr = chance(50);
      run_case($sformatf("random %0d", i), stage, page, expected);
    end

    $display("tb_range_walker: %0d checks, %0d errors, fills S %0d VS %0d G %0d VS+G %0d", checks,
             errors, cover_fill[0], cover_fill[1], cover_fill[2], cover_fill[3]);
    $display("tb_range_walker: outcomes found %0d none %0d malformed %0d AXI %0d deep %0d",
             cover_outcome[OUT_FOUND], cover_outcome[OUT_NONE], cover_outcome[OUT_MALFORMED],
             cover_outcome[OUT_AXI], cover_outcome[OUT_DEEP]);
    $display("tb_range_walker: intersection base VS %0d G %0d, limit VS %0d G %0d, G reuse %0d",
             cover_base_vs, cover_base_g, cover_limit_vs, cover_limit_g, cover_g_reuse);
    $display("tb_range_walker: G searches %0d, wrapped offsets %0d, G ranges above 2^36 %0d",
             cover_g_search, cover_wrap, cover_g_high);
    $display("tb_range_walker: node reads denied by the G range %0d, no-access ranges %0d",
             cover_g_denied, cover_no_access);

    // Coverage of the listed cases
    for (int stage = 0; stage < 4; stage++) begin
      check(cover_fill[stage] != 0, $sformatf("coverage: no fill in stage %0d", stage));
    end
    check(cover_outcome[OUT_NONE] != 0, "coverage: no search without a descriptor");
    check(
        cover_outcome[OUT_MALFORMED] != 0 && cover_outcome[OUT_AXI] != 0 &&
          cover_outcome[OUT_DEEP] != 0,
        "coverage: an error kind never seen");
    check(cover_not_started != 0, "coverage: no disabled root");
    check(cover_top_limit >= 4, $sformatf("coverage: %0d fills at the top limit", cover_top_limit));
    for (int depth = 1; depth <= DEPTH_MAX + 2; depth++) begin
      check(cover_depth.exists(depth), $sformatf("coverage: depth %0d", depth));
    end
    foreach (kinds[k]) begin
      check(cover_malformed_kind.exists(kinds[k]) && cover_malformed_kind[kinds[k]] == 4, $sformatf(
            "coverage: malformed %s", kinds[k]));
    end
    for (int i = 0; i < 3; i++) check(cover_error_beat[i] != 0, "coverage: error beat position");
    check(cover_uncovered == 2, "coverage: uncovered VS node");
    check(cover_g_denied >= 8, $sformatf("coverage: %0d node reads denied by G", cover_g_denied));
    check(cover_g_fresh == 4, "coverage: repeated VS+G search");
    check(cover_no_access >= 10, "coverage: ranges whose every access faults");
    check(cover_busy_drop != 0 && cover_bump != 0 && cover_withdraw != 0 && cover_reset != 0,
          "coverage: busy trigger, bump, withdrawn fill or reset");
    check(cover_base_vs != 0 && cover_base_g != 0 && cover_limit_vs != 0 && cover_limit_g != 0,
          $sformatf(
          "coverage: intersection sides %0d %0d %0d %0d",
          cover_base_vs,
          cover_base_g,
          cover_limit_vs,
          cover_limit_g
          ));
    check(cover_g_reuse != 0 && cover_g_search != 0, "coverage: G range reuse");
    check(cover_wrap != 0, "coverage: GPA below GVA");
    check(cover_low_negative != 0, "coverage: G range below GVA page 0");
    check(cover_g_high != 0, "coverage: G descriptor above 2^36");
    check(u_memory.protocol_errors == 0, "memory saw protocol errors");

    if (errors != 0) $fatal(1, "TEST FAILED: %0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
