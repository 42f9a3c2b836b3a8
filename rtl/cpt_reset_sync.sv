// Reset synchronizer

module cpt_reset_sync #(
    // 0: asynchronous assert, synchronous release
    // 1: assert and release both through the flops, on rising edges only
    parameter bit SYNC_ASSERT = 1'b0
) (
    input  logic clk,
    input  logic rst_in_n,
    output logic rst_out_n
);

  localparam int unsigned STAGES = 2;

`ifdef CPT_ASAP7

  // Library flops
  // Every ASAP7 flop stores the complement of its D pin, so we place the
  // cells here and keep their inverted outputs. An inferred register would
  // leave the flops that drive the clears without a register of the RTL that
  // stores the same value, which the equivalence check refuses.
  logic [STAGES-1:0] stage_n;
  logic [STAGES-1:0] stage_d;

  assign stage_d = {~stage_n[STAGES-2:0], SYNC_ASSERT ? rst_in_n : 1'b1};

  for (genvar i = 0; i < STAGES; i++) begin : g_stage
    if (SYNC_ASSERT) begin : g_sync_assert
      DFFHQNx1_ASAP7_75t_R u_flop (
          .CLK(clk),
          .D  (stage_d[i]),
          .QN (stage_n[i])
      );
    end else begin : g_async_assert
      DFFASRHQNx1_ASAP7_75t_R u_flop (
          .CLK   (clk),
          .D     (stage_d[i]),
          .RESETN(rst_in_n),
          .SETN  (1'b1),
          .QN    (stage_n[i])
      );
    end
  end

  assign rst_out_n = ~stage_n[STAGES-1];

`else

  logic [STAGES-1:0] sync_q;

  if (SYNC_ASSERT) begin : g_sync_assert
    // No reset on these flops. While rst_in_n is low they flush to zero
    // within two edges, and a reset pin would bring back the mid-cycle assert.
    always_ff @(posedge clk) begin
      sync_q <= {sync_q[STAGES-2:0], rst_in_n};
    end
  end else begin : g_async_assert
    always_ff @(posedge clk or negedge rst_in_n) begin
      if (!rst_in_n) begin
        sync_q <= '0;
      end else begin
        sync_q <= {sync_q[STAGES-2:0], 1'b1};
      end
    end
  end

  assign rst_out_n = sync_q[STAGES-1];

`endif

endmodule
