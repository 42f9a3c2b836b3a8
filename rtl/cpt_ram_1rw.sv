// Single-port RAM wrapper

module cpt_ram_1rw #(
    parameter  int unsigned DEPTH  = 256,
    parameter  int unsigned WIDTH  = 128,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              ce,
    input  logic              we,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
    output logic [ WIDTH-1:0] rdata
);

`ifdef CPT_ASAP7

  // The macro drives rd_out on every enabled cycle, writes included, so read
  // data is only good in the cycle after its read. The page TLB consumes it
  // there and nowhere later.
  if (DEPTH == 256 && WIDTH == 128) begin : g_fakeram
    fakeram_256x128 u_macro (
        .clk    (clk),
        .ce_in  (ce),
        .we_in  (we),
        .addr_in(addr),
        .wd_in  (wdata),
        .rd_out (rdata)
    );
  end else begin : g_bad_shape
    $error("cpt_ram_1rw: no ASAP7 macro for DEPTH %0d WIDTH %0d", DEPTH, WIDTH);
  end

`else

  localparam int unsigned NOISE_WORDS = (WIDTH + 31) / 32;

  logic [WIDTH-1:0] mem_q[DEPTH];

  always_ff @(posedge clk) begin
    if (ce && we) begin
      mem_q[addr] <= wdata;
    end
  end

  // Like the macro, an enabled cycle that is not a read leaves no good read
  // data behind. We drive X, which a two-state simulator cannot hold, so the
  // X is mixed with a fresh random value there.
  function automatic logic [WIDTH-1:0] noise();
    logic [NOISE_WORDS*32-1:0] words;
    for (int i = 0; i < NOISE_WORDS; i++) begin
      words[i*32+:32] = $urandom;
    end
    return {WIDTH{1'bx}} ^ words[WIDTH-1:0];
  endfunction

  always_ff @(posedge clk) begin
    if (ce && !we) begin
      rdata <= mem_q[addr];
    end else if (ce) begin
      rdata <= noise();
    end
  end

`endif

endmodule
