// Context table
//
// Eight entries of {V, ASID, VMID} stand in for full contexts in the flop arrays.
// The two current contexts of the snapshot are kept as registered masks, which
// one bank of comparators recomputes in the cycle after a snapshot load, and
// which every allocation updates. In every other cycle the same bank matches
// the shootdown command's ASID and VMID. An allocation always writes a current
// context: a fill's own, or a missing one of an active mode that the table
// allocates itself in a cycle without a fill, from the cycle after the
// recompute on.

module cpt_context_table
  import cpt_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // The modes, ASIDs and VMID of the snapshot name the current contexts
    /* verilator lint_off UNUSEDSIGNAL */
    input snapshot_t lookup_snapshot,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic      lookup_snapshot_load,

    // A fill's context is the current context of its V, so only V is read. The
    // checker compares its ASID and VMID with the snapshot.
    input  logic              alloc_valid,
    input  logic              alloc_virt,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [ASID_W-1:0] alloc_asid,
    input  logic [VMID_W-1:0] alloc_vmid,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [ CTX_W-1:0] ctx_alloc_idx,
    output logic              ctx_evict_valid,
    output logic [ CTX_W-1:0] ctx_evict_idx,

    output logic [1:0]              ctx_cur_valid,
    output logic [1:0][  CTX_W-1:0] ctx_cur_idx,
    output logic [1:0][NUM_CTX-1:0] ctx_cur_vm_mask,

    // The command's pages select entries elsewhere, never contexts. The match
    // vectors are not valid in the cycle after a snapshot load, which is never
    // a bump cycle, because the front end loads no snapshot while it is held.
    /* verilator lint_off UNUSEDSIGNAL */
    input  cmd_t               sd_ctx_cmd,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [NUM_CTX-1:0] ctx_sd_match,
    output logic [NUM_CTX-1:0] ctx_sd_vm_match
);

  localparam int unsigned NUM_CURRENT = 2;

  typedef struct packed {
    logic              virt;
    logic [ASID_W-1:0] asid;
    logic [VMID_W-1:0] vmid;
  } ctx_key_t;

  function automatic logic [CTX_W-1:0] ctx_index(input logic [NUM_CTX-1:0] onehot);
    logic [CTX_W-1:0] index;
    index = '0;
    for (int i = 0; i < NUM_CTX; i++) begin
      if (onehot[i]) begin
        index |= CTX_W'(i);
      end
    end
    return index;
  endfunction

  logic [NUM_CTX-1:0] entry_valid_q;
  ctx_key_t [NUM_CTX-1:0] entry_q;
  ctx_key_t [NUM_CURRENT-1:0] current_key;
  logic [NUM_CURRENT-1:0][NUM_CTX-1:0] current_match_q;
  logic [NUM_CURRENT-1:0][NUM_CTX-1:0] recompute_match;
  logic [NUM_CURRENT-1:0][NUM_CTX-1:0] recompute_vm_match;
  logic [NUM_CTX-1:0] current_any;
  logic recompute_q;
  logic [ASID_W-1:0] asid_operand;
  logic [VMID_W-1:0] vmid_operand;
  logic [NUM_CTX-1:0] asid_equal;
  logic [NUM_CTX-1:0] vs_asid_equal;
  logic [NUM_CTX-1:0] vmid_equal;
  logic alloc_sel;
  ctx_key_t alloc_key;
  logic [NUM_CTX-1:0] alloc_match;
  logic [NUM_CTX-1:0] invalid_pick;
  logic [2*NUM_CTX-1:0] rotated;
  logic [NUM_CTX-1:0] rotate_pick;
  logic [CTX_W-1:0] rotate_idx;
  logic [CTX_W-1:0] victim_idx;
  logic [NUM_CTX-1:0] victim;
  logic [CTX_W-1:0] rr_next_q;
  logic alloc_write;
  logic [NUM_CTX-1:0] entry_write;
  logic current_update;
  logic [NUM_CURRENT-1:0] current_active;
  logic [NUM_CURRENT-1:0] current_missing;
  logic self_alloc;
  logic self_virt;
  logic alloc_any;

  // Current contexts of the snapshot
  always_comb begin
    current_key[0] = '{virt: 1'b0, asid: lookup_snapshot.satp.asid, vmid: '0};
    current_key[1] = '{
        virt: 1'b1,
        asid: lookup_snapshot.vsatp.asid,
        vmid: lookup_snapshot.hgatp.vmid
    };
  end

  // Recompute in the cycle after a load, when the new snapshot is visible
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      recompute_q <= 1'b0;
    end else begin
      recompute_q <= lookup_snapshot_load;
    end
  end

  // Shared comparators. Entries with V=0 always have VMID 0, because only
  // current contexts are written.
  assign asid_operand = recompute_q ? lookup_snapshot.satp.asid : sd_ctx_cmd.asid;
  assign vmid_operand = recompute_q ? lookup_snapshot.hgatp.vmid : sd_ctx_cmd.vmid;

  always_comb begin
    for (int i = 0; i < NUM_CTX; i++) begin
      asid_equal[i] = entry_q[i].asid == asid_operand;
      vs_asid_equal[i] = entry_q[i].asid == lookup_snapshot.vsatp.asid;
      vmid_equal[i] = entry_q[i].vmid == vmid_operand;
    end
  end

  // Recomputed matches go straight into the registered masks. Allocation reads
  // only the registers, so the recompute flag and its comparators stay off the
  // allocation index that the 1 GiB array compares in a fill slot.
  always_comb begin
    for (int i = 0; i < NUM_CTX; i++) begin
      recompute_vm_match[0][i] = entry_valid_q[i] && !entry_q[i].virt;
      recompute_vm_match[1][i] = entry_valid_q[i] && entry_q[i].virt && vmid_equal[i];
      recompute_match[0][i] = recompute_vm_match[0][i] && asid_equal[i];
      recompute_match[1][i] = recompute_vm_match[1][i] && vs_asid_equal[i];
    end
  end

  assign current_any = current_match_q[0] | current_match_q[1];

  // Own allocation of a missing current context, V=0 first. In the recompute
  // cycle the registered masks still hold the old snapshot, so the table waits
  // a cycle. No fill arrives then, because the front end loads a snapshot only
  // while the walker and its fill queue are idle.
  assign current_active[0] = lookup_snapshot.satp.sv48;
  assign current_active[1] = lookup_snapshot.vsatp.sv48 || lookup_snapshot.hgatp.sv48;

  always_comb begin
    for (int v = 0; v < NUM_CURRENT; v++) begin
      current_missing[v] = current_active[v] && !(|current_match_q[v]);
    end
  end

  assign self_alloc  = !recompute_q && !alloc_valid && (|current_missing);
  assign self_virt   = !current_missing[0];
  assign alloc_any   = alloc_valid || self_alloc;

  // Allocation
  assign alloc_sel   = alloc_valid ? alloc_virt : self_virt;
  assign alloc_key   = current_key[alloc_sel];
  assign alloc_match = current_match_q[alloc_sel];

  // Victim: lowest invalid entry, else the first non-current one from rr_next_q
  // on. At most two entries are current, so one is always left.
  always_comb begin
    invalid_pick = '0;
    for (int i = NUM_CTX - 1; i >= 0; i--) begin
      if (!entry_valid_q[i]) begin
        invalid_pick = '0;
        invalid_pick[i] = 1'b1;
      end
    end
    rotated = {~current_any, ~current_any} >> rr_next_q;
    rotate_pick = '0;
    for (int k = NUM_CTX - 1; k >= 0; k--) begin
      if (rotated[k]) begin
        rotate_pick = '0;
        rotate_pick[k] = 1'b1;
      end
    end
    rotate_idx = rr_next_q + ctx_index(rotate_pick);
    victim_idx = (|invalid_pick) ? ctx_index(invalid_pick) : rotate_idx;
    victim = '0;
    victim[victim_idx] = 1'b1;
  end

  assign alloc_write = alloc_any && !(|alloc_match);
  assign entry_write = alloc_write ? victim : '0;

  assign ctx_alloc_idx = (|alloc_match) ? ctx_index(alloc_match) : victim_idx;
  assign ctx_evict_valid = alloc_write && (|(victim & entry_valid_q));
  assign ctx_evict_idx = victim_idx;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_valid_q <= '0;
      rr_next_q <= '0;
    end else begin
      entry_valid_q <= entry_valid_q | entry_write;
      if (ctx_evict_valid) begin
        rr_next_q <= victim_idx + 1'b1;
      end
    end
  end

  for (genvar i = 0; i < NUM_CTX; i++) begin : g_entry
    logic entry_clk;

    cpt_clock_gate u_entry_gate (
        .clk      (clk),
        .enable   (entry_write[i]),
        .gated_clk(entry_clk)
    );

    ctx_key_t key_q;

    always_ff @(posedge entry_clk) begin
      key_q <= alloc_key;
    end

    assign entry_q[i] = key_q;
  end

  // Registered masks and outputs, as the table will be after this cycle's
  // recompute or write. A written entry holds the current context of
  // alloc_sel, so it matches that V and not the other.
  assign current_update = recompute_q || alloc_write;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      current_match_q <= '0;
      ctx_cur_valid <= '0;
      ctx_cur_idx <= '0;
      ctx_cur_vm_mask <= '0;
    end else if (current_update) begin
      for (int v = 0; v < NUM_CURRENT; v++) begin
        logic [NUM_CTX-1:0] next_match;
        for (int i = 0; i < NUM_CTX; i++) begin
          if (recompute_q) begin
            next_match[i] = recompute_match[v][i];
            ctx_cur_vm_mask[v][i] <= recompute_vm_match[v][i];
          end else begin
            next_match[i] = entry_write[i] ? alloc_sel == 1'(v) : current_match_q[v][i];
            ctx_cur_vm_mask[v][i] <= entry_write[i] ? alloc_sel == 1'(v) : ctx_cur_vm_mask[v][i];
          end
        end
        current_match_q[v] <= next_match;
        ctx_cur_valid[v] <= |next_match;
        ctx_cur_idx[v] <= ctx_index(next_match);
      end
    end
  end

  // Shootdown match. Stage S commands ignore the VMID, G-stage commands every ASID.
  always_comb begin
    for (int i = 0; i < NUM_CTX; i++) begin
      logic vmid_hit;
      logic asid_hit;
      vmid_hit = sd_ctx_cmd.vmid_all || vmid_equal[i];
      asid_hit = sd_ctx_cmd.asid_all || asid_equal[i];
      ctx_sd_vm_match[i] = 1'b0;
      ctx_sd_match[i] = 1'b0;
      unique case (sd_ctx_cmd.op)
        OP_INV_RANGE, OP_INV_ASID: begin
          if (sd_ctx_cmd.stage_vs) begin
            ctx_sd_vm_match[i] = entry_valid_q[i] && entry_q[i].virt && vmid_hit;
          end else begin
            ctx_sd_vm_match[i] = entry_valid_q[i] && !entry_q[i].virt;
          end
          ctx_sd_match[i] = ctx_sd_vm_match[i] && asid_hit;
        end
        OP_INV_GPA, OP_INV_VMID: begin
          ctx_sd_vm_match[i] = entry_valid_q[i] && entry_q[i].virt && vmid_hit;
          ctx_sd_match[i] = ctx_sd_vm_match[i];
        end
        OP_INV_ALL: begin
          ctx_sd_vm_match[i] = entry_valid_q[i];
          ctx_sd_match[i] = entry_valid_q[i];
        end
        default: begin
        end
      endcase
    end
  end

endmodule
