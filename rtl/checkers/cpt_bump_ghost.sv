// Ghost flags of walk attempts and the queued fill that a bump has passed

module cpt_bump_ghost
  import cpt_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                      sd_walker_bump,
    input logic [NUM_WALKS-1:0][2:0] walk_state,
    input logic                      event_valid,
    input logic                      event_start,
    input logic [   WALK_W-1:0]      event_walk,
    input logic                      fill_write,

    output logic [NUM_WALKS-1:0] attempt_old,
    output logic                 fill_old
);

  localparam logic [2:0] STATE_IDLE = 3'd0;

  // A new walk, and every restart, begins a fresh attempt. The flags follow
  // the walks themselves rather than the epochs, so they also catch a wrong
  // epoch copy.
  logic [NUM_WALKS-1:0] attempt_old_q;
  logic                 fill_old_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      attempt_old_q <= '0;
      fill_old_q    <= 1'b0;
    end else begin
      for (int w = 0; w < NUM_WALKS; w++) begin
        if (walk_state[w] == STATE_IDLE ||
            (event_valid && event_start && event_walk == WALK_W'(w))) begin
          attempt_old_q[w] <= 1'b0;
        end else if (sd_walker_bump) begin
          attempt_old_q[w] <= 1'b1;
        end
      end
      if (fill_write) begin
        fill_old_q <= attempt_old_q[event_walk] || sd_walker_bump;
      end else if (sd_walker_bump) begin
        fill_old_q <= 1'b1;
      end
    end
  end

  assign attempt_old = attempt_old_q;
  assign fill_old    = fill_old_q;

endmodule
