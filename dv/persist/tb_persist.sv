// Persist-ordering controller top-level testbench

module tb_persist;

  import cpt_persist_pkg::*;
  import tb_persist_pkg::*;

  // Address regions: window 0 and window 1 are persistent, window 3 has its
  // base above its limit and matches nothing, DRAM is never in a window
  localparam longint unsigned WINDOW0_BASE = 56'h00_0000_0010_0000;
  localparam longint unsigned WINDOW0_LIMIT = 56'h00_0000_001F_FFFF;
  localparam longint unsigned WINDOW1_BASE = 56'hAB_CDE0_0000_0000;
  localparam longint unsigned WINDOW1_LIMIT = 56'hAB_CDE0_0000_FFFF;
  localparam longint unsigned WINDOW3_BASE = 56'h00_0000_0040_0000;
  localparam longint unsigned DRAM_BASE = 56'h00_0000_8000_0000;
  localparam int REGION_BYTES = 64 * 1024;

  // Clock, reset, cycle count
  logic            clk = 1'b0;
  logic            rst_n;
  longint unsigned cycle;
  longint unsigned max_cycles;
  int              release_edges;
  bit              active;
  bit              trace;
  int              trace_drained;
  int              trace_epoch;
  longint unsigned trace_expiries;
  logic            trace_irq;

  always #5 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // DUT
  logic                   l2_awvalid;
  logic                   l2_awready;
  paxi_aw_t               l2_aw;
  logic                   l2_wvalid;
  logic                   l2_wready;
  paxi_w_t                l2_w;
  logic                   l2_bvalid;
  logic                   l2_bready;
  paxi_b_t                l2_b;
  logic                   mem_awvalid;
  logic                   mem_awready;
  paxi_aw_t               mem_aw;
  logic                   mem_wvalid;
  logic                   mem_wready;
  paxi_w_t                mem_w;
  logic                   mem_bvalid;
  logic                   mem_bready;
  paxi_b_t                mem_b;
  logic                   barrier_valid;
  logic                   barrier_ready;
  barrier_req_t           barrier;
  logic                   barrier_resp_valid;
  logic                   barrier_resp_ready;
  barrier_resp_t          barrier_resp;
  logic                   psel;
  logic                   penable;
  logic                   pwrite;
  logic [PAPB_ADDR_W-1:0] paddr;
  logic [PAPB_DATA_W-1:0] pwdata;
  logic [3:0]             pstrb;
  logic [2:0]             pprot;
  logic [PAPB_DATA_W-1:0] prdata;
  logic                   pready;
  logic                   pslverr;
  logic                   irq;

  cpt_persist_top u_dut (
    .clk               (clk),
    .rst_n             (rst_n),
    .l2_awvalid        (l2_awvalid),
    .l2_awready        (l2_awready),
    .l2_aw             (l2_aw),
    .l2_wvalid         (l2_wvalid),
    .l2_wready         (l2_wready),
    .l2_w              (l2_w),
    .l2_bvalid         (l2_bvalid),
    .l2_bready         (l2_bready),
    .l2_b              (l2_b),
    .mem_awvalid       (mem_awvalid),
    .mem_awready       (mem_awready),
    .mem_aw            (mem_aw),
    .mem_wvalid        (mem_wvalid),
    .mem_wready        (mem_wready),
    .mem_w             (mem_w),
    .mem_bvalid        (mem_bvalid),
    .mem_bready        (mem_bready),
    .mem_b             (mem_b),
    .barrier_valid     (barrier_valid),
    .barrier_ready     (barrier_ready),
    .barrier           (barrier),
    .barrier_resp_valid(barrier_resp_valid),
    .barrier_resp_ready(barrier_resp_ready),
    .barrier_resp      (barrier_resp),
    .psel              (psel),
    .penable           (penable),
    .pwrite            (pwrite),
    .paddr             (paddr),
    .pwdata            (pwdata),
    .pstrb             (pstrb),
    .pprot             (pprot),
    .prdata            (prdata),
    .pready            (pready),
    .pslverr           (pslverr),
    .irq               (irq)
  );

  tb_persist_mem u_mem (
    .clk        (clk),
    .active     (active),
    .cycle      (cycle),
    .mem_awvalid(mem_awvalid),
    .mem_awready(mem_awready),
    .mem_aw     (mem_aw),
    .mem_wvalid (mem_wvalid),
    .mem_wready (mem_wready),
    .mem_w      (mem_w),
    .mem_bvalid (mem_bvalid),
    .mem_bready (mem_bready),
    .mem_b      (mem_b)
  );

  // Driver knobs
  int unsigned aw_gap_percent;
  int unsigned w_gap_percent;
  int unsigned bready_percent;
  int unsigned resp_ready_percent;

  // Upstream stimulus queues; W beats may be presented ahead of their AW
  paxi_aw_t        aw_queue[$];
  paxi_w_t         w_queue[$];
  barrier_req_t    barrier_queue[$];
  int              barrier_after[$];
  longint unsigned barrier_not_before[$];
  longint unsigned resp_low_first;
  longint unsigned resp_low_last;
  int              aw_pushed;
  int              aw_accepted;
  bit              tag_owed[16];

  // Handshakes seen at the last edge
  bit              aw_fire;
  bit              w_fire;
  bit              barrier_fire;
  bit              resp_fire;
  bit              apb_done;

  // Event log for the target measurements
  longint unsigned last_l2_w_cycle;
  longint unsigned first_mem_awvalid_cycle;
  longint unsigned mem_aw_order[$];
  longint unsigned mem_aw_cycles[$];
  longint unsigned last_mem_b_cycle;
  longint unsigned last_resp_valid_cycle;
  longint unsigned last_barrier_cycle;
  int unsigned     l2_beats;
  int unsigned     mem_beats;
  int unsigned     l2_bs;
  int unsigned     responses;
  int unsigned     hold_seen_by_software;
  int unsigned     resumes;

  // Monitor: every handshake of the cycle goes to the model, in its order
  always @(posedge clk) begin
    string text;
    aw_fire = 0;
    w_fire = 0;
    barrier_fire = 0;
    resp_fire = 0;
    apb_done = 0;
    if (!rst_n || release_edges < 2) begin
      if (cycle > 1 && {l2_awready, l2_wready, l2_bvalid, mem_awvalid, mem_wvalid, mem_bready,
                        barrier_ready, barrier_resp_valid, pready, irq} !== '0) begin
        fail($sformatf("output high or unknown in reset: awready %b wready %b bvalid %b mem_awvalid %b mem_wvalid %b mem_bready %b barrier_ready %b resp_valid %b pready %b irq %b",
                       l2_awready, l2_wready, l2_bvalid, mem_awvalid, mem_wvalid, mem_bready,
                       barrier_ready, barrier_resp_valid, pready, irq));
      end
    end else begin
      aw_fire = l2_awvalid && l2_awready;
      w_fire = l2_wvalid && l2_wready;
      barrier_fire = barrier_valid && barrier_ready;
      resp_fire = barrier_resp_valid && barrier_resp_ready;
      apb_done = psel && penable && pready;
      if ($isunknown({l2_awready, l2_wready, l2_bvalid, mem_awvalid, mem_wvalid, mem_bready,
                      barrier_ready, barrier_resp_valid, pready, irq})) begin
        fail("a valid, ready or irq output is unknown after reset");
      end

      cptp_model_begin_cycle(cycle);
      if (trace) begin
        if (aw_fire) $display("%0d l2 AW id %0d addr %h len %0d size %0d burst %0d", cycle, l2_aw.id, l2_aw.addr, l2_aw.len, l2_aw.size, l2_aw.burst);
        if (w_fire) $display("%0d l2 W %h strb %h last %b", cycle, l2_w.data, l2_w.strb, l2_w.last);
        if (l2_bvalid && l2_bready) $display("%0d l2 B id %0d resp %0d", cycle, l2_b.id, l2_b.resp);
        if (mem_awvalid && mem_awready) $display("%0d mem AW id %0d addr %h len %0d", cycle, mem_aw.id, mem_aw.addr, mem_aw.len);
        if (mem_wvalid && mem_wready) $display("%0d mem W %h strb %h last %b", cycle, mem_w.data, mem_w.strb, mem_w.last);
        if (mem_bvalid && mem_bready) $display("%0d mem B id %0d resp %0d", cycle, mem_b.id, mem_b.resp);
        if (barrier_fire) $display("%0d barrier kind %0d tag %0d", cycle, barrier.kind, barrier.tag);
        if (resp_fire) $display("%0d barrier answer tag %0d error %0d", cycle, barrier_resp.tag, barrier_resp.error);
        if (apb_done) $display("%0d APB %s %h data %h rdata %h slverr %b", cycle, pwrite ? "write" : "read", paddr, pwdata, prdata, pslverr);
      end
      if (apb_done) begin
        void'(cptp_model_apb_check(int'(pwrite), int'(paddr), pwdata, int'(pstrb), prdata,
                                   int'(pslverr)));
      end
      if (l2_bvalid && l2_bready) begin
        void'(cptp_model_l2_b(int'(l2_b.id), int'(l2_b.resp)));
        l2_bs++;
      end
      if (barrier_resp_valid) cptp_model_barrier_resp_shown(int'(barrier_resp.tag));
      if (resp_fire) begin
        void'(cptp_model_barrier_resp(int'(barrier_resp.tag), int'(barrier_resp.error)));
        tag_owed[barrier_resp.tag] = 0;
        responses++;
      end
      if (mem_awvalid && mem_awready) begin
        mem_aw_order.push_back(mem_aw.addr);
        mem_aw_cycles.push_back(cycle);
        void'(cptp_model_mem_aw(int'(mem_aw.id), mem_aw.addr, int'(mem_aw.len),
                                int'(mem_aw.size), int'(mem_aw.burst), int'(mem_aw.lock),
                                int'(mem_aw.cache), int'(mem_aw.prot), int'(mem_aw.qos)));
      end
      if (mem_wvalid && mem_wready) begin
        void'(cptp_model_mem_w(mem_w.data[63:0], mem_w.data[127:64], int'(mem_w.strb),
                               int'(mem_w.last)));
        mem_beats++;
      end
      if (mem_bvalid && mem_bready) begin
        void'(cptp_model_mem_b(int'(mem_b.id), int'(mem_b.resp)));
        last_mem_b_cycle = cycle;
      end
      if (aw_fire) begin
        void'(cptp_model_l2_aw(int'(l2_aw.id), l2_aw.addr, int'(l2_aw.len), int'(l2_aw.size),
                               int'(l2_aw.burst), int'(l2_aw.lock), int'(l2_aw.cache),
                               int'(l2_aw.prot), int'(l2_aw.qos)));
        aw_accepted++;
      end
      if (w_fire) begin
        void'(cptp_model_l2_w(l2_w.data[63:0], l2_w.data[127:64], int'(l2_w.strb),
                              int'(l2_w.last)));
        last_l2_w_cycle = cycle;
        l2_beats++;
      end
      if (barrier_fire) begin
        void'(cptp_model_barrier(int'(barrier.kind), int'(barrier.tag)));
        last_barrier_cycle = cycle;
      end
      if (apb_done && pwrite) begin
        void'(cptp_model_apb_write(int'(paddr), pwdata, int'(pstrb), int'(pslverr)));
      end
      void'(cptp_model_end_cycle(int'(l2_awvalid), int'(l2_awready), int'(l2_wvalid),
                                 int'(l2_wready), int'(barrier_valid), int'(barrier_ready),
                                 int'(mem_awvalid), int'(mem_wvalid), int'(barrier_resp_valid),
                                 int'(l2_bvalid), int'(irq)));
      if (trace && cptp_model_stat(STAT_EXPIRIES) != trace_expiries) begin
        trace_expiries = cptp_model_stat(STAT_EXPIRIES);
        $display("%0d model watchdog expiry %0d", cycle, trace_expiries);
      end
      if (trace && irq !== trace_irq) begin
        trace_irq = irq;
        $display("%0d irq %b", cycle, irq);
      end
      if (trace && (cptp_model_drained() != trace_drained || cptp_model_epoch() != trace_epoch)) begin
        trace_drained = cptp_model_drained();
        trace_epoch = cptp_model_epoch();
        $display("%0d model D %0d E %0d hold %0d", cycle, trace_drained, trace_epoch, cptp_model_hold());
      end
      if (mem_awvalid && first_mem_awvalid_cycle == 0) first_mem_awvalid_cycle = cycle;
      if (barrier_resp_valid && last_resp_valid_cycle == 0) last_resp_valid_cycle = cycle;
      text = cptp_model_message();
      while (text != "") begin
        fail(text);
        text = cptp_model_message();
      end
    end

    release_edges <= !rst_n ? 0 : (release_edges < 3 ? release_edges + 1 : release_edges);

    if (cycle > max_cycles) begin
      fail($sformatf("watchdog: test still running after %0d cycles", max_cycles));
      $fatal(1, "TEST FAILED: watchdog");
    end
  end

  assign active = rst_n && release_edges >= 2;

  // Upstream drivers, changing inputs at the falling edge
  always @(negedge clk) begin
    if (!rst_n) begin
      l2_awvalid = 0;
      l2_wvalid = 0;
      barrier_valid = 0;
      l2_bready = 0;
      barrier_resp_ready = 0;
    end else begin
      if (aw_fire) void'(aw_queue.pop_front());
      if (!(l2_awvalid && !aw_fire)) begin
        l2_awvalid = aw_queue.size() != 0 && !chance(aw_gap_percent);
        if (aw_queue.size() != 0) l2_aw = aw_queue[0];
      end

      if (w_fire) void'(w_queue.pop_front());
      if (!(l2_wvalid && !w_fire)) begin
        l2_wvalid = w_queue.size() != 0 && !chance(w_gap_percent);
        if (w_queue.size() != 0) l2_w = w_queue[0];
      end

      if (barrier_fire) begin
        void'(barrier_queue.pop_front());
        void'(barrier_after.pop_front());
        void'(barrier_not_before.pop_front());
      end
      if (!(barrier_valid && !barrier_fire)) begin
        barrier_valid = barrier_queue.size() != 0 && aw_accepted >= barrier_after[0] &&
                        cycle >= barrier_not_before[0];
        if (barrier_queue.size() != 0) barrier = barrier_queue[0];
      end

      // Drawn every cycle, so that a window held low keeps the seed's stimulus
      l2_bready = chance(bready_percent);
      barrier_resp_ready = chance(resp_ready_percent) &&
                           !(cycle >= resp_low_first && cycle <= resp_low_last);
    end
  end

  // APB master, one transfer at a time
  bit apb_busy;

  task automatic apb_transfer(input bit write, input int addr, input logic [31:0] data,
                              input logic [3:0] strobes, output logic [31:0] rdata,
                              output bit error);
    while (apb_busy || !rst_n) @(negedge clk);
    apb_busy = 1;
    psel = 1;
    penable = 0;
    pwrite = write;
    paddr = PAPB_ADDR_W'(addr);
    pwdata = write ? data : 32'h0;
    pstrb = write ? strobes : 4'h0;
    pprot = 3'(rand_range(0, 7));
    @(negedge clk);
    penable = 1;
    do @(negedge clk); while (!apb_done && rst_n);
    rdata = prdata;
    error = pslverr;
    psel = 0;
    penable = 0;
    apb_busy = 0;
  endtask

  task automatic reg_write(input string name, input logic [31:0] data,
                           input logic [3:0] strobes = 4'hF);
    logic [31:0] rdata;
    bit error;
    apb_transfer(1, cptp_model_reg_offset(name), data, strobes, rdata, error);
  endtask

  task automatic reg_read(input string name, output logic [31:0] data);
    bit error;
    apb_transfer(0, cptp_model_reg_offset(name), 32'h0, 4'h0, data, error);
  endtask

  task automatic addr_write(input int addr, input logic [31:0] data, input logic [3:0] strobes);
    logic [31:0] rdata;
    bit error;
    apb_transfer(1, addr, data, strobes, rdata, error);
  endtask

  task automatic addr_read(input int addr, output logic [31:0] data);
    bit error;
    apb_transfer(0, addr, 32'h0, 4'h0, data, error);
  endtask

  task automatic set_window(input int index, input longint unsigned base,
                            input longint unsigned limit, input bit enable);
    reg_write($sformatf("WINDOW%0d_BASE_HI", index), 32'h0);
    reg_write($sformatf("WINDOW%0d_BASE_LO", index), 32'(base >> 12));
    reg_write($sformatf("WINDOW%0d_LIMIT_LO", index), 32'(limit >> 12));
    reg_write($sformatf("WINDOW%0d_LIMIT_HI", index), 32'((limit >> 44) & 12'hFFF));
    reg_write($sformatf("WINDOW%0d_BASE_HI", index),
              {enable, 19'h0, 12'((base >> 44) & 12'hFFF)});
  endtask

  task automatic setup_windows(input bit order_enable = 1);
    set_window(0, WINDOW0_BASE, WINDOW0_LIMIT, 1);
    set_window(1, WINDOW1_BASE, WINDOW1_LIMIT, 1);
    set_window(3, WINDOW3_BASE + 56'h1_0000, WINDOW3_BASE, 1);
    reg_write("CONTROL", 32'(order_enable));
  endtask

  // Stimulus

  localparam int FORM_LINE = 0;
  localparam int FORM_LEGAL = 1;
  localparam int FORM_MALFORMED = 2;

  int unsigned persist_percent;
  int unsigned malformed_percent;
  int unsigned legal_percent;
  int unsigned partial_percent;
  int unsigned id_count;

  function automatic longint unsigned region_address(bit persistent);
    int unsigned choice = rand_range(0, 99);
    if (persistent) begin
      return (choice < 70 ? WINDOW0_BASE : WINDOW1_BASE) + rand_range(0, REGION_BYTES - 1);
    end
    return (choice < 20 ? WINDOW3_BASE : DRAM_BASE) + rand_range(0, REGION_BYTES - 1);
  endfunction

  function automatic paxi_aw_t make_aw(input int form, input bit persistent);
    paxi_aw_t aw;
    longint unsigned line;
    aw = '0;
    aw.id = 4'(rand_range(0, id_count - 1));
    aw.lock = chance(10);
    aw.cache = 4'(rand_range(0, 15));
    aw.prot = 3'(rand_range(0, 7));
    aw.qos = 4'(rand_range(0, 15));
    line = region_address(persistent) & ~longint'(63);
    case (form)
      FORM_LINE: begin
        aw.addr = line;
        aw.len = 3;
        aw.size = 4;
        aw.burst = BURST_INCR;
      end
      FORM_LEGAL: begin
        int unsigned size = rand_range(0, 4);
        int unsigned len;
        if (chance(40)) begin
          // WRAP of 2 or 4 beats, aligned to its size
          len = chance(50) ? 1 : 3;
          aw.burst = BURST_WRAP;
          aw.addr = line + (rand_range(0, 63) & ~((1 << size) - 1));
        end else begin
          int unsigned bytes;
          longint unsigned start;
          len = rand_range(0, 3);
          while (((len + 1) << size) > 64) len--;
          bytes = (len + 1) << size;
          start = rand_range(0, (64 - bytes) >> size) << size;
          aw.burst = BURST_INCR;
          aw.addr = line + start + (chance(30) ? rand_range(0, (1 << size) - 1) : 0);
        end
        aw.len = 8'(len);
        aw.size = 3'(size);
      end
      default: begin
        aw.addr = line + rand_range(0, 63);
        aw.size = 3'(rand_range(0, 4));
        aw.len = 8'(rand_range(0, 3));
        aw.burst = BURST_INCR;
        case (rand_range(0, 6))
          0: aw.burst = BURST_FIXED;
          1: aw.burst = BURST_RSVD;
          2: aw.len = 8'(chance(20) ? 255 : rand_range(4, 15));
          3: aw.size = 3'(rand_range(5, 7));
          4: begin
            aw.size = 4;
            aw.len = 3;
            aw.addr = line + 16 * rand_range(1, 3);
          end
          5: begin
            aw.burst = BURST_WRAP;
            aw.len = 8'(chance(50) ? 0 : 2);
          end
          default: begin
            aw.burst = BURST_WRAP;
            aw.len = 3;
            aw.size = 3'(rand_range(1, 4));
            aw.addr = line + 1;
          end
        endcase
      end
    endcase
    return aw;
  endfunction

  task automatic push_write(input paxi_aw_t aw);
    int beats = int'(aw.len) + 1;
    bit partial = chance(partial_percent);
    aw_queue.push_back(aw);
    for (int beat = 0; beat < beats; beat++) begin
      paxi_w_t w;
      w.data = {rng_next(), rng_next()};
      w.strb = partial ? 16'(rng_next()) : 16'hFFFF;
      w.last = beat == beats - 1;
      w_queue.push_back(w);
    end
    aw_pushed++;
  endtask

  task automatic push_random_write();
    int form;
    bit persistent = chance(persist_percent);
    if (chance(malformed_percent)) form = FORM_MALFORMED;
    else if (chance(legal_percent)) form = FORM_LEGAL;
    else form = FORM_LINE;
    push_write(make_aw(form, persistent));
  endtask

  // A barrier is presented once every write pushed before it has its AW
  // handshake; lag lets it go with the last few of them. A directed test may
  // name the tag and the first cycle in which it is presented.
  task automatic push_barrier(input bit durable, input int lag = 0, input int tag = -1,
                              input longint unsigned not_before = 0);
    barrier_req_t request;
    while (tag >= 0 && tag_owed[tag]) @(negedge clk);
    while (tag < 0) begin
      int start = rand_range(0, 15);
      for (int i = 0; i < 16; i++) begin
        if (tag < 0 && !tag_owed[(start + i) % 16]) tag = (start + i) % 16;
      end
      if (tag < 0) @(negedge clk);
    end
    tag_owed[tag] = 1;
    request.kind = durable ? BARRIER_DURABLE : BARRIER_ORDER;
    request.tag = 4'(tag);
    barrier_queue.push_back(request);
    barrier_after.push_back(aw_pushed - lag);
    barrier_not_before.push_back(not_before);
  endtask

  task automatic wait_queue_below(input int depth);
    while (aw_queue.size() >= depth || barrier_queue.size() >= 2) @(negedge clk);
  endtask

  // Software: polls STATUS, and on hold clears the log and resumes
  bit software_running;
  bit software_busy;
  int unsigned software_resume_delay;
  int unsigned software_drain_percent;
  int unsigned software_window_percent;

  task automatic software();
    while (software_running) begin
      logic [31:0] status;
      logic [31:0] pending;
      repeat (rand_range(20, 80)) @(negedge clk);
      if (!software_running) break;
      software_busy = 1;
      reg_read("STATUS", status);
      if (irq) reg_read("IRQ_STATUS", pending);
      if (status[0]) begin
        hold_seen_by_software++;
        repeat (rand_range(0, software_resume_delay)) @(negedge clk);
        reg_write("ERROR_LOG", 32'h8000_0000);
        reg_write("IRQ_STATUS", 32'hF);
        reg_write("COMMAND", 32'h1);
        resumes++;
      end else if (chance(software_drain_percent)) begin
        reg_write("COMMAND", 32'h2);
      end else if (chance(software_window_percent)) begin
        case (rand_range(0, 3))
          0: reg_write("CONTROL", 32'(chance(70)));
          1: set_window(1, WINDOW1_BASE, WINDOW1_LIMIT, chance(60));
          2: set_window(2, DRAM_BASE, DRAM_BASE + REGION_BYTES / 2, chance(50));
          default: set_window(0, WINDOW0_BASE, WINDOW0_LIMIT - REGION_BYTES / 2, 1);
        endcase
      end
      software_busy = 0;
    end
  endtask

  // Defaults of every knob
  task automatic configure_default();
    aw_gap_percent = 20;
    w_gap_percent = 10;
    bready_percent = 85;
    resp_ready_percent = 85;
    persist_percent = 50;
    malformed_percent = 0;
    legal_percent = 0;
    partial_percent = 20;
    id_count = 16;
    software_resume_delay = 50;
    software_drain_percent = 0;
    software_window_percent = 0;
    u_mem.configure_default();
  endtask

  // Waits until every write and barrier is answered and the block is quiet
  task automatic wait_idle(input int limit = 200000);
    int waited = 0;
    while (aw_queue.size() != 0 || w_queue.size() != 0 || barrier_queue.size() != 0 ||
           cptp_model_live_writes() != 0 || cptp_model_open_barriers() != 0 ||
           u_mem.pending() != 0) begin
      @(negedge clk);
      if (++waited > limit) begin
        fail($sformatf("not idle after %0d cycles: %0d AWs and %0d beats to send, %0d barriers to send, %0d writes and %0d barriers owed answers, %0d writes in memory",
                       limit, aw_queue.size(), w_queue.size(), barrier_queue.size(),
                       cptp_model_live_writes(), cptp_model_open_barriers(), u_mem.pending()));
        return;
      end
    end
  endtask

  // Every register read back once the block is quiet; the model compares
  task automatic check_registers();
    logic [31:0] value;
    string names[] = '{"ID", "CONTROL", "STATUS", "IRQ_STATUS", "IRQ_ENABLE", "TIMEOUT",
                       "ERROR_LOG", "PERSIST_WRITES", "BARRIERS", "DISCARDED", "ERRORS",
                       "WINDOW0_BASE_LO", "WINDOW0_BASE_HI", "WINDOW0_LIMIT_LO",
                       "WINDOW0_LIMIT_HI", "WINDOW1_BASE_HI", "WINDOW3_LIMIT_LO"};
    repeat (40) @(negedge clk);
    if (!cptp_model_quiet()) fail("block not quiet for the register check");
    foreach (names[i]) reg_read(names[i], value);
    addr_read(12'h00C, value);
    addr_read(12'h030, value);
    addr_read(12'h081, value);
    if (irq !== ((cptp_model_register(cptp_model_reg_offset("IRQ_STATUS")) &
                  cptp_model_register(cptp_model_reg_offset("IRQ_ENABLE"))) != 0)) begin
      fail("irq does not match IRQ_STATUS and IRQ_ENABLE");
    end
  endtask

  // Reset

  task automatic apply_reset(input int cycles);
    // Asserted between edges, as an asynchronous reset may be
    #(rand_range(1, 4));
    rst_n = 0;
    // The L2 and the memory are reset with the block
    l2_awvalid = 0;
    l2_wvalid = 0;
    barrier_valid = 0;
    l2_bready = 0;
    barrier_resp_ready = 0;
    aw_queue.delete();
    w_queue.delete();
    barrier_queue.delete();
    barrier_after.delete();
    barrier_not_before.delete();
    resp_low_first = 1;
    resp_low_last = 0;
    aw_pushed = 0;
    aw_accepted = 0;
    foreach (tag_owed[i]) tag_owed[i] = 0;
    psel = 0;
    penable = 0;
    apb_busy = 0;
    cptp_model_reset();
    u_mem.flush();
    repeat (cycles) @(negedge clk);
    rst_n = 1;
  endtask

  // Tests

  int unsigned writes_per_test;
  int unsigned barrier_percent;
  int unsigned durable_percent;
  int unsigned lag_percent;

  task automatic random_traffic(input int writes);
    for (int i = 0; i < writes; i++) begin
      wait_queue_below(3);
      if (chance(barrier_percent)) begin
        push_barrier(chance(durable_percent), chance(lag_percent) ? 1 : 0);
        if (chance(30)) push_barrier(chance(durable_percent));
      end
      push_random_write();
      if (chance(10)) repeat (rand_range(1, 30)) @(negedge clk);
    end
  endtask

  task automatic run_random(input int writes, input bit with_software);
    setup_windows();
    reg_write("IRQ_ENABLE", 32'hF);
    reg_write("TIMEOUT", 32'd5000);
    software_running = with_software;
    fork
      if (with_software) software();
    join_none
    random_traffic(writes);
    wait_queue_below(1);
    repeat (50) @(negedge clk);
    // hold must end so that later barriers and drains are not all errors
    software_running = 0;
    wait (!software_busy && !apb_busy);
    wait_idle();
    if (cptp_model_hold()) begin
      reg_write("COMMAND", 32'h1);
      resumes++;
    end
  endtask

  task automatic test_random();
    barrier_percent = 15;
    durable_percent = 50;
    lag_percent = 10;
    legal_percent = 30;
    malformed_percent = 3;
    run_random(writes_per_test, 1);
  endtask

  task automatic test_burst_forms();
    legal_percent = 100;
    malformed_percent = 30;
    partial_percent = 50;
    barrier_percent = 5;
    durable_percent = 50;
    lag_percent = 0;
    setup_windows();
    reg_write("IRQ_ENABLE", 32'h8);
    // Every INCR and WRAP form at every size, then random ones
    for (int size = 0; size <= 4; size++) begin
      for (int len = 0; len <= 3; len++) begin
        for (int wrap = 0; wrap < 2; wrap++) begin
          paxi_aw_t aw = make_aw(FORM_LINE, chance(50));
          aw.size = 3'(size);
          aw.len = 8'(len);
          aw.burst = wrap ? BURST_WRAP : BURST_INCR;
          aw.addr = (aw.addr & ~longint'(63)) + 64'(rand_range(0, 63));
          wait_queue_below(3);
          push_write(aw);
        end
      end
    end
    random_traffic(writes_per_test);
    wait_idle();
    if (cptp_model_stat(STAT_MALFORMED) == 0) fail("no malformed write was sent");
  endtask

  task automatic test_barriers();
    barrier_percent = 40;
    durable_percent = 50;
    lag_percent = 30;
    run_random(writes_per_test, 0);
  endtask

  task automatic test_barrier_with_write();
    // Each barrier is presented together with the write before it
    barrier_percent = 50;
    durable_percent = 50;
    lag_percent = 100;
    aw_gap_percent = 0;
    u_mem.aw_ready_percent = 100;
    run_random(writes_per_test, 0);
  endtask

  task automatic test_errors();
    barrier_percent = 20;
    durable_percent = 60;
    lag_percent = 10;
    u_mem.error_percent = 4;
    run_random(writes_per_test, 1);
    if (cptp_model_stat(STAT_HOLDS) == 0) fail("no hold was entered");
  endtask

  // Errors and writes that never answer under random traffic, with the
  // watchdog on; the memory answers its lost writes late, now and then
  task automatic test_errors_watchdog();
    barrier_percent = 20;
    durable_percent = 60;
    lag_percent = 10;
    u_mem.error_percent = 2;
    u_mem.lose_percent = 1;
    // AWREADY high, so that a write's age starts at a known distance from
    // its AW handshake
    u_mem.aw_ready_percent = 100;
    setup_windows();
    reg_write("IRQ_ENABLE", 32'hF);
    reg_write("TIMEOUT", 32'd400);
    software_running = 1;
    fork
      software();
      while (software_running) begin
        repeat (rand_range(500, 3000)) @(negedge clk);
        u_mem.release_lost();
      end
    join_none
    random_traffic(writes_per_test);
    wait_queue_below(1);
    repeat (50) @(negedge clk);
    software_running = 0;
    wait (!software_busy && !apb_busy);
    u_mem.lose_percent = 0;
    u_mem.release_lost();
    wait_idle();
    if (cptp_model_hold()) begin
      reg_write("COMMAND", 32'h1);
      resumes++;
    end
    if (cptp_model_stat(STAT_EXPIRIES) == 0) fail("no watchdog expiry happened");
  endtask

  task automatic test_windows();
    barrier_percent = 15;
    durable_percent = 50;
    software_window_percent = 60;
    software_drain_percent = 20;
    run_random(writes_per_test, 1);
  endtask

  // Persistent writes of later epochs held behind slow epoch 0 writes fill
  // every slot; writes that are not persistent wait, then all drain
  task automatic test_buffer_full();
    setup_windows();
    u_mem.latency_min = 300;
    u_mem.latency_max = 400;
    u_mem.long_percent = 0;
    aw_gap_percent = 0;
    persist_percent = 100;
    push_write(make_aw(FORM_LINE, 1));
    push_barrier(0);
    for (int i = 0; i < 8; i++) begin
      push_write(make_aw(FORM_LINE, 1));
      push_write(make_aw(FORM_LINE, 1));
      push_write(make_aw(FORM_LINE, 1));
      push_barrier(i % 2);
    end
    persist_percent = 0;
    for (int i = 0; i < 20; i++) push_write(make_aw(FORM_LINE, 0));
    wait_idle();
  endtask

  // PR-1: a hold with every slot and every port entry taken ends without
  // software, and RESUME then lets traffic go on
  task automatic test_hold_full();
    paxi_aw_t first;
    setup_windows();
    reg_write("IRQ_ENABLE", 32'h1);
    aw_gap_percent = 0;
    bready_percent = 100;
    u_mem.latency_min = 200;
    u_mem.latency_max = 200;
    u_mem.long_percent = 0;
    first = make_aw(FORM_LINE, 1);
    u_mem.address_resp[first.addr] = RESP_SLVERR;
    push_write(first);
    push_barrier(0);
    for (int i = 0; i < 8; i++) begin
      push_write(make_aw(FORM_LINE, 1));
      push_write(make_aw(FORM_LINE, 1));
      push_barrier(1);
    end
    for (int i = 0; i < 6; i++) push_write(make_aw(FORM_LINE, 1));
    for (int i = 0; i < 3; i++) push_barrier(i % 2);
    wait_idle();
    if (cptp_model_stat(STAT_HOLDS) == 0) fail("no hold was entered");
    if (!irq) fail("irq low in hold with WRITE_ERROR enabled");
    check_registers();
    reg_write("ERROR_LOG", 32'h8000_0000);
    reg_write("IRQ_STATUS", 32'h1);
    reg_write("COMMAND", 32'h1);
    resumes++;
    u_mem.configure_default();
    persist_percent = 60;
    barrier_percent = 20;
    durable_percent = 50;
    random_traffic(100);
    wait_idle();
  endtask

  // A second failure during hold, then RESUME with writes and a drain
  task automatic test_second_error();
    paxi_aw_t first;
    paxi_aw_t second;
    setup_windows();
    u_mem.latency_min = 20;
    u_mem.latency_max = 60;
    u_mem.long_percent = 0;
    first = make_aw(FORM_LINE, 1);
    second = make_aw(FORM_LINE, 1);
    second.addr = first.addr + 64;
    u_mem.address_resp[first.addr] = RESP_SLVERR;
    u_mem.address_resp[second.addr] = RESP_DECERR;
    push_write(first);
    push_write(second);
    push_barrier(1);
    for (int i = 0; i < 6; i++) push_write(make_aw(FORM_LINE, chance(70)));
    push_barrier(1);
    wait_idle();
    reg_write("COMMAND", 32'h3);
    resumes++;
    for (int i = 0; i < 10; i++) push_write(make_aw(FORM_LINE, 1));
    push_barrier(1);
    wait_idle();
    check_registers();
  endtask

  // PR-2: an error in an ORDER-closed epoch reaches the next DURABLE answer
  task automatic test_durable_after_order_error();
    paxi_aw_t failing;
    setup_windows();
    u_mem.latency_min = 30;
    u_mem.latency_max = 30;
    u_mem.long_percent = 0;
    push_write(make_aw(FORM_LINE, 1));
    push_barrier(1);
    failing = make_aw(FORM_LINE, 1);
    u_mem.address_resp[failing.addr] = RESP_SLVERR;
    push_write(failing);
    push_barrier(0);
    push_write(make_aw(FORM_LINE, 1));
    wait_idle();
    reg_write("COMMAND", 32'h1);
    resumes++;
    push_write(make_aw(FORM_LINE, 1));
    push_barrier(1);
    wait_idle();
    if (cptp_model_stat(STAT_DURABLE_ERRORS) == 0) fail("no DURABLE answer was expected to report ERROR");
    // The drain's own sticky bit took the same flag
    reg_write("COMMAND", 32'h2);
    wait_idle();
    check_registers();
  endtask

  // PR-3: a drain enters while the port keeps eight barriers open
  task automatic test_drain_vs_barriers();
    logic [31:0] status;
    int polls = 0;
    setup_windows();
    u_mem.latency_min = 100;
    u_mem.latency_max = 150;
    u_mem.long_percent = 0;
    persist_percent = 100;
    for (int i = 0; i < 40; i++) begin
      push_write(make_aw(FORM_LINE, 1));
      push_barrier(chance(50));
    end
    repeat (200) @(negedge clk);
    reg_write("COMMAND", 32'h2);
    for (int i = 0; i < 40; i++) begin
      wait_queue_below(2);
      push_write(make_aw(FORM_LINE, 1));
      push_barrier(chance(50));
    end
    do begin
      repeat (50) @(negedge clk);
      reg_read("STATUS", status);
      polls++;
    end while (status[1] && polls < 200);
    if (status[1]) fail("the drain never completed while port barriers kept coming");
    wait_idle();
    check_registers();
  endtask

  // Epoch numbers wrap several times with every queue entry open
  task automatic test_epoch_wrap();
    setup_windows();
    u_mem.latency_min = 60;
    u_mem.latency_max = 120;
    u_mem.long_percent = 0;
    persist_percent = 100;
    aw_gap_percent = 0;
    for (int round = 0; round < 8; round++) begin
      for (int i = 0; i < 10; i++) begin
        push_write(make_aw(FORM_LINE, 1));
        push_barrier(chance(50));
        if (i == 4) fork reg_write("COMMAND", 32'h2); join_none
      end
      wait_queue_below(1);
    end
    wait_idle();
    check_registers();
  endtask

  // Watchdog on a persistent write that never answers: hold, then its late B
  task automatic test_watchdog(input bit persistent);
    paxi_aw_t lost;
    logic [31:0] status;
    setup_windows();
    reg_write("IRQ_ENABLE", 32'h2);
    reg_write("TIMEOUT", 32'd300);
    u_mem.latency_min = 5;
    u_mem.latency_max = 30;
    u_mem.long_percent = 0;
    lost = make_aw(FORM_LINE, persistent);
    u_mem.address_lost[lost.addr] = 1;
    push_write(lost);
    push_barrier(1);
    for (int i = 0; i < 4; i++) push_write(make_aw(FORM_LINE, 0));
    repeat (600) @(negedge clk);
    if (cptp_model_stat(STAT_EXPIRIES) == 0) fail("the model saw no watchdog expiry");
    reg_read("STATUS", status);
    if (!irq) fail("irq low after a watchdog expiry with TIMEOUT enabled");
    for (int i = 0; i < 6; i++) push_write(make_aw(FORM_LINE, chance(50)));
    push_barrier(1);
    repeat (200) @(negedge clk);
    u_mem.release_lost();
    wait_idle();
    check_registers();
    reg_write("COMMAND", 32'h1);
    resumes++;
    reg_write("IRQ_STATUS", 32'h2);
    for (int i = 0; i < 6; i++) push_write(make_aw(FORM_LINE, chance(50)));
    push_barrier(1);
    wait_idle();
    check_registers();
  endtask

  // Reset in mid-traffic, at random points, then traffic again
  task automatic test_reset_mid_traffic();
    for (int round = 0; round < 4; round++) begin
      setup_windows();
      barrier_percent = 20;
      durable_percent = 50;
      fork
        random_traffic(1000);
      join_none
      repeat (rand_range(100, 1500)) @(negedge clk);
      disable fork;
      apply_reset(rand_range(1, 5));
      wait (active);
    end
    setup_windows();
    random_traffic(300);
    wait_idle();
    check_registers();
  endtask

  // A write, a barrier and an APB access from the first cycle after reset
  task automatic test_first_cycle_after_reset();
    for (int round = 0; round < 3; round++) begin
      logic [31:0] value;
      apply_reset(2 + round);
      // rst_n rose at this falling edge; present at once
      push_write(make_aw(FORM_LINE, 0));
      push_barrier(round == 1);
      // STATUS first: its setup phase is in the first cycle, and E and D read 0
      fork
        begin
          reg_read("STATUS", value);
          reg_read("ID", value);
        end
      join_none
      wait_idle();
      check_registers();
    end
  endtask

  // Random start: the block leaves its first reset from whatever state the
  // simulator gave its flops, with random inputs during reset
  task automatic test_random_init();
    barrier_percent = 15;
    durable_percent = 50;
    malformed_percent = 2;
    legal_percent = 20;
    run_random(writes_per_test, 1);
  endtask

  // Every register with random data and strobes, read-only and unmapped
  // addresses included; a little traffic runs between the accesses
  task automatic test_registers();
    int addresses[] = '{12'h000, 12'h004, 12'h008, 12'h00C, 12'h010, 12'h014, 12'h018, 12'h01C,
                        12'h020, 12'h024, 12'h028, 12'h02C, 12'h030, 12'h03C, 12'h040, 12'h044,
                        12'h048, 12'h04C, 12'h050, 12'h064, 12'h07C, 12'h080, 12'h0FC, 12'hFFC,
                        12'h005, 12'h042};
    logic [31:0] value;
    setup_windows();
    for (int i = 0; i < 400; i++) begin
      int addr = addresses[rand_range(0, addresses.size() - 1)];
      if (chance(50)) begin
        addr_read(addr, value);
      end else begin
        logic [31:0] data;
        logic [3:0] strobes;
        data = 32'(rng_next());
        strobes = 4'(rand_range(0, 15));
        // A long watchdog limit, written whole, so that the traffic never times out
        if (addr == 12'h018) begin
          data = data & 32'h0000_FFFF | 32'h0000_1000;
          strobes = 4'hF;
        end
        addr_write(addr, data, strobes);
      end
      if (chance(10)) push_random_write();
      if (chance(5)) push_barrier(chance(50));
    end
    wait_idle();
    if (cptp_model_hold()) reg_write("COMMAND", 32'h1);
  endtask

  // Protocol-model counterexamples, as directed tests

  // Software resumes after a hold entered by a watchdog expiry
  task automatic software_resume();
    logic [31:0] status;
    do begin
      repeat (20) @(negedge clk);
      reg_read("STATUS", status);
    end while (!status[0]);
    reg_write("ERROR_LOG", 32'h8000_0000);
    reg_write("IRQ_STATUS", 32'hF);
    reg_write("COMMAND", 32'h1);
    resumes++;
  endtask

  // Waits for the downstream AW of a write while the lost ones stay lost
  task automatic expect_issue(input paxi_aw_t aw, input int limit, input string reason);
    int waited = 0;
    bit seen = 0;
    while (!seen && waited < limit) begin
      @(posedge clk);
      seen = mem_awvalid && mem_awready && mem_aw.addr == aw.addr && mem_aw.id == aw.id;
      waited++;
    end
    if (!seen) fail($sformatf("write ID %0d addr %h not issued within %0d cycles: %s", aw.id,
                              aw.addr, limit, reason));
  endtask

  // A persistent write that never answers times out; after RESUME a later
  // persistent write must still be issued
  task automatic test_lost_write_after_resume();
    paxi_aw_t plain;
    paxi_aw_t lost;
    paxi_aw_t later;
    setup_windows();
    reg_write("TIMEOUT", 32'd200);
    bready_percent = 100;
    u_mem.latency_min = 5;
    u_mem.latency_max = 10;
    u_mem.long_percent = 0;
    plain = make_aw(FORM_LINE, 0);
    plain.id = 1;
    lost = make_aw(FORM_LINE, 1);
    lost.id = 0;
    later = make_aw(FORM_LINE, 1);
    later.id = 1;
    u_mem.address_lost[lost.addr] = 1;
    push_write(plain);
    push_write(lost);
    push_barrier(0);
    wait (barrier_queue.size() == 0);
    software_resume();
    // RESUME takes effect in the cycle after its APB transfer, and a write in
    // that cycle is still one accepted during hold
    repeat (2) @(negedge clk);
    push_write(later);
    push_barrier(1);
    expect_issue(later, 1000, "a write that never answers blocks later epochs after RESUME");
    // With the lost write still unanswered, D has passed epoch 0 and the
    // DURABLE on epoch 1 answers ERROR; the model checks both
    while (cptp_model_open_barriers() != 0 || barrier_queue.size() != 0) @(negedge clk);
    check_registers();
    u_mem.release_lost();
    wait_idle();
  endtask

  // Hold entry frees every entry while epoch D still owes a write; after
  // RESUME the port must not run E onto D
  task automatic test_hold_entry_alias();
    paxi_aw_t failing;
    paxi_aw_t owed;
    setup_windows();
    bready_percent = 100;
    resp_ready_percent = 100;
    u_mem.latency_min = 40;
    u_mem.latency_max = 40;
    u_mem.long_percent = 0;
    failing = make_aw(FORM_LINE, 1);
    failing.id = 1;
    owed = make_aw(FORM_LINE, 1);
    owed.id = 2;
    u_mem.address_resp[failing.addr] = RESP_SLVERR;
    u_mem.address_lost[owed.addr] = 1;
    push_write(failing);
    push_write(owed);
    wait (aw_queue.size() == 0);
    for (int i = 0; i < 8; i++) push_barrier(0);
    wait (barrier_queue.size() == 0);
    reg_write("COMMAND", 32'h2);
    software_resume();
    repeat (2) @(negedge clk);
    // eight ORDER barriers back to back, refused while E - D is 9
    for (int i = 0; i < 8; i++) push_barrier(0);
    repeat (100) @(negedge clk);
    if (barrier_queue.size() != 8) fail("a barrier was accepted while E - D was 9 after the hold");
    // a drain with E - D above 8 completes at once with DRAIN_ERROR
    reg_write("COMMAND", 32'h2);
    repeat (40) @(negedge clk);
    check_registers();
    u_mem.release_lost();
    wait_idle();
    check_registers();
  endtask

  // The B stage must not move D past E on the last B of the current epoch
  task automatic test_b_stage_current_epoch();
    paxi_aw_t first;
    paxi_aw_t second;
    setup_windows();
    aw_gap_percent = 0;
    w_gap_percent = 0;
    bready_percent = 100;
    resp_ready_percent = 100;
    u_mem.aw_ready_percent = 100;
    u_mem.w_ready_percent = 100;
    u_mem.fixed_latency = 1;
    u_mem.latency_min = 6;
    for (int round = 0; round < 4; round++) begin
      first = make_aw(FORM_LINE, 1);
      first.id = 1;
      second = make_aw(FORM_LINE, 1);
      second.id = 1;
      push_write(first);
      // Polled one time unit after each rising edge, where a wait would wake,
      // because Verilator's coverage build never wakes a wait on this condition
      do begin
        @(posedge clk);
        #1;
      end while (!(u_mem.writes != 0 && u_mem.pending() == 0 && u_mem.b_cycle.size() != 0 &&
                   u_mem.b_cycle[$] == cycle - 1));
      // the next write of the same epoch right behind the B that emptied it
      push_write(second);
      push_barrier(1);
      expect_issue(second, 20, "a write of the current epoch waited after the epoch's last B");
      wait_idle();
    end
  endtask

  // The watchdog must go on to a persistent write behind one that expired
  task automatic test_watchdog_behind_expired();
    paxi_aw_t first;
    paxi_aw_t second;
    paxi_aw_t other;
    int waited = 0;
    setup_windows();
    reg_write("TIMEOUT", 32'd64);
    bready_percent = 100;
    resp_ready_percent = 100;
    u_mem.latency_min = 5;
    u_mem.latency_max = 10;
    u_mem.long_percent = 0;
    first = make_aw(FORM_LINE, 0);
    first.id = 1;
    second = make_aw(FORM_LINE, 1);
    second.id = 1;
    other = make_aw(FORM_LINE, 1);
    other.id = 0;
    u_mem.address_lost[first.addr] = 1;
    u_mem.address_lost[second.addr] = 1;
    push_write(first);
    push_write(second);
    push_write(other);
    push_barrier(1);
    wait (barrier_queue.size() == 0);
    @(negedge clk);
    while (cptp_model_open_barriers() != 0 && waited < 2000) begin
      @(negedge clk);
      waited++;
    end
    if (cptp_model_open_barriers() != 0) begin
      fail("the DURABLE barrier was not answered within 2000 cycles while the writes of one ID never answer: the watchdog did not time the persistent write behind the expired one");
    end
    u_mem.release_lost();
    wait_idle();
    if (cptp_model_hold()) begin
      reg_write("COMMAND", 32'h1);
      resumes++;
    end
  endtask

  // A malformed write is the pick while an older write waits for AWREADY,
  // and its same-ID successor becomes eligible only on the edge that answers
  // it. The successor is older than a write of another ID behind it, so it
  // must reach the AW channel first (issue rule 4).
  task automatic test_pick_behind_local();
    for (int round = 0; round < 4; round++) begin
      paxi_aw_t waiting;
      paxi_aw_t local_write;
      paxi_aw_t successor;
      paxi_aw_t younger;
      int successor_at = -1;
      int younger_at = -1;
      wait_idle();
      aw_gap_percent = 0;
      w_gap_percent = 0;
      u_mem.aw_ready_percent = 0;
      waiting = make_aw(FORM_LINE, 0);
      waiting.id = 4'(1 + 2 * round);
      local_write = make_aw(FORM_LINE, 0);
      local_write.id = 5;
      local_write.burst = BURST_FIXED;
      successor = make_aw(FORM_LINE, 0);
      successor.id = 5;
      younger = make_aw(FORM_LINE, 0);
      younger.id = 4'(2 * round);
      push_write(waiting);
      push_write(local_write);
      push_write(successor);
      push_write(younger);
      wait (aw_queue.size() == 0 && w_queue.size() == 0);
      repeat (20) @(negedge clk);
      mem_aw_order.delete();
      u_mem.aw_ready_percent = 100;
      wait (mem_aw_order.size() >= 3);
      foreach (mem_aw_order[i]) begin
        if (mem_aw_order[i] == successor.addr && successor_at < 0) successor_at = i;
        if (mem_aw_order[i] == younger.addr && younger_at < 0) younger_at = i;
      end
      if (successor_at < 0 || younger_at < 0 || younger_at < successor_at) begin
        fail($sformatf("round %0d: the write of ID %0d (accepted after the same-ID malformed write) reached mem_aw at position %0d, after the younger write of ID %0d at %0d",
                       round, successor.id, successor_at, younger.id, younger_at));
      end
    end
    u_mem.aw_ready_percent = 80;
    wait_idle();
  endtask

  // Every tracker is busy, and the B that drains epoch 0 frees the only one.
  // The held write of epoch 1 is older than a plain write that waits for a
  // tracker, so it must reach the AW channel first, with mem_awvalid by n+4
  // after that B. The model judges who takes the freed tracker as well.
  task automatic test_pick_after_drain();
    paxi_aw_t drained;
    paxi_aw_t held;
    paxi_aw_t younger;
    setup_windows();
    cptp_model_age_check(8, 1);
    aw_gap_percent = 0;
    w_gap_percent = 0;
    bready_percent = 100;
    u_mem.aw_ready_percent = 100;
    u_mem.w_ready_percent = 100;
    u_mem.fixed_latency = 1;
    u_mem.latency_min = 300;
    for (int round = 0; round < 2; round++) begin
      longint unsigned b_cycle;
      longint unsigned held_valid = 0;
      longint unsigned younger_valid = 0;
      int busy = 0;
      wait_idle();
      drained = make_aw(FORM_LINE, 1);
      drained.id = 1;
      push_write(drained);
      push_barrier(0);
      for (int i = 0; i < NUM_TRACKERS - 1; i++) begin
        paxi_aw_t filler;
        filler = make_aw(FORM_LINE, 0);
        filler.id = 4'(8 + i % 8);
        u_mem.address_lost[filler.addr] = 1;
        push_write(filler);
      end
      held = make_aw(FORM_LINE, 1);
      held.id = 2;
      younger = make_aw(FORM_LINE, 0);
      younger.id = 3;
      push_write(held);
      push_write(younger);
      wait (aw_queue.size() == 0 && w_queue.size() == 0 && barrier_queue.size() == 0);
      last_mem_b_cycle = 0;
      while (last_mem_b_cycle == 0) begin
        @(negedge clk);
        if (u_mem.pending() > busy) busy = u_mem.pending();
      end
      b_cycle = last_mem_b_cycle;
      if (busy != NUM_TRACKERS) begin
        fail($sformatf("round %0d: only %0d writes outstanding downstream before the draining B, the case needs all %0d trackers busy",
                       round, busy, NUM_TRACKERS));
      end

      // First mem_awvalid cycle of each, sampled like the handshake monitor
      while (cycle <= b_cycle + 40 && held_valid == 0) begin
        @(posedge clk);
        if (mem_awvalid && mem_aw.addr == held.addr && held_valid == 0) held_valid = cycle;
        if (mem_awvalid && mem_aw.addr == younger.addr && younger_valid == 0) younger_valid = cycle;
      end
      if (held_valid == 0) begin
        fail($sformatf("round %0d: the held write of epoch 1 had no mem_awvalid within 40 cycles of the draining B in cycle %0d (younger plain write %s)",
                       round, b_cycle,
                       younger_valid == 0 ? "not issued either" : $sformatf("valid in n+%0d", younger_valid - b_cycle)));
      end else if (held_valid - b_cycle > 4) begin
        fail($sformatf("round %0d: the held write of epoch 1 has mem_awvalid in n+%0d after the draining B, the specification gives n+4",
                       round, held_valid - b_cycle));
      end
      if (younger_valid != 0 && (held_valid == 0 || younger_valid < held_valid)) begin
        fail($sformatf("round %0d: the younger plain write reached mem_awvalid in n+%0d, ahead of the held write of epoch 1 (issue rule 4)",
                       round, younger_valid - b_cycle));
      end
      u_mem.release_lost();
    end
    wait_idle();
    if (cptp_model_stat(STAT_HANDOFF_CHECKS) == 0) fail("the model judged no tracker handoff");
  endtask

  `include "tb_persist_control_tests.svh"

  // Target measurements

  task automatic measure_issue();
    longint unsigned worst = 0;
    aw_gap_percent = 0;
    w_gap_percent = 0;
    bready_percent = 100;
    u_mem.aw_ready_percent = 100;
    u_mem.w_ready_percent = 100;
    u_mem.fixed_latency = 1;
    u_mem.latency_min = 10;
    for (int i = 0; i < 8; i++) begin
      wait_idle();
      repeat (10) @(negedge clk);
      first_mem_awvalid_cycle = 0;
      push_write(make_aw(FORM_LINE, i % 2));
      wait (first_mem_awvalid_cycle != 0);
      if (first_mem_awvalid_cycle - last_l2_w_cycle > worst) worst = first_mem_awvalid_cycle - last_l2_w_cycle;
    end
    wait_idle();
    $display("TARGET issue_latency=%0d (specification: mem_awvalid in n+3 after the last W beat in n)", worst);
    if (worst > 3) fail($sformatf("issue latency %0d cycles, the specification gives 3", worst));
  endtask

  task automatic measure_drain();
    longint unsigned worst_answer = 0;
    longint unsigned worst_issue = 0;
    aw_gap_percent = 0;
    w_gap_percent = 0;
    bready_percent = 100;
    resp_ready_percent = 100;
    u_mem.aw_ready_percent = 100;
    u_mem.w_ready_percent = 100;
    u_mem.fixed_latency = 1;
    u_mem.latency_min = 1;
    for (int i = 0; i < 6; i++) begin
      paxi_aw_t held;
      paxi_aw_t next;
      wait_idle();
      repeat (10) @(negedge clk);
      held = make_aw(FORM_LINE, 1);
      next = make_aw(FORM_LINE, 1);
      u_mem.address_lost[held.addr] = 1;
      push_write(held);
      push_barrier(1);
      wait (barrier_queue.size() == 0);
      @(negedge clk);
      push_write(next);
      wait (aw_queue.size() == 0 && w_queue.size() == 0 && barrier_queue.size() == 0);
      repeat (30) @(negedge clk);
      first_mem_awvalid_cycle = 0;
      last_resp_valid_cycle = 0;
      last_mem_b_cycle = 0;
      u_mem.address_lost.delete();
      u_mem.release_lost();
      wait (last_mem_b_cycle != 0 && first_mem_awvalid_cycle != 0 && last_resp_valid_cycle != 0);
      if (last_resp_valid_cycle - last_mem_b_cycle > worst_answer) worst_answer = last_resp_valid_cycle - last_mem_b_cycle;
      if (first_mem_awvalid_cycle - last_mem_b_cycle > worst_issue) worst_issue = first_mem_awvalid_cycle - last_mem_b_cycle;
    end
    wait_idle();
    $display("TARGET durable_answer=%0d next_epoch_awvalid=%0d (specification: n+3 and n+4 after the draining B in n)",
             worst_answer, worst_issue);
    if (worst_answer > 3) fail($sformatf("DURABLE answer %0d cycles after the draining B, the specification gives 3", worst_answer));
    if (worst_issue > 4) fail($sformatf("next epoch's AWVALID %0d cycles after the draining B, the specification gives 4", worst_issue));
  endtask

  task automatic measure_order();
    longint unsigned worst = 0;
    resp_ready_percent = 100;
    for (int i = 0; i < 4; i++) begin
      wait_idle();
      repeat (5) @(negedge clk);
      last_resp_valid_cycle = 0;
      push_barrier(0);
      wait (last_resp_valid_cycle != 0);
      if (last_resp_valid_cycle - last_barrier_cycle > worst) worst = last_resp_valid_cycle - last_barrier_cycle;
    end
    $display("TARGET order_answer=%0d (specification: answer valid in n+1 after the handshake in n)", worst);
    if (worst > 1) fail($sformatf("ORDER answer %0d cycles after the handshake, the specification gives 1", worst));
  endtask

  task automatic measure_rate(input int latency);
    longint unsigned start_cycle;
    int unsigned start_in;
    int unsigned start_out;
    real rate_in;
    real rate_out;
    real expected;
    wait_idle();
    aw_gap_percent = 0;
    w_gap_percent = 0;
    bready_percent = 100;
    u_mem.aw_ready_percent = 100;
    u_mem.w_ready_percent = 100;
    u_mem.fixed_latency = 1;
    u_mem.latency_min = latency;
    u_mem.snapshot_percent = 0;
    persist_percent = 0;
    for (int i = 0; i < 600; i++) begin
      push_write(make_aw(FORM_LINE, 0));
      if (i == 200) begin
        start_cycle = cycle;
        start_in = l2_beats;
        start_out = mem_beats;
      end
      while (aw_queue.size() > 8) @(negedge clk);
    end
    rate_in = real'(l2_beats - start_in) / real'(cycle - start_cycle);
    rate_out = real'(mem_beats - start_out) / real'(cycle - start_cycle);
    expected = 128.0 / real'(latency + 3);
    if (expected > 1.0) expected = 1.0;
    $display("TARGET rate latency=%0d in=%0.3f out=%0.3f (specification: %0.3f beats per cycle)",
             latency, rate_in, rate_out, expected);
    if (rate_in < expected - 0.03 || rate_out < expected - 0.03) begin
      fail($sformatf("rate at B latency %0d: in %0.3f out %0.3f, the specification gives %0.3f",
                     latency, rate_in, rate_out, expected));
    end
    wait_idle();
  endtask

  int rate_latencies[] = '{0, 50, 100, 150, 200, 400};

  task automatic test_targets();
    setup_windows();
    measure_issue();
    measure_drain();
    measure_order();
    foreach (rate_latencies[i]) measure_rate(rate_latencies[i]);
  endtask

  `include "tb_persist_mutant_tests.svh"
  `include "tb_persist_order_tests.svh"
  `include "tb_persist_pick_tests.svh"

  // Main

  string       test_name;
  int unsigned seed;
  bit          known_test;

  initial begin
    // rst_n falls after time 0, so that the flops see its edge whatever
    // value the simulator started them with
    rst_n = 1;
    cycle = 0;
    release_edges = 0;
    l2_awvalid = 0;
    l2_wvalid = 0;
    l2_aw = '0;
    l2_w = '0;
    l2_bready = 0;
    barrier_valid = 0;
    barrier = '0;
    barrier_resp_ready = 0;
    psel = 0;
    penable = 0;
    pwrite = 0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
    apb_busy = 0;
    aw_pushed = 0;
    aw_accepted = 0;
    l2_beats = 0;
    mem_beats = 0;
    l2_bs = 0;
    responses = 0;
    hold_seen_by_software = 0;
    resumes = 0;
    software_running = 0;
    software_busy = 0;
    trace_drained = 0;
    trace_epoch = 0;
    first_mem_awvalid_cycle = 0;
    last_l2_w_cycle = 0;
    last_mem_b_cycle = 0;
    last_resp_valid_cycle = 0;
    last_barrier_cycle = 0;
    resp_low_first = 1;
    resp_low_last = 0;
    foreach (tag_owed[i]) tag_owed[i] = 0;

    if (!$value$plusargs("test=%s", test_name)) $fatal(1, "no +test=NAME");
    trace = $test$plusargs("trace");
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("writes=%d", writes_per_test)) writes_per_test = 2000;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 3_000_000;
    rng_seed(seed);
    $display("test %s seed %0d", test_name, seed);
    configure_default();
    cptp_model_reset();
    u_mem.flush();
    #1 rst_n = 0;

    if ($test$plusargs("random_init")) begin
      // The flops start from whatever the simulator gives them, and every
      // input takes random values while rst_n is low
      repeat (6) begin
        @(negedge clk);
        l2_awvalid = chance(50);
        l2_aw = paxi_aw_t'({rng_next(), rng_next()});
        l2_wvalid = chance(50);
        l2_w = paxi_w_t'({rng_next(), rng_next(), rng_next()});
        barrier_valid = chance(50);
        barrier = barrier_req_t'(rng_next());
        l2_bready = chance(50);
        barrier_resp_ready = chance(50);
        psel = chance(50);
        penable = chance(50);
        paddr = PAPB_ADDR_W'(rng_next());
      end
      @(negedge clk);
      l2_awvalid = 0;
      l2_wvalid = 0;
      barrier_valid = 0;
      psel = 0;
      penable = 0;
      rst_n = 1;
    end else begin
      repeat (4) @(negedge clk);
      rst_n = 1;
    end
    wait (active);
    @(negedge clk);

    case (test_name)
      "random": test_random();
      "one_id": begin
        id_count = 1;
        test_random();
      end
      "burst_forms": test_burst_forms();
      "barriers": test_barriers();
      "barrier_with_write": test_barrier_with_write();
      "buffer_full": test_buffer_full();
      "errors": test_errors();
      "errors_watchdog": test_errors_watchdog();
      "second_error": test_second_error();
      "hold_full": test_hold_full();
      "durable_after_order_error": test_durable_after_order_error();
      "drain_vs_barriers": test_drain_vs_barriers();
      "windows": test_windows();
      "ordering_disabled": begin
        barrier_percent = 20;
        durable_percent = 50;
        setup_windows(0);
        random_traffic(writes_per_test);
        wait_idle();
      end
      "epoch_wrap": test_epoch_wrap();
      "watchdog": test_watchdog(1);
      "never_answers": test_watchdog(0);
      "reset_mid_traffic": test_reset_mid_traffic();
      "first_cycle_after_reset": test_first_cycle_after_reset();
      "window_bounds": test_window_bounds();
      "register_timing": test_register_timing();
      "drain_hold": test_drain_hold();
      "answer_backpressure": test_answer_backpressure();
      "answer_order_hold": test_answer_order_hold();
      "answer_order_ready_low": test_answer_order_ready_low();
      "hold_entries_full": test_hold_entries_full();
      "burst_edges": test_burst_edges();
      "drain_meets_failure": test_drain_meets_failure();
      "watchdog_meets_b": test_watchdog_meets_b();
      "random_init": test_random_init();
      "targets": test_targets();
      "pick_behind_local": test_pick_behind_local();
      "pick_after_drain": test_pick_after_drain();
      "registers": test_registers();
      "model_persist_lost_write_after_resume": test_lost_write_after_resume();
      "model_persist_hold_entry_alias": test_hold_entry_alias();
      "model_persist_watchdog_behind_expired": test_watchdog_behind_expired();
      "model_persist_b_stage_current_epoch": test_b_stage_current_epoch();
      "first_durable_answers": test_first_durable_answers();
      "hold_entry_with_barrier": test_hold_entry_with_barrier();
      "expiry_meets_failing_b": test_expiry_meets_failing_b();
      default: begin
        order_tests(test_name, known_test);
        if (!known_test) pick_tests(test_name, known_test);
        if (!known_test) $fatal(1, "unknown test %s", test_name);
      end
    endcase

    wait_idle();
    check_registers();
    $display("checked %0d writes (%0d persistent, %0d malformed, %0d discarded in hold, %0d forwarded), %0d barriers, %0d DURABLE answers (%0d ERROR), %0d holds, %0d watchdog expiries, %0d drains",
             cptp_model_stat(STAT_WRITES), cptp_model_stat(STAT_PERSISTENT),
             cptp_model_stat(STAT_MALFORMED), cptp_model_stat(STAT_DISCARDED),
             cptp_model_stat(STAT_FORWARDED), cptp_model_stat(STAT_BARRIERS),
             cptp_model_stat(STAT_DURABLE_ANSWERS), cptp_model_stat(STAT_DURABLE_ERRORS),
             cptp_model_stat(STAT_HOLDS), cptp_model_stat(STAT_EXPIRIES),
             cptp_model_stat(STAT_DRAINS));
    $display("model order checks: %0d barrier answer pairs, %0d hold cycles of barrier_ready, %0d tracker handoffs",
             cptp_model_stat(STAT_ANSWER_ORDER_CHECKS), cptp_model_stat(STAT_HOLD_READY_CHECKS),
             cptp_model_stat(STAT_HANDOFF_CHECKS));
    $display("memory: %0d writes, %0d error responses, %0d answered ahead of older IDs, %0d lost, %0d power-fail snapshots, longest B latency %0d",
             u_mem.writes, u_mem.error_bs, u_mem.reordered, u_mem.lost_count, u_mem.snapshots,
             u_mem.longest_latency);
    if (cptp_model_stat(STAT_WRITES) == 0) fail("no write was checked");
    if (error_count != 0) $fatal(1, "TEST FAILED: %0d errors", error_count);
    $display("TEST PASSED");
    $finish;
  end

endmodule
