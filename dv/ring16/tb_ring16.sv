// Sixteen-node ring testbench

module tb_ring16;

  import cpt_pkg::*;
  import tb_pkg::*;

  import "DPI-C" function int tb_ring16_register(input string name, output int unsigned value);

  localparam int NODES = 16;
  localparam int HOT_PAGES = 8;
  localparam int STABLE_PAGES = 32;
  localparam int MAX_VERSIONS = 512;
  localparam int MAX_TAGS = 16384;
  localparam int MAX_SEQ = 4096;
  localparam int NUM_TAGS = 1 << TAG_W;
  localparam longint unsigned NEVER = 64'hffff_ffff_ffff_ffff;
  localparam longint unsigned SPAN_512G = (64'h1 << 27) - 1;
  localparam int RING_TARGET = 5000;

  // Fairness figures of the interface specification: threshold T, commands of
  // one node on the ring O, and the injection bound W for this ring size
  localparam int STARVE_T = 32;
  localparam int RING_O = 4;
  localparam int INJECT_BOUND = STARVE_T + 3 * NODES - 1 +
      ((NODES - 1) * (STARVE_T * (RING_O + 1) + 3 * NODES - 1)) / (STARVE_T - NODES + 1);
  localparam int TRANSIT_BOUND = 3 + RING_O;

  localparam longint unsigned TABLE_BASE = 64'h0000_0080_0000_0000;
  localparam longint unsigned TABLE_LIMIT = 64'h0000_0080_1000_0000;

  localparam string ITLB_NAMES[NODES] = '{
      "itlb0", "itlb1", "itlb2", "itlb3", "itlb4", "itlb5", "itlb6", "itlb7",
      "itlb8", "itlb9", "itlb10", "itlb11", "itlb12", "itlb13", "itlb14", "itlb15"};

  // Register map, from the C header
  int unsigned REG_ID, REG_NODE_ID, REG_CMD_BASE_LO, REG_CMD_BASE_HI, REG_CMD_LEN_LO;
  int unsigned REG_CMD_LEN_HI, REG_CMD_ASID, REG_CMD_VMID, REG_CMD_OP, REG_SUBMIT_SEQ;
  int unsigned REG_COMPLETE_SEQ, REG_STATUS, REG_FAIL_ACK, REG_IRQ_STATUS, REG_IRQ_ENABLE;
  int unsigned REG_TIMEOUT, REG_ERROR;
  int unsigned ID_RESET, CMD_ASID_ALL, CMD_VMID_ALL, CMD_OP_STAGE_VS, SEQ_WINDOW;
  int unsigned STATUS_QUEUE_FULL, STATUS_IN_FLIGHT, STATUS_PURGING, STATUS_FAIL_PENDING;
  int unsigned STATUS_FAILED_SEQ_SHIFT, FAIL_ACK_BIT, IRQ_COMPLETE, IRQ_FAILED;
  int unsigned ERROR_RING_PARTIAL, ERROR_RING_OPCODE;

  function automatic int unsigned header_value(string name);
    int unsigned value;
    if (tb_ring16_register(name, value) == 0) begin
      $fatal(1, "register header has no %s", name);
    end
    return value;
  endfunction

  function automatic void load_register_map();
    REG_ID = header_value("CPT_REG_ID");
    REG_NODE_ID = header_value("CPT_REG_NODE_ID");
    REG_CMD_BASE_LO = header_value("CPT_REG_CMD_BASE_LO");
    REG_CMD_BASE_HI = header_value("CPT_REG_CMD_BASE_HI");
    REG_CMD_LEN_LO = header_value("CPT_REG_CMD_LEN_LO");
    REG_CMD_LEN_HI = header_value("CPT_REG_CMD_LEN_HI");
    REG_CMD_ASID = header_value("CPT_REG_CMD_ASID");
    REG_CMD_VMID = header_value("CPT_REG_CMD_VMID");
    REG_CMD_OP = header_value("CPT_REG_CMD_OP");
    REG_SUBMIT_SEQ = header_value("CPT_REG_SUBMIT_SEQ");
    REG_COMPLETE_SEQ = header_value("CPT_REG_COMPLETE_SEQ");
    REG_STATUS = header_value("CPT_REG_STATUS");
    REG_FAIL_ACK = header_value("CPT_REG_FAIL_ACK");
    REG_IRQ_STATUS = header_value("CPT_REG_IRQ_STATUS");
    REG_IRQ_ENABLE = header_value("CPT_REG_IRQ_ENABLE");
    REG_TIMEOUT = header_value("CPT_REG_TIMEOUT");
    REG_ERROR = header_value("CPT_REG_ERROR");
    ID_RESET = header_value("CPT_ID_RESET");
    CMD_ASID_ALL = header_value("CPT_CMD_ASID_ALL");
    CMD_VMID_ALL = header_value("CPT_CMD_VMID_ALL");
    CMD_OP_STAGE_VS = header_value("CPT_CMD_OP_STAGE_VS");
    SEQ_WINDOW = header_value("CPT_SEQ_WINDOW");
    STATUS_QUEUE_FULL = header_value("CPT_STATUS_QUEUE_FULL");
    STATUS_IN_FLIGHT = header_value("CPT_STATUS_IN_FLIGHT");
    STATUS_PURGING = header_value("CPT_STATUS_PURGING");
    STATUS_FAIL_PENDING = header_value("CPT_STATUS_FAIL_PENDING");
    STATUS_FAILED_SEQ_SHIFT = header_value("CPT_STATUS_FAILED_SEQ_SHIFT");
    FAIL_ACK_BIT = header_value("CPT_FAIL_ACK");
    IRQ_COMPLETE = header_value("CPT_IRQ_COMPLETE");
    IRQ_FAILED = header_value("CPT_IRQ_FAILED");
    ERROR_RING_PARTIAL = header_value("CPT_ERROR_RING_PARTIAL");
    ERROR_RING_OPCODE = header_value("CPT_ERROR_RING_OPCODE");
  endfunction

  // Clock and cycle count
  logic            clk = 1'b0;
  longint unsigned cycle;
  longint unsigned max_cycles;

  always #5 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // Shared context
  context_t ctx;
  context_t context_prev;

  always @(posedge clk) context_prev <= ctx;

  // Per-node signals
  logic                  rst_n          [NODES];
  logic                  node_run       [NODES];
  logic                  axi_rst_n      [NODES];
  logic                  itlb_req_valid [NODES];
  logic                  itlb_req_ready [NODES];
  l1_req_t               itlb_req       [NODES];
  logic                  itlb_resp_valid[NODES];
  logic                  itlb_resp_ready[NODES];
  l1_resp_t              itlb_resp      [NODES];
  logic                  dtlb_req_valid [NODES];
  logic                  dtlb_req_ready [NODES];
  l1_req_t               dtlb_req       [NODES];
  logic                  dtlb_resp_valid[NODES];
  logic                  dtlb_resp_ready[NODES];
  l1_resp_t              dtlb_resp      [NODES];
  logic                  fence_valid    [NODES];
  logic                  fence_ready    [NODES];
  fence_req_t            fence_req      [NODES];
  logic                  fence_done     [NODES];
  logic                  l1_inv_valid   [NODES];
  cmd_t                  l1_inv         [NODES];
  logic                  itlb_inv_ack   [NODES];
  logic                  dtlb_inv_ack   [NODES];
  logic                  psel           [NODES];
  logic                  penable        [NODES];
  logic                  pwrite         [NODES];
  logic [APB_ADDR_W-1:0] paddr          [NODES];
  logic [APB_DATA_W-1:0] pwdata         [NODES];
  logic [APB_DATA_W-1:0] prdata         [NODES];
  logic                  pready         [NODES];
  logic                  pslverr        [NODES];
  logic                  ring_in_valid  [NODES];
  logic                  ring_in_ready  [NODES];
  logic [FLIT_W-1:0]     ring_in_flit   [NODES];
  logic                  ring_in_start  [NODES];
  logic                  ring_out_valid [NODES];
  logic                  ring_out_ready [NODES];
  logic [FLIT_W-1:0]     ring_out_flit  [NODES];
  logic                  ring_out_start [NODES];
  logic                  irq            [NODES];

  // Link stalls: link n runs from node n to node n+1
  bit          link_hold [NODES];
  bit          link_block[NODES];
  int unsigned link_stall_percent;

  always @(negedge clk) begin
    for (int n = 0; n < NODES; n++) begin
      link_block[n] = link_hold[n] || (link_stall_percent != 0 && chance(link_stall_percent));
    end
  end

  // Testbench switches
  bit          lookup_on[NODES];
  bit          hot_on[NODES];
  int unsigned lookup_percent;
  int unsigned inv_delay_max;

  // Lookup address space
  longint unsigned root;
  longint unsigned stable_vpn[STABLE_PAGES];
  longint unsigned hot_vpn[HOT_PAGES];

  // Hot-page versions and where each one was retired
  l1_resp_t        version_resp[HOT_PAGES][MAX_VERSIONS];
  longint unsigned version_pte[HOT_PAGES][MAX_VERSIONS];
  longint unsigned retire_at[HOT_PAGES][MAX_VERSIONS][NODES];
  int              retire_tag[HOT_PAGES][MAX_VERSIONS][NODES];
  int              version_count[HOT_PAGES];
  int              retired_below[HOT_PAGES][NODES];
  int unsigned     hot_checked;
  int unsigned     hot_old_accepted;
  int unsigned     retire_events;

  // Commands by tag; the tag is carried in the VMID field
  typedef enum int {
    CMD_PENDING,
    CMD_DONE,
    CMD_FAILED,
    CMD_ABANDONED,
    CMD_UNUSED
  } cmd_state_e;

  cmd_t            tag_cmd       [MAX_TAGS];
  int              tag_initiator [MAX_TAGS];
  int              tag_seq       [MAX_TAGS];
  int              tag_life      [MAX_TAGS];
  longint unsigned tag_push_cycle[MAX_TAGS];
  longint unsigned tag_done_cycle[MAX_TAGS];
  cmd_state_e      tag_state     [MAX_TAGS];
  bit              tag_failed    [MAX_TAGS];
  bit [NODES-1:0]  tag_applied   [MAX_TAGS];
  bit [NODES-1:0]  tag_clean     [MAX_TAGS];
  int              tag_retire    [MAX_TAGS][HOT_PAGES];
  int              next_tag;

  // Initiator bookkeeping per node and life (a reset starts a new life)
  int              node_life     [NODES];
  int              submit_seq    [NODES];
  int              complete_seq  [NODES];
  int              tag_of        [NODES][MAX_SEQ];
  int unsigned     failures_seen [NODES];
  longint unsigned reset_cycle   [NODES];
  int unsigned     node_applied  [NODES];

  // Link statistics
  int unsigned offered_while_stalled = 0;
  int unsigned flits_sent = 0;

  // Fairness monitor, from the links and the pushes alone. A node's oldest
  // queued command may start while the node has fewer than RING_O commands on
  // the ring. Returns count when their header arrives, a little before the
  // node retires them, so the monitor counts at least as many waits as the
  // node does.
  bit              fair_on;
  int unsigned     pushed_count  [NODES];
  int unsigned     own_sent      [NODES];
  int unsigned     own_returned  [NODES];
  int unsigned     wait_headers  [NODES];
  int unsigned     worst_wait    [NODES];
  longint unsigned headers_out   [NODES];
  longint unsigned arrival_mark  [NODES][int];
  int unsigned     worst_transit;
  longint unsigned loaded_worst;
  longint unsigned loaded_total;
  int unsigned     loaded_count;

  // Lookup counts, copied out of the generate blocks
  int unsigned     itlb_checked_count[NODES];
  int unsigned     itlb_outstanding_count[NODES];

  // Fences
  bit              fence_pending[NODES];
  bit              fence_applied[NODES];
  int unsigned     fences_done  [NODES];

  // DUTs and their testbench parts
  for (genvar n = 0; n < NODES; n++) begin : node
    localparam int DOWN = (n + 1) % NODES;
    localparam int UP = (n + NODES - 1) % NODES;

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

    // The node's reset as its synchronizer passes it on
    logic                  core_run;
    logic                  core_steady;

    tb_core_reset u_core_reset (
      .clk   (clk),
      .rst_n (rst_n[n]),
      .run   (core_run),
      .steady(core_steady)
    );

    assign node_run[n] = core_run;

    cpt_top u_dut (
      .clk            (clk),
      .rst_n          (rst_n[n]),
      .axi_rst_n      (axi_rst_n[n]),
      .itlb_req_valid (itlb_req_valid[n]),
      .itlb_req_ready (itlb_req_ready[n]),
      .itlb_req       (itlb_req[n]),
      .itlb_resp_valid(itlb_resp_valid[n]),
      .itlb_resp_ready(itlb_resp_ready[n]),
      .itlb_resp      (itlb_resp[n]),
      .dtlb_req_valid (dtlb_req_valid[n]),
      .dtlb_req_ready (dtlb_req_ready[n]),
      .dtlb_req       (dtlb_req[n]),
      .dtlb_resp_valid(dtlb_resp_valid[n]),
      .dtlb_resp_ready(dtlb_resp_ready[n]),
      .dtlb_resp      (dtlb_resp[n]),
      .ctx            (ctx),
      .node_id        (NODE_W'(n)),
      .fence_valid    (fence_valid[n]),
      .fence_ready    (fence_ready[n]),
      .fence_req      (fence_req[n]),
      .fence_done     (fence_done[n]),
      .l1_inv_valid   (l1_inv_valid[n]),
      .l1_inv         (l1_inv[n]),
      .itlb_inv_ack   (itlb_inv_ack[n]),
      .dtlb_inv_ack   (dtlb_inv_ack[n]),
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
      .psel           (psel[n]),
      .penable        (penable[n]),
      .pwrite         (pwrite[n]),
      .paddr          (paddr[n]),
      .pwdata         (pwdata[n]),
      .pstrb          (4'hf),
      .pprot          (3'b000),
      .prdata         (prdata[n]),
      .pready         (pready[n]),
      .pslverr        (pslverr[n]),
      .ring_in_valid  (ring_in_valid[n]),
      .ring_in_ready  (ring_in_ready[n]),
      .ring_in_flit   (ring_in_flit[n]),
      .ring_in_start  (ring_in_start[n]),
      .ring_out_valid (ring_out_valid[n]),
      .ring_out_ready (ring_out_ready[n]),
      .ring_out_flit  (ring_out_flit[n]),
      .ring_out_start (ring_out_start[n]),
      .irq            (irq[n])
    );

    tb_axi_slave u_axi (
      .clk      (clk),
      .axi_rst_n(axi_rst_n[n]),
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

    // Stable pages on the ITLB port, checked against the model
    tb_l1_port #(.NAME(ITLB_NAMES[n])) u_itlb (
      .clk         (clk),
      .core_run    (core_run),
      .core_steady (core_steady),
      .cycle       (cycle),
      .context_prev(context_prev),
      .req_valid   (itlb_req_valid[n]),
      .req_ready   (itlb_req_ready[n]),
      .req         (itlb_req[n]),
      .resp_valid  (itlb_resp_valid[n]),
      .resp_ready  (itlb_resp_ready[n]),
      .resp        (itlb_resp[n])
    );

    initial u_itlb.response_bound = 60000;

    always @(negedge clk) begin
      if (lookup_on[n] && core_run && u_itlb.pending.size() == 0 && chance(lookup_percent)) begin
        u_itlb.push(stable_request());
      end
    end

    // Link to the downstream node
    assign ring_in_valid[DOWN] = ring_out_valid[n] && !link_block[n];
    assign ring_in_flit[DOWN] = ring_out_flit[n];
    assign ring_in_start[DOWN] = ring_out_start[n];
    assign ring_out_ready[n] = ring_in_ready[DOWN] && !link_block[n];

    // Link monitor: framing, and a held flit stays put
    int   pages_due;
    bit   sender_reset;
    bit   stalled;
    logic [FLIT_W:0] stalled_flit;

    initial begin
      pages_due = 0;
      sender_reset = 0;
      stalled = 0;
    end

    always @(posedge clk) begin
      if (!core_run) begin
        sender_reset = 1;
        stalled = 0;
      end else begin
        if (stalled && core_steady && (ring_out_valid[n] !== 1'b1 ||
                        {ring_out_start[n], ring_out_flit[n]} !== stalled_flit)) begin
          fail($sformatf("link %0d: flit withdrawn or changed while stalled", n));
        end
        if (ring_out_valid[n] === 1'b1 && ring_out_ready[n]) begin
          link_flit(n, ring_out_start[n], ring_out_flit[n]);
          if (ring_out_start[n]) begin
            if (pages_due != 0 && !sender_reset) begin
              fail($sformatf("link %0d: header with %0d page flits still due", n, pages_due));
            end
            pages_due = ring_out_flit[n][63:61] == 3'd0 ? 0 : 2;
            sender_reset = 0;
          end else if (pages_due == 0) begin
            if (!sender_reset) fail($sformatf("link %0d: page flit without a header", n));
          end else begin
            // The first-page flit carries the starvation mask in bits 53:38
            if (pages_due == 2 ? ring_out_flit[n][63:54] != '0 : ring_out_flit[n][63:38] != '0) begin
              fail($sformatf("link %0d: page flit %h has reserved bits set", n, ring_out_flit[n]));
            end
            pages_due--;
          end
        end
        stalled = ring_out_valid[n] === 1'b1 && !ring_out_ready[n];
        if (stalled) offered_while_stalled++;
        if (ring_out_valid[n] === 1'b1 && ring_out_ready[n]) flits_sent++;
        stalled_flit = {ring_out_start[n], ring_out_flit[n]};
      end
    end

    // L1 invalidate acknowledge, each L1 after its own short delay
    bit          inv_active;
    bit          inv_itlb_done;
    bit          inv_dtlb_done;
    int unsigned inv_itlb_delay;
    int unsigned inv_dtlb_delay;
    cmd_t        inv_cmd;

    initial begin
      inv_active = 0;
      itlb_inv_ack[n] = 0;
      dtlb_inv_ack[n] = 0;
    end

    always @(posedge clk) begin
      itlb_inv_ack[n] <= 1'b0;
      dtlb_inv_ack[n] <= 1'b0;
      if (!core_run) begin
        inv_active = 0;
      end else if (inv_active && inv_itlb_done && inv_dtlb_done) begin
        // Both pulses were sampled at this edge
        inv_active = 0;
        l1_inv_complete(n, inv_cmd);
      end else begin
        if (inv_active && core_steady && (l1_inv_valid[n] !== 1'b1 || l1_inv[n] !== inv_cmd)) begin
          fail($sformatf("node %0d: L1 invalidate dropped or changed before both acknowledges", n));
        end
        if (!inv_active && l1_inv_valid[n] === 1'b1) begin
          inv_active = 1;
          inv_cmd = l1_inv[n];
          inv_itlb_done = 0;
          inv_dtlb_done = 0;
          inv_itlb_delay = rand_range(0, inv_delay_max);
          inv_dtlb_delay = rand_range(0, inv_delay_max);
        end
        if (inv_active && !inv_itlb_done) begin
          if (inv_itlb_delay == 0) begin
            itlb_inv_ack[n] <= 1'b1;
            inv_itlb_done = 1;
          end else begin
            inv_itlb_delay--;
          end
        end
        if (inv_active && !inv_dtlb_done) begin
          if (inv_dtlb_delay == 0) begin
            dtlb_inv_ack[n] <= 1'b1;
            inv_dtlb_done = 1;
          end else begin
            inv_dtlb_delay--;
          end
        end
      end
    end

    // Fence done pulses
    always @(posedge clk) begin
      if (core_run && fence_done[n] === 1'b1) begin
        if (!fence_pending[n] || !fence_applied[n]) begin
          fail($sformatf("node %0d: fence_done without a completed fence", n));
        end
        fence_pending[n] = 0;
        fence_applied[n] = 0;
        fences_done[n]++;
      end
    end

    // Hot pages on the DTLB port, checked against the live versions
    bit          hot_busy[NUM_TAGS];
    int          hot_page[NUM_TAGS];
    bit          hot_presenting;
    int          hot_next_page;
    int unsigned hot_outstanding;

    initial begin
      hot_presenting = 0;
      hot_outstanding = 0;
      for (int t = 0; t < NUM_TAGS; t++) hot_busy[t] = 0;
      dtlb_req_valid[n] = 0;
      dtlb_req[n] = '0;
      dtlb_resp_ready[n] = 0;
    end

    always @(posedge clk) begin
      int tag;
      int free_tags[$];
      free_tags.delete();
      if (!core_run) begin
        for (int t = 0; t < NUM_TAGS; t++) hot_busy[t] = 0;
        hot_outstanding = 0;
      end else begin
        if (dtlb_req_valid[n] && dtlb_req_ready[n] === 1'b1) begin
          tag = int'(dtlb_req[n].tag);
          hot_busy[tag] = 1;
          hot_page[tag] = hot_next_page;
          hot_presenting = 0;
          hot_outstanding++;
        end
        if (dtlb_resp_valid[n] === 1'b1 && dtlb_resp_ready[n]) begin
          tag = int'(dtlb_resp[n].tag);
          if (!hot_busy[tag]) begin
            fail($sformatf("node %0d dtlb: response without a request: %s", n,
                           resp_text(dtlb_resp[n])));
          end else begin
            check_hot_response(n, hot_page[tag], dtlb_resp[n]);
            hot_busy[tag] = 0;
            hot_outstanding--;
          end
        end
      end
      if (!hot_presenting && core_run && hot_on[n] && chance(lookup_percent)) begin
        for (int t = 0; t < NUM_TAGS; t++) if (!hot_busy[t]) free_tags.push_back(t);
        if (free_tags.size() > 0) begin
          l1_req_t request;
          hot_next_page = rand_range(0, HOT_PAGES - 1);
          request = make_req(hot_vpn[hot_next_page], ACCESS_LOAD, PRIV_S);
          request.tag = TAG_W'(free_tags[rand_range(0, free_tags.size() - 1)]);
          dtlb_req[n] <= request;
          hot_presenting = 1;
        end
      end
      dtlb_req_valid[n] <= hot_presenting;
      dtlb_resp_ready[n] <= chance(80);
    end
  end

  function automatic bit fair_eligible(int n);
    return pushed_count[n] > own_sent[n] && own_sent[n] - own_returned[n] < RING_O;
  endfunction

  // Headers leaving each node first, then the same headers arriving downstream
  always @(posedge clk) begin
    if (fair_on) begin
      for (int n = 0; n < NODES; n++) begin
        if (ring_out_valid[n] === 1'b1 && ring_out_ready[n] && ring_out_start[n]) begin
          logic [FLIT_W-1:0] flit;
          int key;
          flit = ring_out_flit[n];
          headers_out[n]++;
          key = header_initiator(flit) * 65536 + header_seq(flit);
          if (header_op(flit) != 0 && header_initiator(flit) == n) begin
            // The command in the hold register when the wait began is counted too
            if (wait_headers[n] > INJECT_BOUND + 1) begin
              fail($sformatf("node %0d: %0d ring commands passed ahead of its seq %0d, bound %0d",
                             n, wait_headers[n], header_seq(flit), INJECT_BOUND));
            end
            if (wait_headers[n] > worst_wait[n]) worst_wait[n] = wait_headers[n];
            wait_headers[n] = 0;
            own_sent[n]++;
          end else if (header_op(flit) != 0) begin
            if (fair_eligible(n)) wait_headers[n]++;
            if (arrival_mark[n].exists(key)) begin
              longint unsigned passed;
              passed = headers_out[n] - 1 - arrival_mark[n][key];
              if (passed > TRANSIT_BOUND) begin
                fail($sformatf("node %0d: %0d headers sent while node %0d seq %0d waited, bound %0d",
                               n, passed, header_initiator(flit), header_seq(flit),
                               TRANSIT_BOUND));
              end
              if (passed > worst_transit) worst_transit = int'(passed);
              arrival_mark[n].delete(key);
            end
          end
          if (pushed_count[n] == own_sent[n]) wait_headers[n] = 0;
        end
      end
      for (int n = 0; n < NODES; n++) begin
        int d;
        d = (n + 1) % NODES;
        if (ring_out_valid[n] === 1'b1 && ring_out_ready[n] && ring_out_start[n] &&
            header_op(ring_out_flit[n]) != 0) begin
          logic [FLIT_W-1:0] flit;
          flit = ring_out_flit[n];
          if (header_initiator(flit) == d) begin
            int tag;
            longint unsigned took;
            own_returned[d]++;
            tag = tag_of[d][header_seq(flit)];
            took = cycle - tag_push_cycle[tag];
            loaded_total += took;
            loaded_count++;
            if (took > loaded_worst) loaded_worst = took;
          end else begin
            arrival_mark[d][header_initiator(flit) * 65536 + header_seq(flit)] = headers_out[d];
          end
        end
      end
    end
  end

  // Ring flits seen on each link: the last header, for the directed waits
  logic [FLIT_W-1:0] last_header[NODES];
  longint unsigned   last_header_cycle[NODES];
  int unsigned       headers_seen[NODES];
  int unsigned       markers_sent[NODES];

  function automatic void link_flit(int link, logic start, logic [FLIT_W-1:0] flit);
    if (start && flit[63:61] == 3'd0 && header_initiator(flit) == (link + 1) % NODES) begin
      $display("cycle %0d: marker %0d of node %0d returns", cycle, header_seq(flit),
               header_initiator(flit));
    end else if (start && flit[63:61] == 3'd0 && header_initiator(flit) == link) begin
      $display("cycle %0d: node %0d sends marker %0d", cycle, link, header_seq(flit));
      // Markers are numbered from the last link reset, across core resets
      if (header_seq(flit) != (markers_sent[link] & 32'hffff)) begin
        fail($sformatf("node %0d sends marker %0d, expected %0d", link, header_seq(flit),
                       markers_sent[link] & 32'hffff));
      end
      markers_sent[link]++;
    end
    if (start) begin
      last_header[link] = flit;
      last_header_cycle[link] = cycle;
      headers_seen[link]++;
    end
  endfunction

  function automatic int header_op(logic [FLIT_W-1:0] flit);
    return int'(flit[63:61]);
  endfunction

  function automatic int header_initiator(logic [FLIT_W-1:0] flit);
    return int'(flit[57:54]);
  endfunction

  function automatic int header_seq(logic [FLIT_W-1:0] flit);
    return int'(flit[53:38]);
  endfunction

  // Address space

  function automatic longint unsigned vpn_of(int unsigned root_index, int unsigned l2_index,
                                             int unsigned l1_index, int unsigned l0_index);
    return (longint'(root_index) << 27) | (longint'(l2_index) << 18) |
           (longint'(l1_index) << 9) | longint'(l0_index);
  endfunction

  function automatic longint unsigned stable_flags();
    longint unsigned flags;
    case (rand_range(0, 3))
      0: flags = PTE_READ;
      1: flags = PTE_READ | PTE_WRITE;
      2: flags = PTE_READ | PTE_EXEC;
      default: flags = PTE_EXEC;
    endcase
    if (chance(30)) flags |= PTE_USER;
    if (chance(90)) flags |= PTE_ACCESSED;
    if (chance(70)) flags |= PTE_DIRTY;
    return flags;
  endfunction

  // A hot PTE always has a new frame, so no two versions give the same translation
  function automatic longint unsigned hot_pte(int page, int version);
    longint unsigned ppn;
    longint unsigned flags;
    ppn = (longint'(page + 1) << 24) | (longint'(version) << 4) | longint'(rand_range(0, 15));
    flags = PTE_ACCESSED | (chance(85) ? PTE_READ : PTE_EXEC);
    if (chance(50)) flags |= PTE_WRITE | PTE_READ;
    if (chance(50)) flags |= PTE_DIRTY;
    return leaf_pte(ppn, flags);
  endfunction

  function automatic void set_hot_version(int page);
    int version;
    int reads;
    l1_resp_t expected;
    version = version_count[page];
    if (version >= MAX_VERSIONS) begin
      fail($sformatf("hot page %0d has more than %0d versions", page, MAX_VERSIONS));
      return;
    end
    version_pte[page][version] = hot_pte(page, version);
    write_pte(root, hot_vpn[page], 0, version_pte[page][version]);
    expected = model_expect(ctx, make_req(hot_vpn[page], ACCESS_LOAD, PRIV_S), reads);
    expected.tag = '0;
    version_resp[page][version] = expected;
    for (int n = 0; n < NODES; n++) begin
      retire_at[page][version][n] = NEVER;
      retire_tag[page][version][n] = -1;
    end
    version_count[page] = version + 1;
  endfunction

  function automatic void build_space();
    root = new_table();
    ctx = '0;
    ctx.satp = make_satp(MODE_SV48, 1, root);
    context_prev = ctx;
    for (int p = 0; p < STABLE_PAGES; p++) begin
      stable_vpn[p] = vpn_of(6, 3, rand_range(0, 3), rand_range(0, 511));
      write_pte(root, stable_vpn[p], 0,
                leaf_pte((64'h5 << 32) | (longint'(p) << 8) | rand_range(0, 255), stable_flags()));
    end
    for (int p = 0; p < HOT_PAGES; p++) begin
      hot_vpn[p] = vpn_of(5, 7, 9, 16 * p + rand_range(0, 15));
      version_count[p] = 0;
      for (int n = 0; n < NODES; n++) retired_below[p][n] = 0;
      set_hot_version(p);
    end
  endfunction

  function automatic l1_req_t stable_request();
    return make_req(stable_vpn[rand_range(0, STABLE_PAGES - 1)], access_e'(rand_range(0, 2)),
                    priv_e'(rand_range(0, 1)), 1'b0, chance(50), chance(30), 1'b0);
  endfunction

  // A hot response must come from a version that no completed command at this node has covered
  function automatic void check_hot_response(int n, int page, l1_resp_t resp);
    l1_resp_t seen;
    int matched;
    int current;
    seen = resp;
    seen.tag = '0;
    matched = -1;
    current = version_count[page] - 1;
    hot_checked++;
    for (int v = current; v >= 0; v--) begin
      if (version_resp[page][v] == seen) begin
        if (retire_at[page][v][n] == NEVER || retire_at[page][v][n] >= cycle) begin
          if (v != current) hot_old_accepted++;
          return;
        end
        if (matched < 0) matched = v;
      end
    end
    if (matched >= 0) begin
      fail($sformatf({"node %0d: response for hot page %0d (va_page %h) in cycle %0d carries ",
                      "version %0d, covered by command tag %0d completed here in cycle %0d; ",
                      "current version %0d\n  seen     %s\n  expected %s"},
                     n, page, hot_vpn[page], cycle, matched, retire_tag[page][matched][n],
                     retire_at[page][matched][n], current, resp_text(resp),
                     resp_text(version_resp[page][current])));
    end else begin
      fail($sformatf("node %0d: response for hot page %0d (va_page %h) matches no version\n  seen     %s\n  current  %s",
                     n, page, hot_vpn[page], resp_text(resp),
                     resp_text(version_resp[page][current])));
    end
  endfunction

  function automatic void retire_versions(int page, int below, int n, int tag);
    for (int v = retired_below[page][n]; v < below; v++) begin
      retire_at[page][v][n] = cycle;
      retire_tag[page][v][n] = tag;
      if (tag != 0) retire_events++;
    end
    if (below > retired_below[page][n]) retired_below[page][n] = below;
  endfunction

  // Command coverage of a hot page: S stage, ASID 1, not global, 4 KiB leaf
  function automatic bit covers_hot(cmd_t cmd, int page);
    case (cmd.op)
      OP_INV_ALL: return 1;
      OP_INV_ASID: return !cmd.stage_vs && (cmd.asid_all || cmd.asid == 16'd1);
      OP_INV_RANGE: begin
        return !cmd.stage_vs && (cmd.asid_all || cmd.asid == 16'd1) &&
               hot_vpn[page] >= longint'(cmd.first_page) &&
               hot_vpn[page] <= longint'(cmd.last_page);
      end
      default: return 0;
    endcase
  endfunction

  // L1 invalidate acknowledged by both L1s: the command is complete at this node
  function automatic void l1_inv_complete(int n, cmd_t cmd);
    int tag;
    cmd_t expected;
    if (fence_pending[n] && !fence_applied[n] && cmd.op == OP_INV_ASID && !cmd.stage_vs &&
        cmd.asid_all) begin
      fence_applied[n] = 1;
      return;
    end
    tag = int'(cmd.vmid);
    if (tag <= 0 || tag >= next_tag || tag_state[tag] == CMD_UNUSED) begin
      fail($sformatf("node %0d: L1 invalidate matches no pushed command: op %0d vmid %0d asid %0d",
                     n, cmd.op, cmd.vmid, cmd.asid));
      return;
    end
    expected = tag_cmd[tag];
    if (expected.op == OP_INV_RANGE) begin
      expected.first_page = expected.first_page & ~PN_W'(SPAN_512G);
      expected.last_page = expected.last_page | PN_W'(SPAN_512G);
    end
    if (cmd.op != expected.op || cmd.stage_vs != expected.stage_vs ||
        cmd.asid_all != expected.asid_all || cmd.vmid_all != expected.vmid_all ||
        cmd.asid != expected.asid ||
        (expected.op == OP_INV_RANGE && (cmd.first_page != expected.first_page ||
                                         cmd.last_page != expected.last_page))) begin
      fail($sformatf({"node %0d: L1 invalidate of tag %0d differs from the pushed command: ",
                      "op %0d/%0d stage_vs %b/%b asid_all %b/%b vmid_all %b/%b asid %0d/%0d ",
                      "pages %h-%h/%h-%h (seen/expected)"},
                     n, tag, cmd.op, expected.op, cmd.stage_vs, expected.stage_vs, cmd.asid_all,
                     expected.asid_all, cmd.vmid_all, expected.vmid_all, cmd.asid, expected.asid,
                     cmd.first_page, cmd.last_page, expected.first_page, expected.last_page));
    end
    if (tag_applied[tag][n]) begin
      fail($sformatf("node %0d: command tag %0d (node %0d seq %0d) applied twice", n, tag,
                     tag_initiator[tag], tag_seq[tag]));
    end
    tag_applied[tag][n] = 1;
    node_applied[n]++;
    for (int p = 0; p < HOT_PAGES; p++) begin
      if (tag_retire[tag][p] > 0) retire_versions(p, tag_retire[tag][p], n, tag);
    end
  endfunction

  // APB

  bit apb_lock[NODES];
  int spare_tag[NODES];
  longint unsigned apb_cycle[NODES];

  task automatic apb_access(int n, bit write, int unsigned address, int unsigned data,
                            output int unsigned read_data, output bit error);
    while (apb_lock[n]) @(negedge clk);
    apb_lock[n] = 1;
    @(negedge clk);
    psel[n] = 1'b1;
    penable[n] = 1'b0;
    pwrite[n] = write;
    paddr[n] = APB_ADDR_W'(address);
    pwdata[n] = write ? data : 32'(rng_next());
    @(negedge clk);
    penable[n] = 1'b1;
    @(posedge clk);
    if (pready[n] !== 1'b1) begin
      fail($sformatf("node %0d: pready low in the access phase at %h", n, address));
    end
    read_data = prdata[n];
    error = pslverr[n];
    apb_cycle[n] = cycle;
    psel[n] <= 1'b0;
    penable[n] <= 1'b0;
    apb_lock[n] = 0;
  endtask

  task automatic write_reg(int n, int unsigned address, int unsigned data);
    int unsigned unused;
    bit error;
    apb_access(n, 1, address, data, unused, error);
    if (error) fail($sformatf("node %0d: PSLVERR on a write of %h to %h", n, data, address));
  endtask

  task automatic read_reg(int n, int unsigned address, output int unsigned value);
    bit error;
    apb_access(n, 0, address, 0, value, error);
    if (error) fail($sformatf("node %0d: PSLVERR on a read of %h", n, address));
  endtask

  // Push a command; the VMID field carries the tag unless the command needs a real VMID
  task automatic push_cmd(int n, cmd_op_e op, bit stage_vs, int unsigned asid, bit asid_all,
                          longint unsigned base, longint unsigned length, output int tag,
                          output bit refused);
    int unsigned value;
    bit error;
    cmd_t cmd;
    longint unsigned last;
    // Pushes at other nodes run at the same time, so the tag is taken before the first write
    // A refused push leaves its tag to the next push at the same node
    if (spare_tag[n] != 0) begin
      tag = spare_tag[n];
      spare_tag[n] = 0;
    end else begin
      tag = next_tag;
      if (tag >= MAX_TAGS || submit_seq[n] + 1 >= MAX_SEQ) begin
        fail("testbench command table full");
        refused = 1;
        return;
      end
      next_tag++;
    end
    tag_state[tag] = CMD_UNUSED;
    tag_applied[tag] = '0;
    write_reg(n, REG_CMD_BASE_LO, 32'(base));
    write_reg(n, REG_CMD_BASE_HI, 32'(base >> 32));
    write_reg(n, REG_CMD_LEN_LO, 32'(length));
    write_reg(n, REG_CMD_LEN_HI, 32'(length >> 32));
    write_reg(n, REG_CMD_ASID, (asid & 32'hffff) | (asid_all ? CMD_ASID_ALL : 0));
    write_reg(n, REG_CMD_VMID, (tag & 32'h3fff) |
                               (op == OP_INV_GPA || op == OP_INV_VMID ? CMD_VMID_ALL : 0));
    apb_access(n, 1, REG_CMD_OP, 32'(op) | (stage_vs ? CMD_OP_STAGE_VS : 0), value, error);
    refused = error;
    if (error) begin
      spare_tag[n] = tag;
      return;
    end

    // Expected command from the register rules
    cmd = '0;
    cmd.op = op;
    cmd.stage_vs = stage_vs;
    cmd.asid_all = asid_all;
    cmd.vmid_all = op == OP_INV_GPA || op == OP_INV_VMID;
    cmd.asid = ASID_W'(asid);
    cmd.vmid = VMID_W'(tag);
    cmd.first_page = op == OP_INV_GPA ? PN_W'(base >> 12) : PN_W'((base >> 12) & 64'hf_ffff_ffff);
    last = length == 0 ? base : base + length - 1;
    cmd.last_page = length == 0 ? cmd.first_page : PN_W'(last >> 12);

    submit_seq[n]++;
    pushed_count[n]++;
    tag_cmd[tag] = cmd;
    tag_initiator[tag] = n;
    tag_seq[tag] = submit_seq[n];
    tag_life[tag] = node_life[n];
    tag_push_cycle[tag] = apb_cycle[n];
    tag_state[tag] = CMD_PENDING;
    tag_failed[tag] = 0;
    tag_applied[tag] = '0;
    tag_clean[tag] = '0;
    tag_of[n][submit_seq[n]] = tag;
    for (int p = 0; p < HOT_PAGES; p++) begin
      tag_retire[tag][p] = covers_hot(cmd, p) ? version_count[p] - 1 : 0;
    end

    read_reg(n, REG_SUBMIT_SEQ, value);
    if (value != 32'(submit_seq[n])) begin
      fail($sformatf("node %0d: SUBMIT_SEQ %0d after a push, expected %0d", n, value,
                     submit_seq[n]));
    end
  endtask

  task automatic push_retry(int n, cmd_op_e op, bit stage_vs, int unsigned asid, bit asid_all,
                            longint unsigned base, longint unsigned length, output int tag);
    bit refused;
    int unsigned tries = 0;
    do begin
      push_cmd(n, op, stage_vs, asid, asid_all, base, length, tag, refused);
      if (refused) begin
        tries++;
        if (tries > 2000) begin
          fail($sformatf("node %0d: push refused 2000 times", n));
          return;
        end
        repeat (20) @(posedge clk);
      end
    end while (refused);
  endtask

  // Completion bookkeeping: COMPLETE_SEQ moved to value at node n
  function automatic void note_complete(int n, int unsigned value);
    int tag;
    if (value < 32'(complete_seq[n]) || value > 32'(submit_seq[n])) begin
      fail($sformatf("node %0d: COMPLETE_SEQ %0d outside %0d to %0d", n, value, complete_seq[n],
                     submit_seq[n]));
      return;
    end
    for (int s = complete_seq[n] + 1; s <= int'(value); s++) begin
      tag = tag_of[n][s];
      if (tag_failed[tag]) begin
        tag_state[tag] = CMD_FAILED;
      end else begin
        if ((tag_applied[tag] | tag_clean[tag]) != '1) begin
          fail($sformatf("node %0d: command seq %0d (tag %0d) retired as done before it was applied at nodes %b",
                         n, s, tag, ~(tag_applied[tag] | tag_clean[tag])));
        end
        tag_state[tag] = CMD_DONE;
        tag_done_cycle[tag] = cycle;
      end
    end
    complete_seq[n] = int'(value);
  endfunction

  // Read STATUS and COMPLETE_SEQ; acknowledge a failure if allowed
  task automatic poll_node(int n, bit allow_failures, output bit failure);
    int unsigned status;
    int unsigned value;
    int failed_seq;
    failure = 0;
    read_reg(n, REG_STATUS, status);
    if ((status & STATUS_FAIL_PENDING) != 0) begin
      failed_seq = int'(status >> STATUS_FAILED_SEQ_SHIFT);
      failure = 1;
      read_reg(n, REG_COMPLETE_SEQ, value);
      note_complete(n, value);
      if (failed_seq != complete_seq[n] + 1) begin
        fail($sformatf("node %0d: FAILED_SEQ %0d with COMPLETE_SEQ %0d", n, failed_seq,
                       complete_seq[n]));
      end
      if (!allow_failures) begin
        fail($sformatf("node %0d: command seq %0d failed", n, failed_seq));
      end
      if (failed_seq > 0 && failed_seq <= submit_seq[n]) begin
        tag_failed[tag_of[n][failed_seq]] = 1;
      end
      failures_seen[n]++;
      write_reg(n, REG_FAIL_ACK, FAIL_ACK_BIT);
    end
    read_reg(n, REG_COMPLETE_SEQ, value);
    note_complete(n, value);
  endtask

  task automatic drain_node(int n, bit allow_failures, longint unsigned limit);
    bit failure;
    longint unsigned start = cycle;
    while (complete_seq[n] != submit_seq[n]) begin
      poll_node(n, allow_failures, failure);
      if (cycle - start > limit) begin
        fail($sformatf("node %0d: COMPLETE_SEQ %0d still below SUBMIT_SEQ %0d after %0d cycles",
                       n, complete_seq[n], submit_seq[n], limit));
        return;
      end
      repeat (8) @(posedge clk);
    end
  endtask

  task automatic drain_all(bit allow_failures, longint unsigned limit);
    for (int n = 0; n < NODES; n++) begin
      fork
        automatic int k = n;
        drain_node(k, allow_failures, limit);
      join_none
    end
    wait fork;
  endtask

  // Every live command has ended; lookups have stopped and their ports are empty
  task automatic final_checks();
    for (int n = 0; n < NODES; n++) begin
      lookup_on[n] = 0;
      hot_on[n] = 0;
    end
    repeat (3000) @(posedge clk);
    for (int t = 1; t < next_tag; t++) begin
      if (tag_state[t] == CMD_PENDING) begin
        fail($sformatf("command tag %0d (node %0d seq %0d) never ended", t, tag_initiator[t],
                       tag_seq[t]));
      end
    end
    for (int n = 0; n < NODES; n++) begin
      if (itlb_outstanding_count[n] != 0) begin
        fail($sformatf("node %0d: %0d lookups still unanswered", n, itlb_outstanding_count[n]));
      end
    end
  endtask

  // Reset of one node; its commands in flight lose this node as a place to be applied. The
  // node runs on for two cycles after rst_n falls, so its TLBs are taken as emptied only
  // once the reset has reached it.
  task automatic reset_node(int n, int unsigned cycles);
    int unsigned waited = 0;
    @(negedge clk);
    rst_n[n] = 0;
    while (node_run[n]) begin
      @(negedge clk);
      waited++;
    end
    reset_cycle[n] = cycle;
    for (int t = 1; t < next_tag; t++) begin
      if (tag_state[t] == CMD_PENDING) tag_clean[t][n] = 1;
    end
    for (int p = 0; p < HOT_PAGES; p++) retire_versions(p, version_count[p] - 1, n, 0);
    for (int t = 1; t < next_tag; t++) begin
      if (tag_initiator[t] == n && tag_state[t] == CMD_PENDING) tag_state[t] = CMD_ABANDONED;
    end
    node_life[n]++;
    submit_seq[n] = 0;
    complete_seq[n] = 0;
    fence_pending[n] = 0;
    fence_applied[n] = 0;
    while (waited < cycles) begin
      @(negedge clk);
      waited++;
    end
    rst_n[n] = 1;
  endtask

  task automatic wait_purged(int n, longint unsigned limit);
    int unsigned status;
    longint unsigned start = cycle;
    do begin
      read_reg(n, REG_STATUS, status);
      if (cycle - start > limit) begin
        fail($sformatf("node %0d: still purging after %0d cycles", n, limit));
        return;
      end
    end while ((status & STATUS_PURGING) != 0);
  endtask

  task automatic wait_all_purged(longint unsigned limit);
    for (int n = 0; n < NODES; n++) begin
      fork
        automatic int k = n;
        wait_purged(k, limit);
      join_none
    end
    wait fork;
  endtask

  // Wait for a header on a link
  task automatic wait_header(int link, int op, int initiator, int seq, longint unsigned limit);
    longint unsigned start = cycle;
    forever begin
      @(posedge clk);
      if (ring_out_valid[link] === 1'b1 && ring_out_ready[link] && ring_out_start[link] &&
          header_op(ring_out_flit[link]) == op &&
          header_initiator(ring_out_flit[link]) == initiator &&
          (seq < 0 || header_seq(ring_out_flit[link]) == seq)) begin
        return;
      end
      if (cycle - start > limit) begin
        fail($sformatf("link %0d: no header op %0d initiator %0d seq %0d within %0d cycles", link,
                       op, initiator, seq, limit));
        return;
      end
    end
  endtask

  // Wait for a marker of a node on a link; its number is checked against the expected one,
  // and the test goes on with the number seen so that later steps still run
  task automatic wait_marker(int link, int initiator, int expected, longint unsigned limit,
                             output int seen);
    longint unsigned start = cycle;
    seen = -1;
    forever begin
      @(posedge clk);
      if (ring_out_valid[link] === 1'b1 && ring_out_ready[link] && ring_out_start[link] &&
          header_op(ring_out_flit[link]) == 0 &&
          header_initiator(ring_out_flit[link]) == initiator) begin
        seen = header_seq(ring_out_flit[link]);
        if (expected >= 0 && seen != expected) begin
          fail($sformatf("link %0d: marker of node %0d carries number %0d, expected %0d", link,
                         initiator, seen, expected));
        end
        return;
      end
      if (cycle - start > limit) begin
        fail($sformatf("link %0d: no marker of node %0d within %0d cycles", link, initiator,
                       limit));
        return;
      end
    end
  endtask

  task automatic wait_cycles(int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  // Fence at one node: SFENCE.VMA with rs1 and rs2 both x0
  task automatic send_fence(int n);
    fence_req_t request;
    request = '0;
    request.kind = FENCE_SFENCE_VMA;
    request.rs1_zero = 1'b1;
    request.rs2_zero = 1'b1;
    @(negedge clk);
    fence_valid[n] = 1'b1;
    fence_req[n] = request;
    do @(posedge clk); while (fence_ready[n] !== 1'b1);
    fence_pending[n] = 1;
    fence_applied[n] = 0;
    @(negedge clk);
    fence_valid[n] = 1'b0;
  endtask

  task automatic wait_fence(int n, int unsigned done_before, longint unsigned limit);
    longint unsigned start = cycle;
    while (fences_done[n] == done_before) begin
      @(posedge clk);
      if (cycle - start > limit) begin
        fail($sformatf("node %0d: fence not done within %0d cycles", n, limit));
        return;
      end
    end
  endtask

  task automatic set_timeout(int n, int unsigned value);
    write_reg(n, REG_TIMEOUT, value);
  endtask

  // Commands

  task automatic push_probe(int n, longint unsigned vpn, output int tag);
    push_retry(n, OP_INV_RANGE, 0, 1, 0, vpn << 12, 0, tag);
  endtask

  task automatic push_scan(int n, int unsigned asid, output int tag);
    push_retry(n, OP_INV_ASID, 0, asid, 0, 0, 0, tag);
  endtask

  // One command at an initiator, timed from the push to COMPLETE_SEQ reaching it
  task automatic timed_command(int n, bit scan, output longint unsigned cycles);
    int tag;
    int unsigned value;
    longint unsigned start;
    if (scan) push_scan(n, 1, tag);
    else push_probe(n, hot_vpn[0], tag);
    start = tag_push_cycle[tag];
    do begin
      read_reg(n, REG_COMPLETE_SEQ, value);
      if (cycle - start > 100000) begin
        fail($sformatf("node %0d: command tag %0d not complete after 100000 cycles", n, tag));
        break;
      end
    end while (value != 32'(tag_seq[tag]));
    cycles = apb_cycle[n] - start;
    note_complete(n, value);
  endtask

  // Tests

  task automatic test_target();
    longint unsigned probe;
    longint unsigned scan;
    longint unsigned busy;
    int measured_seq;
    int tags[NODES];
    link_stall_percent = 0;
    timed_command(0, 0, probe);
    wait_cycles(200);
    timed_command(0, 1, scan);
    wait_cycles(200);
    $display("TARGET ring16_cycles probe=%0d scan=%0d", probe, scan);
    if (probe > RING_TARGET || scan > RING_TARGET) begin
      fail($sformatf("16-node ring figure %0d (probe) and %0d (scan) cycles, the specification allows %0d",
                     probe, scan, RING_TARGET));
    end

    measured_seq = submit_seq[0] + 1;

    // Local scans at three other nodes, each pushed as the measured scan leaves the node two
    // places upstream, so that it arrives while the local scan holds the engine
    fork
      timed_command(0, 1, busy);
      begin
        for (int k = 1; k <= 3; k++) begin
          fork
            automatic int node_index = 4 * k + 1;
            begin
              wait_header(node_index - 2, 2, 0, measured_seq, 20000);
              push_scan(node_index, 1, tags[node_index]);
            end
          join_none
        end
        wait fork;
      end
    join
    $display("TARGET ring16_cycles_busy=%0d", busy);
    drain_all(0, 200000);
  endtask

  task automatic test_cross();
    int pairs[4][2] = '{'{0, 8}, '{5, 6}, '{3, 12}, '{15, 1}};
    int tag_a;
    int tag_b;
    for (int round = 0; round < 4; round++) begin
      int a = pairs[round][0];
      int b = pairs[round][1];
      int seq_a;
      int seq_b;
      fork
        push_probe(a, hot_vpn[round], tag_a);
        begin
          wait_cycles(rand_range(0, 20));
          if (round % 2 == 0) push_scan(b, 1, tag_b);
          else push_probe(b, hot_vpn[round + 1], tag_b);
        end
      join
      drain_all(0, 100000);
      if (tag_state[tag_a] != CMD_DONE || tag_state[tag_b] != CMD_DONE) begin
        fail($sformatf("round %0d: crossing commands did not both complete", round));
      end
      if (tag_applied[tag_a] != '1 || tag_applied[tag_b] != '1) begin
        fail($sformatf("round %0d: applied at %b and %b, expected every node", round,
                       tag_applied[tag_a], tag_applied[tag_b]));
      end
      if (complete_seq[a] != tag_seq[tag_a] || complete_seq[b] != tag_seq[tag_b]) begin
        fail($sformatf("round %0d: COMPLETE_SEQ %0d and %0d, expected %0d and %0d", round,
                       complete_seq[a], complete_seq[b], tag_seq[tag_a], tag_seq[tag_b]));
      end
      $display("round %0d: nodes %0d and %0d crossed, done in %0d and %0d cycles", round, a, b,
               tag_done_cycle[tag_a] - tag_push_cycle[tag_a],
               tag_done_cycle[tag_b] - tag_push_cycle[tag_b]);
    end
  endtask

  // Odd nodes scan, even nodes push probes whenever their queue takes one
  bit inject_stop;
  int unsigned inject_count[NODES];
  int unsigned inject_refused[NODES];

  task automatic injector(int n);
    int tag;
    bit refused;
    while (!inject_stop) begin
      if (n % 2 == 1) push_cmd(n, OP_INV_ASID, 0, 1, 0, 0, 0, tag, refused);
      else push_cmd(n, OP_INV_RANGE, 0, 1, 0, hot_vpn[n % HOT_PAGES] << 12, 0, tag, refused);
      if (refused) begin
        inject_refused[n]++;
        wait_cycles(rand_range(4, 40));
      end else begin
        inject_count[n]++;
      end
    end
  endtask

  task automatic progress_watch(longint unsigned duration, longint unsigned window);
    bit failure;
    int unsigned count_before[NODES];
    longint unsigned start = cycle;
    while (cycle - start < duration) begin
      for (int n = 0; n < NODES; n++) count_before[n] = node_applied[n];
      wait_cycles(window);
      for (int n = 0; n < NODES; n++) begin
        if (node_applied[n] == count_before[n]) begin
          fail($sformatf("node %0d applied no command in %0d cycles of saturated traffic", n,
                         window));
        end
      end
    end
  endtask

  task automatic test_saturate(longint unsigned duration);
    int unsigned total = 0;
    inject_stop = 0;
    for (int n = 0; n < NODES; n++) begin
      fork
        automatic int k = n;
        injector(k);
      join_none
    end
    progress_watch(duration, 4000);
    inject_stop = 1;
    wait fork;
    for (int n = 0; n < NODES; n++) total += inject_count[n];
    $display("saturation: %0d commands pushed, %0d pushes refused", total,
             inject_refused[0] + inject_refused[1] + inject_refused[2] + inject_refused[3]);
    drain_all(0, 400000);
    for (int t = 1; t < next_tag; t++) begin
      if (tag_state[t] != CMD_UNUSED && (tag_state[t] != CMD_DONE || tag_applied[t] != '1)) begin
        fail($sformatf("tag %0d (node %0d seq %0d) state %0d applied %b", t, tag_initiator[t],
                       tag_seq[t], tag_state[t], tag_applied[t]));
      end
    end
  endtask

  // Every node pushes whenever its queue takes a command, for the whole run.
  // The monitor above checks every injection wait and every hop against the
  // bounds of the interface specification.
  task automatic test_fair(longint unsigned duration);
    int unsigned total = 0;
    int unsigned worst = 0;
    int worst_node = 0;
    for (int n = 0; n < NODES; n++) begin
      pushed_count[n] = submit_seq[n];
      own_sent[n] = submit_seq[n];
      own_returned[n] = submit_seq[n];
      wait_headers[n] = 0;
      worst_wait[n] = 0;
      headers_out[n] = 0;
      arrival_mark[n].delete();
    end
    worst_transit = 0;
    loaded_worst = 0;
    loaded_total = 0;
    loaded_count = 0;
    fair_on = 1;
    inject_stop = 0;
    for (int n = 0; n < NODES; n++) begin
      fork
        automatic int k = n;
        injector(k);
      join_none
    end
    progress_watch(duration, 8000);
    inject_stop = 1;
    wait fork;
    drain_all(0, 400000);
    fair_on = 0;
    for (int n = 0; n < NODES; n++) begin
      total += inject_count[n];
      if (worst_wait[n] > worst) begin
        worst = worst_wait[n];
        worst_node = n;
      end
    end
    for (int t = 1; t < next_tag; t++) begin
      if (tag_state[t] != CMD_UNUSED && (tag_state[t] != CMD_DONE || tag_applied[t] != '1)) begin
        fail($sformatf("tag %0d (node %0d seq %0d) state %0d applied %b", t, tag_initiator[t],
                       tag_seq[t], tag_state[t], tag_applied[t]));
      end
    end
    if (loaded_count != total) begin
      fail($sformatf("%0d commands pushed, %0d seen returning", total, loaded_count));
    end
    if (worst < STARVE_T) begin
      fail($sformatf("no node waited past the threshold of %0d (worst %0d), the rule was not exercised",
                     STARVE_T, worst));
    end
    $display("fairness: %0d commands, worst injection wait %0d ring commands (node %0d), bound %0d",
             total, worst, worst_node, INJECT_BOUND);
    $display("fairness: worst hop %0d headers, bound %0d", worst_transit, TRANSIT_BOUND);
    $display("TARGET ring16_cycles_loaded worst=%0d mean=%0d commands=%0d", loaded_worst,
             loaded_count == 0 ? 0 : loaded_total / loaded_count, loaded_count);
  endtask

  task automatic wait_error(int n, int unsigned bit_mask, longint unsigned limit);
    int unsigned value;
    longint unsigned start = cycle;
    do begin
      read_reg(n, REG_ERROR, value);
      if (cycle - start > limit) begin
        fail($sformatf("node %0d: ERROR %h, bit mask %h not set within %0d cycles", n, value,
                       bit_mask, limit));
        return;
      end
    end while ((value & bit_mask) == 0);
    write_reg(n, REG_ERROR, bit_mask);
  endtask

  // Reset in mid-flit: the node has sent a header and is held before its last page flit
  task automatic reset_mid_flit(int victim);
    int tags[NODES];
    int unsigned error_value;
    int initiator = (victim + NODES - 3) % NODES;
    int marker;
    bit seen;
    for (int n = 0; n < NODES; n++) set_timeout(n, 30000);
    push_scan(initiator, 1, tags[0]);
    push_probe((victim + 5) % NODES, hot_vpn[2], tags[1]);

    // Stop the link after the header of the initiator's command
    wait_header(victim, 2, initiator, tag_seq[tags[0]], 40000);
    @(negedge clk);
    link_hold[victim] = 1;
    wait_cycles(30);
    reset_node(victim, 12);
    link_hold[victim] = 0;
    wait_marker(victim, victim, -1, 2000, marker);
    wait_error((victim + 1) % NODES, ERROR_RING_PARTIAL, 2000);
    wait_purged(victim, 40000);
    drain_all(1, 120000);
    seen = tag_state[tags[0]] == CMD_FAILED;
    if (!seen) begin
      fail($sformatf("command of node %0d lost at node %0d in mid-flit did not end as failed: state %0d",
                     initiator, victim, tag_state[tags[0]]));
    end
    read_reg((victim + 2) % NODES, REG_ERROR, error_value);
    if ((error_value & ERROR_RING_PARTIAL) != 0) begin
      fail($sformatf("node %0d: ERROR bit 3 set two nodes past the reset", (victim + 2) % NODES));
    end
  endtask

  // Reset in mid-command: the node is applying a ring command when it is reset
  task automatic reset_mid_command(int victim);
    int tag;
    int tag_later;
    int initiator = (victim + NODES - 4) % NODES;
    int unsigned value;
    int unsigned status;
    push_scan(initiator, 1, tag);
    while (!(l1_inv_valid[victim] === 1'b1 && l1_inv[victim].vmid == VMID_W'(tag))) begin
      @(posedge clk);
      if (cycle - tag_push_cycle[tag] > 40000) begin
        fail("reset_mid_command: the scan never reached the victim");
        break;
      end
    end
    reset_node(victim, 8);

    // The lost command holds COMPLETE_SEQ below it at the initiator until FAIL_ACK
    push_probe(initiator, hot_vpn[1], tag_later);
    do begin
      read_reg(initiator, REG_STATUS, status);
      if (cycle - tag_push_cycle[tag] > 60000) begin
        fail("reset_mid_command: no failure reported at the initiator");
        break;
      end
    end while ((status & STATUS_FAIL_PENDING) == 0);
    if (int'(status >> STATUS_FAILED_SEQ_SHIFT) != tag_seq[tag]) begin
      fail($sformatf("FAILED_SEQ %0d, the lost command is seq %0d",
                     status >> STATUS_FAILED_SEQ_SHIFT, tag_seq[tag]));
    end
    read_reg(initiator, REG_IRQ_STATUS, value);
    if ((value & IRQ_FAILED) == 0) fail("IRQ_STATUS bit 1 clear with a failure pending");
    wait_cycles(3000);
    read_reg(initiator, REG_COMPLETE_SEQ, value);
    note_complete(initiator, value);
    if (value >= 32'(tag_seq[tag])) begin
      fail($sformatf("COMPLETE_SEQ %0d reached the failed seq %0d before FAIL_ACK", value,
                     tag_seq[tag]));
    end
    wait_purged(victim, 40000);
    drain_all(1, 120000);
    if (tag_state[tag] != CMD_FAILED) fail("command lost in mid-command did not end as failed");
    if (tag_state[tag_later] != CMD_DONE) fail("the command after the lost one did not complete");
  endtask

  // Stale marker replay: node 0's first marker is slow, it sends a second one, and a
  // command of the first life is still on the ring when the node resets again
  task automatic stale_marker();
    int tag_a;
    int tag_b;
    int first_marker;
    int second_marker;
    int third_marker;
    int unsigned status;
    int unsigned value;
    longint unsigned start;

    @(negedge clk);
    link_hold[NODES - 1] = 1;
    fork
      wait_marker(0, 0, -1, 2000, first_marker);
      begin
        reset_node(0, 6);
        wait_cycles(3);
        set_timeout(0, 600);
      end
    join
    wait_marker(0, 0, first_marker + 1, 4000, second_marker);
    push_scan(0, 1, tag_a);
    link_hold[NODES - 1] = 0;
    wait_header(NODES - 1, 0, 0, first_marker, 4000);
    wait_cycles(4);
    read_reg(0, REG_STATUS, status);
    if ((status & STATUS_PURGING) == 0) fail("node 0 ended its purge on a marker that was not the last");
    wait_header(NODES - 1, 0, 0, second_marker, 4000);
    wait_purged(0, 2000);
    set_timeout(0, 0);

    // A goes out and is held at node 8
    wait_header(0, 2, 0, tag_seq[tag_a], 4000);
    wait_header(7, 2, 0, tag_seq[tag_a], 20000);
    @(negedge clk);
    link_hold[8] = 1;
    wait_cycles(100);
    fork
      wait_marker(0, 0, -1, 2000, third_marker);
      begin
        reset_node(0, 6);
        wait_cycles(4);
        push_scan(0, 2, tag_b);
      end
    join
    if (tag_seq[tag_b] != 1) fail($sformatf("command B got seq %0d after reset", tag_seq[tag_b]));
    link_hold[8] = 0;

    // A returns while node 0 purges and must not retire B
    start = cycle;
    do begin
      read_reg(0, REG_COMPLETE_SEQ, value);
      note_complete(0, value);
      if (cycle - start > 60000) begin
        fail("node 0: B not complete");
        break;
      end
    end while (value != 1);
    if (tag_applied[tag_b] != '1) fail("node 0: B retired before every node applied it");
    wait_cycles(500);
    read_reg(0, REG_COMPLETE_SEQ, value);
    if (value != 1) fail($sformatf("node 0: COMPLETE_SEQ %0d after B, expected 1", value));
  endtask

  // While a node is held in reset it takes no flit, and its upstream neighbour keeps offering one
  bit held_watch = 0;
  bit held_reported = 0;
  int held_node = 0;

  always @(posedge clk) begin
    if (held_watch && !held_reported) begin
      if (ring_in_ready[held_node] !== 1'b0) begin
        held_reported = 1;
        fail($sformatf("node %0d: ring_in_ready high while held in reset", held_node));
      end
      if (ring_out_valid[(held_node + NODES - 1) % NODES] !== 1'b1) begin
        held_reported = 1;
        fail($sformatf("node %0d: ring_out_valid %b while its downstream node is held in reset",
                       (held_node + NODES - 1) % NODES,
                       ring_out_valid[(held_node + NODES - 1) % NODES]));
      end
    end
  end

  // A node held in reset: the node upstream of it still finishes its fences (SR-6)
  task automatic fence_held_downstream();
    int held = 9;
    int sender = 8;
    int tag;
    int unsigned count_before[NODES];
    int unsigned status;
    longint unsigned start;

    set_timeout(sender, 4000);
    @(negedge clk);
    link_hold[sender] = 1;
    push_scan(sender, 3, tag);
    // A scan is acknowledged by the L1s before its row scan ends, so C reaches the forwarding
    // register some cycles after its L1 invalidate
    start = cycle;
    while (ring_out_valid[sender] !== 1'b1 && cycle - start < 3000) @(posedge clk);
    if (!tag_applied[tag][sender] || ring_out_valid[sender] !== 1'b1) begin
      fail("node 8: command C was not applied and offered downstream");
    end
    @(negedge clk);
    rst_n[held] = 0;
    reset_cycle[held] = cycle;
    for (int t = 1; t < next_tag; t++) begin
      if (tag_state[t] == CMD_PENDING) tag_clean[t][held] = 1;
    end
    wait_cycles(4);
    link_hold[sender] = 0;
    held_watch = 1;
    held_node = held;
    wait_cycles(20);

    // Fences at the sender and at two other nodes
    for (int n = 0; n < NODES; n++) count_before[n] = fences_done[n];
    send_fence(sender);
    send_fence(3);
    send_fence(12);
    wait_fence(sender, count_before[sender], 3000);
    wait_fence(3, count_before[3], 3000);
    wait_fence(12, count_before[12], 3000);
    if (ring_out_valid[sender] !== 1'b1 || ring_in_ready[held] !== 1'b0) begin
      fail("the held command left the sender or the held node took flits in reset");
    end

    // C fails by timeout at the sender
    start = cycle;
    do begin
      read_reg(sender, REG_STATUS, status);
      if (cycle - start > 8000) begin
        fail("node 8: command C never failed");
        break;
      end
    end while ((status & STATUS_FAIL_PENDING) == 0);
    if (int'(status >> STATUS_FAILED_SEQ_SHIFT) != tag_seq[tag]) begin
      fail($sformatf("node 8: FAILED_SEQ %0d, C is %0d", status >> STATUS_FAILED_SEQ_SHIFT,
                     tag_seq[tag]));
    end
    if (cycle - tag_push_cycle[tag] < 4000) fail("node 8: C failed before TIMEOUT");

    // Release the held node as a fresh reset
    held_watch = 0;
    node_life[held]++;
    submit_seq[held] = 0;
    complete_seq[held] = 0;
    @(negedge clk);
    rst_n[held] = 1;
    wait_cycles(4);
    wait_purged(held, 40000);
    drain_all(1, 60000);
    set_timeout(sender, 0);
  endtask

  task automatic test_reset();
    reset_mid_flit(5);
    $display("reset in mid-flit done at cycle %0d", cycle);
    reset_mid_command(11);
    $display("reset in mid-command done at cycle %0d", cycle);
    stale_marker();
    $display("stale marker replay done at cycle %0d", cycle);
  endtask

  task automatic expect_failure(int n, int seq, longint unsigned earliest, longint unsigned latest);
    int unsigned status;
    int unsigned value;
    do begin
      read_reg(n, REG_STATUS, status);
      if (cycle > latest) begin
        fail($sformatf("node %0d: seq %0d not failed by cycle %0d", n, seq, latest));
        return;
      end
    end while ((status & STATUS_FAIL_PENDING) == 0);
    if (apb_cycle[n] < earliest) begin
      fail($sformatf("node %0d: seq %0d failed in cycle %0d, before its timeout at %0d", n, seq,
                     apb_cycle[n], earliest));
    end
    if (int'(status >> STATUS_FAILED_SEQ_SHIFT) != seq) begin
      fail($sformatf("node %0d: FAILED_SEQ %0d, expected %0d", n, status >> STATUS_FAILED_SEQ_SHIFT,
                     seq));
    end
    read_reg(n, REG_COMPLETE_SEQ, value);
    note_complete(n, value);
    if (value != 32'(seq - 1)) begin
      fail($sformatf("node %0d: COMPLETE_SEQ %0d with seq %0d failed", n, value, seq));
    end
    tag_failed[tag_of[n][seq]] = 1;
    failures_seen[n]++;
    write_reg(n, REG_FAIL_ACK, FAIL_ACK_BIT);
  endtask

  task automatic test_timeout();
    int tag;
    int tags[4];
    int unsigned value;
    int starved = 8;
    longint unsigned limit = 100;

    // A probe that times out on the ring and returns late
    set_timeout(2, limit);
    write_reg(2, REG_IRQ_ENABLE, IRQ_FAILED);
    push_probe(2, hot_vpn[0], tag);
    expect_failure(2, tag_seq[tag], tag_push_cycle[tag] + limit - 2,
                   tag_push_cycle[tag] + limit + 200);
    if (irq[2] !== 1'b1) fail("node 2: irq low with a failure enabled");
    write_reg(2, REG_IRQ_STATUS, IRQ_FAILED | IRQ_COMPLETE);
    wait_header(1, 1, 2, tag_seq[tag], 20000);
    wait_cycles(50);
    read_reg(2, REG_COMPLETE_SEQ, value);
    note_complete(2, value);
    if (value != 32'(tag_seq[tag])) fail("node 2: COMPLETE_SEQ moved after the late return");
    read_reg(2, REG_STATUS, value);
    if ((value & STATUS_FAIL_PENDING) != 0) fail("node 2: the late return raised a failure");
    if (tag_applied[tag] != '1) fail("node 2: the timed-out probe did not travel on");

    // Several commands of one initiator time out oldest first
    set_timeout(2, 300);
    for (int i = 0; i < 3; i++) push_scan(2, 1, tags[i]);
    for (int i = 0; i < 3; i++) begin
      expect_failure(2, tag_seq[tags[i]], tag_push_cycle[tags[i]] + 298,
                     tag_push_cycle[tags[i]] + 300 + 20000);
    end
    set_timeout(2, 0);
    write_reg(2, REG_IRQ_ENABLE, 0);
    drain_all(0, 120000);

    // Starvation: the ring past node 8 is slow and every other node keeps injecting
    inject_stop = 0;
    for (int n = 0; n < NODES; n++) begin
      if (n != starved) begin
        fork
          automatic int k = n;
          injector(k);
        join_none
      end
    end
    fork
      begin
        for (int i = 0; i < 600; i++) begin
          @(negedge clk);
          link_hold[starved] = !chance(4);
        end
      end
    join_none
    wait_cycles(500);
    set_timeout(starved, 3000);
    push_scan(starved, 1, tag);
    expect_failure(starved, tag_seq[tag], tag_push_cycle[tag] + 2998,
                   tag_push_cycle[tag] + 3500);
    if (tag_applied[tag] != '0) begin
      fail($sformatf("node %0d: the starved command was applied at %b, it should never have started",
                     starved, tag_applied[tag]));
    end
    inject_stop = 1;
    wait fork;
    link_hold[starved] = 0;
    set_timeout(starved, 0);
    drain_all(0, 400000);

    // Later commands start normally
    push_probe(starved, hot_vpn[3], tag);
    drain_all(0, 60000);
    if (tag_state[tag] != CMD_DONE) fail("node 8: command after the starved one did not complete");
  endtask

  task automatic random_command(int n);
    int tag;
    int choice = rand_range(0, 99);
    int page = rand_range(0, HOT_PAGES - 1);
    longint unsigned base;
    int unsigned pages;
    if (choice < 50) begin
      base = (hot_vpn[page] - rand_range(0, 3)) << 12;
      pages = chance(50) ? 0 : rand_range(1, 40);
      push_retry(n, OP_INV_RANGE, 0, chance(80) ? 1 : rand_range(2, 5), chance(20), base,
                 longint'(pages) << 12, tag);
    end else if (choice < 75) begin
      push_retry(n, OP_INV_ASID, 0, chance(80) ? 1 : 7, chance(20), 0, 0, tag);
    end else if (choice < 82) begin
      push_retry(n, OP_INV_ALL, 0, 0, 0, 0, 0, tag);
    end else if (choice < 88) begin
      push_retry(n, OP_INV_RANGE, 1, 1, 0, hot_vpn[page] << 12, 0, tag);
    end else if (choice < 94) begin
      push_retry(n, OP_INV_GPA, 0, 0, 0, hot_vpn[page] << 12, 0, tag);
    end else begin
      push_retry(n, OP_INV_VMID, 0, 0, 0, 0, 0, tag);
    end
  endtask

  task automatic test_random(int unsigned count);
    for (int n = 0; n < NODES; n++) begin
      lookup_on[n] = n % 3 != 1;
      hot_on[n] = 1;
    end
    link_stall_percent = 20;
    for (int i = 0; i < count; i++) begin
      int n = rand_range(0, NODES - 1);
      for (int c = rand_range(1, 2); c > 0; c--) set_hot_version(rand_range(0, HOT_PAGES - 1));
      if (submit_seq[n] - complete_seq[n] >= 6) begin
        bit failure;
        poll_node(n, 0, failure);
      end
      random_command(n);
      wait_cycles(rand_range(0, 150));
    end
    drain_all(0, 400000);
    $display("hot responses: %0d checked, %0d carried a version older than the current one, %0d versions retired at a node by a command",
             hot_checked, hot_old_accepted, retire_events);
    if (hot_checked == 0 || retire_events == 0) fail("no hot-page response checked or no version retired");
    for (int t = 1; t < next_tag; t++) begin
      if (tag_state[t] != CMD_UNUSED && (tag_state[t] != CMD_DONE || tag_applied[t] != '1)) begin
        fail($sformatf("tag %0d (node %0d seq %0d) state %0d applied %b", t, tag_initiator[t],
                       tag_seq[t], tag_state[t], tag_applied[t]));
      end
    end
  endtask

  // Test sequence

  string       test_name;
  int unsigned seed;
  int unsigned lookups_checked;

  always @(posedge clk) begin
    if (cycle > max_cycles) begin
      fail($sformatf("watchdog: test still running after %0d cycles", max_cycles));
      $fatal(1, "TEST FAILED: watchdog");
    end
  end

  initial begin
    for (int n = 0; n < NODES; n++) begin
      rst_n[n] = 1;
      axi_rst_n[n] = 1;
    end
    #1;
    for (int n = 0; n < NODES; n++) begin
      rst_n[n] = 0;
      axi_rst_n[n] = 0;
      psel[n] = 0;
      penable[n] = 0;
      pwrite[n] = 0;
      paddr[n] = '0;
      pwdata[n] = '0;
      fence_valid[n] = 0;
      fence_req[n] = '0;
      link_hold[n] = 0;
      link_block[n] = 0;
      lookup_on[n] = 0;
      hot_on[n] = 0;
      apb_lock[n] = 0;
      spare_tag[n] = 0;
      node_life[n] = 0;
      submit_seq[n] = 0;
      complete_seq[n] = 0;
      failures_seen[n] = 0;
      fence_pending[n] = 0;
      fence_applied[n] = 0;
      fences_done[n] = 0;
      node_applied[n] = 0;
      headers_seen[n] = 0;
      inject_count[n] = 0;
      inject_refused[n] = 0;
    end
    cycle = 0;
    max_cycles = 2_000_000;
    link_stall_percent = 0;
    lookup_percent = 20;
    inv_delay_max = 6;
    next_tag = 1;
    hot_checked = 0;
    hot_old_accepted = 0;
    retire_events = 0;
    inject_stop = 0;

    if (!$value$plusargs("test=%s", test_name)) $fatal(1, "no +test=NAME");
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng_seed(seed);
    $display("test %s seed %0d", test_name, seed);
    load_register_map();
    cpt_model_reset();
    cpt_model_alloc_init(TABLE_BASE, TABLE_LIMIT);
    build_space();

    repeat (6) @(negedge clk);
    for (int n = 0; n < NODES; n++) begin
      rst_n[n] = 1;
      axi_rst_n[n] = 1;
    end
    repeat (4) @(negedge clk);

    // Every node leaves reset purging and ends the purge when its marker returns
    wait_all_purged(20000);
    for (int n = 0; n < NODES; n++) begin
      int unsigned value;
      read_reg(n, REG_NODE_ID, value);
      if (value != 32'(n)) fail($sformatf("node %0d: NODE_ID reads %0d", n, value));
      read_reg(n, REG_ID, value);
      if (value != ID_RESET) fail($sformatf("node %0d: ID reads %h", n, value));
    end

    case (test_name)
      "ring_target": begin
        max_cycles = 200_000;
        test_target();
      end
      "ring_cross": begin
        max_cycles = 200_000;
        for (int n = 0; n < NODES; n += 2) begin
          lookup_on[n] = 1;
          hot_on[n] = 1;
        end
        link_stall_percent = 15;
        test_cross();
      end
      "ring_saturate": begin
        max_cycles = 600_000;
        for (int n = 0; n < NODES; n += 4) lookup_on[n] = 1;
        link_stall_percent = 5;
        test_saturate(24000);
      end
      "ring_fair": begin
        max_cycles = 1_200_000;
        for (int n = 0; n < NODES; n += 4) lookup_on[n] = 1;
        link_stall_percent = 5;
        test_fair(60000);
      end
      "ring_reset": begin
        max_cycles = 1_000_000;
        for (int n = 0; n < NODES; n += 3) begin
          lookup_on[n] = 1;
          hot_on[n] = 1;
        end
        test_reset();
      end
      "ring_reset_held": begin
        max_cycles = 400_000;
        for (int n = 0; n < NODES; n += 3) begin
          lookup_on[n] = 1;
          hot_on[n] = 1;
        end
        fence_held_downstream();
      end
      "ring_timeout": begin
        max_cycles = 1_000_000;
        for (int n = 0; n < NODES; n += 5) lookup_on[n] = 1;
        test_timeout();
      end
      "ring_random": begin
        max_cycles = 2_000_000;
        test_random(150);
      end
      default: $fatal(1, "unknown test %s", test_name);
    endcase

    final_checks();
    lookups_checked = 0;
    for (int n = 0; n < NODES; n++) lookups_checked += itlb_checked(n);
    $display("%0d commands, %0d ITLB responses checked, %0d hot responses checked, %0d cycles",
             next_tag - 1, lookups_checked, hot_checked, cycle);
    $display("%0d flits sent, %0d cycles with a flit offered against a stalled link",
             flits_sent, offered_while_stalled);
    if (error_count != 0) $fatal(1, "TEST FAILED: %0d errors", error_count);
    $display("TEST PASSED");
    $finish;
  end

  for (genvar n = 0; n < NODES; n++) begin : count
    always @(posedge clk) begin
      itlb_checked_count[n] <= node[n].u_itlb.checked;
      itlb_outstanding_count[n] <= node[n].u_itlb.outstanding() + node[n].hot_outstanding;
    end
  end

  function automatic int unsigned itlb_checked(int n);
    return itlb_checked_count[n];
  endfunction

endmodule
