// Persist-ordering controller reset from an unknown state: every control output must be known

module tb_gate_persist_reset;

  import cpt_persist_pkg::*;

  localparam int RESET_CYCLES = 16;
  localparam int CHECK_CYCLES = 200;
  localparam int CONTROL_W = 11;

  logic clk = 1'b0;
  logic rst_n;

  always #5 clk = ~clk;

  // Inputs
  logic                   l2_awvalid;
  paxi_aw_t               l2_aw;
  logic                   l2_wvalid;
  paxi_w_t                l2_w;
  logic                   l2_bready;
  logic                   mem_awready;
  logic                   mem_wready;
  logic                   mem_bvalid;
  paxi_b_t                mem_b;
  logic                   barrier_valid;
  barrier_req_t           barrier;
  logic                   barrier_resp_ready;
  logic                   psel;
  logic                   penable;
  logic                   pwrite;
  logic [PAPB_ADDR_W-1:0] paddr;
  logic [PAPB_DATA_W-1:0] pwdata;
  logic [            3:0] pstrb;
  logic [            2:0] pprot;

  // Outputs
  logic                   l2_awready;
  logic                   l2_wready;
  logic                   l2_bvalid;
  paxi_b_t                l2_b;
  logic                   mem_awvalid;
  paxi_aw_t               mem_aw;
  logic                   mem_wvalid;
  paxi_w_t                mem_w;
  logic                   mem_bready;
  logic                   barrier_ready;
  logic                   barrier_resp_valid;
  barrier_resp_t          barrier_resp;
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

  // Control outputs
  // Payloads (l2_b, mem_aw, mem_w, barrier_resp, prdata) are qualified by
  // their valid or by pready and may stay unknown.
  logic [CONTROL_W-1:0] control;
  assign control = {
    l2_awready,
    l2_wready,
    l2_bvalid,
    mem_awvalid,
    mem_wvalid,
    mem_bready,
    barrier_ready,
    barrier_resp_valid,
    pready,
    pslverr,
    irq
  };

  string control_names[CONTROL_W] = '{
      "l2_awready",
      "l2_wready",
      "l2_bvalid",
      "mem_awvalid",
      "mem_wvalid",
      "mem_bready",
      "barrier_ready",
      "barrier_resp_valid",
      "pready",
      "pslverr",
      "irq"
  };

  int unsigned errors;
  logic [255:0] random_bits;

  task automatic check_control(string phase, int cycle);
    for (int bit_index = 0; bit_index < CONTROL_W; bit_index++) begin
      if ($isunknown(control[CONTROL_W-1-bit_index])) begin
        errors++;
        if (errors <= 20) begin
          $error("%s cycle %0d: %s is unknown", phase, cycle, control_names[bit_index]);
        end
      end
    end
  endtask

  initial begin
    int unsigned seed;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    errors = 0;
    void'($urandom(seed));
    for (int word = 0; word < 8; word++) random_bits[word*32+:32] = $urandom;

    // Idle neighbours with known payloads
    l2_awvalid = 1'b0;
    l2_aw = random_bits[$bits(paxi_aw_t)-1:0];
    l2_wvalid = 1'b0;
    l2_w = random_bits[255-:$bits(paxi_w_t)];
    l2_bready = 1'b1;
    mem_awready = 1'b1;
    mem_wready = 1'b1;
    mem_bvalid = 1'b0;
    mem_b = ~random_bits[$bits(paxi_b_t)-1:0];
    barrier_valid = 1'b0;
    barrier = random_bits[$bits(barrier_req_t)-1:0];
    barrier_resp_ready = 1'b1;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;

    // Reset from the first edge, released away from the edge
    rst_n = 1'b0;
    for (int cycle = 0; cycle < RESET_CYCLES; cycle++) begin
      @(negedge clk);
      if (cycle >= 2) check_control("reset", cycle);
    end
    rst_n = 1'b1;

    for (int cycle = 0; cycle < CHECK_CYCLES; cycle++) begin
      @(negedge clk);
      check_control("after reset", cycle);
    end

    if (errors == 0) begin
      $display("TEST PASSED: %0d control outputs known from reset cycle 2 to %0d cycles after it",
               CONTROL_W, CHECK_CYCLES);
    end else begin
      $error("TEST FAILED: %0d unknown control output samples", errors);
    end
    $finish;
  end

endmodule
