// Register block assertions

// The lint tool counts rst_n in disable iff as a synchronous use of an
// asynchronous reset, which is intended here.
/* verilator lint_off SYNCASYNCNET */

module cpt_regs_checker
  import cpt_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                  psel,
    input logic                  penable,
    input logic                  pwrite,
    input logic [APB_ADDR_W-1:0] paddr,
    input logic [           2:0] pwdata,
    input logic [APB_DATA_W-1:0] prdata,
    input logic                  pready,
    input logic                  pslverr,

    input logic             regs_ring_push_valid,
    input logic             ring_regs_push_ready,
    input logic             ring_regs_retire_valid,
    input logic [SEQ_W-1:0] ring_regs_retire_seq,
    input logic             irq,

    input logic [      SEQ_W-1:0] submit_seq_q,
    input logic [      SEQ_W-1:0] complete_seq_q,
    input logic [      SEQ_W-1:0] failed_seq,
    input logic                   fail_pending_q,
    input logic                   fail_ack,
    input logic [RING_TIME_W-1:0] timeout_q,
    input logic [            2:0] irq_status_q,
    input logic [            2:0] irq_enable_q,
    input logic [            4:0] error_q,
    input logic [          120:0] staging
);

  // Checks start after the first reset
  logic reset_seen;

  cpt_reset_seen u_reset_seen (
      .clk       (clk),
      .rst_n     (rst_n),
      .reset_seen(reset_seen)
  );

  localparam int unsigned SEQ_WINDOW = 8;

  logic [SEQ_W-1:0] retired_seq_q;

  // Last sequence number retired by the ring node
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) retired_seq_q <= '0;
    else if (ring_regs_retire_valid) retired_seq_q <= ring_regs_retire_seq;
  end

  logic access;
  logic mapped;
  logic read_only;
  logic write_only;
  logic op_refused;
  logic expect_error;

  assign access = psel && penable && pready;

  // Independent decode of the register map
  always_comb begin
    mapped = 1'b1;
    read_only = 1'b0;
    write_only = 1'b0;
    case (paddr)
      12'h000, 12'h004, 12'h030, 12'h034, 12'h038: read_only = 1'b1;
      12'h028, 12'h03C: write_only = 1'b1;
      12'h010, 12'h014, 12'h018, 12'h01C, 12'h020, 12'h024, 12'h040, 12'h044, 12'h048, 12'h04C: ;
      default: mapped = 1'b0;
    endcase
  end

  assign op_refused = (paddr == 12'h028) && ((pwdata[2:0] == 3'd0) || (pwdata[2:0] > 3'd5) ||
                                             !ring_regs_push_ready ||
                                             ((submit_seq_q - complete_seq_q) >= 16'(SEQ_WINDOW)));
  assign expect_error = !mapped || (pwrite && (read_only || op_refused));

  // APB
  a_pready_in_access :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) rst_n && $past(
      rst_n
  ) && psel && penable |-> pready);

  a_error_only_in_access :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) pslverr |-> access);

  a_error_cases :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) access |-> pslverr == expect_error);

  a_read_data_idle :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n)
      !(access && !pwrite) || write_only |-> prdata == '0);

  a_no_change_on_error :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) pslverr |=> $stable(
      staging
  ) && $stable(
      timeout_q
  ) && $stable(
      irq_enable_q
  ) && $stable(
      submit_seq_q
  ) && (($past(
      irq_status_q
  ) & ~irq_status_q) == '0) && (($past(
      error_q
  ) & ~error_q) == '0) && ($past(
      fail_pending_q
  ) -> fail_pending_q));

  a_no_push_on_error :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) pslverr |-> !regs_ring_push_valid);

  a_push_only_when_ready :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n)
      regs_ring_push_valid |-> ring_regs_push_ready && access && pwrite);

  // Sequence numbers
  a_retire_in_order :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n)
      ring_regs_retire_valid |-> ring_regs_retire_seq == retired_seq_q + 1'b1);

  a_retire_pushed :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n)
      ring_regs_retire_valid |-> (ring_regs_retire_seq - complete_seq_q) <=
          (submit_seq_q - complete_seq_q));

  a_window :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n)
      (submit_seq_q - complete_seq_q) <= 16'(SEQ_WINDOW));

  a_complete_below_retired :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n)
      (retired_seq_q - complete_seq_q) <= (submit_seq_q - complete_seq_q));

  a_failed_seq_shown :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n)
      failed_seq == (fail_pending_q ? complete_seq_q + 1'b1 : '0));

  a_held_until_ack :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n)
      fail_pending_q && !fail_ack |=> fail_pending_q && $stable(
      complete_seq_q
  ));

  a_ack_steps_over :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n)
      fail_ack |=> !fail_pending_q && complete_seq_q == $past(
      complete_seq_q
  ) + 1'b1);

  a_irq_level :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) irq == |(irq_status_q & irq_enable_q));

endmodule

bind cpt_regs cpt_regs_checker u_regs_checker (
    .clk(clk),
    .rst_n(rst_n),
    .psel(psel),
    .penable(penable),
    .pwrite(pwrite),
    .paddr(paddr),
    .pwdata(pwdata[2:0]),
    .prdata(prdata),
    .pready(pready),
    .pslverr(pslverr),
    .regs_ring_push_valid(regs_ring_push_valid),
    .ring_regs_push_ready(ring_regs_push_ready),
    .ring_regs_retire_valid(ring_regs_retire_valid),
    .ring_regs_retire_seq(ring_regs_retire_seq),
    .irq(irq),
    .submit_seq_q(submit_seq_q),
    .complete_seq_q(complete_seq_q),
    .failed_seq(status_value[31:16]),
    .fail_pending_q(fail_pending_q),
    .fail_ack(fail_ack),
    .timeout_q(timeout_q),
    .irq_status_q(irq_status_q),
    .irq_enable_q(irq_enable_q),
    .error_q(error_q),
    .staging({base_lo_q, base_hi_q, len_lo_q, len_hi_q, asid_all_q, asid_q, vmid_all_q, vmid_q})
);
