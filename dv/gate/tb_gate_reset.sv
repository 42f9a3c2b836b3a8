// Reset from an unknown state: every control output must be known

module tb_gate_reset;

  import cpt_pkg::*;

  localparam int RESET_CYCLES = 16;
  localparam int CHECK_CYCLES = 200;
  localparam int CONTROL_W = 14;

  logic clk = 1'b0;
  logic rst_n;
  logic axi_rst_n;

  always #5 clk = ~clk;

  // Inputs
  logic                  itlb_req_valid;
  l1_req_t               itlb_req;
  logic                  itlb_resp_ready;
  logic                  dtlb_req_valid;
  l1_req_t               dtlb_req;
  logic                  dtlb_resp_ready;
  context_t              ctx;
  logic [    NODE_W-1:0] node_id;
  logic                  fence_valid;
  fence_req_t            fence_req;
  logic                  itlb_inv_ack;
  logic                  dtlb_inv_ack;
  logic                  axi_arready;
  logic                  axi_rvalid;
  logic [  AXI_ID_W-1:0] axi_rid;
  logic [AXI_DATA_W-1:0] axi_rdata;
  logic [           1:0] axi_rresp;
  logic                  axi_rlast;
  logic                  psel;
  logic                  penable;
  logic                  pwrite;
  logic [APB_ADDR_W-1:0] paddr;
  logic [APB_DATA_W-1:0] pwdata;
  logic [           3:0] pstrb;
  logic [           2:0] pprot;
  logic                  ring_in_valid;
  logic [    FLIT_W-1:0] ring_in_flit;
  logic                  ring_in_start;
  logic                  ring_out_ready;

  // Outputs
  logic                  itlb_req_ready;
  logic                  itlb_resp_valid;
  l1_resp_t              itlb_resp;
  logic                  dtlb_req_ready;
  logic                  dtlb_resp_valid;
  l1_resp_t              dtlb_resp;
  logic                  fence_ready;
  logic                  fence_done;
  logic                  l1_inv_valid;
  cmd_t                  l1_inv;
  logic                  axi_arvalid;
  logic [  AXI_ID_W-1:0] axi_arid;
  logic [AXI_ADDR_W-1:0] axi_araddr;
  logic [ AXI_LEN_W-1:0] axi_arlen;
  logic [           2:0] axi_arsize;
  logic [           1:0] axi_arburst;
  logic [           2:0] axi_arprot;
  logic [           3:0] axi_arcache;
  logic                  axi_rready;
  logic [APB_DATA_W-1:0] prdata;
  logic                  pready;
  logic                  pslverr;
  logic                  ring_in_ready;
  logic                  ring_out_valid;
  logic [    FLIT_W-1:0] ring_out_flit;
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
      .node_id        (node_id),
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

  // Control outputs
  // Payloads (responses, l1_inv, AXI address fields, prdata, ring flit and
  // start) are qualified by their valid and may stay unknown.
  logic [CONTROL_W-1:0] control;
  assign control = {
    itlb_req_ready,
    itlb_resp_valid,
    dtlb_req_ready,
    dtlb_resp_valid,
    fence_ready,
    fence_done,
    l1_inv_valid,
    axi_arvalid,
    axi_rready,
    pready,
    pslverr,
    ring_in_ready,
    ring_out_valid,
    irq
  };

  string control_names[CONTROL_W] = '{
      "itlb_req_ready",
      "itlb_resp_valid",
      "dtlb_req_ready",
      "dtlb_resp_valid",
      "fence_ready",
      "fence_done",
      "l1_inv_valid",
      "axi_arvalid",
      "axi_rready",
      "pready",
      "pslverr",
      "ring_in_ready",
      "ring_out_valid",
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
    itlb_req_valid = 1'b0;
    itlb_req = random_bits[$bits(l1_req_t)-1:0];
    itlb_resp_ready = 1'b1;
    dtlb_req_valid = 1'b0;
    dtlb_req = ~random_bits[$bits(l1_req_t)-1:0];
    dtlb_resp_ready = 1'b1;
    ctx = '0;
    node_id = NODE_W'($urandom);
    fence_valid = 1'b0;
    fence_req = random_bits[$bits(fence_req_t)-1:0];
    itlb_inv_ack = 1'b0;
    dtlb_inv_ack = 1'b0;
    axi_arready = 1'b1;
    axi_rvalid = 1'b0;
    axi_rid = '0;
    axi_rdata = random_bits[AXI_DATA_W-1:0];
    axi_rresp = '0;
    axi_rlast = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
    ring_in_valid = 1'b0;
    ring_in_flit = ~random_bits[FLIT_W-1:0];
    ring_in_start = 1'b0;
    ring_out_ready = 1'b1;

    // Both resets from the first edge, released together away from the edge
    rst_n = 1'b0;
    axi_rst_n = 1'b0;
    for (int cycle = 0; cycle < RESET_CYCLES; cycle++) begin
      @(negedge clk);
      if (cycle >= 2) check_control("reset", cycle);
    end
    rst_n = 1'b1;
    axi_rst_n = 1'b1;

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
