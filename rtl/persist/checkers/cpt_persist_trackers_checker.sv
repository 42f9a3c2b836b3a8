// Assertions for cpt_persist_trackers

module cpt_persist_trackers_checker
  import cpt_persist_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input logic                        egress_trackers_alloc_valid,
    input logic     [   PAXI_ID_W-1:0] egress_trackers_alloc_id,
    input logic                        egress_trackers_alloc_persistent,
    input logic                        egress_trackers_alloc_local,
    input logic                        egress_trackers_aw_pending,
    input logic                        trackers_egress_space,
    input logic                        mem_bvalid,
    input logic                        mem_bready,
    // The response is checked through b_failed
    /* verilator lint_off UNUSEDSIGNAL */
    input paxi_b_t                     mem_b,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                        egress_epoch_b_valid,
    input logic                        egress_epoch_b_persistent,
    input logic                        egress_epoch_expiry_valid,
    input logic     [   PAXI_ID_W-1:0] egress_epoch_expiry_id,
    input logic     [   TIMEOUT_W-1:0] regs_egress_timeout,
    input logic                        egress_regs_timeout,
    input logic                        egress_regs_unexpected_b,
    // Internal
    input tracker_t                    tracker_q                       [NUM_TRACKERS],
    input logic     [NUM_TRACKERS-1:0] valid_q,
    input logic     [NUM_TRACKERS-1:0] done_q,
    input logic     [NUM_TRACKERS-1:0] first_q,
    input logic                        b_found,
    input logic                        b_remove,
    input logic     [   TRACKER_W-1:0] b_index,
    input logic                        b_failed,
    input logic                        up_load,
    input logic     [   TRACKER_W-1:0] up_index,
    input logic                        watch_expire,
    input logic     [   TRACKER_W-1:0] watch_index
);

  // Our own copy of the queue, in issue order, each entry with its issue number
  typedef struct packed {
    int unsigned          seq;
    logic [PAXI_ID_W-1:0] id;
    logic                 forward;
    logic                 b_seen;
    logic                 expired;
    logic                 persistent;
  } copy_t;

  logic up_q;
  logic b_fire;
  int unsigned issue_count_q;
  copy_t copy_q[NUM_TRACKERS];
  copy_t copy_d[NUM_TRACKERS];
  int unsigned count_q;
  int unsigned count_d;

  // Expected outcomes, from the copy
  logic exp_b_found;
  int unsigned exp_b;
  logic up_oldest;
  logic exp_timed_found;
  int unsigned exp_timed;
  logic first_ok;
  logic copy_ok;
  logic timed_persistent;
  logic [PAXI_ID_W-1:0] timed_id;
  logic timed_b_fails;

  // Watchdog count as the rule gives it
  logic timed_valid_q;
  int unsigned timed_seq_q;
  logic [TIMEOUT_W-1:0] rule_age_q;
  logic [TIMEOUT_W-1:0] rule_age;

  assign b_fire = mem_bvalid && mem_bready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      up_q <= 1'b0;
    end else begin
      up_q <= 1'b1;
    end
  end

  always_comb begin
    exp_b_found = 1'b0;
    exp_b = 0;
    exp_timed_found = 1'b0;
    exp_timed = 0;
    for (int p = NUM_TRACKERS - 1; p >= 0; p--) begin
      if (p < int'(count_q) && copy_q[p].forward && !copy_q[p].b_seen) begin
        if (copy_q[p].id == mem_b.id
            && !(egress_trackers_aw_pending && p == int'(count_q) - 1)) begin
          exp_b_found = 1'b1;
          exp_b = p;
        end
        if (!copy_q[p].expired) begin
          exp_timed_found = 1'b1;
          exp_timed = p;
        end
      end
    end

    up_oldest = 1'b1;
    for (int p = 0; p < NUM_TRACKERS; p++) begin
      if (p < int'(up_index) && copy_q[p].id == copy_q[up_index].id) begin
        up_oldest = 1'b0;
      end
    end

    // First of its ID only with no older tracker of the ID, done and valid
    // as the copy
    first_ok = 1'b1;
    copy_ok  = 1'b1;
    for (int p = 0; p < NUM_TRACKERS; p++) begin
      if (valid_q[p] != (p < int'(count_q))) copy_ok = 1'b0;
      if (p < int'(count_q)) begin
        if (done_q[p] != copy_q[p].b_seen) copy_ok = 1'b0;
        if (tracker_q[p].id != copy_q[p].id) copy_ok = 1'b0;
        if (tracker_q[p].expired != copy_q[p].expired) copy_ok = 1'b0;
        for (int q = 0; q < p; q++) begin
          if (first_q[p] && copy_q[q].id == copy_q[p].id) first_ok = 1'b0;
        end
      end
    end
  end

  assign timed_persistent = copy_q[exp_timed].persistent;
  assign timed_id = copy_q[exp_timed].id;
  assign timed_b_fails = b_remove && int'(b_index) == exp_timed && b_failed;

  // Copy update: B and expiry in place, then the leave, then the new tracker
  always_comb begin
    copy_d  = copy_q;
    count_d = count_q;
    if (b_remove) begin
      copy_d[b_index].b_seen = 1'b1;
    end
    if (watch_expire) begin
      copy_d[exp_timed].expired = 1'b1;
    end
    if (up_load) begin
      for (int p = 0; p < NUM_TRACKERS - 1; p++) begin
        if (p >= int'(up_index)) begin
          copy_d[p] = copy_d[p+1];
        end
      end
      count_d = count_d - 1;
    end
    if (egress_trackers_alloc_valid) begin
      copy_d[count_d] = '{
          seq: issue_count_q,
          id: egress_trackers_alloc_id,
          forward: !egress_trackers_alloc_local,
          b_seen: egress_trackers_alloc_local,
          expired: 1'b0,
          persistent: egress_trackers_alloc_persistent
      };
      count_d = count_d + 1;
    end
  end

  // A write is timed from the first cycle in which it is the oldest one
  // outstanding and not expired
  assign rule_age = (exp_timed_found && timed_valid_q && timed_seq_q == copy_q[exp_timed].seq)
      ? rule_age_q + 1'b1 : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_count_q <= 0;
      count_q <= 0;
      for (int p = 0; p < NUM_TRACKERS; p++) begin
        copy_q[p] <= '0;
      end
      timed_valid_q <= 1'b0;
      timed_seq_q <= 0;
      rule_age_q <= '0;
    end else begin
      if (egress_trackers_alloc_valid) begin
        issue_count_q <= issue_count_q + 1;
      end
      copy_q <= copy_d;
      count_q <= count_d;
      timed_valid_q <= exp_timed_found;
      timed_seq_q <= copy_q[exp_timed].seq;
      rule_age_q <= rule_age;
    end
  end

  // Allocation and tracker count
  a_alloc_space :
  assert property (@(posedge clk) disable iff (!up_q || !rst_n)
    egress_trackers_alloc_valid |-> trackers_egress_space && count_q < NUM_TRACKERS);

  a_space :
  assert property (@(posedge clk) disable iff (!up_q || !rst_n)
    trackers_egress_space == (count_q < NUM_TRACKERS));

  a_copy :
  assert property (@(posedge clk) disable iff (!up_q || !rst_n) copy_ok);

  // Downstream B: the oldest write of its ID still owed a B, once
  a_b_match :
  assert property (@(posedge clk) disable iff (!up_q || !rst_n)
    b_fire |-> b_found == exp_b_found && (!b_found || int'(b_index) == exp_b));

  a_b_once :
  assert property (@(posedge clk) disable iff (!up_q || !rst_n)
    b_remove |-> copy_q[b_index].forward && !copy_q[b_index].b_seen);

  a_unexpected_when_none :
  assert property (@(posedge clk) disable iff (!up_q || !rst_n)
    b_fire && !exp_b_found |=> egress_regs_unexpected_b && !egress_epoch_b_valid);

  // Upstream B: done, and the oldest tracker of its ID
  a_up_order :
  assert property (@(posedge clk) disable iff (!up_q || !rst_n)
    up_load |-> int'(up_index) < int'(count_q) && copy_q[up_index].b_seen && up_oldest);

  a_first :
  assert property (@(posedge clk) disable iff (!up_q || !rst_n) first_ok);

  // Watchdog: the oldest unexpired write, count zero in the cycle after it
  // became the timed write, expiry when the count equals TIMEOUT
  a_expiry_rule :
  assert property (@(posedge clk) disable iff (!up_q || !rst_n)
    watch_expire == (regs_egress_timeout != '0 && exp_timed_found
                     && rule_age == regs_egress_timeout)
      && (!watch_expire || int'(watch_index) == exp_timed));

  a_expiry_reported :
  assert property (@(posedge clk) disable iff (!up_q || !rst_n)
    watch_expire |=> egress_regs_timeout
      && egress_epoch_expiry_valid == ($past(
      timed_persistent
  ) && !$past(
      timed_b_fails
  )) && (!egress_epoch_expiry_valid || egress_epoch_expiry_id == $past(
      timed_id
  )));

  a_expired_not_persistent :
  assert property (@(posedge clk) disable iff (!up_q || !rst_n)
    b_remove && copy_q[b_index].expired |=> !egress_epoch_b_persistent);

  c_trackers_full :
  cover property (@(posedge clk) disable iff (!up_q || !rst_n) count_q == NUM_TRACKERS);

  c_expiry_with_b :
  cover property (@(posedge clk) disable iff (!up_q || !rst_n)
    watch_expire && b_remove && b_index == watch_index);

  c_unexpected_b :
  cover property (@(posedge clk) disable iff (!up_q || !rst_n) b_fire && !b_found);

endmodule

bind cpt_persist_trackers cpt_persist_trackers_checker u_trackers_checker (.*);
