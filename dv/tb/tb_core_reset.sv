// Reset of the block as its two-flop synchronizer passes it on, for the testbench's agents

module tb_core_reset #(
  parameter int SETUP_WINDOW = 0
) (
  input  logic clk,
  input  logic rst_n,
  output logic run,
  output logic steady
);

  // A fall seen at the rising edge that ends cycle a puts the block in reset from cycle a+2.
  // A fall within SETUP_WINDOW time units of that edge may be seen one edge later, so the
  // agents keep taking transfers for that cycle (run), while the handshake rules that need
  // a running block are only checked while the earlier reading also says so (steady).
  logic   early_first = 1'b0;
  logic   early_second = 1'b0;
  logic   late_first = 1'b0;
  logic   late_second = 1'b0;
  longint fall_time = 0;

  always @(negedge rst_n) fall_time = longint'($time);

  always @(posedge clk) begin
    bit in_window;
    in_window = rst_n === 1'b0 && late_first && longint'($time) - fall_time <= SETUP_WINDOW;
    early_first <= rst_n === 1'b1;
    early_second <= early_first;
    late_first <= rst_n === 1'b1 || in_window;
    late_second <= late_first;
  end

  assign run = late_second;
  assign steady = early_second && late_second;

endmodule
