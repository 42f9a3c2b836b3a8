// Simulation model of the ASAP7 fakeregfile_64x64 macro

module fakeregfile_64x64 (
    input  logic        rclk,
    input  logic        wclk,
    input  logic        ren_in,
    input  logic        wen_in,
    input  logic [ 5:0] raddr_in,
    input  logic [ 5:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in,
    output logic [63:0] rdata_out
);

  localparam int DEPTH = 64;

  logic [63:0] mem_q[DEPTH];

  // An unknown write enable or write address corrupts every word it might
  // have written. An if on X would skip the write and hide the fault.
  always_ff @(posedge wclk) begin
    if ($isunknown(wen_in) || (wen_in && $isunknown(waddr_in))) begin
      for (int word = 0; word < DEPTH; word++) begin
        mem_q[word] <= 'x;
      end
    end else if (wen_in) begin
      mem_q[waddr_in] <= (mem_q[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // What the macro shows after a cycle without a read is not specified, and
  // neither is a read of the word written on the same edge, so we give X for
  // both, which catches any logic that relies on either.
  always_ff @(posedge rclk) begin
    if (ren_in !== 1'b1) begin
      rdata_out <= 'x;
    end else if (wen_in !== 1'b0 && (waddr_in === raddr_in || $isunknown(waddr_in))) begin
      rdata_out <= 'x;
    end else begin
      rdata_out <= mem_q[raddr_in];
    end
  end

endmodule
