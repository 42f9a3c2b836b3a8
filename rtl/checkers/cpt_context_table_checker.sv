// Context table assertions

// The lint tool counts rst_n in disable iff and in the reset check as a
// synchronous use of an asynchronous reset, which is intended here.
/* verilator lint_off SYNCASYNCNET */

module cpt_context_table_checker
  import cpt_pkg::*;
(
    input logic clk,
    input logic rst_n,

    /* verilator lint_off UNUSEDSIGNAL */
    input snapshot_t lookup_snapshot,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic      lookup_snapshot_load,

    input logic              alloc_valid,
    input logic              alloc_virt,
    input logic [ASID_W-1:0] alloc_asid,
    input logic [VMID_W-1:0] alloc_vmid,
    input logic [ CTX_W-1:0] ctx_alloc_idx,
    input logic              ctx_evict_valid,
    input logic [ CTX_W-1:0] ctx_evict_idx,

    input logic [1:0]              ctx_cur_valid,
    input logic [1:0][  CTX_W-1:0] ctx_cur_idx,
    input logic [1:0][NUM_CTX-1:0] ctx_cur_vm_mask,

    input logic [NUM_CTX-1:0] entry_valid_q,
    input logic [NUM_CTX-1:0][ASID_W+VMID_W:0] entry_q
);

  // Checks start after the first reset
  logic reset_seen;

  cpt_reset_seen u_reset_seen (
      .clk       (clk),
      .rst_n     (rst_n),
      .reset_seen(reset_seen)
  );

  // Failed assertions, read by the unit testbench before it declares a pass
  int unsigned failures = 0;

  function automatic void note_failure(input string name);
    failures++;
    $error("%m: %s failed", name);
  endfunction

  // Assertions start one edge after reset ends. An attempt whose antecedent was
  // sampled in the last reset cycle would otherwise see the release edge, at
  // which the design's flops were still held.
  logic checking_q;

  // The disables also name the reset itself. From a random start with the
  // synchronized reset already low, this flop sees no reset edge and keeps its
  // start value until the first clock.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      checking_q <= 1'b0;
    end else begin
      checking_q <= 1'b1;
    end
  end

  localparam int unsigned KEY_W = ASID_W + VMID_W + 1;

  logic [1:0][KEY_W-1:0] current_key;
  logic [KEY_W-1:0] alloc_key;
  logic [1:0][NUM_CTX-1:0] current_match;
  logic [1:0][NUM_CTX-1:0] current_vm_match;
  logic [NUM_CTX-1:0] alloc_match;
  logic settled;
  logic [1:0] current_active;
  logic [1:0] current_missing;
  logic recompute_due_q;

  always_comb begin
    current_key[0] = {1'b0, lookup_snapshot.satp.asid, VMID_W'(0)};
    current_key[1] = {1'b1, lookup_snapshot.vsatp.asid, lookup_snapshot.hgatp.vmid};
    alloc_key = {alloc_virt, alloc_asid, alloc_vmid};
    for (int i = 0; i < NUM_CTX; i++) begin
      alloc_match[i] = entry_valid_q[i] && entry_q[i] == alloc_key;
      for (int v = 0; v < 2; v++) begin
        current_match[v][i] = entry_valid_q[i] && entry_q[i] == current_key[v];
        current_vm_match[v][i] = entry_valid_q[i] && entry_q[i][KEY_W-1] == current_key[v][KEY_W-1] &&
            entry_q[i][VMID_W-1:0] == current_key[v][VMID_W-1:0];
      end
    end
  end

  assign current_active[0] = lookup_snapshot.satp.sv48;
  assign current_active[1] = lookup_snapshot.vsatp.sv48 || lookup_snapshot.hgatp.sv48;

  always_comb begin
    for (int v = 0; v < 2; v++) begin
      current_missing[v] = current_active[v] && current_match[v] == '0;
    end
  end

  // No duplicate valid entries
  for (genvar i = 0; i < NUM_CTX; i++) begin : g_entry
    for (genvar j = i + 1; j < NUM_CTX; j++) begin : g_other
      a_unique :
      assert property (@(posedge clk) disable iff (!reset_seen || !checking_q || !rst_n)
          !(entry_valid_q[i] && entry_valid_q[j] && entry_q[i] == entry_q[j]))
      else note_failure("a_unique");
    end
  end

  // Current contexts are never evicted
  a_evict_not_current :
  assert property (@(posedge clk) disable iff (!reset_seen || !checking_q || !rst_n)
      ctx_evict_valid |-> entry_q[ctx_evict_idx] != current_key[0] &&
      entry_q[ctx_evict_idx] != current_key[1])
  else note_failure("a_evict_not_current");

  // Eviction only for a new context, of a valid entry, and only when the table
  // is full. Without a fill's allocation, the table allocates a missing current
  // context itself.
  a_evict_needed :
  assert property (@(posedge clk) disable iff (!reset_seen || !checking_q || !rst_n)
      ctx_evict_valid |->
      (alloc_valid ? alloc_match == '0 : |current_missing) && &entry_valid_q &&
      ctx_evict_idx == ctx_alloc_idx)
  else note_failure("a_evict_needed");

  // The current masks are recomputed in the cycle after a load
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      recompute_due_q <= 1'b0;
    end else begin
      recompute_due_q <= lookup_snapshot_load;
    end
  end

  // A fill's context is the current context of its V
  a_alloc_current :
  assert property (@(posedge clk) disable iff (!reset_seen || !checking_q || !rst_n)
      alloc_valid |-> alloc_key == current_key[alloc_virt])
  else note_failure("a_alloc_current");

  // Entries of V=0 hold VMID 0, which the V=0 compare leaves out
  for (genvar i = 0; i < NUM_CTX; i++) begin : g_host_vmid
    a_host_vmid :
    assert property (@(posedge clk) disable iff (!reset_seen || !checking_q || !rst_n)
        entry_valid_q[i] && !entry_q[i][KEY_W-1] |-> entry_q[i][VMID_W-1:0] == '0)
    else note_failure("a_host_vmid");
  end

  // The table allocates a missing context from the cycle after the recompute on
  for (genvar v = 0; v < 2; v++) begin : g_own_alloc
    a_own_alloc :
    assert property (@(posedge clk) disable iff (!reset_seen || !checking_q || !rst_n)
        !recompute_due_q && !alloc_valid && current_missing[v] && (v == 0 || !current_missing[0]) |=>
        !$stable(
        lookup_snapshot
    ) || |current_match[v])
    else note_failure("a_own_alloc");
  end

  // Nothing is allocated in the recompute cycle, and no fill arrives in it
  a_recompute_no_fill :
  assert property (@(posedge clk) disable iff (!reset_seen || !checking_q || !rst_n)
      recompute_due_q |-> !alloc_valid && !ctx_evict_valid)
  else note_failure("a_recompute_no_fill");

  a_recompute_quiet :
  assert property (@(posedge clk) disable iff (!reset_seen || !checking_q || !rst_n) recompute_due_q |=> $stable(
      entry_valid_q
  ))
  else note_failure("a_recompute_quiet");

  a_own_alloc_quiet :
  assert property (@(posedge clk) disable iff (!reset_seen || !checking_q || !rst_n)
      !alloc_valid && current_missing == '0 |=> $stable(
      entry_valid_q
  ))
  else note_failure("a_own_alloc_quiet");

  a_no_evict_with_room :
  assert property (@(posedge clk) disable iff (!reset_seen || !checking_q || !rst_n)
      alloc_valid && alloc_match == '0 && !(&entry_valid_q) |->
      !ctx_evict_valid && !entry_valid_q[ctx_alloc_idx])
  else note_failure("a_no_evict_with_room");

  // A known context keeps its index
  a_alloc_hit :
  assert property (@(posedge clk) disable iff (!reset_seen || !checking_q || !rst_n)
      alloc_valid && alloc_match != '0 |-> alloc_match[ctx_alloc_idx] && !ctx_evict_valid)
  else note_failure("a_alloc_hit");

  a_alloc_written :
  assert property (@(posedge clk) disable iff (!reset_seen || !checking_q || !rst_n) alloc_valid |=> entry_valid_q[$past(
      ctx_alloc_idx
  )] && entry_q[$past(
      ctx_alloc_idx
  )] == $past(
      alloc_key
  ))
  else note_failure("a_alloc_written");

  // Current outputs once the recompute after a load is done
  assign settled = !recompute_due_q;

  for (genvar v = 0; v < 2; v++) begin : g_current
    a_current_valid :
    assert property (@(posedge clk) disable iff (!reset_seen || !checking_q || !rst_n)
        settled |-> ctx_cur_valid[v] == (|current_match[v]))
    else note_failure("a_current_valid");

    a_current_index :
    assert property (@(posedge clk) disable iff (!reset_seen || !checking_q || !rst_n)
        settled && ctx_cur_valid[v] |-> current_match[v][ctx_cur_idx[v]])
    else note_failure("a_current_index");

    a_current_vm_mask :
    assert property (@(posedge clk) disable iff (!reset_seen || !checking_q || !rst_n)
        settled |-> ctx_cur_vm_mask[v] == current_vm_match[v])
    else note_failure("a_current_vm_mask");
  end

endmodule

bind cpt_context_table cpt_context_table_checker u_context_table_checker (.*);
