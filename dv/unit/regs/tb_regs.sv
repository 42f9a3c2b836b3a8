// Register block unit testbench

module tb_regs;
  import cpt_pkg::*;

  localparam int unsigned CYCLE_LIMIT = 100_000;
  localparam logic [NODE_W-1:0] NODE = 4'd9;
  localparam longint unsigned ADDRESS_TOP = 64'h4_0000_0000_0000;  // 2^50
  localparam logic [PN_W-1:0] LAST_PAGE_MAX = '1;

  import "DPI-C" function int cpt_header_value(
    input string name,
    output int unsigned value
  );

  logic                   clk;
  logic                   rst_n;
  logic                   psel;
  logic                   penable;
  logic                   pwrite;
  logic [ APB_ADDR_W-1:0] paddr;
  logic [ APB_DATA_W-1:0] pwdata;
  logic [            3:0] pstrb;
  logic [            2:0] pprot;
  logic [ APB_DATA_W-1:0] prdata;
  logic                   pready;
  logic                   pslverr;
  logic                   regs_ring_push_valid;
  logic                   ring_regs_push_ready;
  cmd_t                   regs_ring_push_cmd;
  logic [      SEQ_W-1:0] regs_ring_push_seq;
  logic [RING_TIME_W-1:0] regs_ring_timeout;
  logic                   ring_regs_retire_valid;
  logic [      SEQ_W-1:0] ring_regs_retire_seq;
  logic                   ring_regs_retire_failed;
  logic [            2:0] ring_regs_queue_count;
  logic                   ring_regs_in_flight;
  logic                   ring_regs_purging;
  logic [            2:0] rwalk_regs_error;
  logic [            1:0] ring_regs_error;
  logic                   irq;

  cpt_regs dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .psel                   (psel),
      .penable                (penable),
      .pwrite                 (pwrite),
      .paddr                  (paddr),
      .pwdata                 (pwdata),
      .pstrb                  (pstrb),
      .pprot                  (pprot),
      .prdata                 (prdata),
      .pready                 (pready),
      .pslverr                (pslverr),
      .node_id                (NODE),
      .regs_ring_push_valid   (regs_ring_push_valid),
      .ring_regs_push_ready   (ring_regs_push_ready),
      .regs_ring_push_cmd     (regs_ring_push_cmd),
      .regs_ring_push_seq     (regs_ring_push_seq),
      .regs_ring_timeout      (regs_ring_timeout),
      .ring_regs_retire_valid (ring_regs_retire_valid),
      .ring_regs_retire_seq   (ring_regs_retire_seq),
      .ring_regs_retire_failed(ring_regs_retire_failed),
      .ring_regs_queue_count  (ring_regs_queue_count),
      .ring_regs_in_flight    (ring_regs_in_flight),
      .ring_regs_purging      (ring_regs_purging),
      .rwalk_regs_error       (rwalk_regs_error),
      .ring_regs_error        (ring_regs_error),
      .irq                    (irq)
  );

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

  // Header values
  function automatic int unsigned header(input string name);
    int unsigned value;
    if (cpt_header_value(name, value) == 0) fail($sformatf("%s missing from cpt_regs.h", name));
    return value;
  endfunction

  // Pushes seen by the queue stand-in
  cmd_t             pushed_cmd[$];
  logic [SEQ_W-1:0] pushed_seq[$];

  always @(posedge clk) begin
    if (rst_n && regs_ring_push_valid) begin
      check(ring_regs_push_ready, "push while the queue is full");
      pushed_cmd.push_back(regs_ring_push_cmd);
      pushed_seq.push_back(regs_ring_push_seq);
    end
  end

  // APB master
  task automatic apb(input logic write, input logic [APB_ADDR_W-1:0] address,
                     input logic [APB_DATA_W-1:0] data, output logic [APB_DATA_W-1:0] read_data,
                     output logic error);
    int unsigned waits;
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = address;
    pwdata = write ? data : $urandom();
    pstrb = 4'hf;
    pprot = 3'($urandom());
    @(negedge clk);
    penable = 1'b1;
    waits   = 0;
    while (1) begin
      @(posedge clk);
      if (pready) break;
      waits++;
      check(waits < 4, "pready stays low");
    end
    read_data = prdata;
    error = pslverr;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
  endtask

  task automatic write_ok(input logic [APB_ADDR_W-1:0] address, input logic [31:0] data);
    logic [31:0] unused;
    logic error;
    apb(1'b1, address, data, unused, error);
    check(!error, $sformatf("write 0x%03h answered PSLVERR", address));
  endtask

  task automatic write_refused(input logic [APB_ADDR_W-1:0] address, input logic [31:0] data);
    logic [31:0] unused;
    logic error;
    apb(1'b1, address, data, unused, error);
    check(error, $sformatf("write 0x%03h took no PSLVERR", address));
  endtask

  task automatic read_expect(input logic [APB_ADDR_W-1:0] address, input logic [31:0] expected,
                             input string what);
    logic [31:0] value;
    logic error;
    apb(1'b0, address, '0, value, error);
    check(!error, $sformatf("read %s answered PSLVERR", what));
    check(value === expected, $sformatf("%s read 0x%08h, expected 0x%08h", what, value, expected));
  endtask

  task automatic read_word(input logic [APB_ADDR_W-1:0] address, output logic [31:0] value);
    logic error;
    apb(1'b0, address, '0, value, error);
    check(!error, $sformatf("read 0x%03h answered PSLVERR", address));
  endtask

  // Stand-in for the ring node's retirement port
  task automatic retire(input logic [SEQ_W-1:0] seq, input logic failed);
    @(negedge clk);
    ring_regs_retire_valid = 1'b1;
    ring_regs_retire_seq = seq;
    ring_regs_retire_failed = failed;
    @(negedge clk);
    ring_regs_retire_valid = 1'b0;
  endtask

  // Expected command from the staged values
  function automatic cmd_t expect_cmd(input cmd_op_e op, input logic stage_vs,
                                      input logic [15:0] asid, input logic asid_all,
                                      input logic [13:0] vmid, input logic vmid_all,
                                      input longint unsigned base, input longint unsigned length);
    cmd_t cmd;
    longint unsigned last;
    cmd.op = op;
    cmd.stage_vs = stage_vs;
    cmd.asid = asid;
    cmd.asid_all = asid_all;
    cmd.vmid = vmid;
    cmd.vmid_all = vmid_all;
    if (op == OP_INV_RANGE || op == OP_INV_GPA) begin
      cmd.first_page = (op == OP_INV_GPA) ? PN_W'(base >> 12) : PN_W'((base >> 12) & 64'hf_ffff_ffff);
      last = base + length - 1;
      if (length == 0) cmd.last_page = cmd.first_page;
      else if (last >= ADDRESS_TOP) cmd.last_page = LAST_PAGE_MAX;
      else cmd.last_page = PN_W'(last >> 12);
    end else begin
      cmd.first_page = '0;
      cmd.last_page  = '1;
    end
    return cmd;
  endfunction

  task automatic stage(input longint unsigned base, input longint unsigned length,
                       input logic [16:0] asid, input logic [16:0] vmid);
    write_ok(header("CPT_REG_CMD_BASE_LO"), 32'(base) & header("CPT_CMD_BASE_LO_MASK"));
    write_ok(header("CPT_REG_CMD_BASE_HI"), 32'(base >> 32));
    write_ok(header("CPT_REG_CMD_LEN_LO"), 32'(length));
    write_ok(header("CPT_REG_CMD_LEN_HI"), 32'(length >> 32));
    write_ok(header("CPT_REG_CMD_ASID"), 32'(asid));
    write_ok(header("CPT_REG_CMD_VMID"), 32'(vmid));
  endtask

  task automatic push_expect(input cmd_op_e op, input logic stage_vs, input cmd_t expected,
                             input string what);
    logic [31:0] submit;
    int unsigned prior;
    read_word(header("CPT_REG_SUBMIT_SEQ"), submit);
    prior = pushed_cmd.size();
    write_ok(header("CPT_REG_CMD_OP"), 32'(op) | (stage_vs ? header("CPT_CMD_OP_STAGE_VS") : 0));
    check(pushed_cmd.size() == prior + 1, {what, ": no push"});
    check(pushed_cmd[prior] == expected, $sformatf(
          "%s: pushed %p, expected %p", what, pushed_cmd[prior], expected));
    check(pushed_seq[prior] == 16'(submit + 1), {what, ": sequence number"});
    read_expect(header("CPT_REG_SUBMIT_SEQ"), 32'(16'(submit + 1)), {what, " SUBMIT_SEQ"});
  endtask

  task automatic conversion(input cmd_op_e op, input longint unsigned base,
                            input longint unsigned length, input string what);
    cmd_t expected;
    stage(base, length, 17'h0_0011, 17'h0_0002);
    expected = expect_cmd(op, 1'b0, 16'h11, 1'b0, 14'h2, 1'b0, base & 64'h3_ffff_ffff_f000, length);
    push_expect(op, 1'b0, expected, what);
    retire(pushed_seq[pushed_seq.size()-1], 1'b0);
  endtask

  task automatic reset_block();
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    check(!pready && !irq, "pready or irq high in reset");
    rst_n = 1'b1;
    pushed_cmd.delete();
    pushed_seq.delete();
  endtask

  int unsigned seed;

  initial begin
    logic [31:0] value;
    logic [31:0] status;
    logic error;
    static
    logic [APB_ADDR_W-1:0]
    unmapped[] = '{12'h008, 12'h00C, 12'h02C, 12'h050, 12'hFFC, 12'h011, 12'h036, 12'h800};
    static
    string
    rw_names[] = '{
        "CMD_BASE_LO",
        "CMD_BASE_HI",
        "CMD_LEN_LO",
        "CMD_LEN_HI",
        "CMD_ASID",
        "CMD_VMID",
        "IRQ_ENABLE",
        "TIMEOUT"
    };
    static
    string
    rw_masks[] = '{
        "CPT_CMD_BASE_LO_MASK",
        "CPT_CMD_BASE_HI_MASK",
        "CPT_CMD_LEN_LO_MASK",
        "CPT_CMD_LEN_HI_MASK",
        "",
        "",
        "CPT_IRQ_MASK",
        ""
    };
    static string ro_names[] = '{"ID", "NODE_ID", "SUBMIT_SEQ", "COMPLETE_SEQ", "STATUS"};
    static
    string
    reset_names[] = '{
        "ID",
        "CMD_BASE_LO",
        "CMD_BASE_HI",
        "CMD_LEN_LO",
        "CMD_LEN_HI",
        "CMD_ASID",
        "CMD_VMID",
        "SUBMIT_SEQ",
        "COMPLETE_SEQ",
        "STATUS",
        "IRQ_STATUS",
        "IRQ_ENABLE",
        "TIMEOUT",
        "ERROR"
    };

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_regs: seed %0d", seed);

    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
    ring_regs_push_ready = 1'b1;
    ring_regs_retire_valid = 1'b0;
    ring_regs_retire_seq = '0;
    ring_regs_retire_failed = 1'b0;
    ring_regs_queue_count = '0;
    ring_regs_in_flight = 1'b0;
    ring_regs_purging = 1'b0;
    rwalk_regs_error = '0;
    ring_regs_error = '0;
    // The staging registers sit behind clock gates, so they need a reset edge
    // rather than a clock edge while reset is low
    rst_n = 1'b0;
    #1 rst_n = 1'b1;
    #1 rst_n = 1'b0;
    reset_block();

    // Reset values
    foreach (reset_names[i]) begin
      read_expect(header({"CPT_REG_", reset_names[i]}), header({"CPT_", reset_names[i], "_RESET"}),
                  {reset_names[i], " reset value"});
    end
    read_expect(header("CPT_REG_NODE_ID"), 32'(NODE) << header("CPT_NODE_ID_SHIFT"), "NODE_ID");
    read_expect(header("CPT_REG_ID"), 32'h4354_0100, "ID against the register map");
    read_expect(header("CPT_REG_CMD_OP"), '0, "CMD_OP read");
    read_expect(header("CPT_REG_FAIL_ACK"), '0, "FAIL_ACK read");
    check(!irq && regs_ring_timeout == '0, "irq or timeout after reset");

    // Read-write registers keep exactly their fields
    foreach (rw_names[i]) begin
      logic [31:0] mask;
      logic [31:0] pattern;
      string reg_name;
      reg_name = {"CPT_REG_", rw_names[i]};
      if (rw_names[i] == "CMD_ASID")
        mask = header("CPT_CMD_ASID_MASK") | header("CPT_CMD_ASID_ALL");
      else if (rw_names[i] == "CMD_VMID")
        mask = header("CPT_CMD_VMID_MASK") | header("CPT_CMD_VMID_ALL");
      else if (rw_names[i] == "TIMEOUT") mask = header("CPT_TIMEOUT_MASK");
      else mask = header(rw_masks[i]);
      for (int k = 0; k < 4; k++) begin
        pattern = (k == 0) ? 32'hffff_ffff : (k == 1) ? 32'h0 : (k == 2) ? 32'ha5a5_5a5a : $urandom();
        write_ok(header(reg_name), pattern);
        read_expect(header(reg_name), pattern & mask, rw_names[i]);
      end
    end
    write_ok(header("CPT_REG_TIMEOUT"), 32'h0001_2345);
    check(regs_ring_timeout == RING_TIME_W'(32'h0001_2345), "TIMEOUT drives the ring node");
    write_ok(header("CPT_REG_IRQ_ENABLE"), '0);

    // Read-only registers refuse writes and keep their value
    foreach (ro_names[i]) begin
      logic [31:0] prior;
      read_word(header({"CPT_REG_", ro_names[i]}), prior);
      write_refused(header({"CPT_REG_", ro_names[i]}), ~prior);
      read_expect(header({"CPT_REG_", ro_names[i]}), prior, {ro_names[i], " after a write"});
    end

    // Unmapped addresses refuse reads and writes, and change nothing
    foreach (unmapped[i]) begin
      apb(1'b0, unmapped[i], '0, value, error);
      check(error, $sformatf("read of unmapped 0x%03h took no PSLVERR", unmapped[i]));
      write_refused(unmapped[i], '1);
    end
    check(pushed_cmd.size() == 0, "an error pushed a command");
    read_expect(header("CPT_REG_IRQ_STATUS"), '0, "IRQ_STATUS after refused writes");

    // Unknown opcodes and a full queue
    stage(64'h1000, 64'h1000, 17'h1, 17'h1);
    write_refused(header("CPT_REG_CMD_OP"), 32'd0);
    write_refused(header("CPT_REG_CMD_OP"), 32'd6);
    write_refused(header("CPT_REG_CMD_OP"), 32'd7 | header("CPT_CMD_OP_STAGE_VS"));
    ring_regs_push_ready = 1'b0;
    write_refused(header("CPT_REG_CMD_OP"), header("CPT_OP_INV_ALL"));
    read_word(header("CPT_REG_STATUS"), status);
    check((status & header("CPT_STATUS_QUEUE_FULL")) != 0, "STATUS queue full");
    ring_regs_push_ready = 1'b1;
    check(pushed_cmd.size() == 0, "a refused CMD_OP pushed");
    read_expect(header("CPT_REG_SUBMIT_SEQ"), '0, "SUBMIT_SEQ after refused pushes");

    // STATUS mirrors the ring node
    ring_regs_queue_count = 3'd3;
    ring_regs_in_flight = 1'b1;
    ring_regs_purging = 1'b1;
    read_expect(header("CPT_REG_STATUS"), (3 << header("CPT_STATUS_QUEUE_COUNT_SHIFT")) | header(
                "CPT_STATUS_IN_FLIGHT") | header("CPT_STATUS_PURGING"), "STATUS fields");
    ring_regs_queue_count = '0;
    ring_regs_in_flight = 1'b0;
    ring_regs_purging = 1'b0;

    // Kernel flow
    write_ok(header("CPT_REG_IRQ_ENABLE"), header("CPT_IRQ_COMPLETE"));
    stage(64'h7f00_0000_0000, 64'd64 << 30, 17'h0_002a, 17'h0_0003);
    push_expect(OP_INV_RANGE, 1'b1,
                '{
                    op: OP_INV_RANGE,
                    stage_vs: 1'b1,
                    asid_all: 1'b0,
                    vmid_all: 1'b0,
                    asid: 16'h2a,
                    vmid: 14'd3,
                    first_page: 38'h07_f000_0000,
                    last_page: 38'h07_f0ff_ffff
                },
                "INV_RANGE kernel example");
    stage(64'h40_0000_0000, 64'd1 << 30, 17'h0_002a, 17'h0_0003);
    push_expect(OP_INV_GPA, 1'b0,
                '{
                    op: OP_INV_GPA,
                    stage_vs: 1'b0,
                    asid_all: 1'b0,
                    vmid_all: 1'b0,
                    asid: 16'h2a,
                    vmid: 14'd3,
                    first_page: 38'h00_0400_0000,
                    last_page: 38'h00_0403_ffff
                },
                "INV_GPA kernel example");
    push_expect(OP_INV_ASID, 1'b0,
                '{
                    op: OP_INV_ASID,
                    stage_vs: 1'b0,
                    asid_all: 1'b0,
                    vmid_all: 1'b0,
                    asid: 16'h2a,
                    vmid: 14'd3,
                    first_page: '0,
                    last_page: '1
                },
                "INV_ASID kernel example");
    read_expect(header("CPT_REG_COMPLETE_SEQ"), '0, "COMPLETE_SEQ prior retirement");
    check(!irq, "irq prior completion");
    retire(16'd1, 1'b0);
    retire(16'd2, 1'b0);
    retire(16'd3, 1'b0);
    repeat (3) @(negedge clk);
    read_expect(header("CPT_REG_COMPLETE_SEQ"), 32'd3, "COMPLETE_SEQ after the kernel flow");
    check(irq, "done interrupt");
    read_expect(header("CPT_REG_IRQ_STATUS"), header("CPT_IRQ_COMPLETE"), "IRQ_STATUS complete");
    write_ok(header("CPT_REG_IRQ_STATUS"), header("CPT_IRQ_COMPLETE"));
    check(!irq, "irq after the W1C clear");
    read_expect(header("CPT_REG_IRQ_STATUS"), '0, "IRQ_STATUS cleared");

    // Length to last page, with saturation
    conversion(OP_INV_RANGE, 64'h1234_5000, 0, "zero length");
    conversion(OP_INV_RANGE, 64'h1234_5000, 1, "one byte");
    conversion(OP_INV_RANGE, 64'h1234_5000, 4096, "one page");
    conversion(OP_INV_RANGE, 64'h1234_5000, 4097, "one page and a byte");
    conversion(OP_INV_RANGE, 64'h3_ffff_ffff_f000, 64'h1000, "last page of the space");
    conversion(OP_INV_RANGE, 64'h3_ffff_ffff_f000, 64'h1001, "one byte past the top");
    conversion(OP_INV_GPA, 64'h2_0000_0000_0000, 64'h7_ffff_ffff_ffff, "largest length");
    conversion(OP_INV_RANGE, 64'h3_0000_0000_0000, 64'h1_0000_0000_0000, "up to the top exactly");
    conversion(OP_INV_GPA, 64'h3_0000_0000_1000, 64'h1_0000_0000_0000, "past the top by a page");
    conversion(OP_INV_RANGE, 64'h0, 64'h4_0000_0000_0000, "whole space");
    for (int i = 0; i < 40; i++) begin
      longint unsigned base;
      longint unsigned length;
      base = {$urandom(), $urandom()} & 64'h3_ffff_ffff_f000;
      unique case ($urandom_range(
          0, 2
      ))
        0: length = longint'($urandom_range(0, 1 << 20));
        1: length = {$urandom(), $urandom()} & 64'h7_ffff_ffff_ffff;
        default: length = ADDRESS_TOP - base + longint'($urandom_range(0, 2)) - 1;
      endcase
      conversion($urandom_range(0, 1) ? OP_INV_GPA : OP_INV_RANGE, base, length, "random length");
    end
    repeat (4) @(negedge clk);
    read_word(header("CPT_REG_SUBMIT_SEQ"), value);
    read_expect(header("CPT_REG_COMPLETE_SEQ"), value, "COMPLETE_SEQ after the conversions");

    // Failures: COMPLETE_SEQ stops below each until FAIL_ACK
    begin
      logic [15:0] first;
      first = 16'(value + 1);
      write_ok(header("CPT_REG_IRQ_ENABLE"), header("CPT_IRQ_FAILED"));
      for (int i = 0; i < 4; i++)
      push_expect(OP_INV_ALL, 1'b0, expect_cmd(OP_INV_ALL, 0, 16'h11, 0, 14'd2, 0, 0, 0),
                  "INV_ALL");
      retire(first, 1'b0);
      retire(first + 1, 1'b1);
      retire(first + 2, 1'b0);
      retire(first + 3, 1'b1);
      repeat (6) @(negedge clk);
      read_expect(header("CPT_REG_COMPLETE_SEQ"), 32'(first), "COMPLETE_SEQ stops below a failure");
      read_word(header("CPT_REG_STATUS"), status);
      check((status & header("CPT_STATUS_FAIL_PENDING")) != 0, "failure pending");
      check((status >> header("CPT_STATUS_FAILED_SEQ_SHIFT")) == 32'(first + 1), "FAILED_SEQ");
      check(irq, "failure interrupt");

      // The window refuses a push while eight commands are past COMPLETE_SEQ
      for (int i = 0; i < 5; i++)
      push_expect(OP_INV_ALL, 1'b0, expect_cmd(OP_INV_ALL, 0, 16'h11, 0, 14'd2, 0, 0, 0), "window");
      write_refused(header("CPT_REG_CMD_OP"), header("CPT_OP_INV_ALL"));
      read_word(header("CPT_REG_STATUS"), status);
      check((status & header("CPT_STATUS_QUEUE_FULL")) != 0, "STATUS full at the window");

      write_ok(header("CPT_REG_IRQ_STATUS"), header("CPT_IRQ_FAILED"));
      write_ok(header("CPT_REG_FAIL_ACK"), header("CPT_FAIL_ACK"));
      repeat (4) @(negedge clk);
      read_expect(header("CPT_REG_COMPLETE_SEQ"), 32'(first + 2),
                  "COMPLETE_SEQ stops at the next failure");
      read_word(header("CPT_REG_STATUS"), status);
      check((status >> header("CPT_STATUS_FAILED_SEQ_SHIFT")) == 32'(first + 3),
            "second FAILED_SEQ");
      check(irq, "second failure interrupt");
      write_ok(header("CPT_REG_FAIL_ACK"), header("CPT_FAIL_ACK"));
      repeat (4) @(negedge clk);
      read_expect(header("CPT_REG_COMPLETE_SEQ"), 32'(first + 3),
                  "COMPLETE_SEQ after the second ack");
      read_word(header("CPT_REG_STATUS"), status);
      check((status & header("CPT_STATUS_FAIL_PENDING")) == 0, "failure cleared");
      write_ok(header("CPT_REG_FAIL_ACK"), header("CPT_FAIL_ACK"));
      read_expect(header("CPT_REG_COMPLETE_SEQ"), 32'(first + 3), "FAIL_ACK with nothing pending");
      for (int i = 0; i < 5; i++) retire(first + 4 + 16'(i), 1'b0);
      repeat (8) @(negedge clk);
      read_expect(header("CPT_REG_COMPLETE_SEQ"), 32'(first + 8), "COMPLETE_SEQ catches up");
    end

    // Error bits
    write_ok(header("CPT_REG_IRQ_STATUS"), header("CPT_IRQ_MASK"));
    write_ok(header("CPT_REG_IRQ_ENABLE"), header("CPT_IRQ_ERROR"));
    check(!irq, "irq prior errors");
    @(negedge clk);
    rwalk_regs_error = 3'b101;
    ring_regs_error  = 2'b10;
    @(negedge clk);
    rwalk_regs_error = '0;
    ring_regs_error  = '0;
    read_expect(header("CPT_REG_ERROR"), header("CPT_ERROR_RANGE_MALFORMED") | header(
                "CPT_ERROR_RANGE_TOO_DEEP") | header("CPT_ERROR_RING_OPCODE"), "ERROR bits");
    check(irq, "error interrupt");
    write_ok(header("CPT_REG_ERROR"), header("CPT_ERROR_RANGE_MALFORMED"));
    read_expect(header("CPT_REG_ERROR"), header("CPT_ERROR_RANGE_TOO_DEEP") | header(
                "CPT_ERROR_RING_OPCODE"), "ERROR after a partial clear");
    @(negedge clk);
    rwalk_regs_error = 3'b010;
    ring_regs_error  = 2'b01;
    @(negedge clk);
    rwalk_regs_error = '0;
    ring_regs_error  = '0;
    write_ok(header("CPT_REG_ERROR"), header("CPT_ERROR_MASK"));
    read_expect(header("CPT_REG_ERROR"), '0, "ERROR cleared");
    write_ok(header("CPT_REG_IRQ_STATUS"), header("CPT_IRQ_ERROR"));
    check(!irq, "irq after clearing");

    // Reset clears everything again
    reset_block();
    foreach (reset_names[i]) begin
      read_expect(header({"CPT_REG_", reset_names[i]}), header({"CPT_", reset_names[i], "_RESET"}),
                  {reset_names[i], " value after a second reset"});
    end

    $display("tb_regs: %0d checks", check_count);
    $display("TEST PASSED");
    $finish;
  end

endmodule
