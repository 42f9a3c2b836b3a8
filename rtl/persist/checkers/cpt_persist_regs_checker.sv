// Persist-ordering register block assertions

// The lint tool counts rst_n in disable iff as a synchronous use of an
// asynchronous reset, which is intended here.
/* verilator lint_off SYNCASYNCNET */

module cpt_persist_regs_checker
  import cpt_persist_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                   psel,
    input logic                   penable,
    input logic                   pwrite,
    input logic [PAPB_ADDR_W-1:0] paddr,
    input logic [PAPB_DATA_W-1:0] pwdata,
    input logic [            3:0] pstrb,
    input logic [PAPB_DATA_W-1:0] prdata,
    input logic                   pready,
    input logic                   pslverr,

    input logic regs_epoch_resume,
    input logic regs_epoch_drain,
    input logic epoch_regs_drain_done,
    input logic irq,

    input logic                                                 drain_busy_q,
    input logic [                                          4:0] irq_status_q,
    input logic [                                          4:0] irq_enable_q,
    input logic [                                          4:0] irq_set,
    input logic                                                 log_valid_q,
    input logic [                              PAPB_DATA_W-1:0] log_value,
    input logic [1+TIMEOUT_W+5+NUM_WINDOWS*$bits(window_t)-1:0] config_bits,

    input logic [COUNTER_W-1:0] persist_writes_q,
    input logic [COUNTER_W-1:0] barriers_q,
    input logic [COUNTER_W-1:0] discarded_q,
    input logic [COUNTER_W-1:0] errors_q,
    input logic                 ingress_regs_persist_write,
    input logic [          1:0] epoch_regs_barriers,
    input logic                 egress_regs_discarded,
    input logic                 egress_regs_bus_error,
    input logic                 egress_regs_unexpected_b,
    input logic                 unexpected_q,
    input logic                 epoch_regs_log_valid
);

  logic access;
  logic mapped;
  logic read_only;
  logic write_only;
  logic drain_written;
  logic expect_error;
  logic command_accepted;

  assign access = psel && penable && pready;

  // Independent decode of the register map
  always_comb begin
    mapped = 1'b1;
    read_only = 1'b0;
    write_only = 1'b0;
    case (paddr)
      12'h000, 12'h008, 12'h020, 12'h024, 12'h028, 12'h02C: read_only = 1'b1;
      12'h00C: write_only = 1'b1;
      12'h004, 12'h010, 12'h014, 12'h018, 12'h01C: ;
      default: mapped = (paddr[11:6] == 6'h01) && (paddr[1:0] == 2'b00);
    endcase
  end

  assign drain_written = (paddr == 12'h00C) && pstrb[0] && pwdata[1];
  assign expect_error = !mapped || (pwrite ? read_only || (drain_written && drain_busy_q) :
                                    write_only);
  assign command_accepted = access && pwrite && !pslverr && (paddr == 12'h00C) && pstrb[0];

  // APB master rules
  a_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !penable |=> psel && penable);

  a_access_stable :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !penable |=> $stable(
      paddr
  ) && $stable(
      pwrite
  ) && $stable(
      pwdata
  ) && $stable(
      pstrb
  ));

  a_enable_with_select :
  assert property (@(posedge clk) disable iff (!rst_n) penable |-> psel);

  // APB slave rules
  a_pready_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) && psel && penable |-> pready);

  a_error_only_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> access);

  a_error_cases :
  assert property (@(posedge clk) disable iff (!rst_n) access |-> pslverr == expect_error);

  a_read_data_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(access && !pwrite) || pslverr |-> prdata == '0);

  a_id_value :
  assert property (@(posedge clk) disable iff (!rst_n)
      access && !pwrite && (paddr == 12'h000) |-> prdata == 32'h504F_4301);

  a_no_change_on_error :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |=> $stable(
      config_bits
  ) && !regs_epoch_resume && !regs_epoch_drain);

  a_config_only_by_write :
  assert property (@(posedge clk) disable iff (!rst_n) !(access && pwrite) |=> $stable(
      config_bits
  ));

  // Commands
  a_drain_pulse_from_write :
  assert property (@(posedge clk) disable iff (!rst_n) regs_epoch_drain |-> $past(
      command_accepted && pwdata[1]
  ));

  a_resume_pulse_from_write :
  assert property (@(posedge clk) disable iff (!rst_n) regs_epoch_resume |-> $past(
      command_accepted && pwdata[0]
  ));

  a_one_drain_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) regs_epoch_drain |-> drain_busy_q);

  a_drain_done_when_busy :
  assert property (@(posedge clk) disable iff (!rst_n) epoch_regs_drain_done |-> drain_busy_q);

  a_drain_done_after_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) epoch_regs_drain_done |-> !regs_epoch_drain);

  // Interrupts and log
  a_irq_level :
  assert property (@(posedge clk) disable iff (!rst_n) irq == |(irq_status_q & irq_enable_q));

  a_irq_event_sets :
  assert property (@(posedge clk) disable iff (!rst_n) irq_set != '0 |=> (irq_status_q & $past(
      irq_set
  )) == $past(
      irq_set
  ));

  a_log_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      log_valid_q && !(access && pwrite && (paddr == 12'h01C)) |=> log_valid_q && $stable(
      log_value
  ));

  // An unexpected B is logged only into an empty log, and a failure in the
  // same cycle wins
  a_unexpected_logged :
  assert property (@(posedge clk) disable iff (!rst_n)
      unexpected_q && !epoch_regs_log_valid && !log_valid_q |=>
      log_valid_q && log_value[10:8] == 3'd4 && log_value[7:4] == 4'd0);

  a_failure_over_unexpected :
  assert property (@(posedge clk) disable iff (!rst_n)
      unexpected_q && epoch_regs_log_valid && !log_valid_q |=>
      log_valid_q && log_value[10:8] != 3'd4);

  a_unexpected_irq :
  assert property (@(posedge clk) disable iff (!rst_n) unexpected_q |=> irq_status_q[4]);

  c_unexpected_and_failure :
  cover property (@(posedge clk) disable iff (!rst_n) unexpected_q && epoch_regs_log_valid);

  // Counters, two cycles behind their events
  a_persist_writes_count :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> persist_writes_q == $past(
      persist_writes_q
  ) + $past(
      32'(ingress_regs_persist_write), 2
  ));

  a_barriers_count :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> barriers_q == $past(
      barriers_q
  ) + $past(
      32'(epoch_regs_barriers), 2
  ));

  a_discarded_count :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> discarded_q == $past(
      discarded_q
  ) + $past(
      32'(egress_regs_discarded), 2
  ));

  a_errors_count :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> errors_q == $past(
      errors_q
  ) + $past(
      32'(egress_regs_bus_error || egress_regs_unexpected_b), 2
  ));

