// Write data buffer: one 144-bit beat per slot position, one read and one write a cycle

module cpt_persist_buffer
  import cpt_persist_pkg::*;
(
    input  logic                     clk,
    input  logic                     write_enable,
    input  logic [BUFFER_ADDR_W-1:0] write_addr,
    input  logic [ BEAT_STORE_W-1:0] write_data,
    input  logic                     read_enable,
    input  logic [BUFFER_ADDR_W-1:0] read_addr,
    output logic [ BEAT_STORE_W-1:0] read_data
);

`ifdef CPT_ASAP7

  localparam int unsigned STORE_W = REGFILE_COUNT * REGFILE_WIDTH;

  logic [STORE_W-1:0] macro_write_data;
  logic [STORE_W-1:0] macro_read_data;

  assign macro_write_data = STORE_W'(write_data);
  assign read_data = macro_read_data[BEAT_STORE_W-1:0];

  // Read data leaves the macro on the read clock edge, so it is good in the
  // cycle after read_enable and nowhere later. The top 48 bits are never read.
  if (BUFFER_DEPTH == 64 && REGFILE_WIDTH == 64) begin : g_fakeregfile
    for (genvar m = 0; m < REGFILE_COUNT; m++) begin : g_macro
      fakeregfile_64x64 u_macro (
          .rclk     (clk),
          .wclk     (clk),
          .ren_in   (read_enable),
          .wen_in   (write_enable),
          .raddr_in (read_addr),
          .waddr_in (write_addr),
          .wdata_in (macro_write_data[m*REGFILE_WIDTH+:REGFILE_WIDTH]),
          .wmask_in ({REGFILE_WIDTH{1'b1}}),
          .rdata_out(macro_read_data[m*REGFILE_WIDTH+:REGFILE_WIDTH])
      );
    end
  end else begin : g_bad_shape
    $error("cpt_persist_buffer: no ASAP7 macro for DEPTH %0d", BUFFER_DEPTH);
  end

`else

  localparam int unsigned NOISE_WORDS = (BEAT_STORE_W + 31) / 32;

  logic [BEAT_STORE_W-1:0] mem_q[BUFFER_DEPTH];

  always_ff @(posedge clk) begin
    if (write_enable) begin
      mem_q[write_addr] <= write_data;
    end
  end

  // A cycle without a read leaves no good data on the output, and a word never
  // written reads as X. A two-state simulator cannot hold X, so we mix it with
  // a fresh random value, which catches logic that uses stale read data.
  function automatic logic [BEAT_STORE_W-1:0] noise();
    logic [BEAT_STORE_W-1:0] words;
    words = '0;
    for (int i = 0; i < NOISE_WORDS; i++) begin
      words = {words[BEAT_STORE_W-33:0], $urandom};
    end
    return {BEAT_STORE_W{1'bx}} ^ words;
  endfunction

  always_ff @(posedge clk) begin
    if (read_enable) begin
      read_data <= mem_q[read_addr];
    end else begin
      read_data <= noise();
    end
  end

`endif

endmodule
