// Ring node and register block testbench: four nodes on one ring

module tb_ring;
  import cpt_pkg::*;

  localparam int unsigned NODES = 4;
  localparam int unsigned CYCLE_LIMIT = 400_000;
  localparam int unsigned WAIT_LIMIT = 60_000;
  localparam int unsigned OP_LSB = 61;
  localparam int unsigned MARKER_RESEND_CYCLES = 65536;
  localparam int unsigned SEQ_MOD = 65536;

  // Fairness figures of the interface specification: threshold T and the
  // commands of one node on the ring O
  localparam int unsigned STARVE_T = 32;
  localparam int unsigned RING_O = 4;

  // Register offsets, as in the register map
  localparam logic [11:0] REG_CMD_BASE_LO = 12'h010;
  localparam logic [11:0] REG_CMD_BASE_HI = 12'h014;
  localparam logic [11:0] REG_CMD_LEN_LO = 12'h018;
  localparam logic [11:0] REG_CMD_LEN_HI = 12'h01C;
  localparam logic [11:0] REG_CMD_ASID = 12'h020;
  localparam logic [11:0] REG_CMD_VMID = 12'h024;
  localparam logic [11:0] REG_CMD_OP = 12'h028;
  localparam logic [11:0] REG_SUBMIT_SEQ = 12'h030;
  localparam logic [11:0] REG_COMPLETE_SEQ = 12'h034;
  localparam logic [11:0] REG_STATUS = 12'h038;
  localparam logic [11:0] REG_FAIL_ACK = 12'h03C;
  localparam logic [11:0] REG_IRQ_STATUS = 12'h040;
  localparam logic [11:0] REG_IRQ_ENABLE = 12'h044;
  localparam logic [11:0] REG_TIMEOUT = 12'h048;
  localparam logic [11:0] REG_ERROR = 12'h04C;

  localparam logic [31:0] STATUS_QUEUE_FULL = 32'h08;
  localparam logic [31:0] STATUS_PURGING = 32'h20;
  localparam logic [31:0] STATUS_FAIL_PENDING = 32'h40;

  logic                                     clk;
  logic        [NODES-1:0]                  rst_n;
  logic        [NODES-1:0]                  link_rst_n;

  // APB, one master per node
  logic        [NODES-1:0]                  psel;
  logic        [NODES-1:0]                  penable;
  logic        [NODES-1:0]                  pwrite;
  logic        [NODES-1:0][           11:0] paddr;
  logic        [NODES-1:0][           31:0] pwdata;
  logic        [NODES-1:0][           31:0] prdata;
  logic        [NODES-1:0]                  pready;
  logic        [NODES-1:0]                  pslverr;
  logic        [NODES-1:0]                  irq;

  // Between the register block and the ring node
  logic        [NODES-1:0]                  push_valid;
  logic        [NODES-1:0]                  push_ready;
  cmd_t        [NODES-1:0]                  push_cmd;
  logic        [NODES-1:0][           15:0] push_seq;
  logic        [NODES-1:0][RING_TIME_W-1:0] timeout;
  logic        [NODES-1:0]                  retire_valid;
  logic        [NODES-1:0][           15:0] retire_seq;
  logic        [NODES-1:0]                  retire_failed;
  logic        [NODES-1:0][            2:0] queue_count;
  logic        [NODES-1:0]                  in_flight;
  logic        [NODES-1:0]                  purging;
  logic        [NODES-1:0][            1:0] ring_error;

  // Links
  logic        [NODES-1:0]                  in_valid;
  logic        [NODES-1:0]                  in_ready;
  logic        [NODES-1:0][           63:0] in_flit;
  logic        [NODES-1:0]                  in_start;
  logic        [NODES-1:0]                  out_valid;
  logic        [NODES-1:0]                  out_ready;
  logic        [NODES-1:0][           63:0] out_flit;
  logic        [NODES-1:0]                  out_start;
  logic        [NODES-1:0]                  stall;
  int unsigned                              ring_size;

  // Engine stand-ins
  logic        [NODES-1:0]                  cmd_valid;
  logic        [NODES-1:0]                  cmd_ready;
  cmd_t        [NODES-1:0]                  cmd;
  logic        [NODES-1:0]                  done;

  for (genvar n = 0; n < NODES; n++) begin : g_node
    cpt_regs u_regs (
        .clk                    (clk),
        .rst_n                  (rst_n[n]),
        .psel                   (psel[n]),
        .penable                (penable[n]),
        .pwrite                 (pwrite[n]),
        .paddr                  (paddr[n]),
        .pwdata                 (pwdata[n]),
        .pstrb                  (4'hf),
        .pprot                  (3'b000),
        .prdata                 (prdata[n]),
        .pready                 (pready[n]),
        .pslverr                (pslverr[n]),
        .node_id                (NODE_W'(n)),
        .regs_ring_push_valid   (push_valid[n]),
        .ring_regs_push_ready   (push_ready[n]),
        .regs_ring_push_cmd     (push_cmd[n]),
        .regs_ring_push_seq     (push_seq[n]),
        .regs_ring_timeout      (timeout[n]),
        .ring_regs_retire_valid (retire_valid[n]),
        .ring_regs_retire_seq   (retire_seq[n]),
        .ring_regs_retire_failed(retire_failed[n]),
        .ring_regs_queue_count  (queue_count[n]),
        .ring_regs_in_flight    (in_flight[n]),
        .ring_regs_purging      (purging[n]),
        .rwalk_regs_error       (3'b000),
        .ring_regs_error        (ring_error[n]),
        .irq                    (irq[n])
    );

    cpt_ring_node u_node (
        .clk                    (clk),
        .rst_n                  (rst_n[n]),
        .link_rst_n             (link_rst_n[n]),
        .node_id                (NODE_W'(n)),
        .ring_in_valid          (in_valid[n]),
        .ring_in_ready          (in_ready[n]),
        .ring_in_flit           (in_flit[n]),
        .ring_in_start          (in_start[n]),
        .ring_out_valid         (out_valid[n]),
        .ring_out_ready         (out_ready[n]),
        .ring_out_flit          (out_flit[n]),
        .ring_out_start         (out_start[n]),
        .regs_ring_push_valid   (push_valid[n]),
        .ring_regs_push_ready   (push_ready[n]),
        .regs_ring_push_cmd     (push_cmd[n]),
        .regs_ring_push_seq     (push_seq[n]),
        .regs_ring_timeout      (timeout[n]),
        .ring_regs_retire_valid (retire_valid[n]),
        .ring_regs_retire_seq   (retire_seq[n]),
        .ring_regs_retire_failed(retire_failed[n]),
        .ring_regs_queue_count  (queue_count[n]),
        .ring_regs_in_flight    (in_flight[n]),
        .ring_regs_purging      (purging[n]),
        .ring_regs_error        (ring_error[n]),
        .ring_sd_cmd_valid      (cmd_valid[n]),
        .sd_ring_cmd_ready      (cmd_ready[n]),
        .ring_sd_cmd            (cmd[n]),
        .sd_ring_done           (done[n])
    );
  end

  // Ring wiring: nodes 0 to ring_size-1 form the ring, the rest are held
  function automatic int unsigned upstream(input int unsigned n);
    return (n == 0) ? ring_size - 1 : n - 1;
  endfunction

  function automatic int unsigned downstream(input int unsigned n);
    return (n == ring_size - 1) ? 0 : n + 1;
  endfunction

  always_comb begin
    for (int n = 0; n < NODES; n++) begin
      if (n < int'(ring_size)) begin
        in_valid[n]  = out_valid[upstream(n)] && !stall[n];
        in_flit[n]   = out_flit[upstream(n)];
        in_start[n]  = out_start[upstream(n)];
        out_ready[n] = in_ready[downstream(n)] && !stall[downstream(n)];
      end else begin
        in_valid[n]  = 1'b0;
        in_flit[n]   = '0;
        in_start[n]  = 1'b0;
        out_ready[n] = 1'b0;
      end
    end
  end

  initial clk = 1'b0;
  always #5 clk = !clk;

  // Checks and watchdog
  int unsigned cycle_count;
  int unsigned check_count;

  function automatic void fail(input string what);
    $fatal(1, "cycle %0d: %s", cycle_count, what);
  endfunction

  function automatic void check(input logic ok, input string what);
    check_count++;
    if (ok !== 1'b1) fail(what);
  endfunction

  always @(posedge clk) begin
    cycle_count <= cycle_count + 1;
    if (cycle_count > CYCLE_LIMIT) $fatal(1, "watchdog: no end after %0d cycles", CYCLE_LIMIT);
  end

  // Engine stand-in: one command or fence at a time with a random latency.
  // Fences and ring commands alternate when both wait.
  logic        [NODES-1:0] engine_busy;
  logic        [NODES-1:0] engine_fence;
  logic        [NODES-1:0] fence_last;
  logic        [NODES-1:0] fence_waiting;
  int unsigned             engine_left   [NODES];
  int unsigned             latency_min   [NODES];
  int unsigned             latency_max   [NODES];
  int unsigned             fences_done   [NODES];
  logic        [NODES-1:0] take_fence;

  always_comb begin
    for (int n = 0; n < NODES; n++) begin
      take_fence[n] = rst_n[n] && !engine_busy[n] && fence_waiting[n] &&
          (!fence_last[n] || !cmd_valid[n]);
      cmd_ready[n] = rst_n[n] && !engine_busy[n] && !take_fence[n];
    end
  end

  always @(posedge clk) begin
    for (int n = 0; n < NODES; n++) begin
      done[n] <= 1'b0;
      if (!rst_n[n]) begin
        engine_busy[n] <= 1'b0;
        fence_last[n] <= 1'b0;
        fence_waiting[n] <= 1'b0;
      end else if (engine_busy[n]) begin
        if (engine_left[n] <= 1) begin
          engine_busy[n] <= 1'b0;
          if (engine_fence[n]) fences_done[n] <= fences_done[n] + 1;
          else done[n] <= 1'b1;
        end else begin
          engine_left[n] <= engine_left[n] - 1;
        end
      end else if (take_fence[n] || (cmd_valid[n] && cmd_ready[n])) begin
        engine_busy[n]  <= 1'b1;
        engine_fence[n] <= take_fence[n];
        fence_last[n]   <= take_fence[n];
        if (take_fence[n]) fence_waiting[n] <= 1'b0;
        engine_left[n] <= $urandom_range(latency_min[n], latency_max[n]);
      end
    end
  end

  // Scoreboard. A command's ASID carries its initiator and serial number, so
  // the tag identifies it at every node.
  typedef struct {
    cmd_t        cmd;
    int unsigned initiator;
    int unsigned push_cycle;
    logic [15:0] seq;
    int          outcome;         // -1 waiting, 0 done, 1 failed
    int unsigned applied[NODES];
  } record_t;

  record_t                 record          [int unsigned];
  int unsigned             by_seq          [NODES]        [int unsigned];
  int unsigned             last_applied    [NODES]        [NODES];
  int unsigned             reset_cycle     [NODES];
  int unsigned             serial          [NODES];
  int unsigned             markers_sent    [NODES]        [    $];
  int unsigned             marker_cycles   [NODES]        [    $];
  int unsigned             marker_next     [NODES];
  int unsigned             markers_returned[NODES]        [    $];
  int unsigned             own_returns     [NODES];
  int unsigned             refusals;
  logic                    crossing_seen;
  logic        [NODES-1:0] purging_q;
  int unsigned             retirements     [NODES];
  int unsigned             late_drops;

  function automatic int unsigned tag_of(input cmd_t command);
    return int'(command.asid);
  endfunction

  // Injection bound W of the interface specification for a ring of the given size
  function automatic int unsigned inject_bound(input int unsigned size);
    return STARVE_T + 3 * size - 1 +
        ((size - 1) * (STARVE_T * (RING_O + 1) + 3 * size - 1)) / (STARVE_T - size + 1);
  endfunction

  // Injection waits: ring commands a node starts while its oldest queued
  // command could start but for the ring. A reset anywhere restarts them,
  // because the bound leaves resets out.
  int unsigned queued      [NODES];
  int unsigned outstanding [NODES];
  int unsigned inject_wait [NODES];
  int unsigned inject_worst[NODES];

  function automatic logic eligible(input int unsigned n);
    return queued[n] > 0 && outstanding[n] < RING_O && !purging[n];
  endfunction

  function automatic void clear_waits();
    for (int n = 0; n < NODES; n++) inject_wait[n] = 0;
  endfunction

  always @(posedge clk) begin
    for (int n = 0; n < NODES; n++) begin
      if (rst_n[n] && push_valid[n] && push_ready[n]) begin
        int unsigned tag;
        tag = tag_of(push_cmd[n]);
        check(record.exists(tag), $sformatf("node %0d pushed an unknown tag %0h", n, tag));
        record[tag].seq = push_seq[n];
        record[tag].push_cycle = cycle_count;
        by_seq[n][push_seq[n]] = tag;
        queued[n]++;
      end

      if (rst_n[n] && cmd_valid[n] && cmd_ready[n]) begin
        int unsigned tag;
        tag = tag_of(cmd[n]);
        check(record.exists(tag), $sformatf("node %0d applied an unknown tag %0h", n, tag));
        check(cmd[n] == record[tag].cmd, $sformatf("node %0d applied a changed command", n));
        check(record[tag].applied[n] == 0, $sformatf("node %0d applied %0h twice", n, tag));
        record[tag].applied[n]++;
        check(
            tag[11:0] > last_applied[n][record[tag].initiator] ||
              last_applied[n][record[tag].initiator] == 0,
            $sformatf("node %0d applied %0h out of order", n, tag));
        last_applied[n][record[tag].initiator] = tag[11:0];
        if (record[tag].initiator == n) begin
          queued[n]--;
          outstanding[n]++;
          inject_wait[n] = 0;
        end else if (eligible(n)) begin
          inject_wait[n]++;
          if (inject_wait[n] > inject_worst[n]) inject_worst[n] = inject_wait[n];
          check(inject_wait[n] <= inject_bound(ring_size), $sformatf(
                "node %0d started %0d ring commands ahead of its queued command, bound %0d",
                n,
                inject_wait[n],
                inject_bound(
                    ring_size
                )
                ));
        end
      end

      if (rst_n[n] && retire_valid[n]) begin
        int unsigned tag;
        check(by_seq[n].exists(retire_seq[n]), $sformatf("node %0d retired an unknown seq", n));
        tag = by_seq[n][retire_seq[n]];
        check(record[tag].outcome == -1, $sformatf("node %0d retired %0h twice", n, tag));
        record[tag].outcome = retire_failed[n] ? 1 : 0;
        if (record[tag].applied[n] != 0) outstanding[n]--;
        else queued[n]--;
        if (queued[n] == 0) inject_wait[n] = 0;
        retirements[n]++;
        by_seq[n].delete(retire_seq[n]);
        if (!retire_failed[n]) begin
          for (int m = 0; m < int'(ring_size); m++) begin
            check(record[tag].applied[m] == 1 || reset_cycle[m] > record[tag].push_cycle, $sformatf(
                  "%0h retired as done before node %0d applied it", tag, m));
          end
        end
      end

      if (out_valid[n] && out_ready[n] && out_start[n] && out_flit[n][OP_LSB+:3] == 3'd0 &&
          out_flit[n][57:54] == 4'(n)) begin
        markers_sent[n].push_back(int'(out_flit[n][53:38]));
        marker_cycles[n].push_back(cycle_count);
        check(int'(out_flit[n][53:38]) == marker_next[n], $sformatf(
              "node %0d sent marker %0d, expected %0d since the link reset",
              n,
              out_flit[n][53:38],
              marker_next[n]
              ));
        marker_next[n] = (marker_next[n] + 1) % SEQ_MOD;
      end

      if (in_valid[n] && in_ready[n] && in_start[n] && in_flit[n][OP_LSB+:3] == 3'd0) begin
        inject_wait[n] = 0;
      end

      // Own headers coming back
      if (in_valid[n] && in_ready[n] && in_start[n] && in_flit[n][57:54] == 4'(n)) begin
        if (in_flit[n][OP_LSB+:3] == 3'd0) markers_returned[n].push_back(int'(in_flit[n][53:38]));
        else own_returns[n]++;
      end

      if (in_valid[n] && !in_ready[n]) refusals++;

      // A purge ends only on the return of the last marker sent
      purging_q[n] <= purging[n];
      if (rst_n[n] && purging_q[n] && !purging[n]) begin
        check(
            markers_returned[n].size() != 0 && markers_sent[n].size() != 0 &&
              markers_returned[n][$] == markers_sent[n][$],
            $sformatf("node %0d ended its purge without its last marker", n));
      end
    end
    if (in_flight[0] && in_flight[2]) crossing_seen <= 1'b1;
  end

  // APB master per node
  task automatic apb(input int unsigned n, input logic write, input logic [11:0] address,
                     input logic [31:0] data, output logic [31:0] read_data, output logic error);
    @(negedge clk);
    psel[n] = 1'b1;
    penable[n] = 1'b0;
    pwrite[n] = write;
    paddr[n] = address;
    pwdata[n] = data;
    @(negedge clk);
    penable[n] = 1'b1;
    do @(posedge clk); while (!pready[n]);
    read_data = prdata[n];
    error = pslverr[n];
    @(negedge clk);
    psel[n] = 1'b0;
    penable[n] = 1'b0;
  endtask

  task automatic write_reg(input int unsigned n, input logic [11:0] address,
                           input logic [31:0] data);
    logic [31:0] unused;
    logic error;
    apb(n, 1'b1, address, data, unused, error);
    check(!error, $sformatf("node %0d write 0x%03h refused", n, address));
  endtask

  task automatic read_reg(input int unsigned n, input logic [11:0] address,
                          output logic [31:0] value);
    logic error;
    apb(n, 1'b0, address, '0, value, error);
    check(!error, $sformatf("node %0d read 0x%03h refused", n, address));
  endtask

  // Stages and pushes a new command; retries while the queue is full
  task automatic push(input int unsigned n, input cmd_op_e op, output int unsigned tag);
    logic [31:0] unused;
    logic error;
    logic [37:0] page;
    serial[n]++;
    tag = (n << 12) | serial[n];
    page = 38'($urandom()) & 38'h0f_ffff_f000;
    record[tag] = '{
        cmd: '0,
        initiator: n,
        push_cycle: 0,
        seq: 0,
        outcome: -1,
        applied: '{default: 0}
    };
    record[tag].cmd.op = op;
    record[tag].cmd.stage_vs = (op == OP_INV_RANGE) ? 1'($urandom()) : 1'b0;
    record[tag].cmd.asid = 16'(tag);
    record[tag].cmd.vmid = 14'(serial[n] * 7);
    record[tag].cmd.first_page = (op == OP_INV_RANGE || op == OP_INV_GPA) ? page : '0;
    record[tag].cmd.last_page = (op == OP_INV_RANGE || op == OP_INV_GPA) ? page + 38'd3 : '1;
    write_reg(n, REG_CMD_BASE_LO, {page[19:0], 12'h000});
    write_reg(n, REG_CMD_BASE_HI, 32'(page[37:20]));
    write_reg(n, REG_CMD_LEN_LO, 32'h4000);
    write_reg(n, REG_CMD_LEN_HI, 32'h0);
    write_reg(n, REG_CMD_ASID, 32'(tag));
    write_reg(n, REG_CMD_VMID, 32'(record[tag].cmd.vmid));
    do begin
      apb(n, 1'b1, REG_CMD_OP, 32'(op) | (record[tag].cmd.stage_vs ? 32'h10 : 32'h0), unused,
          error);
    end while (error);
  endtask

  task automatic wait_outcome(input int unsigned tag, input int expected, input string what);
    int unsigned waited;
    waited = 0;
    while (record[tag].outcome == -1) begin
      @(posedge clk);
      waited++;
      if (waited > WAIT_LIMIT) fail({what, ": no retirement"});
    end
    check(record[tag].outcome == expected, $sformatf(
          "%s: outcome %0d, expected %0d", what, record[tag].outcome, expected));
  endtask

  task automatic wait_cycles(input int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  task automatic wait_purge_done(input int unsigned n);
    int unsigned waited;
    waited = 0;
    while (purging[n]) begin
      @(posedge clk);
      waited++;
      if (waited > WAIT_LIMIT) fail($sformatf("node %0d purge never ends", n));
    end
  endtask

  task automatic expect_reg(input int unsigned n, input logic [11:0] address,
                            input logic [31:0] mask, input logic [31:0] expected,
                            input string what);
    logic [31:0] value;
    read_reg(n, address, value);
    check((value & mask) == expected, $sformatf(
          "%s: node %0d read 0x%08h, expected 0x%08h", what, n, value & mask, expected));
  endtask

  task automatic reset_node(input int unsigned n, input int unsigned cycles);
    @(negedge clk);
    rst_n[n] = 1'b0;
    reset_cycle[n] = cycle_count;
    queued[n] = 0;
    outstanding[n] = 0;
    clear_waits();
    by_seq[n].delete();
    markers_sent[n].delete();
    marker_cycles[n].delete();
    markers_returned[n].delete();
    repeat (cycles) @(negedge clk);
    rst_n[n] = 1'b1;
  endtask

  // Fresh ring of the given size, every node purged and idle
  task automatic new_ring(input int unsigned size);
    @(negedge clk);
    rst_n = '0;
    link_rst_n = '0;
    ring_size = size;
    stall = '0;
    for (int n = 0; n < NODES; n++) begin
      reset_cycle[n] = cycle_count;
      queued[n] = 0;
      outstanding[n] = 0;
      inject_wait[n] = 0;
      inject_worst[n] = 0;
      by_seq[n].delete();
      markers_sent[n].delete();
      marker_cycles[n].delete();
      marker_next[n] = 0;
      markers_returned[n].delete();
      latency_min[n] = 1;
      latency_max[n] = 20;
      for (int m = 0; m < NODES; m++) last_applied[n][m] = 0;
    end
    repeat (3) @(negedge clk);
    for (int n = 0; n < int'(size); n++) begin
      rst_n[n] = 1'b1;
      link_rst_n[n] = 1'b1;
    end
    for (int n = 0; n < int'(size); n++) wait_purge_done(n);
  endtask

  int unsigned seed;
  string only;

  function automatic logic selected(input string name);
    return only == "" || only == name;
  endfunction

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", only)) only = "";
    void'($urandom(seed));
    $display("tb_ring: seed %0d", seed);
    psel = '0;
    penable = '0;
    pwrite = '0;
    paddr = '0;
    pwdata = '0;
    stall = '0;
    ring_size = NODES;
    late_drops = 0;
    for (int n = 0; n < NODES; n++) begin
      serial[n] = 0;
      fences_done[n] = 0;
      marker_next[n] = 0;
    end
    rst_n = '1;
    link_rst_n = '1;
    #1 rst_n = '0;
    link_rst_n = '0;

    // +test=NAME runs one test alone
    if (selected("single")) test_single();
    if (selected("crossing")) test_crossing();
    if (selected("saturation")) test_saturation();
    if (selected("stale_marker")) test_stale_marker();
    if (selected("injection_starvation")) test_injection_starvation();
    if (selected("release_marker")) test_release_marker();
    if (selected("fence_held_downstream")) test_fence_held_downstream();
    if (selected("reset_mid_command")) test_reset_mid_command();
    if (selected("reset_mid_flit")) test_reset_mid_flit();
    if (selected("skip_lost")) test_skip_lost();
    if (selected("timeouts")) test_timeouts();
    if (selected("three_resets")) test_three_resets();
    if (selected("lost_marker")) test_lost_marker();
    if (selected("random")) test_random();
    check(check_count > 0, $sformatf("no test is named %s", only));

    $display("tb_ring: %0d checks in %0d cycles", check_count, cycle_count);
    $display("TEST PASSED");
    $finish;
  end


  // Tests

  task automatic fail_ack(input int unsigned n);
    write_reg(n, REG_FAIL_ACK, 32'h1);
  endtask

  task automatic expect_failure(input int unsigned n, input int unsigned complete,
                                input int unsigned failed, input string what);
    expect_reg(n, REG_COMPLETE_SEQ, 32'hffff, complete, {what, " COMPLETE_SEQ"});
    expect_reg(n, REG_STATUS, 32'hffff_0000 | STATUS_FAIL_PENDING,
               (failed << 16) | STATUS_FAIL_PENDING, {what, " STATUS"});
  endtask

  task automatic test_single();
    int unsigned tag;
    $display("tb_ring: single command around four nodes");
    new_ring(4);
    write_reg(1, REG_IRQ_ENABLE, 32'h1);
    check(!irq[1], "irq before the command");
    push(1, OP_INV_RANGE, tag);
    wait_outcome(tag, 0, "single command");
    wait_cycles(4);
    expect_reg(1, REG_COMPLETE_SEQ, 32'hffff, 1, "single COMPLETE_SEQ");
    check(irq[1], "done interrupt");
    write_reg(1, REG_IRQ_STATUS, 32'h1);
    check(!irq[1], "irq after W1C");
  endtask

  task automatic test_crossing();
    int unsigned first;
    int unsigned second;
    $display("tb_ring: two initiators crossing");
    new_ring(4);
    for (int n = 0; n < NODES; n++) begin
      latency_min[n] = 30;
      latency_max[n] = 60;
    end
    crossing_seen = 1'b0;
    fork
      push(0, OP_INV_ASID, first);
      push(2, OP_INV_GPA, second);
    join
    wait_outcome(first, 0, "crossing command of node 0");
    wait_outcome(second, 0, "crossing command of node 2");
    check(crossing_seen, "the two commands were never on the ring together");
  endtask

  task automatic test_saturation();
    int unsigned tags[NODES][8];
    $display("tb_ring: long engines at odd nodes, injection everywhere");
    new_ring(4);
    for (int n = 0; n < NODES; n++) begin
      latency_min[n] = (n % 2 == 1) ? 240 : 1;
      latency_max[n] = (n % 2 == 1) ? 280 : 5;
    end
    refusals = 0;
    for (int n = 0; n < NODES; n++) begin
      fork
        automatic int unsigned node = n;
        for (int i = 0; i < 8; i++) push(node, OP_INV_RANGE, tags[node][i]);
      join_none
    end
    wait fork;
    for (int n = 0; n < NODES; n++) begin
      for (int i = 0; i < 8; i++) wait_outcome(tags[n][i], 0, "saturation command");
    end
    check(refusals > 0, "no node ever refused upstream, the ring never saturated");
    for (int n = 0; n < NODES; n++) begin
      expect_reg(n, REG_COMPLETE_SEQ, 32'hffff, 8, "saturation COMPLETE_SEQ");
    end
  endtask

  task automatic test_stale_marker();
    int unsigned first;
    int unsigned second;
    $display("tb_ring: model_ring_stale_marker");
    new_ring(3);
    stall[2] = 1'b1;
    reset_node(0, 3);
    write_reg(0, REG_TIMEOUT, 60);
    while (markers_sent[0].size() < 2) @(posedge clk);
    check(markers_sent[0][1] == (markers_sent[0][0] + 1) % SEQ_MOD,
          "marker numbers not consecutive");
    write_reg(0, REG_TIMEOUT, 0);
    push(0, OP_INV_ASID, first);
    expect_reg(0, REG_STATUS, STATUS_PURGING, STATUS_PURGING, "purging after reset");
    stall[2] = 1'b0;
    while (markers_returned[0].size() < 1) @(posedge clk);
    wait_purge_done(0);
    check(markers_returned[0].size() == 2, "purge ended before marker 1 returned");
    stall[2] = 1'b1;
    while (record[first].applied[1] == 0) @(posedge clk);
    reset_node(0, 3);
    push(0, OP_INV_ASID, second);
    check(record[second].seq == record[first].seq, "sequence number reused after reset");
    while (markers_sent[0].size() < 1) @(posedge clk);
    stall[2] = 1'b0;
    wait_outcome(second, 0, "command B after the second reset");
    check(record[second].applied[1] == 1 && record[second].applied[2] == 1,
          "B retired before nodes 1 and 2 applied it");
    check(record[first].outcome == -1, "command A of the old incarnation was retired");
    wait_cycles(20);
    check(retirements[0] >= 1, "no retirement at node 0");
    expect_reg(0, REG_COMPLETE_SEQ, 32'hffff, record[second].seq, "COMPLETE_SEQ after B");
  endtask

  // Node 0 keeps node 1's receive buffer full whenever node 1's hold register
  // empties. Node 1 must mark node 0's commands, node 0 must hold back, and
  // the queued command must start within the bound, with TIMEOUT off.
  task automatic test_injection_starvation();
    int unsigned local_tag;
    int unsigned later_tag;
    int unsigned ahead;
    int unsigned tags[$];
    logic pushing;
    logic counting;
    $display("tb_ring: model_ring_injection_starvation");
    new_ring(2);
    latency_min[0] = 1;
    latency_max[0] = 2;
    latency_min[1] = 30;
    latency_max[1] = 40;
    pushing = 1'b1;
    counting = 1'b0;
    ahead = 0;
    fork
      while (pushing) begin
        int unsigned tag;
        push(0, OP_INV_RANGE, tag);
        tags.push_back(tag);
      end
      begin
        while (g_node[1].u_node.u_rx.count_q != 2'd2) @(posedge clk);
        push(1, OP_INV_ASID, local_tag);
        counting = 1'b1;
        wait_outcome(local_tag, 0, "starved local command");
        pushing = 1'b0;
      end
      while (pushing) begin
        @(posedge clk);
        if (counting && record[local_tag].applied[1] == 0 && cmd_valid[1] && cmd_ready[1] &&
            record[tag_of(
                cmd[1]
            )].initiator == 0) begin
          ahead++;
        end
      end
    join
    $display(
        "tb_ring: %0d ring commands started ahead of the queued command, bound %0d, threshold %0d",
        ahead, inject_bound(2), STARVE_T);
    check(ahead >= STARVE_T, "node 0 did not keep node 1 waiting past the threshold");
    check(ahead <= inject_bound(2), "the queued command waited past the bound");
    foreach (tags[i]) wait_outcome(tags[i], 0, "node 0 traffic");
    push(1, OP_INV_ASID, later_tag);
    wait_outcome(later_tag, 0, "command after the traffic stopped");
    wait_cycles(4);
    expect_reg(1, REG_COMPLETE_SEQ, 32'hffff, record[later_tag].seq,
               "COMPLETE_SEQ after the traffic");
    expect_reg(1, REG_STATUS, STATUS_FAIL_PENDING, 32'h0, "no failure at node 1");
  endtask

  // Node 1 starves and marks node 0's commands, then its queued command times
  // out while node 1 cannot forward. Node 0 must hold back for node 1 and be
  // released by node 1's release marker.
  task automatic test_release_marker();
    int unsigned local_tag;
    int unsigned tags[$];
    int unsigned releases;
    logic pushing;
    logic held_seen;
    $display("tb_ring: starving node whose command times out sends a release marker");
    new_ring(2);
    latency_min[0] = 1;
    latency_max[0] = 2;
    latency_min[1] = 30;
    latency_max[1] = 40;
    pushing = 1'b1;
    held_seen = 1'b0;
    releases = 0;
    fork
      while (pushing) begin
        int unsigned tag;
        push(0, OP_INV_RANGE, tag);
        tags.push_back(tag);
      end
      begin
        while (g_node[1].u_node.u_rx.count_q != 2'd2) @(posedge clk);
        push(1, OP_INV_ASID, local_tag);

        // Once node 1 has marked a command, stall the link into node 0 so
        // node 1 can neither forward it nor inject.
        while (!g_node[1].u_node.owes_release_q) @(posedge clk);
        @(negedge clk);
        stall[0] = 1'b1;
        write_reg(1, REG_TIMEOUT, 20);
        wait_outcome(local_tag, 1, "queued command of the starving node");
        write_reg(1, REG_TIMEOUT, 0);
        @(negedge clk);
        stall[0] = 1'b0;
        while (releases == 0) begin
          @(posedge clk);
          if (g_node[0].u_node.hold_mask_q[1]) held_seen = 1'b1;
          if (in_valid[0] && in_ready[0] && in_start[0] && in_flit[0][OP_LSB+:3] == 3'd0 &&
              in_flit[0][57:54] == 4'd1 && in_flit[0][7]) begin
            releases++;
          end
        end
        wait_cycles(2);
        check(!g_node[0].u_node.hold_mask_q[1], "the release marker left node 0 held back");
        pushing = 1'b0;
      end
    join
    check(held_seen, "node 0 never held back for the starving node");
    foreach (tags[i]) wait_outcome(tags[i], 0, "node 0 traffic after the release");
    expect_failure(1, 0, record[local_tag].seq, "timed-out starving command");
    fail_ack(1);
  endtask

  task automatic test_fence_held_downstream();
    int unsigned held_tag;
    int unsigned other_tag;
    int unsigned later_tag;
    int unsigned fences;
    logic [63:0] held_flit;
    $display("tb_ring: model_ring_fence_held_downstream and a node held in reset");
    new_ring(3);
    write_reg(2, REG_TIMEOUT, 2000);
    write_reg(1, REG_TIMEOUT, 2000);
    stall[0] = 1'b1;
    push(2, OP_INV_ASID, held_tag);
    while (!(record[held_tag].applied[2] == 1 && out_valid[2])) @(posedge clk);
    @(negedge clk);
    rst_n[0] = 1'b0;
    reset_cycle[0] = cycle_count;
    stall[0] = 1'b0;
    held_flit = out_flit[2];
    push(1, OP_INV_RANGE, other_tag);
    fences = fences_done[2] + fences_done[1];
    fence_waiting[2] = 1'b1;
    fence_waiting[1] = 1'b1;
    fork
      begin
        while (fences_done[2] + fences_done[1] != fences + 2) @(posedge clk);
      end
      begin
        wait_outcome(held_tag, 1, "command behind the held node");
        wait_outcome(other_tag, 1, "second command behind the held node");
      end
      begin
        while (record[held_tag].outcome == -1 || record[other_tag].outcome == -1) begin
          @(posedge clk);
          check(!in_ready[0], "held node took a flit");
          check(out_valid[2] && out_flit[2] == held_flit, "node 2 let go of its command");
        end
      end
    join
    expect_failure(2, 0, record[held_tag].seq, "held node, initiator 2");
    expect_failure(1, 0, record[other_tag].seq, "held node, initiator 1");
    fail_ack(2);
    fail_ack(1);
    wait_cycles(4);
    expect_reg(2, REG_COMPLETE_SEQ, 32'hffff, record[held_tag].seq, "COMPLETE_SEQ after ack");
    expect_reg(1, REG_COMPLETE_SEQ, 32'hffff, record[other_tag].seq, "COMPLETE_SEQ after ack");
    @(negedge clk);
    rst_n[0] = 1'b1;
    wait_purge_done(0);
    push(2, OP_INV_VMID, later_tag);
    wait_outcome(later_tag, 0, "command after the release");
  endtask

  task automatic test_reset_mid_command();
    int unsigned lost_tag;
    int unsigned later_tag;
    $display("tb_ring: node reset with a command in its engine");
    new_ring(4);
    write_reg(1, REG_TIMEOUT, 1500);
    latency_min[2] = 400;
    latency_max[2] = 400;
    push(1, OP_INV_RANGE, lost_tag);
    while (record[lost_tag].applied[2] == 0) @(posedge clk);
    wait_cycles(10);
    reset_node(2, 5);
    latency_min[2] = 1;
    latency_max[2] = 20;
    wait_outcome(lost_tag, 1, "command lost in the reset");
    check(markers_sent[2].size() >= 1, "no purge marker after reset");
    wait_purge_done(2);
    expect_failure(1, 0, record[lost_tag].seq, "lost in the engine");
    fail_ack(1);
    push(1, OP_INV_RANGE, later_tag);
    wait_outcome(later_tag, 0, "command after the purge");
  endtask

  task automatic test_reset_mid_flit();
    int unsigned lost_tag;
    logic [31:0] error;
    $display("tb_ring: node reset in the middle of a command on its link");
    new_ring(4);
    write_reg(1, REG_TIMEOUT, 1500);
    push(1, OP_INV_RANGE, lost_tag);
    while (record[lost_tag].applied[2] == 0) @(posedge clk);
    while (!(in_valid[3] && in_ready[3] && in_start[3])) @(posedge clk);
    @(negedge clk);
    stall[3] = 1'b1;
    check(out_valid[2] && !out_start[2], "node 2 is not in the middle of a command");
    reset_node(2, 3);
    stall[3] = 1'b0;
    wait_outcome(lost_tag, 1, "command cut on the link");
    wait_purge_done(2);
    expect_reg(3, REG_ERROR, 32'h8, 32'h8, "partial command dropped");
    write_reg(3, REG_ERROR, 32'h8);
    expect_reg(3, REG_ERROR, 32'h1f, 32'h0, "ERROR cleared");
  endtask

  task automatic test_skip_lost();
    int unsigned lost_tag;
    int unsigned next_tag;
    $display("tb_ring: a return that skips a lost older command");
    new_ring(4);
    latency_min[2] = 300;
    latency_max[2] = 300;
    push(1, OP_INV_RANGE, lost_tag);
    while (record[lost_tag].applied[2] == 0) @(posedge clk);
    @(negedge clk);
    stall[2] = 1'b1;
    push(1, OP_INV_GPA, next_tag);
    while (record[next_tag].applied[1] == 0) @(posedge clk);
    reset_node(2, 3);
    latency_min[2] = 1;
    latency_max[2] = 20;
    stall[2] = 1'b0;
    wait_outcome(lost_tag, 1, "lost older command");
    wait_outcome(next_tag, 0, "returning newer command");
    wait_cycles(4);
    expect_failure(1, 0, record[lost_tag].seq, "skipped command");
    fail_ack(1);
    wait_cycles(4);
    expect_reg(1, REG_COMPLETE_SEQ, 32'hffff, record[next_tag].seq, "COMPLETE_SEQ after ack");
    wait_purge_done(2);
  endtask

  task automatic test_timeouts();
    int unsigned slow_tag;
    int unsigned queued_tag;
    int unsigned later_tag;
    int unsigned returns;
    $display("tb_ring: timeouts on the ring and in the queue, late return dropped");
    new_ring(3);
    write_reg(0, REG_TIMEOUT, 200);
    latency_min[0] = 600;
    latency_max[0] = 600;
    returns = own_returns[0];
    push(0, OP_INV_RANGE, slow_tag);
    push(0, OP_INV_ALL, queued_tag);
    wait_outcome(slow_tag, 1, "command timed out in the engine");
    wait_outcome(queued_tag, 1, "command timed out in the queue");
    expect_failure(0, 0, record[slow_tag].seq, "first timeout");
    latency_min[0] = 1;
    latency_max[0] = 20;
    while (own_returns[0] == returns) @(posedge clk);
    wait_cycles(20);
    for (int n = 0; n < NODES; n++) begin
      check(record[queued_tag].applied[n] == 0, "a command that timed out in the queue was sent");
    end
    fail_ack(0);
    wait_cycles(4);
    expect_failure(0, record[slow_tag].seq, record[queued_tag].seq, "second timeout");
    fail_ack(0);
    wait_cycles(4);
    expect_reg(0, REG_COMPLETE_SEQ, 32'hffff, record[queued_tag].seq, "after both acks");
    write_reg(0, REG_TIMEOUT, 0);
    push(0, OP_INV_RANGE, later_tag);
    wait_outcome(later_tag, 0, "command after the late return");
  endtask

  task automatic test_three_resets();
    int unsigned lost_tag;
    int unsigned later_tag;
    $display("tb_ring: three resets of one node, a slow marker and a resend");
    new_ring(3);
    latency_min[0] = 1;
    latency_max[0] = 5;
    latency_min[1] = 400;
    latency_max[1] = 400;
    latency_min[2] = 1;
    latency_max[2] = 5;

    // First reset. Node 2 refuses flits, so the marker waits at node 1 and
    // is sent again on timeout.
    stall[2] = 1'b1;
    stall[0] = 1'b1;
    reset_node(0, 3);
    write_reg(0, REG_TIMEOUT, 60);
    while (markers_sent[0].size() < 2) @(posedge clk);
    write_reg(0, REG_TIMEOUT, 0);

    // Second reset, with one command queued behind the new marker
    reset_node(0, 3);
    while (markers_sent[0].size() < 1) @(posedge clk);
    push(0, OP_INV_ASID, lost_tag);

    // Only the oldest marker reaches node 0, the others wait at node 2
    stall[2] = 1'b0;
    stall[0] = 1'b0;
    while (markers_returned[0].size() < 1) @(posedge clk);
    @(negedge clk);
    stall[0] = 1'b1;
    wait_cycles(60);
    check(markers_returned[0].size() == 1, "more than one marker reached node 0");
    check(purging[0], "purge ended on a marker sent before the second reset");

    // Third reset, with one command queued, then node 0 takes every flit
    reset_node(0, 3);
    while (markers_sent[0].size() < 1) @(posedge clk);
    push(0, OP_INV_ASID, later_tag);
    stall[0] = 1'b0;
    wait_outcome(later_tag, 0, "command after the third reset");
    check(record[lost_tag].outcome == -1, "a command lost in the third reset was retired");
    check(record[lost_tag].applied[1] == 0,
          "a command started while a marker sent after the second reset was on the ring");
    wait_cycles(500);
    expect_reg(0, REG_COMPLETE_SEQ, 32'hffff, record[later_tag].seq,
               "COMPLETE_SEQ after the third reset");
    expect_reg(0, REG_STATUS, STATUS_FAIL_PENDING, 32'h0, "failure after the third reset");
  endtask

  task automatic test_lost_marker();
    int unsigned tag;
    int unsigned first_cycle;
    $display("tb_ring: lost purge marker with TIMEOUT at its reset value");
    new_ring(3);

    // The marker waits in node 1's forwarding register and goes with node 1's reset
    stall[2] = 1'b1;
    reset_node(0, 3);
    expect_reg(0, REG_TIMEOUT, 32'hffff_ffff, 32'h0, "TIMEOUT after reset");
    while (markers_sent[0].size() < 1) @(posedge clk);
    first_cycle = marker_cycles[0][0];
    wait_cycles(5);
    check(
        out_valid[1] && out_start[1] && out_flit[1][OP_LSB+:3] == 3'd0 && out_flit[1][57:54] == 4'd0,
        "marker of node 0 is not held at node 1");
    reset_node(1, 3);
    stall[2] = 1'b0;
    wait_purge_done(1);
    push(0, OP_INV_RANGE, tag);
    wait_cycles(1000);
    expect_reg(0, REG_STATUS, STATUS_PURGING | 32'h7, STATUS_PURGING | 32'h1,
               "purge pending with one command queued");
    check(markers_returned[0].size() == 0, "the lost marker came back");

    // Sent again after the fixed interval, then the purge and the command end
    while (markers_sent[0].size() < 2 && cycle_count < first_cycle + MARKER_RESEND_CYCLES + 100) begin
      @(posedge clk);
    end
    check(markers_sent[0].size() == 2, "lost marker never sent again");
    check(marker_cycles[0][1] >= first_cycle + MARKER_RESEND_CYCLES,
          "marker sent again before the resend interval");
    check(marker_cycles[0][1] <= first_cycle + MARKER_RESEND_CYCLES + 16,
          "marker sent again long after the resend interval");
    wait_purge_done(0);
    wait_outcome(tag, 0, "command queued behind the lost marker");
    wait_cycles(4);
    expect_reg(0, REG_COMPLETE_SEQ, 32'hffff, record[tag].seq, "COMPLETE_SEQ after the resend");
  endtask

  task automatic test_random();
    int unsigned tags[NODES][$];
    logic stalling;
    int unsigned fences;
    int unsigned fences_after;
    $display("tb_ring: random traffic from every node");
    new_ring(4);
    for (int n = 0; n < NODES; n++) begin
      latency_min[n] = 1;
      latency_max[n] = $urandom_range(2, 60);
    end
    fences = 0;
    fences_after = 0;
    for (int n = 0; n < NODES; n++) fences += fences_done[n];
    stalling = 1'b1;
    fork
      while (stalling) begin
        @(negedge clk);
        for (int n = 0; n < NODES; n++) begin
          stall[n] = ($urandom_range(0, 9) == 0);
          if (!fence_waiting[n] && $urandom_range(0, 99) == 0) fence_waiting[n] = 1'b1;
        end
      end
      begin
        for (int n = 0; n < NODES; n++) begin
          fork
            automatic int unsigned node = n;
            for (int i = 0; i < 25; i++) begin
              int unsigned tag;
              push(node, cmd_op_e'($urandom_range(1, 5)), tag);
              tags[node].push_back(tag);
              wait_cycles($urandom_range(0, 40));
            end
          join_none
        end
        wait fork;
        for (int n = 0; n < NODES; n++) begin
          foreach (tags[n][i]) wait_outcome(tags[n][i], 0, "random command");
        end
        stalling = 1'b0;
      end
    join
    stall = '0;
    for (int n = 0; n < NODES; n++) begin
      expect_reg(n, REG_COMPLETE_SEQ, 32'hffff, 25, "random COMPLETE_SEQ");
    end
    for (int n = 0; n < NODES; n++) fences_after += fences_done[n];
    check(fences_after > fences, "no fence finished during random traffic");
  endtask

endmodule
