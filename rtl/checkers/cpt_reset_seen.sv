// Start of the checks after the first reset

module cpt_reset_seen (
    input  logic clk,
    input  logic rst_n,
    output logic reset_seen
);

  // Checks start once rst_n has been low at two edges in a row. The core
  // reset synchronizer has no reset of its own, so from a random start the
  // unit's reset can pulse and release before the input reaches it.
  bit reset_seen_last = 1'b0;
  bit reset_seen_q = 1'b0;

  always @(posedge clk) begin
    reset_seen_last <= rst_n === 1'b0;
    if (rst_n === 1'b0 && reset_seen_last) reset_seen_q <= 1'b1;
  end

  assign reset_seen = reset_seen_q;

endmodule
