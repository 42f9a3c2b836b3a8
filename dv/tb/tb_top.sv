// Copertino-TLB top-level testbench

module tb_top;

  import cpt_pkg::*;
  import tb_pkg::*;

  // Walk and queueing allowances for the response bound
  localparam int WALK_READS = 4;
  localparam int STEP_CYCLES = 16;
  localparam int PIPE_CYCLES = 8;

  // Memory map of the generated tables
  localparam longint unsigned TABLE_BASE = 64'h0000_0080_0000_0000;
  localparam longint unsigned TABLE_LIMIT = 64'h0000_0080_1000_0000;

  // Clock, resets, cycle count
  logic            clk = 1'b0;
  logic            rst_n;
  logic            axi_rst_n;
  longint unsigned cycle;
  longint unsigned max_cycles;

  always #5 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // Context, and its value in the previous cycle
  context_t        ctx;
  context_t        context_prev;

  always @(posedge clk) context_prev <= ctx;

  // DUT
  logic                  itlb_req_valid;
  logic                  itlb_req_ready;
  l1_req_t               itlb_req;
  logic                  itlb_resp_valid;
  logic                  itlb_resp_ready;
  l1_resp_t              itlb_resp;
  logic                  dtlb_req_valid;
  logic                  dtlb_req_ready;
  l1_req_t               dtlb_req;
  logic                  dtlb_resp_valid;
  logic                  dtlb_resp_ready;
  l1_resp_t              dtlb_resp;
  logic                  fence_ready;
  logic                  fence_done;
  logic                  l1_inv_valid;
  cmd_t                  l1_inv;
  logic                  axi_arvalid;
  logic                  axi_arready;
  logic [AXI_ID_W-1:0]   axi_arid;
  logic [AXI_ADDR_W-1:0] axi_araddr;
  logic [AXI_LEN_W-1:0]  axi_arlen;
  logic [2:0]            axi_arsize;
  logic [1:0]            axi_arburst;
  logic [2:0]            axi_arprot;
  logic [3:0]            axi_arcache;
  logic                  axi_rvalid;
  logic                  axi_rready;
  logic [AXI_ID_W-1:0]   axi_rid;
  logic [AXI_DATA_W-1:0] axi_rdata;
  logic [1:0]            axi_rresp;
  logic                  axi_rlast;
  logic [APB_DATA_W-1:0] prdata;
  logic                  pready;
  logic                  pslverr;
  logic                  ring_in_ready;
  logic                  ring_out_valid;
  logic [FLIT_W-1:0]     ring_out_flit;
  logic                  ring_out_start;
  logic                  irq;

  cpt_top u_dut (
    .clk            (clk),
    .rst_n          (rst_n),
    .axi_rst_n      (axi_rst_n),
    .itlb_req_valid (itlb_req_valid),
    .itlb_req_ready (itlb_req_ready),
    .itlb_req       (itlb_req),
    .itlb_resp_valid(itlb_resp_valid),
    .itlb_resp_ready(itlb_resp_ready),
    .itlb_resp      (itlb_resp),
    .dtlb_req_valid (dtlb_req_valid),
    .dtlb_req_ready (dtlb_req_ready),
    .dtlb_req       (dtlb_req),
    .dtlb_resp_valid(dtlb_resp_valid),
    .dtlb_resp_ready(dtlb_resp_ready),
    .dtlb_resp      (dtlb_resp),
    .ctx            (ctx),
    .node_id        (4'd0),
    .fence_valid    (1'b0),
    .fence_ready    (fence_ready),
    .fence_req      ('0),
    .fence_done     (fence_done),
    .l1_inv_valid   (l1_inv_valid),
    .l1_inv         (l1_inv),
    .itlb_inv_ack   (1'b0),
    .dtlb_inv_ack   (1'b0),
    .axi_arvalid    (axi_arvalid),
    .axi_arready    (axi_arready),
    .axi_arid       (axi_arid),
    .axi_araddr     (axi_araddr),
    .axi_arlen      (axi_arlen),
    .axi_arsize     (axi_arsize),
    .axi_arburst    (axi_arburst),
    .axi_arprot     (axi_arprot),
    .axi_arcache    (axi_arcache),
    .axi_rvalid     (axi_rvalid),
    .axi_rready     (axi_rready),
    .axi_rid        (axi_rid),
    .axi_rdata      (axi_rdata),
    .axi_rresp      (axi_rresp),
    .axi_rlast      (axi_rlast),
    .psel           (1'b0),
    .penable        (1'b0),
    .pwrite         (1'b0),
    .paddr          ('0),
    .pwdata         ('0),
    .pstrb          ('0),
    .pprot          ('0),
    .prdata         (prdata),
    .pready         (pready),
    .pslverr        (pslverr),
    .ring_in_valid  (1'b0),
    .ring_in_ready  (ring_in_ready),
    .ring_in_flit   ('0),
    .ring_in_start  (1'b0),
    .ring_out_valid (ring_out_valid),
    .ring_out_ready (1'b1),
    .ring_out_flit  (ring_out_flit),
    .ring_out_start (ring_out_start),
    .irq            (irq)
  );

  // L1 ports and memory
  tb_l1_port #(.NAME("itlb")) u_itlb (
    .clk         (clk),
    .rst_n       (rst_n),
    .cycle       (cycle),
    .context_prev(context_prev),
    .req_valid   (itlb_req_valid),
    .req_ready   (itlb_req_ready),
    .req         (itlb_req),
    .resp_valid  (itlb_resp_valid),
    .resp_ready  (itlb_resp_ready),
    .resp        (itlb_resp)
  );

  tb_l1_port #(.NAME("dtlb")) u_dtlb (
    .clk         (clk),
    .rst_n       (rst_n),
    .cycle       (cycle),
    .context_prev(context_prev),
    .req_valid   (dtlb_req_valid),
    .req_ready   (dtlb_req_ready),
    .req         (dtlb_req),
    .resp_valid  (dtlb_resp_valid),
    .resp_ready  (dtlb_resp_ready),
    .resp        (dtlb_resp)
  );

  tb_axi_slave u_axi (
    .clk      (clk),
    .axi_rst_n(axi_rst_n),
    .rst_n    (rst_n),
    .cycle    (cycle),
    .arvalid  (axi_arvalid),
    .arready  (axi_arready),
    .arid     (axi_arid),
    .araddr   (axi_araddr),
    .arlen    (axi_arlen),
    .arsize   (axi_arsize),
    .arburst  (axi_arburst),
    .arprot   (axi_arprot),
    .arcache  (axi_arcache),
    .rvalid   (axi_rvalid),
    .rready   (axi_rready),
    .rid      (axi_rid),
    .rdata    (axi_rdata),
    .rresp    (axi_rresp),
    .rlast    (axi_rlast)
  );

  // Reset and quiet-output checks
  int unsigned core_edges;
  int unsigned link_edges;
  logic ar_pending_before = 1'b0;

  // Whether an address was on AR when rst_n fell, until it is accepted
  always @(negedge rst_n) begin
    ar_pending_before = axi_arvalid === 1'b1;
  end

  always @(posedge clk) begin
    if (axi_arvalid === 1'b1 && axi_arready === 1'b1) ar_pending_before <= 1'b0;
  end

  always @(posedge clk) begin
    logic [12:0] handshakes;
    handshakes = {itlb_req_ready, dtlb_req_ready, itlb_resp_valid, dtlb_resp_valid, fence_ready,
                  fence_done, l1_inv_valid, axi_arvalid, axi_rready, pready, ring_in_ready,
                  ring_out_valid, irq};

    // The synchronizer releases the block two edges after rst_n rises. The first edge of the
    // run is skipped: from a random start the synchronizer output may already be low, so the
    // fall of rst_n gives the flops behind it no edge, and they take reset at this clock edge.
    // An address presented before a reset of rst_n alone stays valid until ARREADY, as AXI
    // requires, but no new one may appear while in reset.
    if (axi_rst_n && ar_pending_before && axi_arvalid === 1'b1) begin
      handshakes[5] = 1'b0;
    end

    if ((!rst_n || core_edges < 2) && cycle != 0) begin
      if (handshakes !== '0) begin
        fail($sformatf("output high or unknown in reset: itlb_req_ready %b dtlb_req_ready %b itlb_resp_valid %b dtlb_resp_valid %b fence_ready %b fence_done %b l1_inv_valid %b arvalid %b rready %b pready %b ring_in_ready %b ring_out_valid %b irq %b",
                       itlb_req_ready, dtlb_req_ready, itlb_resp_valid, dtlb_resp_valid,
                       fence_ready, fence_done, l1_inv_valid, axi_arvalid, axi_rready, pready,
                       ring_in_ready, ring_out_valid, irq));
      end
    end else if (axi_rst_n && core_edges >= 3 && link_edges >= 3 && axi_rready !== 1'b1) begin
      // A registered rready first rises on the edge after the synchronizers release
      fail("axi_rready low out of reset");
    end

    // No command is ever issued, so nothing may be invalidated or completed
    if (rst_n && core_edges >= 2 && (l1_inv_valid !== 1'b0 || fence_done !== 1'b0)) begin
      fail($sformatf("l1_inv_valid %b fence_done %b without any command", l1_inv_valid,
                     fence_done));
    end

    core_edges <= !rst_n ? 0 : (core_edges < 3 ? core_edges + 1 : core_edges);
    link_edges <= !axi_rst_n ? 0 : (link_edges < 3 ? link_edges + 1 : link_edges);

    if (cycle > max_cycles) begin
      fail($sformatf("watchdog: test still running after %0d cycles", max_cycles));
      $fatal(1, "TEST FAILED: watchdog");
    end
  end

  // Helpers

  function automatic void push(int port, l1_req_t request, int label = LABEL_NONE);
    if (port == 0) u_itlb.push(request, label);
    else u_dtlb.push(request, label);
  endfunction

  function automatic bit ports_idle();
    return u_itlb.idle() && u_dtlb.idle();
  endfunction

  function automatic int outstanding();
    return u_itlb.outstanding() + u_dtlb.outstanding();
  endfunction

  // Response bound, from acceptance to the response handshake: every one of the eight slots
  // may need a whole single-stage walk of four reads ahead of ours, each read within the
  // slave's worst case plus STEP_CYCLES of walker work, and every response ahead on the port
  // may wait out the longest L1 stall. With a 24-cycle read latency this is 2,136 cycles.
  function automatic void update_bound();
    longint unsigned bound;
    bound = NUM_SLOTS * WALK_READS * (u_axi.read_bound() + STEP_CYCLES) +
            NUM_SLOTS * (u_itlb.ready_stall_max + u_dtlb.ready_stall_max + 2) + PIPE_CYCLES;
    u_itlb.response_bound = bound;
    u_dtlb.response_bound = bound;
  endfunction

  function automatic void set_traffic_knobs(int unsigned valid_percent, int unsigned ready_percent,
                                            int unsigned ar_percent, int unsigned r_percent,
                                            int unsigned latency_min, int unsigned latency_max);
    u_itlb.valid_percent = valid_percent;
    u_dtlb.valid_percent = valid_percent;
    u_itlb.ready_percent = ready_percent;
    u_dtlb.ready_percent = ready_percent;
    u_axi.ar_ready_percent = ar_percent;
    u_axi.r_percent = r_percent;
    u_axi.latency_min = latency_min;
    u_axi.latency_max = latency_max;
    update_bound();
  endfunction

  task automatic wait_idle(int unsigned limit = 100000);
    int unsigned waited = 0;
    while (!ports_idle() || u_axi.owed_count() != 0) begin
      @(posedge clk);
      waited++;
      if (waited > limit) begin
        fail($sformatf("not idle after %0d cycles: %0d outstanding, %0d AXI reads owed", limit,
                       outstanding(), u_axi.owed_count()));
        return;
      end
    end
  endtask

  task automatic set_context(context_t value);
    @(negedge clk);
    ctx = value;
  endtask

  function automatic context_t s_context(int unsigned asid, longint unsigned root);
    context_t value = '0;
    value.satp = make_satp(MODE_SV48, asid, root);
    return value;
  endfunction

  // Sign-extend a 36-bit VPN into VA[63:12]
  function automatic longint unsigned canonical(longint unsigned vpn);
    vpn = vpn & ((64'h1 << VPN_W) - 1);
    if (vpn[VPN_W-1]) vpn = vpn | (((64'h1 << VA_PAGE_W) - 1) & ~((64'h1 << VPN_W) - 1));
    return vpn;
  endfunction

  function automatic longint unsigned vpn_of(int unsigned root_index, int unsigned l2_index,
                                             int unsigned l1_index, int unsigned l0_index);
    return canonical((longint'(root_index) << 27) | (longint'(l2_index) << 18) |
                     (longint'(l1_index) << 9) | longint'(l0_index));
  endfunction

  // One request on its own, checked against the model and against the outcome the case means
  task automatic run_case(string name, int port, l1_req_t request, result_e intended,
                          int label = LABEL_NONE);
    l1_resp_t expected;
    int reads;
    int unsigned reads_before;
    expected = model_expect(ctx, request, reads);
    if (expected.result != intended) begin
      fail($sformatf("case %s: model gives result %0d, the case means %0d", name,
                     expected.result, intended));
    end
    reads_before = u_axi.reads;
    push(port, request, label);
    wait_idle();
    repeat (24) @(posedge clk);

    // Walk caches may only shorten a walk, and a hit or a lookup-time answer reads nothing
    if (u_axi.reads - reads_before > reads) begin
      fail($sformatf("case %s: %0d AXI reads, a walk without caches needs %0d", name,
                     u_axi.reads - reads_before, reads));
    end
    if (label != LABEL_NONE && u_axi.reads != reads_before) begin
      fail($sformatf("case %s: %0d AXI reads for a hit or a lookup-time answer", name,
                     u_axi.reads - reads_before));
    end
  endtask

  // Latency of a label over both ports
  function automatic int latency_max_of(int label);
    return u_itlb.label_latency_max[label] > u_dtlb.label_latency_max[label] ?
        u_itlb.label_latency_max[label] : u_dtlb.label_latency_max[label];
  endfunction

  function automatic int latency_min_of(int label);
    return u_itlb.label_latency_min[label] < u_dtlb.label_latency_min[label] ?
        u_itlb.label_latency_min[label] : u_dtlb.label_latency_min[label];
  endfunction

  function automatic int count_of(int label);
    return u_itlb.label_count[label] + u_dtlb.label_count[label];
  endfunction

  function automatic void check_latency(int label, string name, int low, int high);
    if (count_of(label) == 0) begin
      fail($sformatf("no %s response measured", name));
    end else if (latency_min_of(label) < low || latency_max_of(label) > high) begin
      fail($sformatf("%s latency %0d to %0d cycles over %0d responses, expected %0d to %0d", name,
                     latency_min_of(label), latency_max_of(label), count_of(label), low, high));
    end else begin
      $display("%s latency %0d cycles over %0d responses", name, latency_max_of(label),
               count_of(label));
    end
  endfunction

  // Generated address space: leaves at level 0 (4 KiB), 1 (2 MiB) or 2 (1 GiB)
  longint unsigned space_vpn[$];
  int              space_level[$];
  bit              space_used[longint unsigned];

  function automatic longint unsigned random_flags();
    longint unsigned flags;
    case (rand_range(0, 4))
      0: flags = PTE_READ;
      1: flags = PTE_READ | PTE_WRITE;
      2: flags = PTE_READ | PTE_EXEC;
      3: flags = PTE_READ | PTE_WRITE | PTE_EXEC;
      default: flags = PTE_EXEC;
    endcase
    if (chance(50)) flags |= PTE_USER;
    if (chance(92)) flags |= PTE_ACCESSED;
    if (chance(70)) flags |= PTE_DIRTY;
    if (chance(10)) flags |= PTE_GLOBAL;
    return flags;
  endfunction

  function automatic longint unsigned random_ppn(int level);
    longint unsigned ppn;
    ppn = rng_next() & ((64'h1 << PPN_W) - 1);
    return ppn & ~((64'h1 << (9 * level)) - 1);
  endfunction

  function automatic void add_target(longint unsigned vpn, int level);
    longint unsigned key;
    key = vpn >> (9 * level);
    if (space_used.exists(key)) return;
    space_used[key] = 1;
    space_vpn.push_back(vpn);
    space_level.push_back(level);
  endfunction

  // Pages of the space, kept apart by root index so that leaves never land on a table:
  // 4 KiB clusters under 1..63, 2 MiB pages under 64..127, 512 GiB leaves under 128..191,
  // 1 GiB pages in the upper half.
  function automatic void plan_space(int clusters, int pages_2m, int pages_1g,
                                     int pages_512g = 0);
    space_vpn.delete();
    space_level.delete();
    space_used.delete();
    for (int c = 0; c < clusters; c++) begin
      int unsigned root_index = rand_range(1, 63);
      int unsigned l2_index = rand_range(0, 511);
      int unsigned l1_index = rand_range(0, 511);
      for (int p = 0; p < 16; p++) begin
        add_target(vpn_of(root_index, l2_index, l1_index, rand_range(0, 511)), 0);
      end
    end
    for (int p = 0; p < pages_2m; p++) begin
      add_target(vpn_of(rand_range(64, 127), rand_range(0, 511), rand_range(0, 511), 0), 1);
    end
    for (int p = 0; p < pages_1g; p++) begin
      add_target(vpn_of(rand_range(256, 511), rand_range(0, 511), 0, 0), 2);
    end
    for (int p = 0; p < pages_512g; p++) begin
      add_target(vpn_of(rand_range(128, 191), 0, 0, 0), 3);
    end
  endfunction

  // Map the planned space under a root, with some leaves that fault whatever the access.
  // Two spaces that map the same pages differently must not use global leaves.
  function automatic void map_space(longint unsigned root, int faulty_percent,
                                    bit allow_global = 1);
    for (int i = 0; i < space_vpn.size(); i++) begin
      longint unsigned pte;
      int level = space_level[i];
      pte = leaf_pte(random_ppn(level), random_flags());
      if (!allow_global) pte = pte & ~PTE_GLOBAL;
      if (chance(faulty_percent)) begin
        case (rand_range(0, 5))
          0: pte = pte & ~PTE_VALID;
          1: pte = (pte & ~(PTE_READ | PTE_EXEC)) | PTE_WRITE;
          2: pte = pte | (64'h1 << rand_range(54, 63));
          3: pte = pte & ~PTE_ACCESSED;
          4: if (level > 0) pte = pte | (64'h1 << 10);
          default: pte = pte & ~(PTE_READ | PTE_WRITE | PTE_EXEC);
        endcase
      end
      write_pte(root, space_vpn[i], level, pte);

      // A few leaves answer with an AXI error
      if (level == 0 && chance(faulty_percent / 4)) begin
        cpt_model_mem_set_error(pte_address(root, space_vpn[i], 0),
                                chance(50) ? int'(AXI_RESP_SLVERR) : int'(AXI_RESP_DECERR));
      end
    end
  endfunction

  function automatic l1_req_t random_request();
    if (guest_traffic) return random_guest_request();
    return random_request_in(ctx.satp.ppn);
  endfunction

  function automatic l1_req_t random_request_in(longint unsigned root);
    longint unsigned va_page;
    int choice = rand_range(0, 99);
    if (choice < 88) begin
      int index;
      int level;
      longint unsigned pte;
      // Half of the mapped requests go to a small hot set, so that many hit
      index = chance(50) ? rand_range(0, 15) : rand_range(0, space_vpn.size() - 1);
      level = space_level[index];
      va_page = space_vpn[index];
      if (level > 0) va_page += rand_range(0, (1 << (9 * level)) - 1);

      // Most of them take an access that the leaf allows, so that about half translate
      pte = cpt_model_mem_read(pte_address(root, space_vpn[index], level));
      if (chance(65)) begin
        access_e access;
        if ((pte & PTE_EXEC) != 0 && chance(30)) access = ACCESS_FETCH;
        else if ((pte & PTE_WRITE) != 0 && chance(50)) access = ACCESS_STORE;
        else access = ACCESS_LOAD;
        return make_req(va_page, access, (pte & PTE_USER) != 0 ? PRIV_U : PRIV_S, 1'b0,
                        chance(80), chance(50), chance(50));
      end
    end else if (choice < 96) begin
      va_page = canonical(rng_next());
    end else begin
      va_page = rng_next() & ((64'h1 << VA_PAGE_W) - 1);
      va_page[VA_PAGE_W-1] = ~va_page[VPN_W-1];
    end
    return make_req(va_page, access_e'(rand_range(0, 2)), priv_e'(rand_range(0, 1)), 1'b0,
                    chance(50), chance(20), chance(50));
  endfunction

  // Random traffic; optionally swaps between two contexts at random times
  int unsigned switches_with_outstanding;
  bit          traffic_paused;
  bit          random_mix;
  bit          guest_traffic;

  task automatic run_traffic(int unsigned count, bit swap_contexts = 0,
                             context_t other = '0);
    int unsigned sent = 0;
    int unsigned next_swap = rand_range(20, 300);
    int unsigned next_knobs = 1000;
    while (sent < count) begin
      @(negedge clk);
      for (int port = 0; port < 2; port++) begin
        if (sent < count && !traffic_paused && chance(60)) begin
          if ((port == 0 ? u_itlb.pending.size() : u_dtlb.pending.size()) < 2) begin
            push(port, random_request());
            sent++;
          end
        end
      end
      if (swap_contexts) next_swap--;
      if (swap_contexts && next_swap == 0) begin
        context_t previous = ctx;
        if (outstanding() > 0) switches_with_outstanding++;
        ctx = other;
        other = previous;
        next_swap = rand_range(20, 300);
      end
      if (sent >= next_knobs) begin
        next_knobs += 1000;
        set_traffic_knobs(rand_range(40, 100), rand_range(30, 100), rand_range(30, 100),
                          rand_range(40, 100), rand_range(1, 4), rand_range(6, 24));
      end
    end
    wait_idle();
  endtask

  // Guest memory for the V=1 regimes. The table region is mapped one to one at the G stage,
  // so VS tables written at host addresses are also valid guest physical tables.
  localparam longint unsigned GUEST_1G_BASE = 64'd64 << 18;
  localparam longint unsigned GUEST_2M_BASE = 64'd4 << 18;

  longint unsigned g_root;
  longint unsigned vs_root;
  longint unsigned guest_2m_pool[$];
  bit              guest_backed[longint unsigned];
  longint unsigned guest_pages[$];
  int              guest_levels[$];

  function automatic longint unsigned g_leaf_flags();
    longint unsigned flags;
    flags = PTE_READ | PTE_WRITE | PTE_EXEC | PTE_USER | PTE_ACCESSED | PTE_DIRTY;
    if (chance(12)) begin
      case (rand_range(0, 3))
        0: flags &= ~PTE_USER;
        1: flags &= ~PTE_WRITE;
        2: flags &= ~PTE_ACCESSED;
        default: flags &= ~PTE_EXEC;
      endcase
    end
    return flags;
  endfunction

  function automatic void write_g_pte(longint unsigned gpa_page, int level, longint unsigned pte);
    if (cpt_model_set_pte(g_root, 1, gpa_page << 12, level, pte) != 0) begin
      fail($sformatf("table builder refused G-stage pte %h at level %0d for GPA page %h", pte,
                     level, gpa_page));
    end
  endfunction

  // Back a guest page with a G-stage leaf: 1 GiB pages in their own region, 2 MiB otherwise
  function automatic void back_guest(longint unsigned gpa_page, int level);
    longint unsigned key;
    key = gpa_page >> (level == 2 ? 18 : 9);
    key = (key << 2) | longint'(level == 2);
    if (guest_backed.exists(key)) return;
    guest_backed[key] = 1;
    if (level == 2) begin
      write_g_pte(gpa_page & ~((64'h1 << 18) - 1), 2, leaf_pte(random_ppn(2), g_leaf_flags()));
      guest_pages.push_back(gpa_page & ~((64'h1 << 18) - 1));
      guest_levels.push_back(2);
    end else begin
      write_g_pte(gpa_page & ~((64'h1 << 9) - 1), 1, leaf_pte(random_ppn(1), g_leaf_flags()));
      guest_pages.push_back(gpa_page & ~((64'h1 << 9) - 1));
      guest_levels.push_back(1);
    end
  endfunction

  function automatic longint unsigned guest_page_for(int level);
    longint unsigned gpa_page;
    if (level >= 2) begin
      gpa_page = GUEST_1G_BASE + (longint'(rand_range(0, 63)) << 18);
      back_guest(gpa_page, 2);
    end else begin
      gpa_page = guest_2m_pool[rand_range(0, guest_2m_pool.size() - 1)];
      if (level == 0) gpa_page += rand_range(0, 511);
      back_guest(gpa_page, 1);
    end
    return gpa_page;
  endfunction

  // VS tables over the planned space, with leaves pointing into backed guest memory
  function automatic void map_guest_space();
    g_root = cpt_model_alloc_table(4);
    if (g_root == '1) fail("table region exhausted");
    write_g_pte(TABLE_BASE >> 12, 2,
                leaf_pte(TABLE_BASE >> 12, PTE_READ | PTE_WRITE | PTE_EXEC | PTE_USER |
                         PTE_ACCESSED | PTE_DIRTY));
    guest_2m_pool.delete();
    for (int i = 0; i < 24; i++) begin
      guest_2m_pool.push_back(GUEST_2M_BASE + (longint'(rand_range(0, 2047)) << 9));
    end
    vs_root = new_table();
    for (int i = 0; i < space_vpn.size(); i++) begin
      longint unsigned pte;
      int level = space_level[i] > 2 ? 2 : space_level[i];
      pte = leaf_pte(guest_page_for(level) & ~((64'h1 << (9 * level)) - 1), random_flags());
      if (chance(8)) pte = pte & ~PTE_ACCESSED;
      write_pte(vs_root, space_vpn[i], level, pte);
      space_level[i] = level;
    end
  endfunction

  function automatic l1_req_t random_guest_request();
    l1_req_t request;
    longint unsigned va_page;
    if (ctx.vsatp.mode == MODE_SV48) begin
      request = random_request_in(vs_root);
    end else begin
      int choice = rand_range(0, 99);
      if (choice < 85) begin
        int index = rand_range(0, guest_pages.size() - 1);
        va_page = guest_pages[index] + rand_range(0, (1 << (9 * guest_levels[index])) - 1);
      end else if (choice < 95) begin
        va_page = rng_next() & ((64'h1 << PN_W) - 1);
      end else begin
        va_page = rng_next() & ((64'h1 << VA_PAGE_W) - 1);
      end
      request = make_req(va_page, access_e'(rand_range(0, 2)), priv_e'(rand_range(0, 1)), 1'b1,
                         chance(50), chance(30), chance(30));
    end
    if (chance(90)) request.virt = 1;
    return request;
  endfunction

  task automatic test_virtual(int unsigned count, bit nested);
    context_t context_vs;
    context_t context_g;
    context_t context_vsg;
    context_t choices[3];

    plan_space(8, 24, 6);
    map_guest_space();

    context_vs = '0;
    context_vs.vsatp = make_satp(MODE_SV48, 16'h31, vs_root);
    context_vs.hgatp.vmid = 14'h6;
    context_g = '0;
    context_g.hgatp.mode = MODE_SV48;
    context_g.hgatp.vmid = 14'h6;
    context_g.hgatp.ppn = g_root[PPN_W-1:0];
    context_vsg = context_g;
    context_vsg.vsatp = context_vs.vsatp;
    choices = '{context_vs, context_g, context_vsg};
    guest_traffic = 1;
    set_traffic_knobs(80, 70, 70, 70, 1, 16);

    // VS alone, or G, then VS+G, then all three swapped at random
    if (!nested) begin
      set_context(context_vs);
      run_traffic(count);
    end else begin
      for (int phase = 1; phase < 3; phase++) begin
        set_context(choices[phase]);
        run_traffic(count);
      end
      for (int round = 0; round < 8; round++) begin
        set_context(choices[rand_range(0, 2)]);
        run_traffic(count / 8);
      end
    end
    guest_traffic = 0;
  endtask

  // Tests

  longint unsigned root_a;
  longint unsigned root_b;

  task automatic test_directed();
    longint unsigned vpn;
    longint unsigned flags;
    l1_req_t request;
    context_t s_ctx;
    context_t bare_ctx;
    int region = 1;
    int reads;
    int reserved_bits[4] = '{54, 58, 61, 63};

    root_a = new_table();
    s_ctx = s_context(16'h11, root_a);
    set_context(s_ctx);
    set_traffic_knobs(100, 100, 100, 100, 2, 10);

    // Invalid PTE at each level
    for (int level = 3; level >= 0; level--) begin
      vpn = vpn_of(region++, 5, 7, 9);
      write_pte(root_a, vpn, level, PTE_READ | PTE_WRITE | PTE_ACCESSED);
      run_case($sformatf("invalid at level %0d", level), 0,
               make_req(vpn, ACCESS_LOAD, PRIV_S), RESULT_PAGE_FAULT);
    end

    // W without R
    vpn = vpn_of(region++, 1, 2, 3);
    write_pte(root_a, vpn, 0, leaf_pte(64'h1234, PTE_WRITE | PTE_ACCESSED | PTE_DIRTY));
    run_case("W without R", 1, make_req(vpn, ACCESS_STORE, PRIV_S), RESULT_PAGE_FAULT);

    // Reserved bits in a leaf: two reserved bits, PBMT, N
    foreach (reserved_bits[i]) begin
      int bit_index = reserved_bits[i];
      vpn = vpn_of(region++, 3, 4, 5);
      write_pte(root_a, vpn, 0, leaf_pte(64'h2345, PTE_READ | PTE_ACCESSED) | (64'h1 << bit_index));
      run_case($sformatf("leaf bit %0d", bit_index), 0, make_req(vpn, ACCESS_LOAD, PRIV_S),
               RESULT_PAGE_FAULT);
    end

    // Reserved bit in a non-leaf PTE
    vpn = vpn_of(region++, 3, 4, 5);
    write_pte(root_a, vpn, 0, leaf_pte(64'h2346, PTE_READ | PTE_ACCESSED));
    cpt_model_mem_write(pte_address(root_a, vpn, 1),
                        cpt_model_mem_read(pte_address(root_a, vpn, 1)) | (64'h1 << 62));
    run_case("non-leaf PBMT", 1, make_req(vpn, ACCESS_LOAD, PRIV_S), RESULT_PAGE_FAULT);

    // Non-leaf at level 0
    vpn = vpn_of(region++, 8, 9, 10);
    write_pte(root_a, vpn, 0, leaf_pte(64'h3456, 0));
    run_case("non-leaf at level 0", 0, make_req(vpn, ACCESS_LOAD, PRIV_S), RESULT_PAGE_FAULT);

    // Non-leaf with D, A or U
    for (int k = 0; k < 3; k++) begin
      longint unsigned flag = k == 0 ? PTE_DIRTY : (k == 1 ? PTE_ACCESSED : PTE_USER);
      vpn = vpn_of(region++, 11, 12, 13);
      write_pte(root_a, vpn, 0, leaf_pte(64'h4567, PTE_READ | PTE_ACCESSED));
      cpt_model_mem_write(pte_address(root_a, vpn, 2),
                          cpt_model_mem_read(pte_address(root_a, vpn, 2)) | flag);
      run_case($sformatf("non-leaf with flag %h", flag), k % 2,
               make_req(vpn, ACCESS_LOAD, PRIV_S), RESULT_PAGE_FAULT);
    end

    // Misaligned superpages
    for (int level = 1; level <= 3; level++) begin
      vpn = vpn_of(region++, level < 3 ? 14 : 0, 0, 0);
      write_pte(root_a, vpn, level, leaf_pte(64'h1 << (9 * level - 9), PTE_READ | PTE_ACCESSED));
      run_case($sformatf("misaligned leaf at level %0d", level), 0,
               make_req(vpn + 3, ACCESS_LOAD, PRIV_S), RESULT_PAGE_FAULT);
    end

    // Non-canonical VAs, found at lookup
    run_case("non-canonical VA[63]", 1,
             make_req(64'h8_0000_0000_1234, ACCESS_LOAD, PRIV_S), RESULT_PAGE_FAULT, LABEL_LOOKUP);
    run_case("non-canonical VA[47]", 0,
             make_req(64'h0_0008_0000_0042, ACCESS_FETCH, PRIV_U), RESULT_PAGE_FAULT, LABEL_LOOKUP);

    // A clear
    vpn = vpn_of(region++, 15, 16, 17);
    write_pte(root_a, vpn, 0, leaf_pte(64'h5678, PTE_READ | PTE_WRITE | PTE_DIRTY));
    run_case("A clear", 1, make_req(vpn, ACCESS_LOAD, PRIV_S), RESULT_PAGE_FAULT);

    // D clear: the store faults from the walk and from the hit, the load hits
    vpn = vpn_of(region++, 18, 19, 20);
    write_pte(root_a, vpn, 0, leaf_pte(64'h6789, PTE_READ | PTE_WRITE | PTE_ACCESSED));
    run_case("D clear store", 1, make_req(vpn, ACCESS_STORE, PRIV_S), RESULT_PAGE_FAULT);
    run_case("D clear load", 1, make_req(vpn, ACCESS_LOAD, PRIV_S), RESULT_OK, LABEL_HIT_4K);
    run_case("D clear store hit", 1, make_req(vpn, ACCESS_STORE, PRIV_S), RESULT_PAGE_FAULT,
             LABEL_HIT_4K);

    // U page from S, without and with SUM, and executed
    vpn = vpn_of(region++, 21, 22, 23);
    write_pte(root_a, vpn, 0, leaf_pte(64'h789a, PTE_READ | PTE_WRITE | PTE_EXEC | PTE_USER | PTE_ACCESSED | PTE_DIRTY));
    run_case("U page from S without SUM", 1, make_req(vpn, ACCESS_LOAD, PRIV_S, 0, 0),
             RESULT_PAGE_FAULT);
    run_case("U page from S with SUM", 1, make_req(vpn, ACCESS_LOAD, PRIV_S, 0, 1), RESULT_OK,
             LABEL_HIT_4K);
    run_case("S executes U page", 0, make_req(vpn, ACCESS_FETCH, PRIV_S, 0, 1),
             RESULT_PAGE_FAULT, LABEL_HIT_4K);
    run_case("U executes U page", 0, make_req(vpn, ACCESS_FETCH, PRIV_U), RESULT_OK,
             LABEL_HIT_4K);

    // U access to an S page
    vpn = vpn_of(region++, 24, 25, 26);
    write_pte(root_a, vpn, 0, leaf_pte(64'h89ab, PTE_READ | PTE_WRITE | PTE_ACCESSED | PTE_DIRTY));
    run_case("U accesses S page", 1, make_req(vpn, ACCESS_LOAD, PRIV_U), RESULT_PAGE_FAULT);
    run_case("S accesses S page", 1, make_req(vpn, ACCESS_STORE, PRIV_S), RESULT_OK,
             LABEL_HIT_4K);

    // MXR on an execute-only page
    vpn = vpn_of(region++, 27, 28, 29);
    write_pte(root_a, vpn, 0, leaf_pte(64'h9abc, PTE_EXEC | PTE_ACCESSED));
    run_case("load of X page without MXR", 1, make_req(vpn, ACCESS_LOAD, PRIV_S, 0, 0, 0),
             RESULT_PAGE_FAULT);
    run_case("load of X page with MXR", 1, make_req(vpn, ACCESS_LOAD, PRIV_S, 0, 0, 1),
             RESULT_OK, LABEL_HIT_4K);
    run_case("load of X page with vsstatus.MXR only", 1,
             make_req(vpn, ACCESS_LOAD, PRIV_S, 0, 0, 0, 1), RESULT_PAGE_FAULT, LABEL_HIT_4K);
    run_case("fetch of X page", 0, make_req(vpn, ACCESS_FETCH, PRIV_S), RESULT_OK,
             LABEL_HIT_4K);

    // AXI errors on the middle reads of a walk
    vpn = vpn_of(region++, 30, 31, 32);
    write_pte(root_a, vpn, 0, leaf_pte(64'habcd, PTE_READ | PTE_ACCESSED));
    cpt_model_mem_set_error(pte_address(root_a, vpn, 2), int'(AXI_RESP_SLVERR));
    run_case("SLVERR on the second read", 0, make_req(vpn, ACCESS_LOAD, PRIV_S),
             RESULT_ACCESS_FAULT);
    vpn = vpn_of(region++, 33, 34, 35);
    write_pte(root_a, vpn, 0, leaf_pte(64'hbcde, PTE_READ | PTE_ACCESSED));
    cpt_model_mem_set_error(pte_address(root_a, vpn, 1), int'(AXI_RESP_DECERR));
    run_case("DECERR on the third read", 1, make_req(vpn, ACCESS_LOAD, PRIV_S),
             RESULT_ACCESS_FAULT);
    run_case("DECERR again", 0, make_req(vpn, ACCESS_LOAD, PRIV_S), RESULT_ACCESS_FAULT);

    // Each page size, then a hit on another page of the same leaf
    vpn = vpn_of(region++, 36, 37, 38);
    write_pte(root_a, vpn, 0, leaf_pte(64'hcdef, PTE_READ | PTE_WRITE | PTE_ACCESSED | PTE_DIRTY));
    run_case("4K miss", 0, make_req(vpn, ACCESS_STORE, PRIV_S), RESULT_OK);
    run_case("4K hit", 1, make_req(vpn, ACCESS_LOAD, PRIV_S), RESULT_OK, LABEL_HIT_4K);

    vpn = vpn_of(region++, 39, 40, 0);
    write_pte(root_a, vpn, 1, leaf_pte(64'h1_2345 << 9, PTE_READ | PTE_EXEC | PTE_ACCESSED | PTE_GLOBAL));
    run_case("2M miss", 0, make_req(vpn + 17, ACCESS_FETCH, PRIV_S), RESULT_OK);
    run_case("2M hit", 1, make_req(vpn + 17, ACCESS_LOAD, PRIV_S), RESULT_OK, LABEL_HIT_2M);
    run_case("2M hit other page", 0, make_req(vpn + 400, ACCESS_LOAD, PRIV_S), RESULT_OK,
             LABEL_HIT_2M);

    vpn = vpn_of(region++ + 256, 41, 0, 0);
    write_pte(root_a, vpn, 2, leaf_pte(64'h2345 << 18, PTE_READ | PTE_WRITE | PTE_USER | PTE_ACCESSED | PTE_DIRTY));
    run_case("1G miss", 1, make_req(vpn + 12345, ACCESS_LOAD, PRIV_U), RESULT_OK);
    run_case("1G hit", 0, make_req(vpn + 12345, ACCESS_STORE, PRIV_U), RESULT_OK, LABEL_HIT_1G);
    run_case("1G hit other page", 1, make_req(vpn + 200000, ACCESS_LOAD, PRIV_U), RESULT_OK,
             LABEL_HIT_1G);

    vpn = vpn_of(region++, 0, 0, 0);
    write_pte(root_a, vpn, 3, leaf_pte(64'h37 << 27, PTE_READ | PTE_ACCESSED));
    run_case("512G miss", 1, make_req(vpn + 64'h123_4567, ACCESS_LOAD, PRIV_S), RESULT_OK);
    run_case("512G hit", 0, make_req(vpn + 64'h123_4567, ACCESS_LOAD, PRIV_S), RESULT_OK,
             LABEL_HIT_512G);

    // Two ports, same page, both miss: one walk, each its own check
    vpn = vpn_of(region++, 42, 43, 44);
    write_pte(root_a, vpn, 0, leaf_pte(64'hdef0, PTE_READ | PTE_ACCESSED | PTE_DIRTY));
    u_axi.clear_stats();
    set_traffic_knobs(100, 100, 100, 100, 10, 20);
    request = make_req(vpn, ACCESS_LOAD, PRIV_S);
    if (model_expect(ctx, request, reads).result != RESULT_OK) fail("joined load: model faults");
    u_itlb.push(request);
    request = make_req(vpn, ACCESS_STORE, PRIV_S);
    if (model_expect(ctx, request, reads).result != RESULT_PAGE_FAULT) begin
      fail("joined store: model does not fault");
    end
    u_dtlb.push(request);
    wait_idle();
    if (u_axi.reads_of(pte_address(root_a, vpn, 0)) != 1) begin
      fail($sformatf("same-cycle misses: leaf PTE read %0d times, one walk expected",
                     u_axi.reads_of(pte_address(root_a, vpn, 0))));
    end

    // A miss joins the other port's running walk
    vpn = vpn_of(region++, 45, 46, 47);
    write_pte(root_a, vpn, 0, leaf_pte(64'hef01, PTE_EXEC | PTE_READ | PTE_ACCESSED));
    u_axi.clear_stats();
    set_traffic_knobs(100, 100, 100, 100, 40, 40);
    begin
      int unsigned reads_before = u_axi.reads;
      u_dtlb.push(make_req(vpn, ACCESS_LOAD, PRIV_S));
      while (u_axi.reads == reads_before) @(posedge clk);
      @(negedge clk);
      u_itlb.push(make_req(vpn, ACCESS_FETCH, PRIV_S));
      wait_idle();
    end
    if (u_axi.reads_of(pte_address(root_a, vpn, 0)) != 1) begin
      fail($sformatf("miss during a walk of its page: leaf PTE read %0d times, one walk expected",
                     u_axi.reads_of(pte_address(root_a, vpn, 0))));
    end
    set_traffic_knobs(100, 100, 100, 100, 2, 10);

    // Bare: satp Bare, satp with another mode, then V=1 with both stages Bare
    bare_ctx = s_ctx;
    bare_ctx.satp.mode = MODE_BARE;
    set_context(bare_ctx);
    run_case("bare", 0, make_req(64'h0_0abc_def0_1234, ACCESS_LOAD, PRIV_S), RESULT_OK,
             LABEL_LOOKUP);
    run_case("bare top bits", 1, make_req(64'h0_1000_0000_0001, ACCESS_STORE, PRIV_U),
             RESULT_ACCESS_FAULT, LABEL_LOOKUP);
    bare_ctx.satp.mode = 4'd8;
    set_context(bare_ctx);
    run_case("satp mode 8", 1, make_req(64'h0_00ff_ffff_ffff, ACCESS_FETCH, PRIV_U), RESULT_OK,
             LABEL_LOOKUP);
    bare_ctx = s_ctx;
    bare_ctx.vsatp = make_satp(MODE_BARE, 16'h22, 64'h777);
    bare_ctx.hgatp = '0;
    set_context(bare_ctx);
    run_case("V=1 bare", 0, make_req(64'h0_0000_1234_5678, ACCESS_STORE, PRIV_U, 1), RESULT_OK,
             LABEL_LOOKUP);
    run_case("V=1 bare top bits", 1,
             make_req(64'hf_f000_0000_0000, ACCESS_LOAD, PRIV_S, 1), RESULT_ACCESS_FAULT,
             LABEL_LOOKUP);
    run_case("V=0 beside V=1 bare", 0, make_req(vpn, ACCESS_LOAD, PRIV_S), RESULT_OK);
    set_context(s_ctx);

    // Latency of hits and of lookup-time answers
    check_latency(LABEL_HIT_4K, "4K hit", 3, 3);
    check_latency(LABEL_HIT_2M, "2M hit", 3, 4);
    check_latency(LABEL_HIT_1G, "1G hit", 3, 3);
    check_latency(LABEL_HIT_512G, "512G leaf hit", 3, 3);
    check_latency(LABEL_LOOKUP, "lookup-time answer", 3, 3);
  endtask

  task automatic test_random(int unsigned count);
    random_mix = 1;
    root_a = new_table();
    plan_space(12, 48, 12, 2);
    map_space(root_a, 12);
    set_context(s_context(16'h2a, root_a));
    set_traffic_knobs(70, 70, 70, 70, 1, 16);
    run_traffic(count);
  endtask

  task automatic test_context_switch(int unsigned count);
    context_t context_b;
    random_mix = 1;
    root_a = new_table();
    root_b = new_table();
    plan_space(12, 48, 12, 2);
    map_space(root_a, 10, 0);
    map_space(root_b, 10, 0);
    context_b = s_context(16'h0b, root_b);
    set_context(s_context(16'h0a, root_a));
    set_traffic_knobs(80, 70, 70, 70, 1, 20);
    switches_with_outstanding = 0;
    run_traffic(count, 1, context_b);
    $display("context switches with requests outstanding: %0d", switches_with_outstanding);
    if (switches_with_outstanding < 5) fail("too few context switches under traffic");
  endtask

  task automatic test_reset_mid_traffic();
    context_t context_a;
    context_t context_b;
    int unsigned resets_done = 0;
    root_a = new_table();
    root_b = new_table();
    plan_space(6, 24, 6);
    map_space(root_a, 10, 0);
    map_space(root_b, 10, 0);
    context_a = s_context(16'h3, root_a);
    context_b = s_context(16'h4, root_b);
    set_context(context_a);
    set_traffic_knobs(90, 80, 80, 80, 4, 24);
    run_traffic(300);

    // Reset with reads owed; the slave keeps them and delivers them after the release
    for (int round = 0; round < 4; round++) begin
      int unsigned waited = 0;
      int unsigned dropped_before = u_itlb.dropped + u_dtlb.dropped;
      fork
        run_traffic(400);
      join_none
      while (u_axi.owed_count() == 0 || outstanding() == 0) begin
        @(negedge clk);
        if (++waited > 20000) break;
      end
      if (u_axi.owed_count() != 0) begin
        $display("rst_n asserted with %0d AXI reads owed, %0d requests outstanding",
                 u_axi.owed_count(), outstanding());
        rst_n = 0;
        ctx = round % 2 == 0 ? context_b : context_a;
        repeat (rand_range(1, 6)) @(negedge clk);
        rst_n = 1;
        resets_done++;
      end
      wait fork;
      if (u_itlb.dropped + u_dtlb.dropped == dropped_before) begin
        fail("reset dropped no outstanding request");
      end
    end
    run_traffic(300);
    if (resets_done != 4) fail($sformatf("only %0d resets found AXI reads owed", resets_done));
  endtask

  // Present a request on each port in the first cycle ready may be high after a reset
  task automatic first_request_after_reset(bit with_link, longint unsigned vpn);
    longint unsigned first_cycle;
    longint unsigned leaf;
    int unsigned reads_before;
    int unsigned valid_percent;
    leaf = pte_address(root_a, vpn, 0);
    reads_before = u_axi.reads_of(leaf);
    traffic_paused = 1;
    @(negedge clk);
    rst_n = 0;
    if (with_link) axi_rst_n = 0;
    u_itlb.flush();
    u_dtlb.flush();
    valid_percent = u_itlb.valid_percent;
    u_itlb.valid_percent = 100;
    u_dtlb.valid_percent = 100;
    repeat (4) @(negedge clk);
    rst_n = 1;
    axi_rst_n = 1;
    @(posedge clk);
    @(negedge clk);
    first_cycle = cycle + 1;
    u_itlb.push(make_req(vpn, ACCESS_FETCH, PRIV_S), LABEL_FIRST);
    u_dtlb.push(make_req(vpn, ACCESS_LOAD, PRIV_S), LABEL_FIRST);
    while (u_itlb.presenting || u_dtlb.presenting || u_itlb.pending.size() != 0 ||
           u_dtlb.pending.size() != 0) begin
      @(negedge clk);
    end
    u_itlb.valid_percent = valid_percent;
    u_dtlb.valid_percent = valid_percent;
    traffic_paused = 0;
    wait_idle();
    $display("%s reset: first request accepted %0d and %0d cycles after the first cycle ready may be high",
             with_link ? "rst_n and axi_rst_n" : "rst_n",
             u_itlb.label_accept_cycle[LABEL_FIRST] - first_cycle,
             u_dtlb.label_accept_cycle[LABEL_FIRST] - first_cycle);
    if (u_itlb.label_accept_cycle[LABEL_FIRST] < first_cycle ||
        u_dtlb.label_accept_cycle[LABEL_FIRST] < first_cycle) begin
      fail("request accepted before the reset synchronizer released");
    end
    if (u_axi.reads_of(leaf) == reads_before) fail("first request after reset did not miss");
    repeat (24) @(posedge clk);
  endtask

  task automatic test_first_cycle_after_reset();
    longint unsigned vpn;
    root_a = new_table();
    vpn = vpn_of(5, 6, 7, 8);
    write_pte(root_a, vpn, 0, leaf_pte(64'h4242, PTE_READ | PTE_EXEC | PTE_ACCESSED));
    set_context(s_context(16'h5, root_a));
    set_traffic_knobs(100, 100, 100, 100, 2, 10);

    // Warm the page so that a miss after reset shows the reset emptied the TLB
    u_itlb.push(make_req(vpn, ACCESS_LOAD, PRIV_S));
    wait_idle();
    first_request_after_reset(0, vpn);
    first_request_after_reset(1, vpn);

    // The same right after a reset in mid-traffic
    plan_space(4, 8, 2);
    map_space(root_a, 0);
    fork
      run_traffic(200);
    join_none
    for (int waited = 0; u_axi.owed_count() == 0; waited++) begin
      @(negedge clk);
      if (waited > 20000) begin
        fail("no AXI read owed during traffic");
        break;
      end
    end
    first_request_after_reset(0, vpn);
    wait fork;
    run_traffic(100);
    if (count_of(LABEL_FIRST) != 6) fail("not every first request was answered");
  endtask

  // Back-to-back hits on both ports with no backpressure
  real stream_rate[4];

  task automatic run_stream(int label, longint unsigned vpns[$], int count);
    longint unsigned accepted[$];
    int skip = 16;
    int unsigned reads_before = u_axi.reads;
    u_itlb.clear_stats();
    u_dtlb.clear_stats();
    u_itlb.log_accepts = 1;
    u_dtlb.log_accepts = 1;
    for (int i = 0; i < count; i++) begin
      longint unsigned va_page = vpns[rand_range(0, vpns.size() - 1)];
      push(i % 2, make_req(va_page, ACCESS_LOAD, PRIV_S), label);
    end
    wait_idle();
    u_itlb.log_accepts = 0;
    u_dtlb.log_accepts = 0;
    if (u_axi.reads != reads_before) begin
      fail($sformatf("stream of hits made %0d AXI reads", u_axi.reads - reads_before));
    end
    accepted = {u_itlb.accept_log, u_dtlb.accept_log};
    accepted.sort();
    if (accepted.size() != count) begin
      fail($sformatf("stream: %0d of %0d requests logged", accepted.size(), count));
      stream_rate[label - LABEL_STREAM_4K] = 0.0;
    end else begin
      stream_rate[label - LABEL_STREAM_4K] =
          real'(count - skip) / real'(accepted[count-1] - accepted[skip] + 1);
    end
  endtask

  task automatic test_targets();
    longint unsigned pages_4k[$];
    longint unsigned pages_2m[$];
    longint unsigned pages_1g[$];
    longint unsigned mixed[$];
    int latency_4k;
    int latency_2m;
    int latency_1g;

    root_a = new_table();
    set_context(s_context(16'h77, root_a));
    set_traffic_knobs(100, 100, 100, 100, 2, 8);

    // Pages chosen so that no fill evicts another: 4 KiB pages on distinct sets, 2 MiB pages
    // on distinct way-3 sets away from the 4 KiB ones, fewer 1 GiB pages than entries.
    for (int i = 0; i < 128; i++) begin
      pages_4k.push_back(vpn_of(3, 9, 100, i));
      write_pte(root_a, pages_4k[i], 0, leaf_pte(random_ppn(0), PTE_READ | PTE_ACCESSED));
    end
    for (int i = 0; i < 32; i++) begin
      pages_2m.push_back(vpn_of(4, 10, i + 1, 0));
      write_pte(root_a, pages_2m[i], 1, leaf_pte(random_ppn(1), PTE_READ | PTE_ACCESSED));
    end
    for (int i = 0; i < 4; i++) begin
      pages_1g.push_back(vpn_of(300, i * 7 + 1, 0, 0));
      write_pte(root_a, pages_1g[i], 2, leaf_pte(random_ppn(2), PTE_READ | PTE_ACCESSED));
    end

    // Warm-up, one walk at a time
    foreach (pages_4k[i]) begin
      u_itlb.push(make_req(pages_4k[i], ACCESS_LOAD, PRIV_S));
      wait_idle();
      repeat (4) @(posedge clk);
    end
    foreach (pages_2m[i]) begin
      u_dtlb.push(make_req(pages_2m[i], ACCESS_LOAD, PRIV_S));
      wait_idle();
      repeat (4) @(posedge clk);
    end
    foreach (pages_1g[i]) begin
      u_itlb.push(make_req(pages_1g[i], ACCESS_LOAD, PRIV_S));
      wait_idle();
      repeat (4) @(posedge clk);
    end
    repeat (16) @(posedge clk);

    // Superpage streams use other 4 KiB pages of the same leaves
    run_stream(LABEL_STREAM_4K, pages_4k, 2000);
    latency_4k = latency_max_of(LABEL_STREAM_4K);
    check_latency(LABEL_STREAM_4K, "4K stream hit", 3, 3);
    foreach (pages_2m[i]) mixed.push_back(pages_2m[i] + rand_range(0, 511));
    run_stream(LABEL_STREAM_2M, mixed, 2000);
    latency_2m = latency_max_of(LABEL_STREAM_2M);
    check_latency(LABEL_STREAM_2M, "2M stream hit", 3, 4);
    mixed.delete();
    foreach (pages_1g[i]) mixed.push_back(pages_1g[i] + rand_range(0, (1 << 18) - 1));
    run_stream(LABEL_STREAM_1G, mixed, 2000);
    latency_1g = latency_max_of(LABEL_STREAM_1G);
    check_latency(LABEL_STREAM_1G, "1G stream hit", 3, 3);
    mixed = {pages_4k, pages_2m, pages_1g};
    run_stream(LABEL_STREAM_MIXED, mixed, 2000);
    check_latency(LABEL_STREAM_MIXED, "mixed stream hit", 3, 4);

    $display("TARGET hit_latency_4k=%0d hit_latency_2m=%0d hit_latency_1g=%0d", latency_4k,
             latency_2m, latency_1g);
    $display("TARGET rate_4k=%0.3f rate_2m=%0.3f rate_1g=%0.3f rate_mixed=%0.3f", stream_rate[0],
             stream_rate[1], stream_rate[2], stream_rate[3]);
    for (int i = 0; i < 4; i++) begin
      if (stream_rate[i] < 1.0) fail($sformatf("stream %0d: %0.3f lookups per cycle", i,
                                               stream_rate[i]));
    end
  endtask

  // Test sequence

  string       test_name;
  int unsigned seed;

  initial begin
    // Resets fall after time 0, so that every flop sees the edge whatever the start order
    rst_n = 1;
    axi_rst_n = 1;
    #1;
    rst_n = 0;
    axi_rst_n = 0;
    cycle = 0;
    max_cycles = 2_000_000;
    ctx = '0;
    context_prev = '0;
    core_edges = 0;
    link_edges = 0;
    switches_with_outstanding = 0;
    traffic_paused = 0;
    random_mix = 0;
    guest_traffic = 0;
    root_a = 0;
    root_b = 0;

    if (!$value$plusargs("test=%s", test_name)) $fatal(1, "no +test=NAME");
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng_seed(seed);
    $display("test %s seed %0d", test_name, seed);
    cpt_model_reset();
    cpt_model_alloc_init(TABLE_BASE, TABLE_LIMIT);

    repeat (6) @(negedge clk);
    update_bound();
    rst_n = 1;
    axi_rst_n = 1;
    repeat (4) @(negedge clk);

    case (test_name)
      "directed": test_directed();
      "random": test_random(20000);
      "random_init": test_random(2000);
      "context_switch": test_context_switch(10000);
      "reset_mid_traffic": test_reset_mid_traffic();
      "first_cycle_after_reset": test_first_cycle_after_reset();
      "targets": test_targets();
      "vs": test_virtual(8000, 0);
      "nested": test_virtual(3000, 1);
      default: $fatal(1, "unknown test %s", test_name);
    endcase

    wait_idle();
    repeat (20) @(posedge clk);
    $display("checked %0d responses (itlb %0d, dtlb %0d), %0d dropped by reset, %0d AXI reads, %0d error beats, %0d reads answered out of order, %0d AR stall cycles",
             u_itlb.checked + u_dtlb.checked, u_itlb.checked, u_dtlb.checked,
             u_itlb.dropped + u_dtlb.dropped, u_axi.reads, u_axi.error_beats,
             u_axi.reordered_beats, u_axi.ar_stalls);
    $display("results: %0d translations (%0d 4K, %0d 2M, %0d 1G), %0d page faults, %0d access faults",
             u_itlb.result_count[0] + u_dtlb.result_count[0],
             u_itlb.size_count[0] + u_dtlb.size_count[0], u_itlb.size_count[1] + u_dtlb.size_count[1],
             u_itlb.size_count[2] + u_dtlb.size_count[2],
             u_itlb.result_count[1] + u_dtlb.result_count[1],
             u_itlb.result_count[3] + u_dtlb.result_count[3]);
    if (u_itlb.checked + u_dtlb.checked == 0) fail("no response was checked");
    if (random_mix) begin
      for (int r = 0; r < 4; r++) begin
        if (r != RESULT_GUEST_PAGE_FAULT && u_itlb.result_count[r] + u_dtlb.result_count[r] == 0) begin
          fail($sformatf("random traffic produced no response with result %0d", r));
        end
      end
      for (int z = 0; z < 3; z++) begin
        if (u_itlb.size_count[z] + u_dtlb.size_count[z] == 0) begin
          fail($sformatf("random traffic produced no translation of size %0d", z));
        end
      end
    end
    if (u_axi.reads > u_itlb.model_reads + u_dtlb.model_reads) begin
      fail($sformatf("%0d AXI reads, more than the %0d that one uncached walk per request needs",
                     u_axi.reads, u_itlb.model_reads + u_dtlb.model_reads));
    end
    if (error_count != 0) $fatal(1, "TEST FAILED: %0d errors", error_count);
    $display("TEST PASSED");
    $finish;
  end

endmodule
