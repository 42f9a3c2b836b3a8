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

endmodule
