// Assertions for cpt_page_tlb_valid

module cpt_page_tlb_valid_checker (
    input logic clk,
    input logic rst_n,
    input logic clear_all,
    input logic write_s2,
    input logic write_q,
    input logic any_stored
);

  // Checks start after the first reset
  logic reset_seen;

  cpt_reset_seen u_reset_seen (
      .clk       (clk),
      .rst_n     (rst_n),
      .reset_seen(reset_seen)
  );

  // CLEAR wins over a change in the same cycle and leaves nothing behind
  a_clear_empties :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) clear_all |=> !any_stored && !write_q);

  a_write_follows_change :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) write_q |-> $past(
      write_s2 && !clear_all
  ));

  c_change_meets_clear :
  cover property (@(posedge clk) disable iff (!reset_seen || !rst_n) clear_all && write_s2);

endmodule

bind cpt_page_tlb_valid cpt_page_tlb_valid_checker u_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .clear_all (clear_all),
    .write_s2  (write_s2),
    .write_q   (write_q),
    .any_stored(stored.or() != '0)
);