endmodule

bind cpt_persist_regs cpt_persist_regs_checker u_regs_checker (
    .clk(clk),
    .rst_n(rst_n),
    .psel(psel),
    .penable(penable),
    .pwrite(pwrite),
    .paddr(paddr),
    .pwdata(pwdata),
    .pstrb(pstrb),
    .prdata(prdata),
    .pready(pready),
    .pslverr(pslverr),
    .regs_epoch_resume(regs_epoch_resume),
    .regs_epoch_drain(regs_epoch_drain),
    .epoch_regs_drain_done(epoch_regs_drain_done),
    .irq(irq),
    .drain_busy_q(drain_busy_q),
    .irq_status_q(irq_status_q),
    .irq_enable_q(irq_enable_q),
    .irq_set(irq_set),
    .log_valid_q(log_valid_q),
    .log_value(log_value),
    .config_bits({order_enable_q, timeout_q, irq_enable_q, regs_ingress_windows}),
    .persist_writes_q(persist_writes_q),
    .barriers_q(barriers_q),
    .discarded_q(discarded_q),
    .errors_q(errors_q),
    .ingress_regs_persist_write(ingress_regs_persist_write),
    .epoch_regs_barriers(epoch_regs_barriers),
    .egress_regs_discarded(egress_regs_discarded),
    .egress_regs_bus_error(egress_regs_bus_error),
    .egress_regs_unexpected_b(egress_regs_unexpected_b),
    .unexpected_q(unexpected_q),
    .epoch_regs_log_valid(epoch_regs_log_valid)
);
