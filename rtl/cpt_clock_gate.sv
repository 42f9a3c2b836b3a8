// Clock gate wrapper

module cpt_clock_gate (
    input  logic clk,
    input  logic enable,
    output logic gated_clk
);

`ifdef CPT_ASAP7

  ICGx1_ASAP7_75t_R u_icg (
      .CLK (clk),
      .ENA (enable),
      .SE  (1'b0),
      .GCLK(gated_clk)
  );

`else

  logic enable_latched;

  // Latch while clk is low so that enable cannot glitch the gated clock
  always_latch begin
    if (!clk) begin
      enable_latched = enable;
    end
  end

  assign gated_clk = clk & enable_latched;

`endif

endmodule
