// Copertino-TLB top-level testbench

module tb_top;

  import cpt_pkg::*;
  import tb_pkg::*;

  // Walk and queueing allowances for the response bound
  localparam int STEP_CYCLES = 16;
  localparam int PIPE_CYCLES = 8;
  localparam int SHOOTDOWN_CYCLES = 300;

  // Memory map of the generated tables
  localparam longint unsigned TABLE_BASE = 64'h0000_0080_0000_0000;
  localparam longint unsigned TABLE_LIMIT = 64'h0000_0080_1000_0000;

  // Clock, resets, cycle count. Rising edges fall on odd multiples of HALF_PERIOD.
  localparam int HALF_PERIOD = 5;
  localparam int SETUP_WINDOW = 0;

  logic            clk = 1'b0;
  logic            rst_n;
  logic            axi_rst_n;
  longint unsigned cycle;
  longint unsigned max_cycles;

  always #HALF_PERIOD clk = ~clk;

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
  logic [NODE_W-1:0]     node_strap = '0;
  logic                  fence_valid;
  fence_req_t            fence_req;
  logic                  itlb_inv_ack;
  logic                  dtlb_inv_ack;
  logic                  psel;
  logic                  penable;
  logic                  pwrite;
  logic [APB_ADDR_W-1:0] paddr;
  logic [APB_DATA_W-1:0] pwdata;
  logic [3:0]            pstrb;
  logic [2:0]            pprot;
  logic                  ring_in_valid;
  logic [FLIT_W-1:0]     ring_in_flit;
  logic                  ring_in_start;
  logic                  ring_out_ready;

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
    .node_id        (node_strap),
    .fence_valid    (fence_valid),
    .fence_ready    (fence_ready),
    .fence_req      (fence_req),
    .fence_done     (fence_done),
    .l1_inv_valid   (l1_inv_valid),
    .l1_inv         (l1_inv),
    .itlb_inv_ack   (itlb_inv_ack),
    .dtlb_inv_ack   (dtlb_inv_ack),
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
    .psel           (psel),
    .penable        (penable),
    .pwrite         (pwrite),
    .paddr          (paddr),
    .pwdata         (pwdata),
    .pstrb          (pstrb),
    .pprot          (pprot),
    .prdata         (prdata),
    .pready         (pready),
    .pslverr        (pslverr),
    .ring_in_valid  (ring_in_valid),
    .ring_in_ready  (ring_in_ready),
    .ring_in_flit   (ring_in_flit),
    .ring_in_start  (ring_in_start),
    .ring_out_valid (ring_out_valid),
    .ring_out_ready (ring_out_ready),
    .ring_out_flit  (ring_out_flit),
    .ring_out_start (ring_out_start),
    .irq            (irq)
  );

  // Both resets as the block's synchronizers pass them on
  logic core_run;
  logic core_steady;
  logic link_run;
  logic link_steady;

  tb_core_reset #(.SETUP_WINDOW(SETUP_WINDOW)) u_core_reset (
    .clk   (clk),
    .rst_n (rst_n),
    .run   (core_run),
    .steady(core_steady)
  );

  tb_core_reset #(.SETUP_WINDOW(SETUP_WINDOW)) u_link_reset (
    .clk   (clk),
    .rst_n (axi_rst_n),
    .run   (link_run),
    .steady(link_steady)
  );

  // L1 ports and memory
  tb_l1_port #(.NAME("itlb")) u_itlb (
    .clk         (clk),
    .core_run    (core_run),
    .core_steady (core_steady),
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
    .core_run    (core_run),
    .core_steady (core_steady),
    .cycle       (cycle),
    .context_prev(context_prev),
    .req_valid   (dtlb_req_valid),
    .req_ready   (dtlb_req_ready),
    .req         (dtlb_req),
    .resp_valid  (dtlb_resp_valid),
    .resp_ready  (dtlb_resp_ready),
    .resp        (dtlb_resp)
  );

  tb_command_agent u_cmd (
    .clk           (clk),
    .core_run      (core_run),
    .core_steady   (core_steady),
    .cycle         (cycle),
    .ctx           (ctx),
    .node_id       (node_strap),
    .fence_valid   (fence_valid),
    .fence_ready   (fence_ready),
    .fence_req     (fence_req),
    .fence_done    (fence_done),
    .l1_inv_valid  (l1_inv_valid),
    .l1_inv        (l1_inv),
    .itlb_inv_ack  (itlb_inv_ack),
    .dtlb_inv_ack  (dtlb_inv_ack),
    .psel          (psel),
    .penable       (penable),
    .pwrite        (pwrite),
    .paddr         (paddr),
    .pwdata        (pwdata),
    .pstrb         (pstrb),
    .pprot         (pprot),
    .prdata        (prdata),
    .pready        (pready),
    .pslverr       (pslverr),
    .ring_in_valid (ring_in_valid),
    .ring_in_ready (ring_in_ready),
    .ring_in_flit  (ring_in_flit),
    .ring_in_start (ring_in_start),
    .ring_out_valid(ring_out_valid),
    .ring_out_ready(ring_out_ready),
    .ring_out_flit (ring_out_flit),
    .ring_out_start(ring_out_start),
    .irq           (irq)
  );

  tb_axi_slave u_axi (
    .clk      (clk),
    .axi_rst_n(axi_rst_n),
    .core_run (core_run),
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
  logic core_run_prev = 1'b0;
  logic link_run_prev = 1'b0;
  logic ar_open = 1'b0;

  always @(posedge clk) begin
    logic [12:0] handshakes;
    handshakes = {itlb_req_ready, dtlb_req_ready, itlb_resp_valid, dtlb_resp_valid, fence_ready,
                  fence_done, l1_inv_valid, axi_arvalid, axi_rready, pready, ring_in_ready,
                  ring_out_valid, irq};

    // An address taken by the last running edge stays valid until ARREADY through a reset of
    // rst_n alone, and may first appear in the first reset cycle, but no later one may. The
    // first two edges of the run are skipped, because the synchronizers start unknown.
    if (axi_rst_n && (ar_open || core_run_prev) && axi_arvalid === 1'b1) handshakes[5] = 1'b0;

    if (!core_run && cycle >= 2) begin
      if (handshakes !== '0) begin
        fail($sformatf("output high or unknown in reset: itlb_req_ready %b dtlb_req_ready %b itlb_resp_valid %b dtlb_resp_valid %b fence_ready %b fence_done %b l1_inv_valid %b arvalid %b rready %b pready %b ring_in_ready %b ring_out_valid %b irq %b",
                       itlb_req_ready, dtlb_req_ready, itlb_resp_valid, dtlb_resp_valid,
                       fence_ready, fence_done, l1_inv_valid, axi_arvalid, axi_rready, pready,
                       ring_in_ready, ring_out_valid, irq));
      end
    end else if (core_run && !core_run_prev && cycle >= 2) begin
      // The readies rise in the cycle after the synchronizer releases
      if ({axi_rready, pready, fence_ready, ring_in_ready} !== '0) begin
        fail($sformatf("ready high or unknown in the cycle the reset synchronizer releases: rready %b pready %b fence_ready %b ring_in_ready %b",
                       axi_rready, pready, fence_ready, ring_in_ready));
      end
    end else if (core_run && core_run_prev && axi_rst_n && link_run && link_run_prev &&
                 axi_rready !== 1'b1) begin
      // The link reset clears RREADY at once, the release goes through the synchronizer
      fail("axi_rready low out of reset");
    end

    ar_open <= axi_rst_n && axi_arvalid === 1'b1 && axi_arready !== 1'b1 &&
               (core_run || core_run_prev || ar_open);
    core_run_prev <= core_run;
    link_run_prev <= link_run;

    if (cycle > max_cycles) begin
      fail($sformatf("watchdog: test still running after %0d cycles", max_cycles));
      $fatal(1, "TEST FAILED: watchdog");
    end
  end

  // Outputs that running neighbours sample change only at a rising edge of clk
  bit          edge_watch = 0;
  int unsigned off_edge_changes = 0;

  function automatic void check_on_edge(string name, logic value);
    if (edge_watch && $time % (2 * HALF_PERIOD) != HALF_PERIOD) begin
      off_edge_changes++;
      fail($sformatf("%s changed to %b between rising edges, %0d time units after the last one",
                     name, value, ($time - HALF_PERIOD) % (2 * HALF_PERIOD)));
    end
  endfunction

  always @(axi_rready) check_on_edge("axi_rready", axi_rready);
  always @(axi_arvalid) check_on_edge("axi_arvalid", axi_arvalid);
  always @(ring_out_valid) check_on_edge("ring_out_valid", ring_out_valid);
  always @(ring_in_ready) check_on_edge("ring_in_ready", ring_in_ready);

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
  // may need a whole walk ahead of ours (four reads single-stage, 24 nested), each read within
  // the slave's worst case plus STEP_CYCLES of walker work, and every response ahead on the
  // port may wait out the longest L1 stall. Single-stage with a 24-cycle read latency this is
  // 2,136 cycles.
  int walk_reads_max;

  function automatic void update_bound();
    longint unsigned bound;
    bound = NUM_SLOTS * walk_reads_max * (u_axi.read_bound() + STEP_CYCLES) +
            NUM_SLOTS * (u_itlb.ready_stall_max + u_dtlb.ready_stall_max + 2) + PIPE_CYCLES;
    u_itlb.response_bound = bound;
    u_dtlb.response_bound = bound;

    // Each command applied while a request waits: the node figure, both L1 acknowledges and
    // one more attempt of every walk ahead
    command_allowance = SHOOTDOWN_CYCLES + 2 * u_cmd.ack_delay_max +
                        NUM_SLOTS * walk_reads_max * (u_axi.read_bound() + STEP_CYCLES);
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
    walk_reads_max = nested ? 24 : 4;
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

  // Two-stage directed cases. Every case takes a VS root index and a G root index of its own,
  // so that the tables it writes were never walked before and no cached entry can go stale.
  localparam longint unsigned G_FLAGS_ALL = PTE_READ | PTE_WRITE | PTE_EXEC | PTE_USER |
                                           PTE_ACCESSED | PTE_DIRTY;
  localparam longint unsigned G_FLAGS_READ = PTE_READ | PTE_USER | PTE_ACCESSED | PTE_DIRTY;
  localparam longint unsigned VS_FLAGS_ALL = PTE_READ | PTE_WRITE | PTE_EXEC | PTE_ACCESSED |
                                            PTE_DIRTY;
  localparam longint unsigned PPN_MASK = (64'h1 << PPN_W) - 1;
  localparam int ALIAS_ROOT_INDEX = 2;

  int unsigned     vs_region;
  int unsigned     g_region;
  longint unsigned alias_next;
  int unsigned     asid_next;
  context_t        vsg_ctx;

  function automatic longint unsigned align_page(longint unsigned page, int level);
    return page & ~((64'h1 << (9 * level)) - 1);
  endfunction

  function automatic l1_req_t vreq(longint unsigned va_page, access_e access, bit mxr = 0,
                                   bit vmxr = 0);
    return make_req(va_page, access, PRIV_S, 1'b1, 1'b0, mxr, vmxr);
  endfunction

  // G table with the table region mapped to itself, and a VS root inside it
  task automatic nested_env();
    g_root = cpt_model_alloc_table(4);
    if (g_root == '1) fail("table region exhausted");
    write_g_pte(TABLE_BASE >> 12, 2, leaf_pte(TABLE_BASE >> 12, G_FLAGS_ALL));
    vs_root = new_table();
    vs_region = 1;
    g_region = 4;
    alias_next = longint'(ALIAS_ROOT_INDEX) << 27;
    asid_next = 16'h41;
    vsg_ctx = '0;
    vsg_ctx.vsatp = make_satp(MODE_SV48, asid_next++, vs_root);
    vsg_ctx.hgatp.mode = MODE_SV48;
    vsg_ctx.hgatp.vmid = 14'h9;
    vsg_ctx.hgatp.ppn = g_root[PPN_W-1:0];
    walk_reads_max = 24;
    set_traffic_knobs(100, 100, 100, 100, 2, 10);
    set_context(vsg_ctx);
  endtask

  function automatic context_t g_only_ctx();
    context_t value = vsg_ctx;
    value.vsatp.mode = MODE_BARE;
    return value;
  endfunction

  // VS alone runs under a VMID and ASID of its own
  function automatic context_t vs_only_ctx();
    context_t value = vsg_ctx;
    value.vsatp.asid = ASID_W'(asid_next++);
    value.hgatp.mode = MODE_BARE;
    value.hgatp.vmid = 14'ha;
    return value;
  endfunction

  function automatic longint unsigned new_vpn();
    if (vs_region >= 512) fail("VS root indices exhausted");
    return vpn_of(vs_region++, 5, 6, 7);
  endfunction

  function automatic longint unsigned new_gpa();
    if (g_region >= 2048) fail("G root indices exhausted");
    return (longint'(g_region++) << 27) | (64'd3 << 18) | (64'd4 << 9) | 64'd5;
  endfunction

  function automatic void map_vs(longint unsigned vpn, int level, longint unsigned gpa_page,
                                 longint unsigned flags);
    write_pte(vs_root, vpn, level, leaf_pte(align_page(gpa_page, level), flags));
  endfunction

  function automatic void map_g(longint unsigned gpa_page, int level, longint unsigned flags);
    write_g_pte(align_page(gpa_page, level), level, leaf_pte(random_ppn(level), flags));
  endfunction

  function automatic longint unsigned g_pte_address(longint unsigned gpa_page, int level);
    longint unsigned address;
    address = cpt_model_pte_address(g_root, 1, gpa_page << 12, level);
    if (address == '1) begin
      fail($sformatf("no G-stage path to level %0d for GPA page %h", level, gpa_page));
    end
    return address;
  endfunction

  // Give the VS table at a level on the path of vpn a new GPA page, whose G-stage PTE is
  // g_pte_flags with the table as its PPN, and point the VS entry above at that page.
  // Every PTE below must be written first, because pte_address follows host pointers.
  function automatic longint unsigned alias_vs_table(longint unsigned vpn, int level,
                                                      longint unsigned g_pte_flags);
    longint unsigned pointer_address;
    longint unsigned pointer;
    longint unsigned alias_page;
    pointer_address = pte_address(vs_root, vpn, level + 1);
    pointer = cpt_model_mem_read(pointer_address);
    alias_page = alias_next++;
    write_g_pte(alias_page, 0, (((pointer >> 10) & PPN_MASK) << 10) | g_pte_flags);
    cpt_model_mem_write(pointer_address, (pointer & ~(PPN_MASK << 10)) | (alias_page << 10));
    return alias_page;
  endfunction

  // A case whose guest-page fault must carry the GPA page and implicit bit that it means
  task automatic guest_case(string name, int port, l1_req_t request, result_e intended,
                            longint unsigned gpa_page = 0, bit implicit = 0,
                            int label = LABEL_NONE);
    l1_resp_t expected;
    int reads;
    expected = model_expect(ctx, request, reads);
    if (intended == RESULT_GUEST_PAGE_FAULT &&
        (expected.gpa_page != gpa_page[PN_W-1:0] || expected.implicit_access != implicit)) begin
      fail($sformatf("case %s: model gives gpa_page %h implicit %b, the case means %h %b", name,
                     expected.gpa_page, expected.implicit_access, gpa_page[PN_W-1:0], implicit));
    end
    run_case(name, port, request, intended, label);
  endtask

  // A VS 4 KiB page over a G 4 KiB page with the given G flags
  function automatic longint unsigned nested_page(output longint unsigned gpa,
                                                  input longint unsigned g_flags = G_FLAGS_ALL,
                                                  input longint unsigned vs_flags = VS_FLAGS_ALL);
    longint unsigned vpn;
    vpn = new_vpn();
    gpa = new_gpa();
    map_vs(vpn, 0, gpa, vs_flags);
    map_g(gpa, 0, g_flags);
    return vpn;
  endfunction

  task automatic test_nested_faults();
    longint unsigned vpn;
    longint unsigned gpa;
    longint unsigned pte;
    longint unsigned address;
    longint unsigned alias_page;
    longint unsigned root;
    context_t other;
    int reserved_bits[4] = '{54, 61, 62, 63};
    string kinds[3] = '{"invalid", "W without R", "reserved bit"};

    nested_env();

    // G-stage PTE faults on the final GPA, at each level
    for (int level = 3; level >= 0; level--) begin
      for (int kind = 0; kind < 3; kind++) begin
        vpn = new_vpn();
        gpa = new_gpa();
        map_vs(vpn, 0, gpa, VS_FLAGS_ALL);
        pte = leaf_pte(random_ppn(level), G_FLAGS_ALL);
        case (kind)
          0: pte &= ~PTE_VALID;
          1: pte = (pte & ~(PTE_READ | PTE_EXEC)) | PTE_WRITE;
          default: pte |= 64'h1 << reserved_bits[level];
        endcase
        write_g_pte(align_page(gpa, level), level, pte);
        guest_case($sformatf("G %s at level %0d", kinds[kind], level), kind % 2,
                   vreq(vpn, ACCESS_LOAD), RESULT_GUEST_PAGE_FAULT, gpa);
      end
    end

    // G-stage pointers with D, A or U, a pointer at level 0, misaligned G superpages
    for (int level = 3; level >= 1; level--) begin
      longint unsigned flag = level == 3 ? PTE_DIRTY : (level == 2 ? PTE_ACCESSED : PTE_USER);
      vpn = nested_page(gpa);
      address = g_pte_address(gpa, level);
      cpt_model_mem_write(address, cpt_model_mem_read(address) | flag);
      guest_case($sformatf("G pointer at level %0d with flag %h", level, flag), level % 2,
                 vreq(vpn, ACCESS_LOAD), RESULT_GUEST_PAGE_FAULT, gpa);
    end
    vpn = new_vpn();
    gpa = new_gpa();
    map_vs(vpn, 0, gpa, VS_FLAGS_ALL);
    write_g_pte(gpa, 0, (random_ppn(0) << 10) | PTE_VALID);
    guest_case("G pointer at level 0", 1, vreq(vpn, ACCESS_STORE), RESULT_GUEST_PAGE_FAULT, gpa);
    for (int level = 1; level <= 3; level++) begin
      vpn = new_vpn();
      gpa = new_gpa();
      map_vs(vpn, 0, gpa, VS_FLAGS_ALL);
      write_g_pte(align_page(gpa, level), level,
                  leaf_pte(random_ppn(level) | (64'h1 << (9 * level - 9)), G_FLAGS_ALL));
      guest_case($sformatf("misaligned G leaf at level %0d", level), 0, vreq(vpn, ACCESS_FETCH),
                 RESULT_GUEST_PAGE_FAULT, gpa);
    end

    // The stage-1 check ranks above a fault in the final G-stage walk
    vpn = new_vpn();
    gpa = new_gpa();
    map_vs(vpn, 0, gpa, PTE_READ | PTE_ACCESSED);
    write_g_pte(gpa, 0, leaf_pte(random_ppn(0), G_FLAGS_ALL) & ~PTE_VALID);
    guest_case("G invalid under a VS store fault", 0, vreq(vpn, ACCESS_STORE), RESULT_PAGE_FAULT);
    guest_case("G invalid under a VS load", 1, vreq(vpn, ACCESS_LOAD), RESULT_GUEST_PAGE_FAULT,
               gpa);

    // U clear at the G leaf: every G-stage access counts as U-mode
    vpn = nested_page(gpa, G_FLAGS_ALL & ~PTE_USER);
    guest_case("G leaf without U, load", 0, vreq(vpn, ACCESS_LOAD), RESULT_GUEST_PAGE_FAULT, gpa);
    guest_case("G leaf without U, fetch", 1, vreq(vpn, ACCESS_FETCH), RESULT_GUEST_PAGE_FAULT,
               gpa);

    // Execute-only G leaf: sstatus.MXR makes it readable, vsstatus.MXR does not
    vpn = nested_page(gpa, PTE_EXEC | PTE_USER | PTE_ACCESSED | PTE_DIRTY);
    guest_case("G execute-only, load", 0, vreq(vpn, ACCESS_LOAD), RESULT_GUEST_PAGE_FAULT, gpa);
    guest_case("G execute-only, load with vsstatus.MXR", 1, vreq(vpn, ACCESS_LOAD, 0, 1),
               RESULT_GUEST_PAGE_FAULT, gpa);
    guest_case("G execute-only, load with sstatus.MXR", 0, vreq(vpn, ACCESS_LOAD, 1), RESULT_OK);
    guest_case("G execute-only, fetch", 0, vreq(vpn, ACCESS_FETCH), RESULT_OK);
    guest_case("G execute-only, store", 1, vreq(vpn, ACCESS_STORE, 1), RESULT_GUEST_PAGE_FAULT,
               gpa);
    guest_case("G execute-only, load again", 1, vreq(vpn, ACCESS_LOAD), RESULT_GUEST_PAGE_FAULT,
               gpa);

    // Read-only G leaf
    vpn = nested_page(gpa, G_FLAGS_READ);
    guest_case("G read-only, store", 1, vreq(vpn, ACCESS_STORE), RESULT_GUEST_PAGE_FAULT, gpa);
    guest_case("G read-only, fetch", 0, vreq(vpn, ACCESS_FETCH), RESULT_GUEST_PAGE_FAULT, gpa);
    guest_case("G read-only, fetch with sstatus.MXR", 0, vreq(vpn, ACCESS_FETCH, 1),
               RESULT_GUEST_PAGE_FAULT, gpa);
    guest_case("G read-only, load", 1, vreq(vpn, ACCESS_LOAD), RESULT_OK);

    // Read-write G leaf without X
    vpn = nested_page(gpa, G_FLAGS_ALL & ~PTE_EXEC);
    guest_case("G without X, fetch", 0, vreq(vpn, ACCESS_FETCH), RESULT_GUEST_PAGE_FAULT, gpa);
    guest_case("G without X, store", 1, vreq(vpn, ACCESS_STORE), RESULT_OK);
    guest_case("G without X, fetch with sstatus.MXR", 0, vreq(vpn, ACCESS_FETCH, 1),
               RESULT_GUEST_PAGE_FAULT, gpa);

    // A and D clear at the G leaf
    vpn = nested_page(gpa, G_FLAGS_ALL & ~PTE_ACCESSED);
    guest_case("G A clear, load", 1, vreq(vpn, ACCESS_LOAD), RESULT_GUEST_PAGE_FAULT, gpa);
    guest_case("G A clear, fetch", 0, vreq(vpn, ACCESS_FETCH), RESULT_GUEST_PAGE_FAULT, gpa);
    guest_case("G A clear, store", 1, vreq(vpn, ACCESS_STORE), RESULT_GUEST_PAGE_FAULT, gpa);
    vpn = nested_page(gpa, G_FLAGS_ALL & ~PTE_DIRTY);
    guest_case("G D clear, store", 0, vreq(vpn, ACCESS_STORE), RESULT_GUEST_PAGE_FAULT, gpa);
    guest_case("G D clear, load", 1, vreq(vpn, ACCESS_LOAD), RESULT_OK);
    guest_case("G D clear, store again", 0, vreq(vpn, ACCESS_STORE), RESULT_GUEST_PAGE_FAULT, gpa);

    // G regime: PTE faults and permissions on the GPA itself
    set_context(g_only_ctx());
    gpa = new_gpa();
    write_g_pte(align_page(gpa, 1), 1, leaf_pte(random_ppn(1), G_FLAGS_ALL) & ~PTE_VALID);
    guest_case("G only, invalid at level 1", 0, vreq(gpa, ACCESS_LOAD), RESULT_GUEST_PAGE_FAULT,
               gpa);
    gpa = new_gpa();
    write_g_pte(gpa, 0, leaf_pte(random_ppn(0), G_FLAGS_ALL) | (64'h1 << 62));
    guest_case("G only, PBMT at level 0", 1, vreq(gpa, ACCESS_FETCH), RESULT_GUEST_PAGE_FAULT,
               gpa);
    gpa = new_gpa();
    write_g_pte(align_page(gpa, 2), 2, leaf_pte(random_ppn(2) | (64'h1 << 9), G_FLAGS_ALL));
    guest_case("G only, misaligned 1G leaf", 0, vreq(gpa, ACCESS_LOAD), RESULT_GUEST_PAGE_FAULT,
               gpa);
    gpa = new_gpa();
    map_g(gpa, 0, G_FLAGS_READ);
    guest_case("G only, read-only load", 1, vreq(gpa, ACCESS_LOAD), RESULT_OK);
    guest_case("G only, read-only store", 0, vreq(gpa, ACCESS_STORE), RESULT_GUEST_PAGE_FAULT,
               gpa);
    gpa = new_gpa();
    map_g(gpa, 0, PTE_EXEC | PTE_USER | PTE_ACCESSED);
    guest_case("G only, execute-only load", 1, vreq(gpa, ACCESS_LOAD, 0, 1),
               RESULT_GUEST_PAGE_FAULT, gpa);
    guest_case("G only, execute-only load with sstatus.MXR", 0, vreq(gpa, ACCESS_LOAD, 1),
               RESULT_OK);

    // G regime: GPA bits 63:50 fault at lookup
    gpa = new_gpa();
    map_g(gpa, 0, G_FLAGS_ALL);
    guest_case("G only, GPA bit 50", 1, vreq(gpa | (64'h1 << 38), ACCESS_LOAD),
               RESULT_GUEST_PAGE_FAULT, gpa, 0, LABEL_LOOKUP);
    guest_case("G only, GPA bit 63", 0, vreq(gpa | (64'h1 << 51), ACCESS_STORE),
               RESULT_GUEST_PAGE_FAULT, gpa, 0, LABEL_LOOKUP);
    guest_case("G only, GPA below 2^50", 1, vreq(gpa, ACCESS_STORE), RESULT_OK);
    set_context(vsg_ctx);

    // A VS leaf giving a GPA at or above 2^50. The GPA with the top bits cleared is mapped,
    // so that a walker dropping them would translate instead of faulting.
    vpn = new_vpn();
    gpa = new_gpa();
    map_vs(vpn, 0, gpa | (64'h1 << 38), VS_FLAGS_ALL);
    map_g(gpa, 0, G_FLAGS_ALL);
    guest_case("VS 4K leaf above 2^50", 0, vreq(vpn, ACCESS_LOAD), RESULT_GUEST_PAGE_FAULT, gpa);
    vpn = vpn_of(vs_region++, 5, 6, 0) + 9;
    gpa = align_page(new_gpa(), 1);
    map_vs(vpn, 1, gpa | (64'h1 << 43), PTE_READ | PTE_ACCESSED);
    map_g(gpa + 9, 0, G_FLAGS_ALL);
    guest_case("VS 2M leaf above 2^50, load", 1, vreq(vpn, ACCESS_LOAD),
               RESULT_GUEST_PAGE_FAULT, gpa + 9);
    guest_case("VS 2M leaf above 2^50, store", 0, vreq(vpn, ACCESS_STORE), RESULT_PAGE_FAULT);

    // A VS table pointer giving a table at or above 2^50: the implicit read faults
    for (int level = 3; level >= 1; level -= 2) begin
      vpn = nested_page(gpa);
      address = pte_address(vs_root, vpn, level);
      pte = cpt_model_mem_read(address);
      cpt_model_mem_write(address, pte | (64'h1 << (10 + 38 + level)));
      guest_case($sformatf("VS pointer at level %0d above 2^50", level), level % 2,
                 vreq(vpn, ACCESS_LOAD), RESULT_GUEST_PAGE_FAULT, (pte >> 10) & PPN_MASK, 1);
    end
    other = vsg_ctx;
    other.vsatp = make_satp(MODE_SV48, asid_next++, vs_root | (64'h1 << 40));
    set_context(other);
    vpn = nested_page(gpa);
    guest_case("vsatp root above 2^50", 0, vreq(vpn, ACCESS_LOAD), RESULT_GUEST_PAGE_FAULT,
               vs_root, 1);

    // Implicit reads: a VS table page mapped at the G stage without R, A or U, or not at all
    root = new_table();
    vpn = new_vpn();
    gpa = new_gpa();
    write_pte(root, vpn, 0, leaf_pte(gpa, VS_FLAGS_ALL));
    map_g(gpa, 0, G_FLAGS_ALL);
    alias_page = alias_next++;
    write_g_pte(alias_page, 0, (root << 10) | PTE_EXEC | PTE_USER | PTE_ACCESSED | PTE_VALID);
    other.vsatp = make_satp(MODE_SV48, asid_next++, alias_page);
    set_context(other);
    guest_case("VS root page execute-only at G, load with sstatus.MXR", 1,
               vreq(vpn, ACCESS_LOAD, 1), RESULT_GUEST_PAGE_FAULT, alias_page, 1);
    set_context(vsg_ctx);

    vpn = nested_page(gpa);
    alias_page = alias_vs_table(vpn, 2, PTE_READ | PTE_USER | PTE_VALID);
    guest_case("VS level 2 table with G A clear", 0, vreq(vpn, ACCESS_LOAD),
               RESULT_GUEST_PAGE_FAULT, alias_page, 1);
    vpn = nested_page(gpa);
    alias_page = alias_vs_table(vpn, 1, PTE_READ | PTE_ACCESSED | PTE_DIRTY | PTE_VALID);
    guest_case("VS level 1 table with G U clear", 1, vreq(vpn, ACCESS_FETCH),
               RESULT_GUEST_PAGE_FAULT, alias_page, 1);
    vpn = nested_page(gpa);
    alias_page = alias_vs_table(vpn, 0, PTE_EXEC | PTE_USER | PTE_ACCESSED | PTE_VALID);
    guest_case("VS level 0 table with G execute-only, store", 0, vreq(vpn, ACCESS_STORE, 1),
               RESULT_GUEST_PAGE_FAULT, alias_page, 1);
    vpn = nested_page(gpa);
    alias_page = alias_vs_table(vpn, 0, PTE_READ | PTE_USER | PTE_ACCESSED);
    guest_case("VS level 0 table with G PTE invalid", 1, vreq(vpn, ACCESS_LOAD),
               RESULT_GUEST_PAGE_FAULT, alias_page, 1);
    vpn = nested_page(gpa);
    alias_page = alias_vs_table(vpn, 1, G_FLAGS_READ | PTE_VALID);
    guest_case("VS level 1 table with G read-only", 0, vreq(vpn, ACCESS_STORE), RESULT_OK);

    // AXI errors on the implicit G-stage walk, on a VS PTE and on the final G leaf
    vpn = nested_page(gpa);
    alias_page = alias_vs_table(vpn, 1, G_FLAGS_READ | PTE_VALID);
    cpt_model_mem_set_error(g_pte_address(alias_page, 0), int'(AXI_RESP_SLVERR));
    guest_case("SLVERR on the G leaf of a VS table page", 1, vreq(vpn, ACCESS_LOAD),
               RESULT_ACCESS_FAULT);
    vpn = nested_page(gpa);
    cpt_model_mem_set_error(pte_address(vs_root, vpn, 2), int'(AXI_RESP_DECERR));
    guest_case("DECERR on a VS PTE", 0, vreq(vpn, ACCESS_LOAD), RESULT_ACCESS_FAULT);
    vpn = nested_page(gpa);
    cpt_model_mem_set_error(g_pte_address(gpa, 0), int'(AXI_RESP_SLVERR));
    guest_case("SLVERR on the final G leaf", 1, vreq(vpn, ACCESS_LOAD), RESULT_ACCESS_FAULT);

    check_latency(LABEL_LOOKUP, "lookup-time guest-page fault", 3, 3);
  endtask

  task automatic test_nested_pages();
    longint unsigned vpn;
    longint unsigned gpa;
    longint unsigned offsets[8];
    int reads;

    nested_env();

    // VS 2M over G 4K: each page of the VS leaf gets a 4K entry of its own, and hits later
    vpn = vpn_of(vs_region++, 9, 10, 0);
    gpa = align_page(new_gpa(), 1);
    map_vs(vpn, 1, gpa, VS_FLAGS_ALL);
    foreach (offsets[i]) begin
      offsets[i] = 64'd3 + 64'd61 * i;
      map_g(gpa + offsets[i], 0, i == 5 ? G_FLAGS_READ : G_FLAGS_ALL);
    end
    foreach (offsets[i]) begin
      run_case($sformatf("VS 2M over G 4K, page %0d", offsets[i]), i % 2,
               vreq(vpn + offsets[i], i % 3 == 0 && i != 5 ? ACCESS_STORE : ACCESS_LOAD),
               RESULT_OK);
    end
    for (int round = 0; round < 2; round++) begin
      foreach (offsets[i]) begin
        run_case($sformatf("VS 2M over G 4K, page %0d hit", offsets[i]), (i + round) % 2,
                 vreq(vpn + offsets[i], ACCESS_LOAD), RESULT_OK, LABEL_HIT_4K);
      end
    end
    guest_case("VS 2M over G 4K, store to the read-only G page", 0,
               vreq(vpn + offsets[5], ACCESS_STORE), RESULT_GUEST_PAGE_FAULT, gpa + offsets[5]);
    guest_case("VS 2M over G 4K, page without a G leaf", 1, vreq(vpn + 500, ACCESS_LOAD),
               RESULT_GUEST_PAGE_FAULT, gpa + 500);

    // VS 4K over G 1G
    vpn = new_vpn();
    gpa = new_gpa();
    map_vs(vpn, 0, gpa, VS_FLAGS_ALL);
    map_g(gpa, 2, G_FLAGS_ALL);
    run_case("VS 4K over G 1G", 0, vreq(vpn, ACCESS_STORE), RESULT_OK);
    run_case("VS 4K over G 1G hit", 1, vreq(vpn, ACCESS_LOAD), RESULT_OK, LABEL_HIT_4K);

    // VS 1G over G 2M: entries of 2 MiB
    vpn = vpn_of(vs_region++, 11, 0, 0);
    gpa = align_page(new_gpa(), 2);
    map_vs(vpn, 2, gpa, VS_FLAGS_ALL);
    map_g(gpa + (64'd17 << 9), 1, G_FLAGS_ALL);
    map_g(gpa + (64'd300 << 9), 1, G_FLAGS_ALL);
    run_case("VS 1G over G 2M", 0, vreq(vpn + (64'd17 << 9) + 33, ACCESS_LOAD), RESULT_OK);
    run_case("VS 1G over G 2M, other page of the 2M", 1,
             vreq(vpn + (64'd17 << 9) + 400, ACCESS_LOAD), RESULT_OK, LABEL_HIT_2M);
    run_case("VS 1G over G 2M, other 2M of the VS leaf", 0,
             vreq(vpn + (64'd300 << 9) + 1, ACCESS_STORE), RESULT_OK);
    guest_case("VS 1G over G 2M, 2M without a G leaf", 1,
               vreq(vpn + (64'd301 << 9), ACCESS_LOAD), RESULT_GUEST_PAGE_FAULT,
               gpa + (64'd301 << 9));

    // 512 GiB leaves at either stage
    vpn = vpn_of(vs_region++, 0, 0, 0);
    gpa = align_page(new_gpa(), 3);
    map_vs(vpn, 3, gpa, VS_FLAGS_ALL);
    map_g(gpa + (64'd77 << 18), 2, G_FLAGS_ALL);
    run_case("VS 512G over G 1G", 0, vreq(vpn + (64'd77 << 18) + 12345, ACCESS_LOAD), RESULT_OK);
    run_case("VS 512G over G 1G, other page of the 1G", 1,
             vreq(vpn + (64'd77 << 18) + 99999, ACCESS_LOAD), RESULT_OK, LABEL_HIT_1G);

    vpn = new_vpn();
    gpa = new_gpa();
    map_vs(vpn, 0, gpa, VS_FLAGS_ALL);
    map_g(gpa, 3, G_FLAGS_ALL);
    run_case("VS 4K over G 512G", 1, vreq(vpn, ACCESS_FETCH), RESULT_OK);
    run_case("VS 4K over G 512G hit", 0, vreq(vpn, ACCESS_LOAD), RESULT_OK, LABEL_HIT_4K);

    vpn = vpn_of(vs_region++, 13, 0, 0);
    gpa = align_page(new_gpa(), 2);
    map_vs(vpn, 2, gpa, VS_FLAGS_ALL);
    map_g(gpa, 3, G_FLAGS_ALL);
    run_case("VS 1G over G 512G", 0, vreq(vpn + 5000, ACCESS_LOAD), RESULT_OK);
    run_case("VS 1G over G 512G, other page of the 1G", 1, vreq(vpn + 200000, ACCESS_STORE),
             RESULT_OK, LABEL_HIT_1G);

    vpn = vpn_of(vs_region++, 0, 0, 0);
    gpa = align_page(new_gpa(), 3);
    map_vs(vpn, 3, gpa, VS_FLAGS_ALL);
    map_g(gpa, 3, G_FLAGS_ALL);
    run_case("VS 512G over G 512G", 1, vreq(vpn + (64'd5 << 18) + 7, ACCESS_LOAD), RESULT_OK);
    run_case("VS 512G over G 512G, other page of the 1G", 0,
             vreq(vpn + (64'd5 << 18) + 100000, ACCESS_LOAD), RESULT_OK, LABEL_HIT_1G);
    run_case("VS 512G over G 512G, other 1G", 1, vreq(vpn + (64'd400 << 18) + 3, ACCESS_LOAD),
             RESULT_OK);

    // VS 2M over G 2M, with the two leaves offset so that the entry is still one 2M page
    vpn = vpn_of(vs_region++, 20, 21, 0);
    gpa = align_page(new_gpa(), 1);
    map_vs(vpn, 1, gpa, VS_FLAGS_ALL);
    map_g(gpa, 1, G_FLAGS_ALL);
    run_case("VS 2M over G 2M", 0, vreq(vpn + 300, ACCESS_LOAD), RESULT_OK);
    run_case("VS 2M over G 2M, other page", 1, vreq(vpn + 12, ACCESS_LOAD), RESULT_OK,
             LABEL_HIT_2M);

    // G regime, hgatp Sv48x4 with vsatp Bare
    set_context(g_only_ctx());
    gpa = align_page(new_gpa(), 3);
    map_g(gpa, 3, G_FLAGS_ALL);
    run_case("G only 512G", 0, vreq(gpa + 123456789, ACCESS_LOAD), RESULT_OK);
    run_case("G only 512G, other page of the 1G", 1,
             vreq(align_page(gpa + 123456789, 2) + 77, ACCESS_STORE), RESULT_OK, LABEL_HIT_1G);
    gpa = new_gpa();
    map_g(gpa, 1, G_FLAGS_ALL);
    run_case("G only 2M", 1, vreq(gpa, ACCESS_FETCH), RESULT_OK);
    run_case("G only 2M, other page", 0, vreq(align_page(gpa, 1) + 300, ACCESS_LOAD), RESULT_OK,
             LABEL_HIT_2M);
    gpa = new_gpa();
    map_g(gpa, 0, G_FLAGS_ALL);
    run_case("G only 4K", 0, vreq(gpa, ACCESS_STORE), RESULT_OK);
    run_case("G only 4K hit", 1, vreq(gpa, ACCESS_LOAD), RESULT_OK, LABEL_HIT_4K);

    // VS regime, vsatp Sv48 with hgatp Bare: a leaf above 2^50 is a host address
    set_context(vs_only_ctx());
    vpn = new_vpn();
    map_vs(vpn, 0, random_ppn(0), VS_FLAGS_ALL);
    run_case("VS only 4K", 0, vreq(vpn, ACCESS_LOAD), RESULT_OK);
    run_case("VS only 4K hit", 1, vreq(vpn, ACCESS_STORE), RESULT_OK, LABEL_HIT_4K);
    vpn = vpn_of(vs_region++, 14, 15, 0);
    map_vs(vpn, 1, random_ppn(1), VS_FLAGS_ALL);
    run_case("VS only 2M", 1, vreq(vpn + 100, ACCESS_FETCH), RESULT_OK);
    run_case("VS only 2M, other page", 0, vreq(vpn + 101, ACCESS_LOAD), RESULT_OK, LABEL_HIT_2M);
    vpn = new_vpn();
    map_vs(vpn, 0, (64'h1 << 42) | 64'h5_4321, VS_FLAGS_ALL);
    run_case("VS only, leaf above 2^50", 1, vreq(vpn, ACCESS_LOAD), RESULT_OK);
    set_context(vsg_ctx);

    // A hit whose G-stage check fails goes to the walker for its GPA
    vpn = nested_page(gpa, G_FLAGS_READ);
    run_case("G read-only, load", 0, vreq(vpn, ACCESS_LOAD), RESULT_OK);
    run_case("G read-only, load hit", 1, vreq(vpn, ACCESS_LOAD), RESULT_OK, LABEL_HIT_4K);
    guest_case("G read-only, store on the cached page", 1, vreq(vpn, ACCESS_STORE),
               RESULT_GUEST_PAGE_FAULT, gpa);
    guest_case("G read-only, store on the cached page again", 0, vreq(vpn, ACCESS_STORE),
               RESULT_GUEST_PAGE_FAULT, gpa);

    // A load and a store on one page share one nested walk, first missing in the same cycle,
    // then with the store arriving during the walk. Each still gets its own check.
    for (int variant = 0; variant < 2; variant++) begin
      l1_req_t load_request;
      l1_req_t store_request;
      longint unsigned vs_leaf;
      longint unsigned g_leaf;
      int unsigned reads_before;
      vpn = nested_page(gpa, G_FLAGS_READ);
      vs_leaf = pte_address(vs_root, vpn, 0);
      g_leaf = g_pte_address(gpa, 0);
      load_request = vreq(vpn, ACCESS_LOAD);
      store_request = vreq(vpn, ACCESS_STORE);
      if (model_expect(ctx, load_request, reads).result != RESULT_OK) begin
        fail("joined nested load: model faults");
      end
      if (model_expect(ctx, store_request, reads).result != RESULT_GUEST_PAGE_FAULT) begin
        fail("joined nested store: model gives no guest-page fault");
      end
      u_axi.clear_stats();
      set_traffic_knobs(100, 100, 100, 100, 10, 20);
      reads_before = u_axi.reads;
      u_dtlb.push(load_request);
      if (variant == 1) begin
        for (int waited = 0; u_axi.reads == reads_before; waited++) begin
          if (waited > 2000) begin
            fail("joined nested miss: the load made no AXI read");
            break;
          end
          @(posedge clk);
        end
        @(negedge clk);
      end
      u_itlb.push(store_request);
      wait_idle();
      if (u_axi.reads_of(vs_leaf) != 1 || u_axi.reads_of(g_leaf) != 1) begin
        fail($sformatf("joined nested %s: VS leaf read %0d times, G leaf %0d, one walk expected",
                       variant == 0 ? "misses" : "miss during the walk",
                       u_axi.reads_of(vs_leaf), u_axi.reads_of(g_leaf)));
      end
      set_traffic_knobs(100, 100, 100, 100, 2, 10);
    end

    check_latency(LABEL_HIT_4K, "4K nested hit", 3, 3);
    check_latency(LABEL_HIT_2M, "2M nested hit", 3, 4);
    check_latency(LABEL_HIT_1G, "1G nested hit", 3, 3);
  endtask

  // Average walker reads per nested walk for random accesses over a 1 GiB guest region. The
  // range roots stay disabled, so that no range search adds reads or answers a request.
  // Requests go one at a time, so every AXI read belongs to the request in flight, and a
  // request that read anything counts as one walk.
  localparam longint unsigned REGION_PAGES = 64'h1 << 18;
  localparam longint unsigned GUEST_REGION_BASE = 64'h1 << 20;

  real nested_reads_per_walk[2];

  // A batch above 1 offers that many misses at once, so that four walks run
  // together and share the walk caches. Every page of the batch is distinct, so
  // each one needs its own walk.
  task automatic measure_nested_walks(int setup, int g_level, int unsigned count,
                                      int unsigned batch = 1);
    longint unsigned va_base;
    longint unsigned vs_first;
    longint unsigned vs_end;
    longint unsigned pages[$];
    longint unsigned gpas[$];
    bit              used[longint unsigned];
    bit              g_mapped[longint unsigned];
    context_t        value;
    int unsigned     walks;
    longint unsigned walk_reads;

    walks = 0;
    walk_reads = 0;
    va_base = vpn_of(7 + setup, 0, 0, 0);
    g_root = cpt_model_alloc_table(4);
    if (g_root == '1) fail("table region exhausted");
    vs_root = new_table();
    vs_first = vs_root;

    // VS 4K leaves for the pages to be touched, each to a random GPA page of the region.
    // The other pages stay unmapped, since no walk reads their PTEs.
    while (pages.size() < count) begin
      longint unsigned offset;
      longint unsigned gpa;
      offset = (rng_next() >> 11) % REGION_PAGES;
      if (used.exists(offset)) continue;
      used[offset] = 1;
      gpa = GUEST_REGION_BASE + (rng_next() >> 11) % REGION_PAGES;
      pages.push_back(va_base + offset);
      gpas.push_back(gpa);
      write_pte(vs_root, va_base + offset, 0,
                leaf_pte(gpa, PTE_READ | PTE_WRITE | PTE_ACCESSED | PTE_DIRTY));
    end
    vs_end = new_table();

    // G leaves of the setup size: VS table pages to themselves, guest pages to random hosts
    for (longint unsigned page = vs_first; page < vs_end; page++) begin
      longint unsigned key = align_page(page, g_level);
      if (!g_mapped.exists(key)) begin
        g_mapped[key] = 1;
        write_g_pte(key, g_level, leaf_pte(key, G_FLAGS_ALL));
      end
    end
    if (g_level == 1) begin
      for (longint unsigned page = 0; page < REGION_PAGES; page += 512) begin
        write_g_pte(GUEST_REGION_BASE + page, 1, leaf_pte(random_ppn(1), G_FLAGS_ALL));
      end
    end else begin
      foreach (gpas[i]) begin
        if (!g_mapped.exists(gpas[i])) begin
          g_mapped[gpas[i]] = 1;
          write_g_pte(gpas[i], 0, leaf_pte(random_ppn(0), G_FLAGS_ALL));
        end
      end
    end

    value = '0;
    value.vsatp = make_satp(MODE_SV48, 16'h100 + setup, vs_root);
    value.hgatp.mode = MODE_SV48;
    value.hgatp.vmid = VMID_W'(14'h20 + setup);
    value.hgatp.ppn = g_root[PPN_W-1:0];
    set_context(value);
    set_traffic_knobs(100, 100, 100, 100, 2, 6);

    for (int first = 0; batch > 1 && first < pages.size(); first += batch) begin
      int unsigned last;
      int unsigned model_sum;
      int unsigned reads_before;
      last = (first + batch < pages.size()) ? first + batch : pages.size();
      model_sum = 0;
      reads_before = u_axi.reads;
      for (int unsigned i = first; i < last; i++) begin
        l1_req_t request;
        l1_resp_t expected;
        int model_reads;
        request = vreq(pages[i], i % 3 == 0 ? ACCESS_STORE : ACCESS_LOAD);
        expected = model_expect(ctx, request, model_reads);
        if (expected.result != RESULT_OK) fail($sformatf("model faults on %s", req_text(request)));
        model_sum += model_reads;
        push(i % 2, request);
      end
      wait_idle();
      if (u_axi.reads - reads_before > model_sum) begin
        fail($sformatf("%0d reads for a batch of %0d walks, without caches they need %0d",
                       u_axi.reads - reads_before, last - first, model_sum));
      end
      walks += last - first;
      walk_reads += u_axi.reads - reads_before;
    end

    foreach (pages[i]) begin
      l1_req_t request;
      l1_resp_t expected;
      int model_reads;
      int unsigned reads_before;
      if (batch > 1) break;
      request = vreq(pages[i], i % 3 == 0 ? ACCESS_STORE : ACCESS_LOAD);
      expected = model_expect(ctx, request, model_reads);
      if (expected.result != RESULT_OK) fail($sformatf("model faults on %s", req_text(request)));
      reads_before = u_axi.reads;
      push(i % 2, request);
      wait_idle();
      if (u_axi.reads - reads_before > model_reads) begin
        fail($sformatf("walk of %0d reads for %s, a walk without caches needs %0d",
                       u_axi.reads - reads_before, req_text(request), model_reads));
      end
      if (u_axi.reads != reads_before) begin
        walks++;
        walk_reads += u_axi.reads - reads_before;
      end
    end

    $display("setup %0d: %0d accesses, %0d walks, %0d reads", setup, pages.size(), walks,
             walk_reads);
    if (walks == 0) begin
      fail("no nested walk measured");
      nested_reads_per_walk[setup] = 0.0;
    end else begin
      nested_reads_per_walk[setup] = real'(walk_reads) / real'(walks);
    end
  endtask

  task automatic test_nested_targets();
    int unsigned count;
    if (!$value$plusargs("walks=%d", count)) count = 2000;
    walk_reads_max = 24;
    measure_nested_walks(0, 1, count);
    measure_nested_walks(1, 0, count);
    $display("TARGET nested_reads_per_walk=%0.2f (VS 4K / G 2M, range walker off)",
             nested_reads_per_walk[0]);
    $display("TARGET nested_reads_per_walk=%0.2f (VS 4K / G 4K, range walker off)",
             nested_reads_per_walk[1]);
    if (nested_reads_per_walk[0] > 8.0) begin
      fail($sformatf("%0.2f reads per nested walk with VS 4K over G 2M, the target is 8",
                     nested_reads_per_walk[0]));
    end
  endtask

  // The same measurement with eight misses offered at once
  task automatic test_nested_targets_concurrent();
    int unsigned count;
    if (!$value$plusargs("walks=%d", count)) count = 2000;
    walk_reads_max = 24;
    measure_nested_walks(0, 1, count, NUM_SLOTS);
    measure_nested_walks(1, 0, count, NUM_SLOTS);
    $display("TARGET nested_reads_per_walk_concurrent=%0.2f (VS 4K / G 2M, %0d misses at once)",
             nested_reads_per_walk[0], NUM_SLOTS);
    $display("TARGET nested_reads_per_walk_concurrent=%0.2f (VS 4K / G 4K, %0d misses at once)",
             nested_reads_per_walk[1], NUM_SLOTS);
    if (nested_reads_per_walk[0] > 8.0) begin
      fail($sformatf("%0.2f reads per nested walk with VS 4K over G 2M and %0d misses at once, the target is 8",
                     nested_reads_per_walk[0], NUM_SLOTS));
    end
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
        repeat (rand_range(3, 8)) @(negedge clk);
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
  real stream_rate[8];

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

  // Shootdowns

  localparam longint unsigned VPN_MASK = (64'h1 << VPN_W) - 1;
  localparam longint unsigned PN_MASK = (64'h1 << PN_W) - 1;

  int unsigned repetitions;

  // Write a leaf PTE through the model so that its old value stays allowed until a covering
  // command completes. The span is the leaf's, in VA pages (S, VS, VS+G) or GPA pages (G).
  function automatic void change_pte(longint unsigned address, longint unsigned pte, int stage,
                                     int asid, int vmid, longint unsigned page, int level);
    longint unsigned first;
    bit global_entry;
    first = align_page(page, level) & (stage == STAGE_G ? PN_MASK : VPN_MASK);
    global_entry = ((pte | cpt_model_mem_read(address)) & PTE_GLOBAL) != 0;
    void'(cpt_model_update(address, pte, stage, asid, vmid, int'(global_entry), first,
                           first + (64'h1 << (9 * level)) - 1));
  endfunction

  function automatic void move_s_leaf(longint unsigned root, int asid, longint unsigned vpn,
                                      int level, longint unsigned flags);
    change_pte(pte_address(root, vpn, level), leaf_pte(random_ppn(level), flags), STAGE_S, asid, 0,
               vpn, level);
  endfunction

  function automatic void move_g_leaf(longint unsigned gpa, int level, longint unsigned flags);
    change_pte(g_pte_address(gpa, level), leaf_pte(random_ppn(level), flags), STAGE_G, 0,
               int'(vsg_ctx.hgatp.vmid), gpa, level);
  endfunction

  function automatic longint unsigned va_of(longint unsigned vpn);
    return canonical(vpn) << 12;
  endfunction

  task automatic wait_commands(int unsigned limit = 20000);
    int unsigned waited = 0;
    while (!u_cmd.idle()) begin
      @(negedge clk);
      if (++waited > limit) begin
        fail($sformatf("%0d commands still open after %0d cycles", u_cmd.open_commands(), limit));
        return;
      end
    end
  endtask

  // Wait until the walk for a page has read the given PTE, then a random number of cycles
  task automatic wait_read(longint unsigned address, int unsigned reads_seen, int unsigned extra);
    for (int waited = 0; u_axi.reads_of(address) == reads_seen && waited < 4000; waited++) begin
      @(negedge clk);
    end
    repeat (extra) @(negedge clk);
  endtask

  task automatic test_fence_kinds();
    longint unsigned vpn;
    longint unsigned gpa;
    context_t s_ctx;
    int unsigned asid;
    int unsigned vmid;

    // SFENCE.VMA, V=0
    root_a = new_table();
    s_ctx = s_context(16'h15, root_a);
    set_context(s_ctx);
    set_traffic_knobs(100, 100, 100, 100, 2, 10);
    for (int round = 0; round < 2; round++) begin
      for (int variant = 0; variant < 4; variant++) begin
        bit rs1_zero = variant[1];
        bit rs2_zero = variant[0];
        vpn = vpn_of(20 + 4 * round + variant, 3, 4, 5);
        write_pte(root_a, vpn, 0, leaf_pte(random_ppn(0), VS_FLAGS_ALL));
        run_case("sfence warm", variant % 2, make_req(vpn, ACCESS_STORE, PRIV_S), RESULT_OK);
        move_s_leaf(root_a, 16'h15, vpn, 0, round == 0 ? VS_FLAGS_ALL : PTE_READ | PTE_ACCESSED);
        u_cmd.fence(FENCE_SFENCE_VMA, va_of(vpn), rs1_zero, 16'h15, rs2_zero);
        run_case($sformatf("sfence rs1_zero %b rs2_zero %b", rs1_zero, rs2_zero), 1 - variant % 2,
                 make_req(vpn, ACCESS_STORE, PRIV_S), round == 0 ? RESULT_OK : RESULT_PAGE_FAULT);
      end
    end

    // HFENCE.VVMA under VS+G, then HFENCE.GVMA
    nested_env();
    asid = vsg_ctx.vsatp.asid;
    vmid = vsg_ctx.hgatp.vmid;
    for (int variant = 0; variant < 4; variant++) begin
      bit rs1_zero = variant[1];
      bit rs2_zero = variant[0];
      vpn = nested_page(gpa);
      run_case("hfence.vvma warm", 0, vreq(vpn, ACCESS_LOAD), RESULT_OK);
      change_pte(pte_address(vs_root, vpn, 0), leaf_pte(new_gpa(), VS_FLAGS_ALL), STAGE_VSG,
                 asid, vmid, vpn, 0);
      map_g(align_page(leaf_pte(0, 0), 0) | ((cpt_model_mem_read(pte_address(vs_root, vpn, 0)) >> 10) & PPN_MASK), 0,
            G_FLAGS_ALL);
      u_cmd.fence(FENCE_HFENCE_VVMA, va_of(vpn), rs1_zero, asid, rs2_zero);
      guest_case($sformatf("hfence.vvma rs1_zero %b rs2_zero %b", rs1_zero, rs2_zero), 1,
                 vreq(vpn, ACCESS_LOAD), RESULT_OK);
    end
    for (int variant = 0; variant < 4; variant++) begin
      bit rs1_zero = variant[1];
      bit rs2_zero = variant[0];
      vpn = nested_page(gpa);
      run_case("hfence.gvma warm", 1, vreq(vpn, ACCESS_STORE), RESULT_OK);
      move_g_leaf(gpa, 0, G_FLAGS_READ);
      u_cmd.fence(FENCE_HFENCE_GVMA, gpa << 10, rs1_zero, vmid, rs2_zero);
      guest_case($sformatf("hfence.gvma rs1_zero %b rs2_zero %b", rs1_zero, rs2_zero), 0,
                 vreq(vpn, ACCESS_STORE), RESULT_GUEST_PAGE_FAULT, gpa);
    end

    // G regime: GVMA by GPA with the VMID
    set_context(g_only_ctx());
    gpa = new_gpa();
    map_g(gpa, 1, G_FLAGS_ALL);
    run_case("G only warm", 0, vreq(gpa, ACCESS_LOAD), RESULT_OK);
    move_g_leaf(gpa, 1, G_FLAGS_ALL);
    u_cmd.fence(FENCE_HFENCE_GVMA, (align_page(gpa, 1) + 77) << 10, 0, vmid, 0);
    run_case("G only after hfence.gvma at another page of the 2M", 1, vreq(gpa, ACCESS_LOAD),
             RESULT_OK);
  endtask

  // Kernel flow: three queued commands, polled and then taken by interrupt
  task automatic test_apb_kernel();
    longint unsigned vpn;
    longint unsigned gpa;
    longint unsigned gpa_new;
    int unsigned value;
    int unsigned seq;
    context_t kernel_ctx;

    nested_env();
    u_cmd.apb_read(u_cmd.CPT_REG_ID, value);
    if (value != u_cmd.CPT_ID_RESET) fail($sformatf("ID reads %h", value));
    u_cmd.apb_read(u_cmd.CPT_REG_NODE_ID, value);
    if (value != node_strap) fail($sformatf("NODE_ID reads %h with strap %h", value, node_strap));

    kernel_ctx = vsg_ctx;
    kernel_ctx.vsatp.asid = 16'h2a;
    kernel_ctx.hgatp.vmid = 14'h3;
    vsg_ctx = kernel_ctx;
    set_context(kernel_ctx);

    // INV_RANGE asid=0x2a vmid=3 base=0x7f0000000000 len=64GiB stage=VS
    vpn = (64'h7f00000000 >> 12) + 64'h12345;
    gpa = new_gpa();
    map_vs(vpn, 0, gpa, VS_FLAGS_ALL);
    map_g(gpa, 0, G_FLAGS_ALL);
    run_case("kernel VS page warm", 0, vreq(vpn, ACCESS_LOAD), RESULT_OK);
    gpa_new = new_gpa();
    map_g(gpa_new, 0, G_FLAGS_ALL);
    change_pte(pte_address(vs_root, vpn, 0), leaf_pte(gpa_new, VS_FLAGS_ALL), STAGE_VSG, 16'h2a,
               3, vpn, 0);
    u_cmd.push_command(OP_INV_RANGE, 1, 16'h2a, 0, 3, 0, 64'h7f00_0000_0000, 64'd64 << 30, seq);
    u_cmd.wait_complete(seq);
    run_case("kernel VS page after INV_RANGE", 1, vreq(vpn, ACCESS_LOAD), RESULT_OK);

    // INV_GPA vmid=3 base=0x4000000000 len=1GiB
    vpn = new_vpn();
    gpa = (64'h40_0000_0000 >> 12) + 64'h2_0005;
    map_vs(vpn, 0, gpa, VS_FLAGS_ALL);
    map_g(gpa, 0, G_FLAGS_ALL);
    run_case("kernel guest page warm", 0, vreq(vpn, ACCESS_STORE), RESULT_OK);
    move_g_leaf(gpa, 0, G_FLAGS_ALL);
    u_cmd.push_command(OP_INV_GPA, 0, 0, 0, 3, 0, 64'h40_0000_0000, 64'd1 << 30, seq);
    u_cmd.wait_complete(seq);
    run_case("kernel guest page after INV_GPA", 1, vreq(vpn, ACCESS_STORE), RESULT_OK);

    // INV_ASID asid=0x2a, stage S, completion by interrupt
    root_a = new_table();
    set_context(s_context(16'h2a, root_a));
    vpn = vpn_of(40, 1, 2, 3);
    write_pte(root_a, vpn, 0, leaf_pte(random_ppn(0), VS_FLAGS_ALL));
    run_case("kernel S page warm", 0, make_req(vpn, ACCESS_LOAD, PRIV_S), RESULT_OK);
    move_s_leaf(root_a, 16'h2a, vpn, 0, VS_FLAGS_ALL);
    u_cmd.apb_write(u_cmd.CPT_REG_IRQ_STATUS, u_cmd.CPT_IRQ_MASK);
    u_cmd.apb_write(u_cmd.CPT_REG_IRQ_ENABLE, u_cmd.CPT_IRQ_COMPLETE);
    if (irq !== 1'b0) fail("irq high before the push");
    u_cmd.push_command(OP_INV_ASID, 0, 16'h2a, 0, 0, 0, 0, 0, seq);
    for (int waited = 0; irq !== 1'b1; waited++) begin
      @(negedge clk);
      if (waited > 20000) begin
        fail("no interrupt after INV_ASID");
        break;
      end
    end
    u_cmd.apb_read(u_cmd.CPT_REG_IRQ_STATUS, value);
    if ((value & u_cmd.CPT_IRQ_COMPLETE) == 0) fail($sformatf("IRQ_STATUS %h with irq high", value));
    u_cmd.wait_complete(seq, 10);
    u_cmd.apb_read(u_cmd.CPT_REG_SUBMIT_SEQ, value);
    if (value != seq) fail($sformatf("SUBMIT_SEQ %0d after %0d pushes", value, seq));
    u_cmd.apb_write(u_cmd.CPT_REG_IRQ_STATUS, u_cmd.CPT_IRQ_COMPLETE);
    repeat (2) @(negedge clk);
    if (irq !== 1'b0) fail("irq still high after IRQ_STATUS was cleared");
    run_case("kernel S page after INV_ASID", 1, make_req(vpn, ACCESS_LOAD, PRIV_S), RESULT_OK);
    if (u_cmd.commands_sent != 3) fail($sformatf("%0d commands sent on the ring, 3 pushed",
                                                 u_cmd.commands_sent));
  endtask

  // A range-table word changes the translations of the range it describes
  function automatic void range_word(longint unsigned address, longint unsigned value,
                                     longint unsigned base_vpn, int pages);
    void'(cpt_model_update(address, value, STAGE_S, 16'h33, 0, 0, base_vpn & VPN_MASK,
                           (base_vpn & VPN_MASK) + pages - 1));
  endfunction

  // A range of 64 pages backed by both the page tables and a range table. INV_RANGE drops
  // the middle of it, whose pages then move.
  task automatic test_range_split();
    localparam int PAGES = 64;
    longint unsigned base_vpn;
    longint unsigned base_ppn;
    longint unsigned node;
    longint unsigned perm;
    int unsigned seq;
    context_t range_ctx;
    root_a = new_table();
    base_vpn = vpn_of(50, 7, 8, 0);
    base_ppn = random_ppn(0);
    perm = PTE_READ | PTE_WRITE | PTE_ACCESSED | PTE_DIRTY;
    for (int i = 0; i < PAGES; i++) write_pte(root_a, base_vpn + i, 0, leaf_pte(base_ppn + i, perm));
    node = cpt_model_alloc_table(1) << 12;
    cpt_model_mem_write(node, 64'h1 | 64'h2 | (64'd1 << 2));
    cpt_model_mem_write(node + 8, base_vpn & VPN_MASK);
    cpt_model_mem_write(node + 16, (base_vpn & VPN_MASK) + PAGES - 1);
    cpt_model_mem_write(node + 24, ((base_ppn - (base_vpn & VPN_MASK)) & PPN_MASK) | (perm << 55));
    range_ctx = s_context(16'h33, root_a);
    range_ctx.range_root_s.enable = 1;
    range_ctx.range_root_s.node = node[PA_W-1:6];
    set_context(range_ctx);
    set_traffic_knobs(100, 100, 100, 100, 2, 10);
    for (int i = 0; i < PAGES; i += 7) begin
      run_case("range warm", i % 2, make_req(base_vpn + i, ACCESS_LOAD, PRIV_S), RESULT_OK);
    end
    repeat (200) @(negedge clk);
    for (int i = 0; i < PAGES; i += 5) begin
      run_case("range hit", i % 2, make_req(base_vpn + i, ACCESS_STORE, PRIV_S), RESULT_OK);
    end

    // Split: the middle 16 pages move, the descriptor keeps the two ends
    for (int i = 16; i < 32; i++) move_s_leaf(root_a, 16'h33, base_vpn + i, 0, perm);
    range_word(node, 64'h1 | 64'h2 | (64'd2 << 2), base_vpn, PAGES);
    range_word(node + 16, (base_vpn & VPN_MASK) + 15, base_vpn, PAGES);
    range_word(node + 32, (base_vpn & VPN_MASK) + 32, base_vpn, PAGES);
    range_word(node + 40, (base_vpn & VPN_MASK) + PAGES - 1, base_vpn, PAGES);
    range_word(node + 48, cpt_model_mem_read(node + 24), base_vpn, PAGES);
    u_cmd.push_command(OP_INV_RANGE, 0, 16'h33, 0, 0, 0, va_of(base_vpn + 16) & ((64'h1 << 48) - 1),
                       64'd16 << 12, seq);
    u_cmd.wait_complete(seq);
    for (int i = 0; i < PAGES; i += 3) begin
      run_case("range after split", i % 2, make_req(base_vpn + i, ACCESS_LOAD, PRIV_S), RESULT_OK);
    end
    if (u_axi.reads_of(node) == 0) begin
      fail("no range-table node read: the range walker fills no range entry, so the split was not exercised on a range entry");
    end
  endtask

  // The L1 invalidate carries S and VS spans widened to 512 GiB boundaries (SR-2); the agent
  // compares every invalidate with the model's form of the command
  task automatic test_l1_inv_span();
    int unsigned seq;
    longint unsigned base;
    root_a = new_table();
    set_context(s_context(16'h61, root_a));
    write_pte(root_a, vpn_of(5, 5, 5, 5), 0, leaf_pte(random_ppn(0), VS_FLAGS_ALL));
    for (int round = 0; round < 12; round++) begin
      run_case("page between commands", round % 2, make_req(vpn_of(5, 5, 5, 5), ACCESS_LOAD, PRIV_S),
               RESULT_OK);
      base = (rng_next() & ((64'h1 << 47) - 1)) & ~64'hfff;
      u_cmd.push_command(OP_INV_RANGE, round % 2, 16'h61, round % 3 == 0, 14'h7, 0, base,
                         longint'(rand_range(0, 3)) << (12 + 9 * rand_range(0, 3)), seq);
      u_cmd.wait_complete(seq);
      u_cmd.fence(round % 2 == 0 ? FENCE_SFENCE_VMA : FENCE_HFENCE_VVMA, va_of(rng_next()), 0,
                  16'h61, round % 4 == 1);
    end
    u_cmd.push_command(OP_INV_ASID, 1, 16'h61, 0, 14'h7, 0, 64'h1234_5678_9000, 64'd1 << 20, seq);
    u_cmd.wait_complete(seq);
    u_cmd.push_command(OP_INV_RANGE, 0, 0, 1, 0, 0, 64'h7fff_ffff_f000, 64'd1 << 40, seq);
    u_cmd.wait_complete(seq);
  endtask

  // Two open commands with one L1 span. The ring link is held, so the first queue command stays
  // in the forwarding register and the second cannot start, and a fence in the same 512 GiB
  // region takes the engine ahead of the older queue command. The agent must pair that
  // invalidate with the fence, which the lowest-numbered match would not.
  task automatic test_l1_inv_pairing();
    int unsigned seq;
    int unsigned held_seq;
    int unsigned not_lowest;
    int index;
    int held;
    int unsigned waited;
    longint unsigned vpn;
    longint unsigned region_base;
    root_a = new_table();
    set_context(s_context(16'h52, root_a));
    set_traffic_knobs(100, 100, 100, 100, 2, 10);
    region_base = longint'(7) << 39;

    // The purge marker of reset must be back before the link is held
    u_cmd.push_command(OP_INV_ASID, 0, 16'h52, 0, 0, 0, 0, 4096, seq);
    u_cmd.wait_complete(seq);

    for (int round = 0; round < repetitions; round++) begin
      vpn = vpn_of(7, 40 + round, 3, 9);
      write_pte(root_a, vpn, 0, leaf_pte(random_ppn(0), VS_FLAGS_ALL));
      run_case("page before the commands", round % 2, make_req(vpn, ACCESS_LOAD, PRIV_S),
               RESULT_OK);

      u_cmd.link_percent = 0;
      u_cmd.push_command(OP_INV_RANGE, 0, 16'h52, 0, 0, 0, region_base + (longint'(round) << 21),
                         4096, seq);
      index = u_cmd.find_queued(seq);
      for (waited = 0; index >= 0 && !u_cmd.commands[index].applied && waited < 4000; waited++) begin
        @(negedge clk);
      end
      if (index < 0 || !u_cmd.commands[index].applied) begin
        fail($sformatf("round %0d: the first queue command was not applied with the link held",
                       round));
      end
      u_cmd.push_command(OP_INV_RANGE, 0, 16'h52, 0, 0, 0,
                         region_base + (longint'(round) << 21) + (longint'(1) << 30), 8192,
                         held_seq);
      held = u_cmd.find_queued(held_seq);

      move_s_leaf(root_a, 16'h52, vpn, 0, round % 2 == 0 ? VS_FLAGS_ALL : PTE_READ | PTE_ACCESSED);
      not_lowest = u_cmd.pairs_not_lowest;
      u_cmd.fence(FENCE_SFENCE_VMA, va_of(vpn), 0, 16'h52, 0);
      if (held < 0 || u_cmd.commands[held].applied) begin
        fail($sformatf("round %0d: the held queue command was applied before the fence", round));
      end
      if (u_cmd.pairs_not_lowest != not_lowest + 1) begin
        fail($sformatf("round %0d: the fence's invalidate was not paired past the older queue command (%0d such pairings, %0d before)",
                       round, u_cmd.pairs_not_lowest, not_lowest));
      end
      run_case("page after the fence", 1 - round % 2, make_req(vpn, ACCESS_STORE, PRIV_S),
               round % 2 == 0 ? RESULT_OK : RESULT_PAGE_FAULT);

      u_cmd.link_percent = 80;
      u_cmd.wait_complete(held_seq);
    end

    wait_commands();
    $display("l1_inv_pairing: %0d invalidates with two candidates, %0d paired with the fence, %0d with the queue command, %0d not with the lowest-numbered match",
             u_cmd.pairs_ambiguous, u_cmd.pairs_to_fence, u_cmd.pairs_to_queue,
             u_cmd.pairs_not_lowest);
    if (u_cmd.pairs_not_lowest != repetitions || u_cmd.pairs_to_fence != repetitions) begin
      fail($sformatf("%0d invalidates paired with the fence past an older queue command, expected %0d",
                     u_cmd.pairs_not_lowest, repetitions));
    end
  endtask

  // A covering fence lands at a random time during the walk of the page it covers (DR-5)
  task automatic test_walk_race();
    longint unsigned vpn;
    longint unsigned leaf;
    longint unsigned others[$];
    int unsigned reads_seen;
    int unsigned extra;
    root_a = new_table();
    set_context(s_context(16'h44, root_a));
    for (int i = 0; i < 24; i++) begin
      others.push_back(vpn_of(60 + i % 4, i, 9, 9));
      write_pte(root_a, others[i], 0, leaf_pte(random_ppn(0), VS_FLAGS_ALL));
    end
    for (int round = 0; round < repetitions; round++) begin
      set_traffic_knobs(100, round % 3 == 0 ? 30 : 90, 80, 80, 2, 20);
      vpn = vpn_of(100 + round / 400, (round / 8) % 512, 30 + round % 8, 1);
      write_pte(root_a, vpn, 0, leaf_pte(random_ppn(0), VS_FLAGS_ALL));
      leaf = pte_address(root_a, vpn, 0);
      reads_seen = u_axi.reads_of(leaf);
      push(round % 2, make_req(vpn, ACCESS_LOAD, PRIV_S));
      for (int i = 0; i < 3; i++) push(i % 2, make_req(others[rand_range(0, 23)], ACCESS_LOAD, PRIV_S));
      extra = rand_range(0, 24);
      if (chance(30)) repeat (rand_range(0, 12)) @(negedge clk);
      else wait_read(leaf, reads_seen, extra);
      if (chance(40)) push(1 - round % 2, make_req(vpn, ACCESS_STORE, PRIV_S));
      move_s_leaf(root_a, 16'h44, vpn, 0, chance(50) ? VS_FLAGS_ALL : PTE_READ | PTE_ACCESSED);
      u_cmd.fence(FENCE_SFENCE_VMA, va_of(vpn), 0, 16'h44, chance(20));
      push(round % 2, make_req(vpn, ACCESS_LOAD, PRIV_S));
      wait_idle();
    end
  endtask

  // INV_GPA for one guest page must drop combined entries of every guest page over it (DR-1)
  task automatic test_gpa_combined();
    longint unsigned gpa;
    longint unsigned vpns[$];
    int unsigned seq;
    nested_env();
    for (int round = 0; round < 4; round++) begin
      gpa = new_gpa();
      map_g(gpa, 0, G_FLAGS_ALL);
      vpns.delete();
      for (int i = 0; i < 10; i++) begin
        vpns.push_back(vpn_of(vs_region, 5, 6, 17 * i + round));
        map_vs(vpns[i], 0, gpa, VS_FLAGS_ALL);
        run_case("combined warm", i % 2, vreq(vpns[i], ACCESS_STORE), RESULT_OK);
      end
      vs_region++;
      move_g_leaf(gpa, 0, round % 2 == 0 ? G_FLAGS_ALL : G_FLAGS_READ);
      if (round < 2) begin
        u_cmd.fence(FENCE_HFENCE_GVMA, gpa << 10, 0, vsg_ctx.hgatp.vmid, round == 1);
      end else begin
        u_cmd.push_command(OP_INV_GPA, 0, 0, 0, vsg_ctx.hgatp.vmid, round == 3, gpa << 12, 4096, seq);
        u_cmd.wait_complete(seq);
      end
      foreach (vpns[i]) begin
        run_case("combined after INV_GPA", i % 2, vreq(vpns[i], ACCESS_STORE),
                 round % 2 == 0 ? RESULT_OK : RESULT_GUEST_PAGE_FAULT);
      end
    end
  endtask

  // A guest 2 MiB page over 4 KiB host pages is cached in pieces. A fence at its base must
  // drop every piece (DR-2).
  task automatic test_vs_split_fence();
    longint unsigned vpn;
    longint unsigned gpa;
    longint unsigned offsets[$];
    nested_env();
    for (int round = 0; round < 4; round++) begin
      vpn = vpn_of(vs_region++, 9, 10 + round, 0);
      gpa = align_page(new_gpa(), 1);
      map_vs(vpn, 1, gpa, VS_FLAGS_ALL);
      offsets.delete();
      for (int i = 0; i < 12; i++) begin
        offsets.push_back(64'd1 + 64'd41 * i + round);
        map_g(gpa + offsets[i], 0, G_FLAGS_ALL);
        run_case("split piece warm", i % 2, vreq(vpn + offsets[i], ACCESS_STORE), RESULT_OK);
      end
      change_pte(pte_address(vs_root, vpn, 1), leaf_pte(gpa, VS_FLAGS_ALL & ~PTE_WRITE), STAGE_VSG,
                 vsg_ctx.vsatp.asid, vsg_ctx.hgatp.vmid, vpn, 1);
      u_cmd.fence(FENCE_HFENCE_VVMA, va_of(vpn + (round == 3 ? 64'd500 : 64'd0)), 0,
                  vsg_ctx.vsatp.asid, round == 2);
      foreach (offsets[i]) begin
        run_case("split piece store after the fence", i % 2, vreq(vpn + offsets[i], ACCESS_STORE),
                 RESULT_PAGE_FAULT);
      end
    end
  endtask

  // A fence at one page of a superpage covers walks and entries anywhere in it (DR-6, SR-3)
  task automatic test_fence_in_large_leaf();
    longint unsigned vpn;
    longint unsigned target;
    longint unsigned fenced;
    int unsigned reads_seen;
    root_a = new_table();
    set_context(s_context(16'h46, root_a));
    set_traffic_knobs(100, 80, 80, 80, 4, 20);
    for (int round = 0; round < repetitions; round++) begin
      int level = round % 3 == 2 ? 3 : 1;
      vpn = level == 3 ? vpn_of(300 + round, 0, 0, 0) : vpn_of(70 + round / 256, round % 256, 0, 0);
      write_pte(root_a, vpn, level, leaf_pte(random_ppn(level), VS_FLAGS_ALL));
      if (level == 3) begin
        target = vpn + (longint'(rand_range(0, 511)) << 18) + rand_range(0, 1000);
        fenced = vpn + (longint'(rand_range(0, 511)) << 18) + rand_range(0, 1000);
        run_case("512G piece warm", 0, make_req(vpn + (64'd3 << 18), ACCESS_LOAD, PRIV_S), RESULT_OK);
      end else begin
        target = vpn + rand_range(0, 511);
        fenced = vpn + rand_range(0, 511);
      end
      reads_seen = u_axi.reads_of(pte_address(root_a, vpn, level));
      push(round % 2, make_req(target, ACCESS_STORE, PRIV_S));
      wait_read(pte_address(root_a, vpn, level), reads_seen, rand_range(0, 20));
      move_s_leaf(root_a, 16'h46, vpn, level, chance(50) ? VS_FLAGS_ALL : PTE_READ | PTE_ACCESSED);
      u_cmd.fence(FENCE_SFENCE_VMA, va_of(fenced), 0, 16'h46, 0);
      push(1 - round % 2, make_req(target, ACCESS_STORE, PRIV_S));
      if (level == 3) push(round % 2, make_req(vpn + (64'd3 << 18), ACCESS_LOAD, PRIV_S));
      wait_idle();
    end
  endtask

  // Guest pages migrate under nested traffic, each move followed by INV_GPA (DR-9)
  task automatic test_gpa_migration();
    longint unsigned vpns[$];
    longint unsigned gpas[$];
    longint unsigned gpa;
    int unsigned seq;
    bit done;
    nested_env();
    set_traffic_knobs(90, 80, 80, 80, 2, 16);
    for (int i = 0; i < 16; i++) begin
      vpns.push_back(nested_page(gpa));
      gpas.push_back(gpa);
    end
    done = 0;
    fork
      begin
        while (!done) begin
          @(negedge clk);
          for (int port = 0; port < 2; port++) begin
            if (chance(50) && (port == 0 ? u_itlb.pending.size() : u_dtlb.pending.size()) < 2) begin
              push(port, vreq(vpns[rand_range(0, 15)], chance(30) ? ACCESS_STORE : ACCESS_LOAD));
            end
          end
        end
      end
      begin
        for (int move = 0; move < repetitions; move++) begin
          int index = rand_range(0, 15);
          repeat (rand_range(0, 30)) @(negedge clk);
          move_g_leaf(gpas[index], 0, G_FLAGS_ALL);
          if (move % 4 == 3) begin
            u_cmd.push_command(OP_INV_GPA, 0, 0, 0, vsg_ctx.hgatp.vmid, 0, gpas[index] << 12, 0, seq);
            u_cmd.wait_complete(seq);
          end else begin
            u_cmd.fence(FENCE_HFENCE_GVMA, gpas[index] << 10, 0, vsg_ctx.hgatp.vmid, 0);
          end
        end
        done = 1;
      end
    join
    wait_idle();
  endtask

  // Random traffic while leaves move and random covering commands follow
  task automatic test_shootdown_random(int unsigned count);
    bit done;
    random_mix = 1;
    root_a = new_table();
    plan_space(8, 32, 8, 2);
    map_space(root_a, 8, 0);
    set_context(s_context(16'h2a, root_a));
    set_traffic_knobs(70, 70, 70, 70, 1, 16);
    done = 0;
    fork
      begin
        run_traffic(count);
        done = 1;
      end
      begin
        int unsigned seq;
        while (!done) begin
          int index = rand_range(0, space_vpn.size() - 1);
          longint unsigned vpn = space_vpn[index];
          int level = space_level[index];
          longint unsigned page = vpn + rand_range(0, (1 << (9 * level)) - 1);
          repeat (rand_range(10, 200)) @(negedge clk);
          if (done) break;
          move_s_leaf(root_a, 16'h2a, vpn, level, random_flags() & ~PTE_GLOBAL);
          case (rand_range(0, 5))
            0: u_cmd.fence(FENCE_SFENCE_VMA, va_of(page), 0, 16'h2a, 0, chance(50));
            1: u_cmd.fence(FENCE_SFENCE_VMA, 0, 1, 16'h2a, 0, chance(50));
            2: u_cmd.fence(FENCE_SFENCE_VMA, va_of(page), 0, 0, 1, chance(50));
            3: begin
              u_cmd.push_command(OP_INV_RANGE, 0, 16'h2a, 0, 0, 0, va_of(page) & ((64'h1 << 48) - 1),
                                 longint'(rand_range(0, 40)) << 12, seq);
              if (chance(50)) u_cmd.wait_complete(seq);
            end
            4: begin
              u_cmd.push_command(OP_INV_ALL, 0, 0, 0, 0, 0, 0, 0, seq);
              if (chance(50)) u_cmd.wait_complete(seq);
            end
            default: u_cmd.fence(FENCE_SFENCE_VMA, 0, 1, 0, 1, chance(50));
          endcase
          if (u_cmd.open_commands() > 3) wait_commands();
        end
      end
    join
    wait_commands();
  endtask

  // Reset of rst_n while a command is in the engine, in the queue or on the ring
  task automatic test_shootdown_reset();
    longint unsigned vpn;
    int unsigned seq;
    int unsigned value;
    root_a = new_table();
    plan_space(4, 8, 2);
    map_space(root_a, 0, 0);
    set_context(s_context(16'h51, root_a));
    set_traffic_knobs(90, 80, 80, 80, 2, 16);
    for (int round = 0; round < repetitions; round++) begin
      vpn = space_vpn[rand_range(0, space_vpn.size() - 1)];
      fork
        run_traffic(100);
      join_none
      repeat (rand_range(5, 40)) @(negedge clk);
      if (round % 2 == 0) begin
        fork
          u_cmd.fence(FENCE_SFENCE_VMA, 0, 1, 16'h51, 0);
        join_none
      end else begin
        u_cmd.push_command(OP_INV_ALL, 0, 0, 0, 0, 0, 0, 0, seq);
      end
      repeat (rand_range(0, 40)) @(negedge clk);
      traffic_paused = 1;
      rst_n = 0;
      u_itlb.flush();
      u_dtlb.flush();
      repeat (rand_range(3, 8)) @(negedge clk);
      rst_n = 1;
      repeat (4) @(negedge clk);
      traffic_paused = 0;
      wait fork;

      // The node works again: its own stale returns are dropped and new commands complete
      u_cmd.apb_read(u_cmd.CPT_REG_SUBMIT_SEQ, value);
      if (value != 0) fail($sformatf("SUBMIT_SEQ %0d after reset", value));
      move_s_leaf(root_a, 16'h51, vpn, space_level[0] == 0 ? 0 : 0, VS_FLAGS_ALL);
      u_cmd.push_command(OP_INV_ALL, 0, 0, 0, 0, 0, 0, 0, seq);
      u_cmd.wait_complete(seq);
      u_cmd.fence(FENCE_SFENCE_VMA, 0, 1, 0, 1);
      run_traffic(100);
    end
  endtask

  // Node shootdown time under random walks: from the fence handshake to fence_done, and for a
  // queued INV_ALL from the CMD_OP write to the second L1 acknowledge
  task automatic test_shootdown_targets();
    longint unsigned worst[3];
    bit done;
    int unsigned seq;
    random_mix = 0;
    root_a = new_table();
    plan_space(8, 32, 8);
    map_space(root_a, 0, 0);
    set_context(s_context(16'h2b, root_a));
    set_traffic_knobs(80, 80, 70, 70, 2, 24);
    u_cmd.ack_delay_max = 2;
    update_bound();
    worst = '{0, 0, 0};
    done = 0;
    fork
      begin
        run_traffic(repetitions * 40);
        done = 1;
      end
      begin
        for (int round = 0; round < repetitions && !done; round++) begin
          int index;
          repeat (rand_range(20, 80)) @(negedge clk);
          case (round % 3)
            0: u_cmd.fence(FENCE_SFENCE_VMA, va_of(space_vpn[rand_range(0, space_vpn.size() - 1)]),
                           0, 16'h2b, 0);
            1: u_cmd.fence(FENCE_SFENCE_VMA, 0, 1, 16'h2b, 0);
            default: begin
              u_cmd.push_command(OP_INV_ALL, 0, 0, 0, 0, 0, 0, 0, seq);
              u_cmd.wait_complete(seq);
            end
          endcase
          index = u_cmd.commands.size() - 1;
          if (round % 3 == 2) begin
            if (u_cmd.commands[index].applied_cycle - u_cmd.commands[index].issue_cycle > worst[2])
              worst[2] = u_cmd.commands[index].applied_cycle - u_cmd.commands[index].issue_cycle;
          end else if (u_cmd.commands[index].done_cycle - u_cmd.commands[index].issue_cycle > worst[round % 3]) begin
            worst[round % 3] = u_cmd.commands[index].done_cycle - u_cmd.commands[index].issue_cycle;
          end
        end
      end
    join
    $display("TARGET shootdown_cycles probe=%0d scan=%0d all=%0d (limit %0d)", worst[0], worst[1],
             worst[2], SHOOTDOWN_CYCLES);
    for (int k = 0; k < 3; k++) begin
      if (worst[k] == 0) fail($sformatf("shootdown kind %0d not measured", k));
      if (worst[k] > SHOOTDOWN_CYCLES) begin
        fail($sformatf("shootdown kind %0d took %0d cycles, the figure is %0d", k, worst[k],
                       SHOOTDOWN_CYCLES));
      end
    end
  endtask

  // The replays probe the page walker and the shootdown engine inside the
  // block, which a gate-level netlist does not keep
`ifndef CPT_GATE_NETLIST
  `include "tb_replay.svh"
`endif

  // Range translation at the top level. Every region is mapped by the page tables, and a
  // described region also by a range descriptor with the same frames and permissions. Most
  // leaves are 2 MiB or 1 GiB, so a range hit, which reports 4 KiB, can be told from a page hit.

  // VS range nodes of the VS+G guest sit in a guest window that the G stage maps onto the table
  // region, so that node addresses really are translated
  localparam longint unsigned RANGE_WINDOW_GPA = 64'h0000_0040_0000_0000;
  localparam longint unsigned TABLE_MOVED_BASE = 64'h0000_0090_0000_0000;
  localparam longint unsigned VSG_GPA_START = 64'h100_0000;
  localparam longint unsigned G_GPA_START = 64'h10_0000;
  localparam int unsigned RANGE_ERROR_MASK = 7;

  typedef struct {
    longint unsigned first;
    longint unsigned pages;
    longint unsigned target;
    int              level;
    longint unsigned flags;
    bit              described;
    bit              fixed;
    longint unsigned attribute_address;
  } range_region_t;

  range_region_t   s_regions[$];
  range_region_t   vs_regions[$];
  range_region_t   g_regions[$];
  range_region_t   vsg_regions[$];
  longint unsigned s_table;
  longint unsigned vs_table;
  longint unsigned vsg_table;
  longint unsigned g_table;
  longint unsigned vsg_range_nodes[$];
  context_t        ctx_range_vs;
  context_t        ctx_range_g;
  context_t        ctx_range_vsg;

  function automatic longint unsigned range_attribute(longint unsigned first,
                                                      longint unsigned target,
                                                      longint unsigned flags);
    return ((target - first) & PPN_MASK) | ((flags & 64'hfe) << 55);
  endfunction

  function automatic range_root_t range_root_of(longint unsigned address);
    range_root_t root;
    root.enable = 1;
    root.node = address[PA_W-1:6];
    return root;
  endfunction

  function automatic range_region_t make_region(longint unsigned first, longint unsigned pages,
                                                longint unsigned target, int level,
                                                longint unsigned flags);
    range_region_t region;
    region.first = first;
    region.pages = pages;
    region.target = target;
    region.level = level;
    region.flags = flags;
    region.described = 1;
    region.fixed = 0;
    region.attribute_address = 0;
    return region;
  endfunction

  function automatic longint unsigned region_size(range_region_t region);
    return 64'h1 << (9 * region.level);
  endfunction

  function automatic void map_region(longint unsigned root, bit g_stage, range_region_t region);
    for (longint unsigned page = 0; page < region.pages; page += region_size(region)) begin
      if (cpt_model_set_pte(root, int'(g_stage), (region.first + page) << 12, region.level,
                            leaf_pte(region.target + page, region.flags)) != 0) begin
        fail($sformatf("table builder refused the leaf of page %h", region.first + page));
      end
    end
  endfunction

  // Regions from a start page: 1 to 6 4 KiB pages, 1 to 3 2 MiB pages or one 1 GiB page each,
  // most of them described, with unmapped gaps between
  function automatic void plan_regions(ref range_region_t regions[$], input longint unsigned start,
                                       input int count, input bit g_stage, input int max_level);
    longint unsigned cursor = start;
    for (int i = 0; i < count; i++) begin
      range_region_t region;
      longint unsigned size;
      int pick = rand_range(0, 9);
      region.level = pick < 3 ? 0 : (pick < 8 ? 1 : 2);
      if (i < 2 && region.level == 0) region.level = 1;
      if (region.level > max_level) region.level = max_level;
      size = 64'h1 << (9 * region.level);
      cursor = (cursor + size - 1) & ~(size - 1);
      region.first = cursor;
      region.pages = region.level == 0 ? rand_range(1, 6) :
                     region.level == 1 ? size * rand_range(1, 3) : size;
      region.target = random_ppn(region.level) & ~(64'h1 << (PPN_W - 1));
      region.flags = g_stage ? g_leaf_flags() : random_flags() & ~PTE_GLOBAL;
      region.described = i < 2 || chance(85);
      region.fixed = 0;
      region.attribute_address = 0;
      regions.push_back(region);
      cursor += region.pages + size * rand_range(0, 2);
    end
  endfunction

  // Nodes of the tree just built, and the attribute word of every described region
  function automatic void find_descriptors(ref range_region_t regions[$],
                                           ref longint unsigned nodes[$]);
    int leaf;
    int depth;
    nodes.delete();
    for (int i = 0; i < cpt_model_range_node_count(); i++) begin
      nodes.push_back(cpt_model_range_node(i, leaf, depth));
    end
    foreach (regions[r]) begin
      if (!regions[r].described) continue;
      for (int i = 0; i < cpt_model_range_node_count(); i++) begin
        longint unsigned node = cpt_model_range_node(i, leaf, depth);
        if (leaf == 0) continue;
        for (int d = 0; d < 2; d++) begin
          if (cpt_model_mem_read(node + 8 + 24 * d) == regions[r].first) begin
            regions[r].attribute_address = node + 24 + 24 * d;
          end
        end
      end
    end
  endfunction

  function automatic longint unsigned build_range_tree(ref range_region_t regions[$],
                                                       ref longint unsigned nodes[$],
                                                       input int depth,
                                                       input longint unsigned delta = 0);
    longint unsigned root;
    int described = 0;
    cpt_model_range_begin(rng_next());
    foreach (regions[i]) begin
      if (!regions[i].described) continue;
      cpt_model_range_add(regions[i].first, regions[i].first + regions[i].pages - 1,
                          range_attribute(regions[i].first, regions[i].target, regions[i].flags));
      described++;
    end
    root = cpt_model_range_build(depth, delta);
    if (described == 0 || root == '1) fail($sformatf("range tree of %0d descriptors not built",
                                                     described));
    find_descriptors(regions, nodes);
    return root;
  endfunction

  // Unused words of a node are ignored, so fill some with noise
  function automatic void scribble_unused(longint unsigned node);
    longint unsigned header = cpt_model_mem_read(node);
    int count = int'((header >> 2) & 3);
    if ((header & 2) != 0) begin
      for (int word = 1 + 3 * count; word < 8; word++) cpt_model_mem_write(node + 8 * word, rng_next());
    end else begin
      for (int word = 1 + count; word < 4; word++) cpt_model_mem_write(node + 8 * word, rng_next());
      for (int word = 5 + count; word < 8; word++) cpt_model_mem_write(node + 8 * word, rng_next());
    end
  endfunction

  // One planted fault that ends every search reaching the node
  function automatic void corrupt_range_node(longint unsigned node);
    longint unsigned header = cpt_model_mem_read(node);
    bit leaf = (header & 2) != 0;
    int count = int'((header >> 2) & 3);
    longint unsigned word1 = cpt_model_mem_read(node + 8);
    case (rand_range(0, 7))
      0: cpt_model_mem_write(node, header & ~64'h1);
      1: cpt_model_mem_write(node, header | (64'h1 << rand_range(4, 63)));
      2: cpt_model_mem_write(node, header & ~64'hc);
      3: begin
        if (leaf) cpt_model_mem_write(node, header | 64'hc);
        else if (count >= 2) cpt_model_mem_write(node + 16, word1);
        else cpt_model_mem_write(node + 32, cpt_model_mem_read(node + 32) | (64'h1 << rand_range(0, 5)));
      end
      4: cpt_model_mem_write(node + 8, word1 | (64'h1 << rand_range(38, 63)));
      5: begin
        if (leaf && word1 != 0) cpt_model_mem_write(node + 16, word1 - 1);
        else cpt_model_mem_write(node + 8, word1 | (64'h1 << 63));
      end
      6: begin
        if (leaf) begin
          cpt_model_mem_write(node + 24, cpt_model_mem_read(node + 24) |
                                         (64'h1 << (chance(25) ? 63 : rand_range(44, 55))));
        end else begin
          cpt_model_mem_write(node + 32, cpt_model_mem_read(node + 32) | (64'h1 << rand_range(56, 63)));
        end
      end
      default: cpt_model_mem_set_error(node + 8 * rand_range(0, 7),
                                       chance(50) ? int'(AXI_RESP_SLVERR) : int'(AXI_RESP_DECERR));
    endcase
  endfunction

  function automatic void plant_faults(ref longint unsigned nodes[$], input int percent);
    foreach (nodes[i]) begin
      if (chance(50)) scribble_unused(nodes[i]);
    end
    if (nodes.size() > 1 && chance(percent)) corrupt_range_node(nodes[rand_range(1, nodes.size() - 1)]);
    if (chance(percent / 5)) corrupt_range_node(nodes[rand_range(0, nodes.size() - 1)]);
  endfunction

  // Depth of a random tree: one node up to one level past the limit
  function automatic int random_depth(ref range_region_t regions[$], input int limit);
    int depth = rand_range(1, limit);
    int described = 0;
    foreach (regions[i]) described += int'(regions[i].described);
    if (depth > described) depth = described;

    // A leaf holds two descriptors and an internal node four children
    if (described > 8 && depth < 3) depth = 3;
    else if (described > 2 && depth < 2) depth = 2;
    return depth;
  endfunction

  // The four spaces: S, VS alone (hgatp bare), G alone, and VS+G over the same G stage
  function automatic void range_world(int fault_percent);
    longint unsigned nodes[$];
    longint unsigned root;
    longint unsigned gpa_cursor;
    context_t base;
    range_region_t window;

    s_regions.delete();
    vs_regions.delete();
    g_regions.delete();
    vsg_regions.delete();

    // S
    s_table = new_table();
    plan_regions(s_regions, 64'd20 << 27, rand_range(8, 14), 0, 2);
    foreach (s_regions[i]) map_region(s_table, 0, s_regions[i]);
    base = s_context(16'h51, s_table);
    root = build_range_tree(s_regions, nodes, random_depth(s_regions, 9));
    plant_faults(nodes, fault_percent);
    base.range_root_s = range_root_of(root);

    // VS alone
    vs_table = new_table();
    plan_regions(vs_regions, 64'd30 << 27, rand_range(6, 12), 0, 2);
    foreach (vs_regions[i]) map_region(vs_table, 0, vs_regions[i]);
    ctx_range_vs = base;
    ctx_range_vs.vsatp = make_satp(MODE_SV48, 16'h52, vs_table);
    ctx_range_vs.hgatp.vmid = 14'h11;
    root = build_range_tree(vs_regions, nodes, random_depth(vs_regions, 9));
    plant_faults(nodes, fault_percent);
    ctx_range_vs.range_root_vs = range_root_of(root);

    // G alone, with the table region mapped one to one and again at the window
    g_table = cpt_model_alloc_table(4);
    if (g_table == '1) fail("table region exhausted");
    if (cpt_model_set_pte(g_table, 1, TABLE_BASE, 2, leaf_pte(TABLE_BASE >> 12, G_FLAGS_ALL)) != 0) begin
      fail("G-stage table refused the table region");
    end
    window.first = RANGE_WINDOW_GPA >> 12;
    window.pages = 64'h1 << 18;
    window.target = TABLE_BASE >> 12;
    window.level = 2;
    window.flags = G_FLAGS_ALL;
    window.described = 1;
    window.fixed = 1;
    window.attribute_address = 0;
    g_regions.push_back(window);
    plan_regions(g_regions, G_GPA_START, rand_range(6, 10), 1, 1);

    // VS+G: VS regions over guest frames, which the G stage maps in one or two pieces
    vsg_table = new_table();
    plan_regions(vsg_regions, 64'd40 << 27, rand_range(6, 12), 0, 2);
    gpa_cursor = VSG_GPA_START;
    foreach (vsg_regions[i]) begin
      longint unsigned size = region_size(vsg_regions[i]);
      int g_level = vsg_regions[i].level > 1 ? 2 : vsg_regions[i].level;
      longint unsigned g_size = 64'h1 << (9 * g_level);
      longint unsigned split;
      gpa_cursor = (gpa_cursor + size - 1) & ~(size - 1);
      vsg_regions[i].target = gpa_cursor;
      gpa_cursor += vsg_regions[i].pages + size;
      split = vsg_regions[i].pages;
      if (vsg_regions[i].pages >= 2 * g_size && chance(70)) begin
        split = g_size * rand_range(1, int'(vsg_regions[i].pages / g_size) - 1);
      end
      for (longint unsigned start = 0; start < vsg_regions[i].pages; start += split) begin
        range_region_t piece;
        piece.first = vsg_regions[i].target + start;
        piece.pages = start + split > vsg_regions[i].pages ? vsg_regions[i].pages - start : split;
        piece.level = g_level;
        piece.target = random_ppn(g_level) & ~(64'h1 << (PPN_W - 1));
        piece.flags = g_leaf_flags();
        piece.described = chance(85);
        piece.fixed = 0;
        piece.attribute_address = 0;
        g_regions.push_back(piece);
      end
      map_region(vsg_table, 0, vsg_regions[i]);
    end
    foreach (g_regions[i]) map_region(g_table, 1, g_regions[i]);

    ctx_range_g = base;
    ctx_range_g.hgatp.mode = MODE_SV48;
    ctx_range_g.hgatp.vmid = 14'h12;
    ctx_range_g.hgatp.ppn = g_table[PPN_W-1:0];
    root = build_range_tree(g_regions, nodes, random_depth(g_regions, 8));
    plant_faults(nodes, fault_percent / 4);
    ctx_range_g.range_root_g = range_root_of(root);

    ctx_range_vsg = ctx_range_g;
    ctx_range_vsg.vsatp = make_satp(MODE_SV48, 16'h53, vsg_table);
    root = build_range_tree(vsg_regions, vsg_range_nodes, random_depth(vsg_regions, 9),
                            RANGE_WINDOW_GPA - TABLE_BASE);
    plant_faults(vsg_range_nodes, fault_percent);
    ctx_range_vsg.range_root_vs = range_root_of(root);
  endfunction

  // Half of the picks go to described regions of large leaves, where range hits show
  function automatic range_region_t pick_region(ref range_region_t regions[$]);
    int hot[$];
    foreach (regions[i]) if (regions[i].described && regions[i].level > 0) hot.push_back(i);
    if (hot.size() > 0 && chance(50)) return regions[hot[rand_range(0, hot.size() - 1)]];
    return regions[rand_range(0, regions.size() - 1)];
  endfunction

  // A request of the current context's V=1 regime, or of S
  function automatic l1_req_t range_request();
    bit virt = chance(60);
    bit g_only = 0;
    bit allowed = chance(65);
    range_region_t region;
    longint unsigned page;
    access_e access;
    priv_e priv;
    if (!virt) region = pick_region(s_regions);
    else if (ctx.hgatp.mode != MODE_SV48) region = pick_region(vs_regions);
    else if (ctx.vsatp.mode != MODE_SV48) begin
      region = pick_region(g_regions);
      g_only = 1;
    end else region = pick_region(vsg_regions);
    case (rand_range(0, 19))
      0: page = region.first - 1;
      1: page = region.first + region.pages;
      2: page = g_only ? rng_next() & ((64'h1 << PN_W) - 1) : canonical(rng_next());
      default: page = region.first + (rng_next() % region.pages);
    endcase
    if (!g_only) page = canonical(page);
    if (allowed) begin
      if ((region.flags & PTE_EXEC) != 0 && chance(30)) access = ACCESS_FETCH;
      else if ((region.flags & PTE_WRITE) != 0 && chance(50)) access = ACCESS_STORE;
      else access = ACCESS_LOAD;
      priv = !g_only && (region.flags & PTE_USER) != 0 ? PRIV_U : PRIV_S;
    end else begin
      access = access_e'(rand_range(0, 2));
      priv = priv_e'(rand_range(0, 1));
    end
    return make_req(page, access, priv, virt, allowed ? chance(80) : chance(50), chance(20),
                    chance(30));
  endfunction

  // A command over the whole of a region of the given space
  task automatic cover_region(int space, range_region_t region, bit wait_done);
    int unsigned seq;
    longint unsigned base = region.first << 12;
    longint unsigned length = region.pages << 12;
    case (space)
      0: begin
        case (rand_range(0, 3))
          0: u_cmd.fence(FENCE_SFENCE_VMA, 0, 1, 16'h51, 0, wait_done);
          1: u_cmd.fence(FENCE_SFENCE_VMA, 0, 1, 0, 1, wait_done);
          default: begin
            u_cmd.push_command(OP_INV_RANGE, 0, 16'h51, 0, 0, 0, base, length, seq);
            if (wait_done) u_cmd.wait_complete(seq);
          end
        endcase
      end
      1, 3: begin
        int unsigned asid = space == 1 ? 16'h52 : 16'h53;
        int unsigned vmid = space == 1 ? 14'h11 : 14'h12;
        case (rand_range(0, 3))
          0: u_cmd.push_command(OP_INV_ASID, 1, asid, 0, vmid, 0, 0, 0, seq);
          1: u_cmd.push_command(OP_INV_VMID, 0, 0, 0, vmid, 0, 0, 0, seq);
          default: u_cmd.push_command(OP_INV_RANGE, 1, asid, chance(20), vmid, 0, base, length, seq);
        endcase
        if (wait_done) u_cmd.wait_complete(seq);
      end
      default: begin
        case (rand_range(0, 3))
          0: u_cmd.fence(FENCE_HFENCE_GVMA, 0, 1, 14'h12, 0, wait_done);
          1: u_cmd.fence(FENCE_HFENCE_GVMA, 0, 1, 0, 1, wait_done);
          default: begin
            u_cmd.push_command(OP_INV_GPA, 0, 0, 0, 14'h12, chance(20), base, length, seq);
            if (wait_done) u_cmd.wait_complete(seq);
          end
        endcase
      end
    endcase
  endtask

  // Move a region to new frames, or change its permissions, in the page tables and in its
  // descriptor together, then cover it. Spaces: 0 S, 1 VS, 2 G, 3 VS+G (VS side).
  task automatic move_region(int space);
    range_region_t region;
    int index;
    int stage;
    int asid;
    int vmid;
    bit g_stage;
    longint unsigned root;
    longint unsigned target;
    longint unsigned flags;
    case (space)
      0: begin
        index = rand_range(0, s_regions.size() - 1);
        region = s_regions[index];
        stage = STAGE_S;
        asid = 16'h51;
        vmid = 0;
        root = s_table;
      end
      1: begin
        index = rand_range(0, vs_regions.size() - 1);
        region = vs_regions[index];
        stage = STAGE_VS;
        asid = 16'h52;
        vmid = 14'h11;
        root = vs_table;
      end
      2: begin
        index = rand_range(0, g_regions.size() - 1);
        region = g_regions[index];
        stage = STAGE_G;
        asid = 0;
        vmid = 14'h12;
        root = g_table;
      end
      default: begin
        index = rand_range(0, vsg_regions.size() - 1);
        region = vsg_regions[index];
        stage = STAGE_VS;
        asid = 16'h53;
        vmid = 14'h12;
        root = vsg_table;
      end
    endcase
    if (region.fixed) return;
    g_stage = space == 2;
    target = region.target;
    flags = region.flags;
    if (space != 3 && chance(60)) target = random_ppn(region.level) & ~(64'h1 << (PPN_W - 1));
    else flags = g_stage ? g_leaf_flags() : random_flags() & ~PTE_GLOBAL;

    for (longint unsigned page = 0; page < region.pages; page += region_size(region)) begin
      longint unsigned address;
      address = cpt_model_pte_address(root, int'(g_stage), (region.first + page) << 12,
                                      region.level);
      if (address == '1) fail($sformatf("no leaf for page %h", region.first + page));
      change_pte(address, leaf_pte(target + page, flags), stage, asid, vmid, region.first + page,
                 region.level);
    end
    if (region.described && region.attribute_address != 0) begin
      void'(cpt_model_update(region.attribute_address,
                             range_attribute(region.first, target, flags), stage, asid, vmid, 0,
                             region.first, region.first + region.pages - 1));
    end
    region.target = target;
    region.flags = flags;
    case (space)
      0: s_regions[index] = region;
      1: vs_regions[index] = region;
      2: g_regions[index] = region;
      default: vsg_regions[index] = region;
    endcase
    if (chance(30)) repeat (rand_range(1, 60)) @(negedge clk);
    cover_region(space, region, chance(50));
  endtask

  // A command of any kind that changes nothing in memory
  task automatic random_range_command();
    int unsigned seq;
    range_region_t region;
    case (rand_range(0, 7))
      0: begin
        region = s_regions[rand_range(0, s_regions.size() - 1)];
        u_cmd.fence(FENCE_SFENCE_VMA, va_of(region.first), 0, chance(50) ? 16'h51 : 16'h7, chance(30),
                    chance(50));
      end
      1: begin
        region = vs_regions[rand_range(0, vs_regions.size() - 1)];
        u_cmd.fence(FENCE_HFENCE_VVMA, chance(70) ? va_of(region.first) : 0, chance(30),
                    chance(50) ? 16'h52 : 16'h53, chance(30), chance(50));
      end
      2: begin
        region = g_regions[rand_range(0, g_regions.size() - 1)];
        u_cmd.fence(FENCE_HFENCE_GVMA, chance(70) ? region.first << 10 : 0, chance(30),
                    chance(50) ? 14'h12 : 14'h11, chance(30), chance(50));
      end
      3: begin
        region = g_regions[rand_range(0, g_regions.size() - 1)];
        u_cmd.push_command(OP_INV_GPA, 0, 0, 0, chance(70) ? 14'h12 : 14'h11, chance(20),
                           region.first << 12, longint'(rand_range(0, 600)) << 12, seq);
      end
      4: begin
        region = vsg_regions[rand_range(0, vsg_regions.size() - 1)];
        u_cmd.push_command(OP_INV_RANGE, chance(60), chance(50) ? 16'h53 : 16'h51, chance(20),
                           14'h12, 0, region.first << 12, longint'(rand_range(0, 40)) << 12, seq);
      end
      5: u_cmd.push_command(OP_INV_ASID, chance(50), chance(50) ? 16'h51 : 16'h53, chance(20),
                            14'h12, 0, 0, 0, seq);
      6: u_cmd.push_command(OP_INV_VMID, 0, 0, 0, chance(50) ? 14'h12 : 14'h11, chance(20), 0, 0,
                            seq);
      default: u_cmd.push_command(OP_INV_ALL, 0, 0, 0, 0, 0, 0, 0, seq);
    endcase
  endtask

  // Wait until a range-node burst is in flight, for a command to land on a running search
  task automatic wait_burst(int unsigned limit);
    for (int unsigned waited = 0; waited < limit; waited++) begin
      for (int id = 0; id < NUM_AXI_IDS; id++) begin
        if (u_axi.owed[id] && u_axi.owed_beats[id] == 8) return;
      end
      @(negedge clk);
    end
  endtask

  task automatic check_range_errors();
    int unsigned error_bits;
    u_cmd.apb_read(u_cmd.CPT_REG_ERROR, error_bits);
    if ((error_bits & RANGE_ERROR_MASK & ~range_errors_possible) != 0) begin
      fail($sformatf("ERROR register %h has range bits that no search of this test can set (%h)",
                     error_bits, range_errors_possible));
    end
    $display("range ERROR bits %h, of %h possible", error_bits & RANGE_ERROR_MASK,
             range_errors_possible);
  endtask

  // Regions of 2 MiB or larger leaves whose search fills an entry, by space
  function automatic int fillable_regions(ref range_region_t regions[$], input context_t value,
                                          input bit virt);
    int count = 0;
    foreach (regions[i]) begin
      int stage;
      longint unsigned first_page;
      longint unsigned last_page;
      longint unsigned offset;
      int perm_s1;
      int perm_g;
      longint unsigned leaf;
      longint unsigned g_leaf;
      int error;
      if (regions[i].level == 0) continue;
      count += cpt_model_range_search(longint'(value.satp), longint'(value.vsatp),
                                      longint'(value.hgatp), longint'(value.range_root_s),
                                      longint'(value.range_root_vs), longint'(value.range_root_g),
                                      regions[i].first, int'(virt), stage, first_page, last_page,
                                      offset, perm_s1, perm_g, leaf, g_leaf, error);
    end
    return count;
  endfunction

  task automatic test_range_random(int unsigned count);
    bit done;
    int fillable[4];
    context_t choices[3];
    int unsigned seq;
    range_world(35);
    choices = '{ctx_range_vs, ctx_range_g, ctx_range_vsg};
    fillable[STAGE_S] = fillable_regions(s_regions, ctx_range_vs, 0);
    fillable[STAGE_VS] = fillable_regions(vs_regions, ctx_range_vs, 1);
    fillable[STAGE_G] = fillable_regions(g_regions, ctx_range_g, 1);
    fillable[STAGE_VSG] = fillable_regions(vsg_regions, ctx_range_vsg, 1);
    $display("regions with large leaves that fill a range entry: S %0d of %0d, VS %0d of %0d, G %0d of %0d, VS+G %0d of %0d",
             fillable[STAGE_S], s_regions.size(), fillable[STAGE_VS], vs_regions.size(),
             fillable[STAGE_G], g_regions.size(), fillable[STAGE_VSG], vsg_regions.size());
    walk_reads_max = 24;
    set_traffic_knobs(80, 70, 70, 70, 1, 16);
    set_context(choices[rand_range(0, 2)]);
    done = 0;
    fork
      begin
        int unsigned sent = 0;
        int unsigned next_knobs = 500;
        while (sent < count) begin
          @(negedge clk);
          for (int port = 0; port < 2; port++) begin
            if (sent < count && chance(50) &&
                (port == 0 ? u_itlb.pending.size() : u_dtlb.pending.size()) < 2) begin
              push(port, range_request());
              sent++;
            end
          end
          if (sent >= next_knobs) begin
            next_knobs += 500;
            set_traffic_knobs(rand_range(40, 100), rand_range(30, 100), rand_range(30, 100),
                              rand_range(40, 100), rand_range(1, 4), rand_range(6, 24));
          end
        end
        wait_idle();
        done = 1;
      end
      begin
        int choice = rand_range(0, 2);
        while (!done) begin
          repeat (rand_range(300, 1500)) @(negedge clk);
          choice = (choice + rand_range(1, 2)) % 3;
          ctx = choices[choice];
        end
      end
      begin
        while (!done) begin
          repeat (rand_range(100, 800)) @(negedge clk);
          if (done) break;
          if (chance(40)) begin
            wait_burst(300);
            repeat (rand_range(0, 12)) @(negedge clk);
          end
          case (rand_range(0, 9))
            0, 1, 2: move_region(rand_range(0, 3));
            default: random_range_command();
          endcase
          if (u_cmd.open_commands() > 3 || cpt_model_pending_changes() > 24) wait_commands();
        end
      end
    join
    wait_commands();

    // Each space once more without commands, so that range entries live long enough to hit
    foreach (choices[c]) begin
      set_context(choices[c]);
      for (int i = 0; i < 200; i++) begin
        push(i % 2, range_request());
        if (i % 4 == 3) wait_idle();
      end
      wait_search();
    end
    u_cmd.push_command(OP_INV_ALL, 0, 0, 0, 0, 0, 0, 0, seq);
    u_cmd.wait_complete(seq);
    check_range_errors();
    $display("range hits told apart from page hits: S %0d, VS %0d, G %0d, VS+G %0d",
             range_responses_by_stage[STAGE_S], range_responses_by_stage[STAGE_VS],
             range_responses_by_stage[STAGE_G], range_responses_by_stage[STAGE_VSG]);
    for (int stage = 0; stage < 4; stage++) begin
      if (range_responses_by_stage[stage] == 0 && fillable[stage] != 0) begin
        fail($sformatf("no response of stage %0d was a range hit", stage));
      end
    end
  endtask

  // One request that only the model's range answer explains (4 KiB over a larger leaf)
  task automatic expect_range_hit(string name, int port, l1_req_t request);
    int unsigned responses_before = range_responses;
    run_case(name, port, request, RESULT_OK, LABEL_HIT_RANGE);
    if (range_responses != responses_before + 1) begin
      fail($sformatf("case %s: %s answered by the page tables, a range hit was expected",
                     name, req_text(request)));
    end
  endtask

  // One request that must not be a range hit
  task automatic expect_no_range_hit(string name, int port, l1_req_t request);
    int unsigned responses_before = range_responses;
    run_case(name, port, request, RESULT_OK);
    wait_search();
    if (range_responses != responses_before) begin
      fail($sformatf("case %s: %s answered by a range entry that should be gone", name,
                     req_text(request)));
    end
  endtask

  // Let the search that the last fill started finish: no read owed and no address offered
  // for 60 cycles in a row
  task automatic wait_search();
    int unsigned quiet = 0;
    wait_idle();
    for (int unsigned waited = 0; quiet < 60 && waited < 20000; waited++) begin
      @(negedge clk);
      quiet = u_axi.owed_count() == 0 && axi_arvalid !== 1'b1 ? quiet + 1 : 0;
    end
  endtask

  // Range entry after one walk, then hits on it
  task automatic warm_range(string name, l1_req_t first, l1_req_t second);
    run_case({name, " warm"}, 0, first, RESULT_OK);
    wait_search();
    expect_range_hit({name, " hit"}, 1, second);
  endtask

  // ERROR bit set by the search of one page, against the model; the bits are cleared after
  task automatic check_search_error(string name, l1_req_t request);
    int unsigned error_bits;
    int want;
    want = range_error_of(ctx, request);
    u_cmd.apb_write(u_cmd.CPT_REG_ERROR, RANGE_ERROR_MASK);
    run_case({name, " walk"}, 0, request, RESULT_OK);
    wait_search();
    u_cmd.apb_read(u_cmd.CPT_REG_ERROR, error_bits);
    if ((error_bits & RANGE_ERROR_MASK) != want) begin
      fail($sformatf("case %s: ERROR range bits %h after the search, the model gives %h", name,
                     error_bits & RANGE_ERROR_MASK, want));
    end
    u_cmd.apb_write(u_cmd.CPT_REG_ERROR, RANGE_ERROR_MASK);
  endtask

  int unsigned range_asid_next = 16'h60;

  // S space of regions of two 2 MiB pages under a fresh ASID, in a tree of the given depth.
  // The region returned is one whose search reads the most nodes.
  task automatic s_range_case(input int depth, output range_region_t region,
                              output longint unsigned nodes[$]);
    range_region_t regions[$];
    longint unsigned root;
    context_t value;
    int longest = 0;
    s_table = new_table();
    for (int i = 0; i < (depth == 1 ? 2 : depth + 1); i++) begin
      regions.push_back(make_region((64'd21 << 27) + (longint'(i) << 11), 1024,
                                    random_ppn(1) & ~(64'h1 << (PPN_W - 1)), 1,
                                    PTE_READ | PTE_WRITE | PTE_ACCESSED | PTE_DIRTY));
    end
    foreach (regions[i]) map_region(s_table, 0, regions[i]);
    root = build_range_tree(regions, nodes, depth);
    value = s_context(range_asid_next++, s_table);
    value.range_root_s = range_root_of(root);
    set_context(value);
    foreach (regions[i]) begin
      int error = range_error_of(ctx, make_req(regions[i].first, ACCESS_LOAD, PRIV_S));
      if (cpt_model_range_path_length() > longest ||
          (cpt_model_range_path_length() == longest && error != 0)) begin
        longest = cpt_model_range_path_length();
        region = regions[i];
      end
    end
  endtask

  task automatic test_range_errors();
    range_region_t region;
    longint unsigned nodes[$];
    longint unsigned path[$];
    walk_reads_max = 4;
    set_traffic_knobs(100, 100, 100, 100, 2, 10);

    // Deepest legal tree: every node of the path is read and the leaf fills
    s_range_case(8, region, nodes);
    void'(range_error_of(ctx, make_req(region.first + 3, ACCESS_LOAD, PRIV_S)));
    for (int i = 0; i < cpt_model_range_path_length(); i++) path.push_back(cpt_model_range_path(i));
    if (path.size() != 8) fail($sformatf("depth-8 case: the model's search reads %0d nodes", path.size()));
    check_search_error("depth 8", make_req(region.first + 3, ACCESS_LOAD, PRIV_S));
    foreach (path[i]) begin
      if (u_axi.reads_of(path[i]) == 0) fail($sformatf("depth 8: node %0d at %h never read", i, path[i]));
    end
    expect_range_hit("depth 8", 1, make_req(region.first + 700, ACCESS_STORE, PRIV_S));

    // One level too deep
    s_range_case(9, region, nodes);
    if (range_error_of(ctx, make_req(region.first + 3, ACCESS_LOAD, PRIV_S)) != 4) begin
      fail("depth-9 case: the model's search does not end too deep");
    end
    check_search_error("depth 9", make_req(region.first + 3, ACCESS_LOAD, PRIV_S));
    expect_no_range_hit("depth 9", 1, make_req(region.first + 700, ACCESS_LOAD, PRIV_S));

    // An error on each beat of the root, then of the leaf
    for (int beat = 0; beat < 8; beat++) begin
      s_range_case(rand_range(2, 4), region, nodes);
      void'(range_error_of(ctx, make_req(region.first, ACCESS_LOAD, PRIV_S)));
      cpt_model_mem_set_error((beat % 2 == 0 ? cpt_model_range_path(0) :
                              cpt_model_range_path(cpt_model_range_path_length() - 1)) + 8 * beat,
                              beat < 4 ? int'(AXI_RESP_SLVERR) : int'(AXI_RESP_DECERR));
      check_search_error($sformatf("error on beat %0d", beat),
                         make_req(region.first + 1, ACCESS_LOAD, PRIV_S));
      expect_no_range_hit($sformatf("error on beat %0d", beat), 1,
                          make_req(region.first + 600, ACCESS_LOAD, PRIV_S));
    end

    // Malformed nodes of every kind, on the path and off it, with noise in unused words
    for (int round = 0; round < 24; round++) begin
      s_range_case(rand_range(1, 5), region, nodes);
      foreach (nodes[i]) if (chance(50)) scribble_unused(nodes[i]);
      void'(range_error_of(ctx, make_req(region.first, ACCESS_LOAD, PRIV_S)));
      corrupt_range_node(chance(75) ?
                         cpt_model_range_path(rand_range(0, cpt_model_range_path_length() - 1)) :
                         nodes[rand_range(0, nodes.size() - 1)]);

      // An error beat and a malformed header in one node rank as the error
      if (round % 6 == 5) begin
        cpt_model_mem_write(cpt_model_range_path(0), cpt_model_mem_read(cpt_model_range_path(0)) & ~64'h1);
        cpt_model_mem_set_error(cpt_model_range_path(0) + 8 * rand_range(1, 7), int'(AXI_RESP_SLVERR));
      end
      check_search_error($sformatf("malformed round %0d", round),
                         make_req(region.first + 2, ACCESS_LOAD, PRIV_S));
      if (range_error_of(ctx, make_req(region.first + 2, ACCESS_LOAD, PRIV_S)) != 0) begin
        expect_no_range_hit($sformatf("malformed round %0d", round), 1,
                            make_req(region.first + 900, ACCESS_LOAD, PRIV_S));
      end
    end
  endtask

  // A range whose limit is the last page of the 48-bit space, its shootdown and its split
  task automatic test_range_top();
    range_region_t regions[$];
    longint unsigned nodes[$];
    longint unsigned root;
    longint unsigned top = VPN_MASK;
    longint unsigned first;
    longint unsigned moved;
    context_t value;
    int unsigned seq;
    walk_reads_max = 4;
    set_traffic_knobs(100, 100, 100, 100, 2, 10);
    s_table = new_table();
    first = top - 1023;
    begin
      range_region_t region;
      region.first = first;
      region.pages = 1024;
      region.level = 1;
      region.target = random_ppn(1) & ~(64'h1 << (PPN_W - 1));
      region.flags = PTE_READ | PTE_WRITE | PTE_ACCESSED | PTE_DIRTY;
      region.described = 1;
      region.fixed = 0;
      region.attribute_address = 0;
      regions.push_back(region);
      region.first = first - 4096;
      region.pages = 512;
      region.target = random_ppn(1) & ~(64'h1 << (PPN_W - 1));
      region.described = 0;
      regions.push_back(region);
    end
    foreach (regions[i]) map_region(s_table, 0, regions[i]);
    root = build_range_tree(regions, nodes, 1);
    value = s_context(16'h5e, s_table);
    value.range_root_s = range_root_of(root);
    set_context(value);

    // Hits on the last page and the one before it
    warm_range("top", make_req(canonical(top - 700), ACCESS_LOAD, PRIV_S),
               make_req(canonical(top), ACCESS_LOAD, PRIV_S));
    expect_range_hit("top minus one", 0, make_req(canonical(top - 1), ACCESS_STORE, PRIV_S));

    // A shootdown whose span ends at the top drops the entry
    u_cmd.push_command(OP_INV_RANGE, 0, 16'h5e, 0, 0, 0, (top - 1) << 12, 64'h2000, seq);
    u_cmd.wait_complete(seq);
    expect_no_range_hit("top after INV_RANGE", 1, make_req(canonical(top), ACCESS_LOAD, PRIV_S));
    wait_search();
    expect_range_hit("top refilled", 0, make_req(canonical(top - 1), ACCESS_LOAD, PRIV_S));

    // Split: the upper 2 MiB moves to a second descriptor, the first keeps the lower 2 MiB
    moved = random_ppn(1) & ~(64'h1 << (PPN_W - 1));
    change_pte(cpt_model_pte_address(s_table, 0, (top - 511) << 12, 1),
               leaf_pte(moved, regions[0].flags), STAGE_S, 16'h5e, 0, top - 511, 1);
    void'(cpt_model_update(root, 64'h1 | 64'h2 | (64'd2 << 2), STAGE_S, 16'h5e, 0, 0, first, top));
    void'(cpt_model_update(root + 16, top - 512, STAGE_S, 16'h5e, 0, 0, first, top));
    void'(cpt_model_update(root + 32, top - 511, STAGE_S, 16'h5e, 0, 0, first, top));
    void'(cpt_model_update(root + 40, top, STAGE_S, 16'h5e, 0, 0, first, top));
    void'(cpt_model_update(root + 48, range_attribute(top - 511, moved, regions[0].flags), STAGE_S,
                           16'h5e, 0, 0, first, top));
    u_cmd.push_command(OP_INV_RANGE, 0, 16'h5e, 0, 0, 0, first << 12, 64'd1024 << 12, seq);
    u_cmd.wait_complete(seq);
    run_case("split lower", 0, make_req(canonical(first + 5), ACCESS_LOAD, PRIV_S), RESULT_OK);
    wait_search();
    expect_range_hit("split lower", 1, make_req(canonical(first + 6), ACCESS_LOAD, PRIV_S));
    run_case("split upper", 0, make_req(canonical(top), ACCESS_LOAD, PRIV_S), RESULT_OK);
    wait_search();
    expect_range_hit("split upper", 1, make_req(canonical(top - 1), ACCESS_STORE, PRIV_S));
    expect_range_hit("split lower again", 0, make_req(canonical(top - 512), ACCESS_LOAD, PRIV_S));

    // A descriptor whose limit reaches 2^36 gives no fill, in S and in G alone
    regions.delete();
    s_table = new_table();
    regions.push_back(make_region(VPN_MASK - 1023, 1024, random_ppn(1) & ~(64'h1 << 43), 1,
                                  PTE_READ | PTE_ACCESSED));
    foreach (regions[i]) map_region(s_table, 0, regions[i]);
    cpt_model_range_begin(rng_next());
    cpt_model_range_add(VPN_MASK - 1023, VPN_MASK + 3,
                        range_attribute(VPN_MASK - 1023, regions[0].target, regions[0].flags));
    root = cpt_model_range_build(1, 0);
    value = s_context(16'h5f, s_table);
    value.range_root_s = range_root_of(root);
    set_context(value);
    run_case("limit past 2^36", 0, make_req(canonical(VPN_MASK - 5), ACCESS_LOAD, PRIV_S), RESULT_OK);
    wait_search();
    expect_no_range_hit("limit past 2^36", 1, make_req(canonical(VPN_MASK - 700), ACCESS_LOAD, PRIV_S));

    g_table = cpt_model_alloc_table(4);
    if (g_table == '1) fail("table region exhausted");
    regions.delete();
    regions.push_back(make_region((64'h1 << VPN_W) - 512, 1024, random_ppn(1) & ~(64'h1 << 43), 1,
                                  G_FLAGS_ALL));
    regions.push_back(make_region((64'h1 << VPN_W) - 4096, 512, random_ppn(1) & ~(64'h1 << 43), 1,
                                  G_FLAGS_ALL));
    foreach (regions[i]) map_region(g_table, 1, regions[i]);
    root = build_range_tree(regions, nodes, 1);
    value = '0;
    value.hgatp.mode = MODE_SV48;
    value.hgatp.vmid = 14'h2f;
    value.hgatp.ppn = g_table[PPN_W-1:0];
    value.range_root_g = range_root_of(root);
    set_context(value);
    walk_reads_max = 4;
    run_case("G limit past 2^36", 0, vreq(regions[0].first + 5, ACCESS_LOAD), RESULT_OK);
    wait_search();
    expect_no_range_hit("G limit past 2^36", 1, vreq(regions[0].first + 6, ACCESS_LOAD));
    expect_no_range_hit("G limit past 2^36, above", 0, vreq(regions[0].first + 600, ACCESS_LOAD));
    warm_range("G limit below 2^36", vreq(regions[1].first + 5, ACCESS_LOAD),
               vreq(regions[1].first + 6, ACCESS_LOAD));
  endtask

  // Combined VS+G range entries: the intersection fill, the G-stage commands that drop them,
  // and a guest whose G ranges move
  task automatic test_range_vsg();
    localparam int unsigned VMID = 14'h21;
    longint unsigned nodes[$];
    longint unsigned root;
    longint unsigned gva = 64'd45 << 27;
    longint unsigned gpa = VSG_GPA_START;
    longint unsigned gx = G_GPA_START;
    longint unsigned gy = G_GPA_START + 64'h2000;
    longint unsigned moved;
    range_region_t window;
    walk_reads_max = 24;
    set_traffic_knobs(100, 100, 100, 100, 2, 10);

    // G stage: table region one to one and at the window, the two pieces under the guest
    // region, and two regions of the G-only guest
    g_regions.delete();
    vsg_regions.delete();
    g_table = cpt_model_alloc_table(4);
    if (g_table == '1) fail("table region exhausted");
    if (cpt_model_set_pte(g_table, 1, TABLE_BASE, 2, leaf_pte(TABLE_BASE >> 12, G_FLAGS_ALL)) != 0) begin
      fail("G-stage table refused the table region");
    end
    window = make_region(RANGE_WINDOW_GPA >> 12, 64'h1 << 18, TABLE_BASE >> 12, 2, G_FLAGS_ALL);
    window.fixed = 1;
    g_regions.push_back(window);
    g_regions.push_back(make_region(gpa, 512, random_ppn(1) & ~(64'h1 << 43), 1, G_FLAGS_ALL));
    g_regions.push_back(make_region(gpa + 512, 512, random_ppn(1) & ~(64'h1 << 43), 1, G_FLAGS_ALL));
    g_regions.push_back(make_region(gx, 512, random_ppn(1) & ~(64'h1 << 43), 1, G_FLAGS_ALL));
    g_regions.push_back(make_region(gy, 512, random_ppn(1) & ~(64'h1 << 43), 1, G_FLAGS_ALL));
    foreach (g_regions[i]) map_region(g_table, 1, g_regions[i]);
    root = build_range_tree(g_regions, nodes, 2);

    ctx_range_g = '0;
    ctx_range_g.hgatp.mode = MODE_SV48;
    ctx_range_g.hgatp.vmid = VMID;
    ctx_range_g.hgatp.ppn = g_table[PPN_W-1:0];
    ctx_range_g.range_root_g = range_root_of(root);

    // The guest region: 4 MiB of GVA over the two G pieces
    vsg_table = new_table();
    vsg_regions.push_back(make_region(gva, 1024, gpa, 1, VS_FLAGS_ALL));
    map_region(vsg_table, 0, vsg_regions[0]);
    root = build_range_tree(vsg_regions, vsg_range_nodes, 1, RANGE_WINDOW_GPA - TABLE_BASE);
    ctx_range_vsg = ctx_range_g;
    ctx_range_vsg.vsatp = make_satp(MODE_SV48, 16'h61, vsg_table);
    ctx_range_vsg.range_root_vs = range_root_of(root);

    // The fill is the intersection: the lower piece only, then the upper one after its walk
    set_context(ctx_range_vsg);
    warm_range("intersection", vreq(gva + 5, ACCESS_LOAD), vreq(gva + 100, ACCESS_STORE));
    expect_range_hit("intersection low end", 0, vreq(gva, ACCESS_LOAD));
    expect_range_hit("intersection high end", 1, vreq(gva + 511, ACCESS_LOAD));
    expect_no_range_hit("outside the intersection", 0, vreq(gva + 600, ACCESS_LOAD));
    wait_search();
    expect_range_hit("upper piece", 1, vreq(gva + 700, ACCESS_LOAD));

    // G-only entries
    set_context(ctx_range_g);
    warm_range("G only x", vreq(gx + 1, ACCESS_LOAD), vreq(gx + 2, ACCESS_LOAD));
    warm_range("G only y", vreq(gy + 1, ACCESS_LOAD), vreq(gy + 2, ACCESS_LOAD));

    // HFENCE.GVMA of one page of y: y goes by overlap, x stays, every combined entry goes
    u_cmd.fence(FENCE_HFENCE_GVMA, (gy + 7) << 10, 0, VMID, 0);
    expect_range_hit("G only x after GVMA", 0, vreq(gx + 3, ACCESS_LOAD));
    expect_no_range_hit("G only y after GVMA", 1, vreq(gy + 3, ACCESS_LOAD));
    set_context(ctx_range_vsg);
    expect_no_range_hit("combined after GVMA", 0, vreq(gva + 101, ACCESS_LOAD));
    wait_search();
    expect_range_hit("combined refilled", 1, vreq(gva + 102, ACCESS_LOAD));

    // A queued INV_GPA over x drops the combined entries too
    begin
      int unsigned seq;
      u_cmd.push_command(OP_INV_GPA, 0, 0, 0, VMID, 0, gx << 12, 64'h1000, seq);
      u_cmd.wait_complete(seq);
    end
    expect_no_range_hit("combined after INV_GPA", 0, vreq(gva + 103, ACCESS_LOAD));
    set_context(ctx_range_g);
    expect_no_range_hit("G only x after INV_GPA", 1, vreq(gx + 4, ACCESS_LOAD));

    // HFENCE.VVMA of one guest page drops the combined entry that overlaps it
    set_context(ctx_range_vsg);
    wait_search();
    expect_range_hit("combined before VVMA", 1, vreq(gva + 104, ACCESS_LOAD));
    u_cmd.fence(FENCE_HFENCE_VVMA, (gva + 300) << 12, 0, 16'h61, 0);
    expect_no_range_hit("combined after VVMA", 0, vreq(gva + 105, ACCESS_LOAD));

    // The lower G piece moves: new host frames once HFENCE.GVMA completes
    moved = random_ppn(1) & ~(64'h1 << 43);
    change_pte(cpt_model_pte_address(g_table, 1, gpa << 12, 1), leaf_pte(moved, G_FLAGS_ALL),
               STAGE_G, 0, VMID, gpa, 1);
    void'(cpt_model_update(g_regions[1].attribute_address,
                           range_attribute(gpa, moved, G_FLAGS_ALL), STAGE_G, 0, VMID, 0, gpa,
                           gpa + 511));
    repeat (20) @(negedge clk);
    u_cmd.fence(FENCE_HFENCE_GVMA, gpa << 10, 0, VMID, 0);
    run_case("moved piece", 0, vreq(gva + 106, ACCESS_LOAD), RESULT_OK);
    wait_search();
    expect_range_hit("moved piece", 1, vreq(gva + 107, ACCESS_LOAD));

    // The window that holds the VS range nodes moves: the nodes are copied to the new host
    // frames and the old copy is changed to other frames, which no search may read again
    foreach (vsg_range_nodes[i]) begin
      for (int word = 0; word < 8; word++) begin
        cpt_model_mem_write(vsg_range_nodes[i] - TABLE_BASE + TABLE_MOVED_BASE + 8 * word,
                            cpt_model_mem_read(vsg_range_nodes[i] + 8 * word));
      end
    end
    cpt_model_mem_write(vsg_regions[0].attribute_address,
                        range_attribute(gva, random_ppn(1) & ~(64'h1 << 43), VS_FLAGS_ALL));
    change_pte(cpt_model_pte_address(g_table, 1, RANGE_WINDOW_GPA, 2),
               leaf_pte(TABLE_MOVED_BASE >> 12, G_FLAGS_ALL), STAGE_G, 0, VMID,
               RANGE_WINDOW_GPA >> 12, 2);
    void'(cpt_model_update(g_regions[0].attribute_address,
                           range_attribute(RANGE_WINDOW_GPA >> 12, TABLE_MOVED_BASE >> 12,
                                           G_FLAGS_ALL),
                           STAGE_G, 0, VMID, 0, RANGE_WINDOW_GPA >> 12,
                           (RANGE_WINDOW_GPA >> 12) + (64'h1 << 18) - 1));
    u_cmd.fence(FENCE_HFENCE_GVMA, 0, 1, VMID, 0);
    run_case("moved window", 0, vreq(gva + 200, ACCESS_LOAD), RESULT_OK);
    wait_search();
    expect_range_hit("moved window", 1, vreq(gva + 201, ACCESS_LOAD));
    expect_no_range_hit("moved window, upper piece", 0, vreq(gva + 800, ACCESS_LOAD));
    wait_search();
    expect_range_hit("moved window, upper piece", 1, vreq(gva + 801, ACCESS_LOAD));
  endtask

  // A VS range-node read is an implicit G-stage access. The G range that translates the node
  // must give R, A and U, or the search ends without a fill and without an error.
  task automatic test_range_node_perm();
    longint unsigned denied[4] = '{0, PTE_READ, PTE_ACCESSED, PTE_USER};
    longint unsigned gva = 64'd46 << 27;
    longint unsigned gpa = VSG_GPA_START;
    longint unsigned nodes[$];
    longint unsigned root;
    range_region_t window;
    walk_reads_max = 24;
    set_traffic_knobs(100, 100, 100, 100, 2, 10);
    foreach (denied[i]) begin
      g_regions.delete();
      vsg_regions.delete();
      g_table = cpt_model_alloc_table(4);
      if (g_table == '1) fail("table region exhausted");
      if (cpt_model_set_pte(g_table, 1, TABLE_BASE, 2, leaf_pte(TABLE_BASE >> 12, G_FLAGS_ALL)) != 0) begin
        fail("G-stage table refused the table region");
      end
      window = make_region(RANGE_WINDOW_GPA >> 12, 64'h1 << 18, TABLE_BASE >> 12, 2,
                           G_FLAGS_ALL & ~denied[i]);
      g_regions.push_back(window);
      g_regions.push_back(make_region(gpa, 1024, random_ppn(1) & ~(64'h1 << 43), 1, G_FLAGS_ALL));
      foreach (g_regions[r]) map_region(g_table, 1, g_regions[r]);
      root = build_range_tree(g_regions, nodes, 1);
      ctx_range_vsg = '0;
      ctx_range_vsg.hgatp.mode = MODE_SV48;
      ctx_range_vsg.hgatp.vmid = 14'h30 + i;
      ctx_range_vsg.hgatp.ppn = g_table[PPN_W-1:0];
      ctx_range_vsg.range_root_g = range_root_of(root);
      vsg_table = new_table();
      vsg_regions.push_back(make_region(gva + (longint'(i) << 11), 1024, gpa, 1, VS_FLAGS_ALL));
      map_region(vsg_table, 0, vsg_regions[0]);
      root = build_range_tree(vsg_regions, vsg_range_nodes, 1, RANGE_WINDOW_GPA - TABLE_BASE);
      ctx_range_vsg.vsatp = make_satp(MODE_SV48, 16'h70 + i, vsg_table);
      ctx_range_vsg.range_root_vs = range_root_of(root);
      set_context(ctx_range_vsg);
      check_search_error($sformatf("node G range without %h", denied[i]),
                         vreq(vsg_regions[0].first + 5, ACCESS_LOAD));
      if (denied[i] == 0) begin
        expect_range_hit("node G range allowed", 1, vreq(vsg_regions[0].first + 6, ACCESS_LOAD));
      end else begin
        expect_no_range_hit($sformatf("node G range without %h", denied[i]), 1,
                            vreq(vsg_regions[0].first + 6, ACCESS_LOAD));
        if (u_axi.reads_of(vsg_range_nodes[0]) != 0) begin
          fail($sformatf("node G range without %h: the VS node was read", denied[i]));
        end
      end
    end
  endtask

  // More contexts than the context table holds, each with its own range table over the same
  // pages: an evicted context's range entries must never hit for the context that reuses its
  // index
  task automatic test_range_contexts();
    localparam int CONTEXTS = 12;
    longint unsigned region_first = 64'd22 << 27;
    context_t values[CONTEXTS];
    longint unsigned nodes[$];
    walk_reads_max = 4;
    set_traffic_knobs(100, 100, 100, 100, 2, 10);
    for (int c = 0; c < CONTEXTS; c++) begin
      range_region_t regions[$];
      longint unsigned page_table = new_table();
      regions.push_back(make_region(region_first, 1024, random_ppn(1) & ~(64'h1 << 43), 1,
                                    PTE_READ | PTE_WRITE | PTE_ACCESSED | PTE_DIRTY));
      regions.push_back(make_region(region_first + 4096, 512, random_ppn(1) & ~(64'h1 << 43), 1,
                                    PTE_READ | PTE_ACCESSED));
      foreach (regions[i]) map_region(page_table, 0, regions[i]);
      values[c] = s_context(16'h90 + c, page_table);
      values[c].range_root_s = range_root_of(build_range_tree(regions, nodes, rand_range(1, 2)));
    end
    for (int round = 0; round < 3; round++) begin
      for (int c = 0; c < CONTEXTS; c++) begin
        int pick = (c * 5 + round) % CONTEXTS;
        set_context(values[pick]);
        run_case("context warm", 0, make_req(region_first + rand_range(0, 1023), ACCESS_LOAD, PRIV_S),
                 RESULT_OK);
        wait_search();
        expect_range_hit("context hit", 1, make_req(region_first + rand_range(0, 1023), ACCESS_STORE,
                                                    PRIV_S));
        run_case("context other range", 0, make_req(region_first + 4096 + rand_range(0, 511),
                                                    ACCESS_LOAD, PRIV_S), RESULT_OK);
      end
    end
  endtask

  // Range-hit latency and rate, alone and mixed with page hits
  task automatic test_range_targets();
    range_region_t regions[$];
    longint unsigned nodes[$];
    longint unsigned root;
    longint unsigned range_pages[$];
    longint unsigned pages_4k[$];
    longint unsigned pages_2m[$];
    longint unsigned pages_1g[$];
    longint unsigned mixed[$];
    context_t value;
    int unsigned responses_before;
    int latency;
    int stream_latency;
    walk_reads_max = 4;
    set_traffic_knobs(100, 100, 100, 100, 2, 8);
    s_table = new_table();
    for (int i = 0; i < 12; i++) begin
      regions.push_back(make_region(vpn_of(5, 3, 2 * i, 0), 1024,
                                    random_ppn(1) & ~(64'h1 << 43), 1,
                                    PTE_READ | PTE_ACCESSED));
    end
    foreach (regions[i]) map_region(s_table, 0, regions[i]);
    root = build_range_tree(regions, nodes, 3);
    for (int i = 0; i < 64; i++) begin
      pages_4k.push_back(vpn_of(6, 9, 100, i));
      write_pte(s_table, pages_4k[i], 0, leaf_pte(random_ppn(0), PTE_READ | PTE_ACCESSED));
    end
    for (int i = 0; i < 16; i++) begin
      pages_2m.push_back(vpn_of(7, 10, i + 1, 0));
      write_pte(s_table, pages_2m[i], 1, leaf_pte(random_ppn(1), PTE_READ | PTE_ACCESSED));
    end
    for (int i = 0; i < 4; i++) begin
      pages_1g.push_back(vpn_of(301, i * 7 + 1, 0, 0));
      write_pte(s_table, pages_1g[i], 2, leaf_pte(random_ppn(2), PTE_READ | PTE_ACCESSED));
    end
    value = s_context(16'h78, s_table);
    value.range_root_s = range_root_of(root);
    set_context(value);

    // One walk per region fills its range entry, then one hit each on its own
    foreach (regions[i]) begin
      run_case("range warm", i % 2, make_req(regions[i].first + 1, ACCESS_LOAD, PRIV_S), RESULT_OK);
      wait_search();
    end
    foreach (regions[i]) begin
      expect_range_hit("range hit", i % 2,
                       make_req(regions[i].first + rand_range(0, 1023), ACCESS_LOAD, PRIV_S));
    end
    check_latency(LABEL_HIT_RANGE, "range hit", 3, 3);
    latency = latency_max_of(LABEL_HIT_RANGE);

    // Page entries for the mixed stream, one walk at a time
    foreach (pages_4k[i]) run_case("4K warm", i % 2, make_req(pages_4k[i], ACCESS_LOAD, PRIV_S), RESULT_OK);
    foreach (pages_2m[i]) run_case("2M warm", i % 2, make_req(pages_2m[i], ACCESS_LOAD, PRIV_S), RESULT_OK);
    foreach (pages_1g[i]) run_case("1G warm", i % 2, make_req(pages_1g[i], ACCESS_LOAD, PRIV_S), RESULT_OK);
    wait_search();

    // Back-to-back range hits: every response must be the range answer
    foreach (regions[i]) begin
      for (int k = 0; k < 4; k++) range_pages.push_back(regions[i].first + rand_range(0, 1023));
    end
    responses_before = range_responses;
    run_stream(LABEL_STREAM_RANGE, range_pages, 2000);
    check_latency(LABEL_STREAM_RANGE, "range stream hit", 3, 3);
    stream_latency = latency_max_of(LABEL_STREAM_RANGE);
    if (range_responses - responses_before != 2000) begin
      fail($sformatf("range stream: %0d of 2000 responses were range hits", range_responses - responses_before));
    end

    // Range hits mixed with 4 KiB, 2 MiB and 1 GiB page hits
    mixed = {range_pages, pages_4k};
    foreach (pages_2m[i]) mixed.push_back(pages_2m[i] + rand_range(0, 511));
    foreach (pages_1g[i]) mixed.push_back(pages_1g[i] + rand_range(0, (1 << 18) - 1));
    run_stream(LABEL_STREAM_RANGE_MIXED, mixed, 2000);
    check_latency(LABEL_STREAM_RANGE_MIXED, "range and page mixed hit", 3, 4);

    $display("TARGET range_hit_latency=%0d range_stream_latency=%0d", latency, stream_latency);
    $display("TARGET rate_range=%0.3f rate_range_mixed=%0.3f",
             stream_rate[LABEL_STREAM_RANGE - LABEL_STREAM_4K],
             stream_rate[LABEL_STREAM_RANGE_MIXED - LABEL_STREAM_4K]);
    if (stream_rate[LABEL_STREAM_RANGE - LABEL_STREAM_4K] < 1.0 ||
        stream_rate[LABEL_STREAM_RANGE_MIXED - LABEL_STREAM_4K] < 1.0) begin
      fail("range streams below one lookup per cycle");
    end
  endtask

  // Core reset between clock edges

  localparam int TRIGGER_RLAST = 0;
  localparam int TRIGGER_BEAT = 1;
  localparam int TRIGGER_AR = 2;
  localparam int TRIGGER_FLIT = 3;
  localparam int TRIGGER_ANY = 4;
  localparam int NUM_TRIGGERS = 5;

  bit          ring_pause;
  bit          ring_stop;
  bit          ring_pushing;
  bit          ring_done;
  int unsigned trigger_hits[NUM_TRIGGERS];
  int unsigned beats_in_reset_cycles;

  // Queue commands keep flits moving on ring_out and, through the loop, on ring_in
  task automatic ring_traffic(int unsigned asid);
    int unsigned seq;
    longint unsigned vpn;
    while (!ring_stop) begin
      repeat (rand_range(20, 120)) @(negedge clk);
      if (ring_pause || ring_stop || !core_run || u_cmd.open_commands() >= 2) continue;
      ring_pushing = 1;
      case (rand_range(0, 2))
        0: u_cmd.push_command(OP_INV_ASID, 0, asid, 0, 0, 0, 0, 0, seq);
        1: begin
          vpn = space_vpn[rand_range(0, space_vpn.size() - 1)];
          u_cmd.push_command(OP_INV_RANGE, 0, asid, 0, 0, 0, va_of(vpn), 0, seq);
        end
        default: u_cmd.push_command(OP_INV_ALL, 0, 0, 0, 0, 0, 0, 0, seq);
      endcase
      ring_pushing = 0;
    end
    ring_done = 1;
  endtask

  // Wait for a cycle in which the chosen transfer is offered, and assert rst_n alone offset
  // time units after the rising edge that starts it. The APB is kept idle around the reset,
  // because pready is low in reset and an access would fail.
  task automatic reset_in_cycle(int trigger, int unsigned offset);
    bit found;
    bit owed_at_fall[NUM_AXI_IDS];
    int unsigned done_at_fall[NUM_AXI_IDS];
    longint unsigned fall_cycle;
    int unsigned waited;

    // One more command just before the wait, so that flits are on the loop at the fall
    ring_pause = 1;
    while (ring_pushing) @(negedge clk);
    if (core_run && u_cmd.open_commands() < 3) begin
      int unsigned seq;
      u_cmd.push_command(OP_INV_RANGE, 0, 16'h61, 0, 0, 0,
                         va_of(space_vpn[rand_range(0, space_vpn.size() - 1)]), 0, seq);
    end
    found = 0;
    for (waited = 0; waited < 3000 && !found; waited++) begin
      @(posedge clk);
      #1;
      case (trigger)
        TRIGGER_RLAST: found = axi_rvalid && axi_rlast && axi_rready === 1'b1;
        TRIGGER_BEAT: found = axi_rvalid && axi_rready === 1'b1;
        TRIGGER_AR: found = axi_arvalid === 1'b1;
        TRIGGER_FLIT: found = ring_out_valid === 1'b1 || ring_in_valid;
        default: found = 1;
      endcase
    end
    if (found) trigger_hits[trigger]++;
    if (offset > 1) #(offset - 1);
    for (int id = 0; id < NUM_AXI_IDS; id++) begin
      owed_at_fall[id] = u_axi.owed[id];
      done_at_fall[id] = u_axi.done_by_id[id];
    end
    fall_cycle = cycle;
    rst_n = 0;
    $display("cycle %0d: rst_n falls %0d time units after the rising edge (trigger %0d %s), %0d AXI reads owed, %0d requests outstanding",
             cycle, offset, trigger, found ? "found" : "not found", u_axi.owed_count(),
             outstanding());

    // Beats taken after the fall, in the two cycles the block still runs
    for (int k = 0; k < 2; k++) begin
      @(posedge clk);
      if (axi_rvalid && axi_rready === 1'b1) beats_in_reset_cycles++;
    end

    // Held for four to seven rising edges, released between edges outside the setup window
    repeat (rand_range(2, 5)) @(posedge clk);
    #(rand_range(2, 2 * HALF_PERIOD - 2));
    rst_n = 1;
    while (!core_run) @(negedge clk);
    repeat (3) @(negedge clk);
    ring_pause = 0;

    // Every read owed at the fall ends with its last beat
    waited = 0;
    for (int id = 0; id < NUM_AXI_IDS; id++) begin
      while (owed_at_fall[id] && u_axi.done_by_id[id] == done_at_fall[id] && waited < 5000) begin
        @(negedge clk);
        waited++;
      end
      if (owed_at_fall[id] && u_axi.done_by_id[id] == done_at_fall[id]) begin
        fail($sformatf("read on AXI ID %0d owed at the reset of cycle %0d never took its last beat",
                       id, fall_cycle));
      end
    end
  endtask

  task automatic test_reset_between_edges();
    int unsigned offsets[$] = '{1, 2, 3, 4, 5, 6, 7, 8, 9, 9, 3, 9, 7, 9};
    int unsigned ids_before[NUM_AXI_IDS];
    int unsigned ids_first[NUM_AXI_IDS];
    int unsigned resets_before;
    root_a = new_table();
    plan_space(8, 24, 6);
    map_space(root_a, 8, 0);
    set_context(s_context(16'h61, root_a));
    set_traffic_knobs(90, 80, 80, 70, 4, 24);
    for (int t = 0; t < NUM_TRIGGERS; t++) trigger_hits[t] = 0;
    beats_in_reset_cycles = 0;
    ring_pause = 0;
    ring_stop = 0;
    ring_pushing = 0;
    ring_done = 0;
    resets_before = u_cmd.resets_seen;
    edge_watch = 1;

    fork
      ring_traffic(16'h61);
    join_none
    run_traffic(200);
    for (int id = 0; id < NUM_AXI_IDS; id++) ids_first[id] = u_axi.ar_by_id[id];

    for (int round = 0; round < offsets.size(); round++) begin
      fork
        run_traffic(rand_range(200, 400));
        begin
          repeat (rand_range(20, 80)) @(negedge clk);
          reset_in_cycle(round % NUM_TRIGGERS, offsets[round]);
        end
      join
    end

    // The block goes on with every AXI ID after the last reset
    for (int id = 0; id < NUM_AXI_IDS; id++) ids_before[id] = u_axi.ar_by_id[id];
    ring_stop = 1;
    run_traffic(600);
    while (!ring_done) @(negedge clk);
    edge_watch = 0;

    $display("resets %0d, triggers found: RLAST %0d, beat %0d, AR %0d, ring flit %0d; %0d beats taken in the cycles after a fall; ARs per ID after the last reset: %0d %0d %0d %0d; %0d purge markers",
             u_cmd.resets_seen - resets_before, trigger_hits[TRIGGER_RLAST],
             trigger_hits[TRIGGER_BEAT], trigger_hits[TRIGGER_AR], trigger_hits[TRIGGER_FLIT],
             beats_in_reset_cycles, u_axi.ar_by_id[0] - ids_before[0],
             u_axi.ar_by_id[1] - ids_before[1], u_axi.ar_by_id[2] - ids_before[2],
             u_axi.ar_by_id[3] - ids_before[3], u_cmd.markers_seen);
    if (u_cmd.resets_seen - resets_before != offsets.size()) begin
      fail($sformatf("%0d of %0d core resets seen", u_cmd.resets_seen - resets_before,
                     offsets.size()));
    end
    if (trigger_hits[TRIGGER_RLAST] == 0 || trigger_hits[TRIGGER_AR] == 0 ||
        trigger_hits[TRIGGER_FLIT] == 0) begin
      fail("a reset trigger (RLAST beat, AR, ring flit) was never found");
    end
    // An ID that a reset left owed in the block would never be issued again
    for (int id = 0; id < NUM_AXI_IDS; id++) begin
      if (ids_first[id] != 0 && u_axi.ar_by_id[id] == ids_before[id]) begin
        fail($sformatf("AXI ID %0d, used before the first reset, is never issued after the last one",
                       id));
      end
    end
    if (u_cmd.markers_seen < offsets.size()) begin
      fail($sformatf("%0d purge markers for %0d core resets", u_cmd.markers_seen, offsets.size()));
    end
  endtask

  // Slow but legal L1s: acknowledges long after the L1 invalidate, and a response held back
  // while a command waits for it
  int unsigned ack_cycles_seen[$];

  always @(posedge clk) begin
    if (core_run && itlb_inv_ack) ack_cycles_seen.push_back(int'(cycle - u_cmd.inv_rise_cycle));
    if (core_run && dtlb_inv_ack) ack_cycles_seen.push_back(int'(cycle - u_cmd.inv_rise_cycle));
  end

  task automatic slow_ack_fence(longint unsigned vpn, int level);
    longint unsigned start;
    int index;
    move_s_leaf(root_a, 16'h71, vpn, level, VS_FLAGS_ALL);
    ack_cycles_seen.delete();
    start = cycle;
    u_cmd.fence(fence_kind_e'(3), va_of(space_vpn[rand_range(0, space_vpn.size() - 1)]), 0,
                rand_range(1, 16'hfffe), 0);
    index = u_cmd.commands.size() - 1;
    $display("fence kind 3: done %0d cycles after it was presented, %0d L1 acknowledges, the last %0d cycles after l1_inv_valid rose",
             u_cmd.commands[index].done_cycle - start, ack_cycles_seen.size(),
             ack_cycles_seen.size() > 0 ? ack_cycles_seen[$] : -1);
    if (u_cmd.commands[index].cmd.op != OP_INV_ALL) fail("model maps fence kind 3 to another command");
    if (ack_cycles_seen.size() != 2 || ack_cycles_seen[0] != 320 || ack_cycles_seen[1] != 320) begin
      fail($sformatf("%0d L1 acknowledges, not both 320 cycles after l1_inv_valid rose",
                     ack_cycles_seen.size()));
    end
  endtask

  task automatic held_response(bit queue_command, longint unsigned vpn, int level,
                               longint unsigned held_vpn);
    int unsigned seq;
    longint unsigned start;
    int unsigned waited;

    // Response produced before the bump and held by the DTLB
    u_dtlb.ready_hold = 1;
    push(1, make_req(held_vpn, ACCESS_LOAD, PRIV_S));
    for (waited = 0; dtlb_resp_valid !== 1'b1 && waited < 5000; waited++) @(negedge clk);
    if (dtlb_resp_valid !== 1'b1) fail("held response never became valid");

    move_s_leaf(root_a, 16'h71, vpn, level, VS_FLAGS_ALL);
    start = cycle;
    if (queue_command) begin
      u_cmd.push_command(OP_INV_ALL, 0, 0, 0, 0, 0, 0, 0, seq);
    end else begin
      fork
        u_cmd.fence(FENCE_SFENCE_VMA, 0, 1, 0, 1);
      join_none
    end

    // The ITLB keeps asking while the command waits
    while (cycle - start < 600) begin
      @(negedge clk);
      if (u_itlb.pending.size() < 2 && chance(30)) push(0, random_request());
    end
    if (!u_cmd.fence_busy && u_cmd.open_commands() == 0) fail("command completed while a response was held");
    u_dtlb.ready_hold = 0;
    if (queue_command) u_cmd.wait_complete(seq);
    else wait fork;
    $display("%s with a response held 600 cycles: complete %0d cycles after it was issued",
             queue_command ? "queued INV_ALL" : "SFENCE.VMA", cycle - start);
    wait_idle();
  endtask

  task automatic test_slow_l1();
    int index;
    root_a = new_table();
    plan_space(4, 8, 2);
    map_space(root_a, 0, 0);
    set_context(s_context(16'h71, root_a));
    set_traffic_knobs(90, 90, 80, 80, 2, 12);
    run_traffic(300);

    // Both L1s acknowledge 320 cycles after l1_inv_valid rises
    u_cmd.ack_delay_fixed = 319;
    u_cmd.ack_delay_max = 320;
    update_bound();
    for (int round = 0; round < 2; round++) begin
      index = rand_range(0, space_vpn.size() - 1);
      fork
        run_traffic(200);
      join_none
      repeat (rand_range(5, 40)) @(negedge clk);
      slow_ack_fence(space_vpn[index], space_level[index]);
      wait fork;
      repeat (2) begin
        push(round, make_req(space_vpn[index], ACCESS_LOAD, PRIV_S));
        push(1 - round, make_req(space_vpn[index], ACCESS_STORE, PRIV_S));
      end
      wait_idle();
    end
    u_cmd.ack_delay_fixed = -1;
    u_cmd.ack_delay_max = 4;
    update_bound();

    // A DTLB response held 600 cycles while a fence and a queued command wait for it
    for (int round = 0; round < 3; round++) begin
      int held;
      index = rand_range(0, space_vpn.size() - 1);
      held = round == 2 ? index : rand_range(0, space_vpn.size() - 1);
      held_response(round == 1, space_vpn[index], space_level[index], space_vpn[held]);
      repeat (2) push(round % 2, make_req(space_vpn[index], ACCESS_LOAD, PRIV_S));
      push(1, make_req(space_vpn[held], ACCESS_LOAD, PRIV_S));
      wait_idle();
    end
    run_traffic(300);
  endtask

  // Test sequence

  string       test_name;
  int unsigned seed;
  int unsigned node_value;

  initial begin
    // Resets fall after time 0, so that every flop sees the edge whatever the start order
    rst_n = 1;
    axi_rst_n = 1;
    #1;
    rst_n = 0;
    axi_rst_n = 0;
    cycle = 0;
    max_cycles = 2_000_000;
    walk_reads_max = 4;
    ctx = '0;
    context_prev = '0;
    switches_with_outstanding = 0;
    traffic_paused = 0;
    random_mix = 0;
    guest_traffic = 0;
    root_a = 0;
    root_b = 0;

    if (!$value$plusargs("test=%s", test_name)) $fatal(1, "no +test=NAME");
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("repetitions=%d", repetitions)) repetitions = 60;
    if ($value$plusargs("node=%d", node_value)) node_strap = NODE_W'(node_value);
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
      "nested_faults": test_nested_faults();
      "nested_pages": test_nested_pages();
      "nested_targets": test_nested_targets();
      "nested_targets_concurrent": test_nested_targets_concurrent();
      "fence_kinds": test_fence_kinds();
      "apb_kernel": test_apb_kernel();
      "range_split": test_range_split();
      "walk_race": test_walk_race();
      "l1_inv_span": test_l1_inv_span();
      "l1_inv_pairing": test_l1_inv_pairing();
      "gpa_combined": test_gpa_combined();
      "vs_split_fence": test_vs_split_fence();
      "fence_in_large_leaf": test_fence_in_large_leaf();
      "gpa_migration": test_gpa_migration();
      "shootdown_random": test_shootdown_random(4000);
      "shootdown_reset": test_shootdown_reset();
      "shootdown_targets": test_shootdown_targets();
      "reset_between_edges": test_reset_between_edges();
      "slow_l1": test_slow_l1();
`ifndef CPT_GATE_NETLIST
      "replay_bump_vs_fill": test_replay_bump_vs_fill();
      "replay_join_answering_walk": test_replay_join_answering_walk();
      "replay_mark_vs_answer": test_replay_mark_vs_answer();
      "replay_pre_bump_response": test_replay_pre_bump_response();
`endif


      "range_random": test_range_random(4000);
      "range_errors": test_range_errors();
      "range_top": test_range_top();
      "range_vsg": test_range_vsg();
      "range_targets": test_range_targets();
      "range_node_perm": test_range_node_perm();
      "range_contexts": test_range_contexts();
      default: $fatal(1, "unknown test %s", test_name);
    endcase

    wait_idle();
    repeat (20) @(posedge clk);
    $display("checked %0d responses (itlb %0d, dtlb %0d), %0d dropped by reset, %0d AXI reads, %0d error beats, %0d reads answered out of order, %0d AR stall cycles",
             u_itlb.checked + u_dtlb.checked, u_itlb.checked, u_dtlb.checked,
             u_itlb.dropped + u_dtlb.dropped, u_axi.reads, u_axi.error_beats,
             u_axi.reordered_beats, u_axi.ar_stalls);
    $display("results: %0d translations (%0d 4K, %0d 2M, %0d 1G), %0d page faults, %0d guest-page faults, %0d access faults",
             u_itlb.result_count[0] + u_dtlb.result_count[0],
             u_itlb.size_count[0] + u_dtlb.size_count[0], u_itlb.size_count[1] + u_dtlb.size_count[1],
             u_itlb.size_count[2] + u_dtlb.size_count[2],
             u_itlb.result_count[1] + u_dtlb.result_count[1],
             u_itlb.result_count[2] + u_dtlb.result_count[2],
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
    // A command may restart every walk in flight once
    if (u_axi.reads > u_itlb.model_reads + u_dtlb.model_reads +
                      commands_issued * NUM_WALKS * walk_reads_max) begin
      fail($sformatf("%0d AXI reads, more than the %0d that one uncached walk per request and one more attempt of every walk per command need",
                     u_axi.reads, u_itlb.model_reads + u_dtlb.model_reads +
                     commands_issued * NUM_WALKS * walk_reads_max));
    end

    // Every command completes, and every PTE change was covered by one
    wait_commands();
    if (cpt_model_pending_changes() != 0) begin
      fail($sformatf("%0d PTE changes never covered by a completed command",
                     cpt_model_pending_changes()));
    end
    if (commands_issued != 0) begin
      $display("shootdowns: %0d commands, %0d fences done, %0d sent on the ring, %0d purge markers, %0d responses matched only an old translation",
               commands_issued, u_cmd.fences_done, u_cmd.commands_sent, u_cmd.markers_seen,
               stale_responses);
    end
    if (u_cmd.pairs_ambiguous != 0) begin
      $display("L1 invalidates with a fence and a queue command as candidates: %0d, paired with the fence %0d, with the queue command %0d, at most %0d cycles after the acknowledges",
               u_cmd.pairs_ambiguous, u_cmd.pairs_to_fence, u_cmd.pairs_to_queue,
               u_cmd.pairs_wait_max);
    end
    if (error_count != 0) $fatal(1, "TEST FAILED: %0d errors", error_count);
    $display("TEST PASSED");
    $finish;
  end

endmodule
