// Persist write slot table
//
// Each slot holds one accepted write from its AW handshake until its last beat
// has left downstream or its local answer has been taken. An age matrix orders
// the slots, and each slot keeps the older slot of its ID that it waits for
// (writes of one ID issue in order). Every cycle we find the oldest eligible slot
// from registered state, and it replaces the registered pick when the egress
// takes the pick or when it is the older one. When a move of D or a hold
// entry frees a write older than the pick, the pick is withheld from the
// egress until the search has seen that write.

module cpt_persist_slots
  import cpt_persist_pkg::*;
#(
    parameter int unsigned NUM_SLOTS = NUM_PSLOTS,
    parameter int unsigned SLOT_W = PSLOT_W
) (
    input logic clk,
    input logic rst_n,

    // Allocation and fill from the ingress
    input  logic                         ingress_slots_alloc_valid,
    input  logic         [   SLOT_W-1:0] ingress_slots_alloc_slot,
    input  pslot_write_t                 ingress_slots_alloc_write,
    input  logic                         ingress_slots_filled_valid,
    input  logic         [   SLOT_W-1:0] ingress_slots_filled_slot,
    output logic         [NUM_SLOTS-1:0] slots_ingress_free,

    // Pick, issue and release with the egress
    output logic                      slots_egress_pick_valid,
    output logic         [SLOT_W-1:0] slots_egress_pick_slot,
    output pslot_write_t              slots_egress_pick_write,
    output logic                      slots_egress_pick_local,
    input  logic                      egress_slots_issued_valid,
    input  logic         [SLOT_W-1:0] egress_slots_issued_slot,
    input  logic                      egress_slots_freed_valid,
    input  logic         [SLOT_W-1:0] egress_slots_freed_slot,

    // Epoch state
    input logic [   PEPOCH_W-1:0] epoch_slots_drained,
    input logic                   epoch_slots_hold,
    input logic [NUM_PEPOCHS-1:0] epoch_slots_discard
);

  typedef enum logic [1:0] {
    SLOT_FREE    = 2'd0,
    SLOT_FILLING = 2'd1,
    SLOT_READY   = 2'd2,
    SLOT_ISSUED  = 2'd3
  } slot_state_e;

  // Per-slot events
  logic [NUM_SLOTS-1:0] alloc_hit;
  logic [NUM_SLOTS-1:0] filled_hit;
  logic [NUM_SLOTS-1:0] issued_hit;
  logic [NUM_SLOTS-1:0] freed_hit;

  always_comb begin
    for (int i = 0; i < NUM_SLOTS; i++) begin
      alloc_hit[i]  = ingress_slots_alloc_valid && (ingress_slots_alloc_slot == SLOT_W'(i));
      filled_hit[i] = ingress_slots_filled_valid && (ingress_slots_filled_slot == SLOT_W'(i));
      issued_hit[i] = egress_slots_issued_valid && (egress_slots_issued_slot == SLOT_W'(i));
      freed_hit[i]  = egress_slots_freed_valid && (egress_slots_freed_slot == SLOT_W'(i));
    end
  end

  logic        [NUM_SLOTS-1:0] slot_local;

  // Slot state
  slot_state_e                 state_q      [NUM_SLOTS];
  slot_state_e                 state_d      [NUM_SLOTS];
  logic        [NUM_SLOTS-1:0] state_en;
  logic        [NUM_SLOTS-1:0] slot_valid;
  logic        [NUM_SLOTS-1:0] slot_pending;
  logic        [NUM_SLOTS-1:0] slot_ready;

  always_comb begin
    for (int i = 0; i < NUM_SLOTS; i++) begin
      state_en[i] = alloc_hit[i] || filled_hit[i] || issued_hit[i] || freed_hit[i];
      state_d[i]  = state_q[i];
      if (alloc_hit[i]) begin
        state_d[i] = SLOT_FILLING;
      end
      if (filled_hit[i]) begin
        state_d[i] = SLOT_READY;
      end
      // A local answer frees its slot when it is taken, so the egress frees
      // only at last beats and never two slots in one cycle.
      if (issued_hit[i]) begin
        state_d[i] = slot_local[i] ? SLOT_FREE : SLOT_ISSUED;
      end
      if (freed_hit[i]) begin
        state_d[i] = SLOT_FREE;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < NUM_SLOTS; i++) begin
        state_q[i] <= SLOT_FREE;
      end
    end else begin
      for (int i = 0; i < NUM_SLOTS; i++) begin
        if (state_en[i]) begin
          state_q[i] <= state_d[i];
        end
      end
    end
  end

  always_comb begin
    for (int i = 0; i < NUM_SLOTS; i++) begin
      slot_valid[i]   = state_q[i] != SLOT_FREE;
      slot_pending[i] = (state_q[i] == SLOT_FILLING) || (state_q[i] == SLOT_READY);
      slot_ready[i]   = state_q[i] == SLOT_READY;
    end
  end

  assign slots_ingress_free = ~slot_valid;

  // Write records, one gated bank per slot
  // A write that is not malformed has AWLEN 0 to 3 and an INCR or WRAP burst,
  // so we keep two bits of AWLEN and one of AWBURST. A malformed write is
  // answered locally and its AW never leaves, so its other fields are unused.
  typedef struct packed {
    logic [PAXI_ID_W-1:0]   id;
    logic [PAXI_ADDR_W-1:0] addr;
    logic [BEAT_W-1:0]      len;
    logic [2:0]             size;
    logic                   wrap;
    logic                   lock;
    logic [3:0]             cache;
    logic [2:0]             prot;
    logic [3:0]             qos;
    logic [PEPOCH_W-1:0]    epoch;
    logic                   persistent;
    logic                   malformed;
  } slot_record_t;

  function automatic pslot_write_t record_write(slot_record_t record);
    pslot_write_t write;
    write.aw.id      = record.id;
    write.aw.addr    = record.addr;
    write.aw.len     = PAXI_LEN_W'(record.len);
    write.aw.size    = record.size;
    write.aw.burst   = record.wrap ? BURST_WRAP : BURST_INCR;
    write.aw.lock    = record.lock;
    write.aw.cache   = record.cache;
    write.aw.prot    = record.prot;
    write.aw.qos     = record.qos;
    write.epoch      = record.epoch;
    write.persistent = record.persistent;
    write.malformed  = record.malformed;
    return write;
  endfunction

  slot_record_t alloc_record;
  pslot_write_t write_q      [NUM_SLOTS];

  always_comb begin
    alloc_record.id         = ingress_slots_alloc_write.aw.id;
    alloc_record.addr       = ingress_slots_alloc_write.aw.addr;
    alloc_record.len        = ingress_slots_alloc_write.aw.len[BEAT_W-1:0];
    alloc_record.size       = ingress_slots_alloc_write.aw.size;
    alloc_record.wrap       = ingress_slots_alloc_write.aw.burst == BURST_WRAP;
    alloc_record.lock       = ingress_slots_alloc_write.aw.lock;
    alloc_record.cache      = ingress_slots_alloc_write.aw.cache;
    alloc_record.prot       = ingress_slots_alloc_write.aw.prot;
    alloc_record.qos        = ingress_slots_alloc_write.aw.qos;
    alloc_record.epoch      = ingress_slots_alloc_write.epoch;
    alloc_record.persistent = ingress_slots_alloc_write.persistent;
    alloc_record.malformed  = ingress_slots_alloc_write.malformed;
  end

  for (genvar i = 0; i < NUM_SLOTS; i++) begin : g_record
    logic         record_clk;
    slot_record_t record_q;

    cpt_clock_gate u_record_gate (
        .clk      (clk),
        .enable   (alloc_hit[i]),
        .gated_clk(record_clk)
    );

    always_ff @(posedge record_clk) begin
      record_q <= alloc_record;
    end

    assign write_q[i] = record_write(record_q);
  end

  // Discard marks
  // A persistent write taken in hold, or held in hold with an epoch after F,
  // is answered locally.
  logic [NUM_SLOTS-1:0] discard_q;
  logic [NUM_SLOTS-1:0] discard_d;
  logic [NUM_SLOTS-1:0] discard_set;
  logic [NUM_SLOTS-1:0] persist_pending;

  always_comb begin
    for (int i = 0; i < NUM_SLOTS; i++) begin
      persist_pending[i] = slot_pending[i] && write_q[i].persistent && !write_q[i].malformed &&
          !discard_q[i];
      discard_set[i] = persist_pending[i] && epoch_slots_discard[write_q[i].epoch];
      if (alloc_hit[i]) begin
        discard_d[i] = epoch_slots_hold && ingress_slots_alloc_write.persistent &&
            !ingress_slots_alloc_write.malformed;
      end else begin
        discard_d[i] = discard_q[i] || discard_set[i];
      end
      slot_local[i] = write_q[i].malformed || discard_q[i];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      discard_q <= '0;
    end else begin
      for (int i = 0; i < NUM_SLOTS; i++) begin
        if (alloc_hit[i] || discard_set[i]) begin
          discard_q[i] <= discard_d[i];
        end
      end
    end
  end

  // Age order
  // One bit per pair of slots, set when the lower-numbered slot is the older.
  // Row i of older holds the slots older than slot i, and is only meaningful
  // in the columns of slots in use.
  localparam int unsigned AGE_PAIRS = NUM_SLOTS * (NUM_SLOTS - 1) / 2;

  logic [AGE_PAIRS-1:0] age_q;
  logic [NUM_SLOTS-1:0] older [NUM_SLOTS];

  always_comb begin
    for (int i = 0; i < NUM_SLOTS; i++) begin
      for (int j = 0; j < NUM_SLOTS; j++) begin
        if (j < i) begin
          older[i][j] = age_q[i*(i-1)/2+j];
        end else if (j > i) begin
          older[i][j] = !age_q[j*(j-1)/2+i];
        end else begin
          older[i][j] = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age_q <= '0;
    end else begin
      for (int i = 1; i < NUM_SLOTS; i++) begin
        for (int j = 0; j < i; j++) begin
          if (alloc_hit[i]) begin
            age_q[i*(i-1)/2+j] <= slot_valid[j];
          end else if (alloc_hit[j]) begin
            age_q[i*(i-1)/2+j] <= 1'b0;
          end
        end
      end
    end
  end

  // Same-ID order
  // Writes of one ID issue in allocation order, so a new slot waits only for
  // the youngest older slot of its ID not yet issued, and is free to go once
  // that one issues. If that slot issues in the cycle of the allocation, every
  // older write of the ID has issued and the new slot does not wait. We test
  // this after the search, to keep the issue off the search's path.
  logic [NUM_SLOTS-1:0] same_id;
  logic [NUM_SLOTS-1:0] same_id_youngest;
  logic [   SLOT_W-1:0] same_id_slot;
  logic                 same_id_wait;
  logic [NUM_SLOTS-1:0] id_wait_q;
  logic [   SLOT_W-1:0] id_wait_slot_q   [NUM_SLOTS];

  always_comb begin
    same_id_slot = '0;
    for (int j = 0; j < NUM_SLOTS; j++) begin
      same_id[j] = slot_pending[j] && (write_q[j].aw.id == ingress_slots_alloc_write.aw.id);
    end
    for (int j = 0; j < NUM_SLOTS; j++) begin
      same_id_youngest[j] = same_id[j];
      for (int k = 0; k < NUM_SLOTS; k++) begin
        if (same_id[k] && older[k][j]) begin
          same_id_youngest[j] = 1'b0;
        end
      end
      if (same_id_youngest[j]) begin
        same_id_slot = same_id_slot | SLOT_W'(j);
      end
    end
    same_id_wait = (|same_id) && !issued_hit[same_id_slot];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      id_wait_q <= '0;
      for (int i = 0; i < NUM_SLOTS; i++) begin
        id_wait_slot_q[i] <= '0;
      end
    end else begin
      for (int i = 0; i < NUM_SLOTS; i++) begin
        if (alloc_hit[i]) begin
          id_wait_q[i]      <= same_id_wait;
          id_wait_slot_q[i] <= same_id_slot;
        end else if (issued_hit[id_wait_slot_q[i]]) begin
          id_wait_q[i] <= 1'b0;
        end
      end
    end
  end

  // Eligibility
  // The registered pick is left out, whether it is taken this cycle or held.
  // A slot that waits only on the registered pick counts as eligible, because
  // its wait ends on the edge that takes the pick, which is also the only edge
  // that can load it (it is younger than the pick, so it never replaces it).
  // Epoch D is discarded only once hold has let D pass F.
  logic drained_discard;

  assign drained_discard = epoch_slots_discard[epoch_slots_drained];

  logic                 pick_valid_q;
  logic [   SLOT_W-1:0] pick_slot_q;
  logic [NUM_SLOTS-1:0] eligible;
  logic [NUM_SLOTS-1:0] waits_on_pick;
  logic [NUM_SLOTS-1:0] older_eligible;
  logic [NUM_SLOTS-1:0] pick_onehot;
  logic                 pick_older_found;
  logic                 pick_load;
  logic                 pick_any;
  logic [   SLOT_W-1:0] pick_slot;

  always_comb begin
    for (int i = 0; i < NUM_SLOTS; i++) begin
      waits_on_pick[i] = pick_valid_q && (id_wait_slot_q[i] == pick_slot_q);
      eligible[i] = slot_ready[i] && !(pick_valid_q && (pick_slot_q == SLOT_W'(i))) &&
          (!id_wait_q[i] || waits_on_pick[i]) && (slot_local[i] || !write_q[i].persistent ||
          ((write_q[i].epoch == epoch_slots_drained) && !drained_discard));
    end
  end

  // Oldest first
  // Exactly one bit of pick_onehot is set when any slot is eligible. We still
  // encode it by priority, so a pick is always an eligible slot.
  always_comb begin
    pick_slot = '0;
    for (int i = NUM_SLOTS - 1; i >= 0; i--) begin
      older_eligible[i] = |(eligible & older[i]);
      pick_onehot[i] = eligible[i] && !older_eligible[i];
      if (pick_onehot[i]) begin
        pick_slot = SLOT_W'(i);
      end
    end
    pick_any = |pick_onehot;
  end

  // Replacement by an older slot
  // A slot that became eligible while the egress could not take the pick goes
  // ahead of it. The search has already found, for every slot, whether an
  // eligible slot is older, so we read that bit for the registered pick.
  assign pick_older_found = pick_valid_q && older_eligible[pick_slot_q];
  assign pick_load = !pick_valid_q || egress_slots_issued_valid || pick_older_found;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_valid_q <= 1'b0;
      pick_slot_q  <= '0;
    end else if (pick_load) begin
      pick_valid_q <= pick_any;
      pick_slot_q  <= pick_slot;
    end
  end

  // Withheld pick
  // A move of D, or the discard marks of a hold entry, can free a write older
  // than the registered pick on the edge at which the egress can take again.
  // The search sees that write a cycle later, so the pick is withheld for that
  // cycle, but only if such a write is older than the pick. We form that from
  // the cycle before, from flops, and register it, to keep the search off the
  // take path.
  //
  // A slot with no eligible slot older than it is older than the next pick
  // whenever the pick is reloaded from the search. A kept pick is older than
  // every eligible slot, so there the test can only withhold too often, and
  // only after a cycle in which the egress did not take it.
  logic [ PEPOCH_W-1:0] drained_next;
  logic [NUM_SLOTS-1:0] persist_ready;
  logic [NUM_SLOTS-1:0] next_epoch_older;
  logic [NUM_SLOTS-1:0] marked_older;
  logic [NUM_SLOTS-1:0] marking_older;
  logic [ PEPOCH_W-1:0] drained_last_q;
  logic                 next_epoch_older_q;
  logic                 marked_older_q;
  logic                 marking_older_q;
  logic                 hold_last_q;
  logic                 drained_moved;
  logic                 hold_entry;
  logic                 hold_withheld;
  logic                 pick_withheld;

  assign drained_next = epoch_slots_drained + 1'b1;

  // Writes that a move of D or a hold entry frees
  // Before hold the mask is not yet known, so the first cycle of hold counts
  // every epoch other than D (F equals D at entry). The second cycle reads
  // the mask itself, because the pick it guards is only loaded at the end of
  // the first.
  always_comb begin
    for (int i = 0; i < NUM_SLOTS; i++) begin
      persist_ready[i] = persist_pending[i] && slot_ready[i] && !older_eligible[i];
      next_epoch_older[i] = persist_ready[i] && (write_q[i].epoch == drained_next);
      marked_older[i] = persist_ready[i] && (write_q[i].epoch != epoch_slots_drained);
      marking_older[i] = persist_ready[i] && epoch_slots_discard[write_q[i].epoch];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drained_last_q     <= '0;
      next_epoch_older_q <= 1'b0;
      marked_older_q     <= 1'b0;
      marking_older_q    <= 1'b0;
      hold_last_q        <= 1'b0;
    end else begin
      drained_last_q     <= epoch_slots_drained;
      next_epoch_older_q <= |next_epoch_older;
      marked_older_q     <= |marked_older;
      marking_older_q    <= |marking_older;
      hold_last_q        <= epoch_slots_hold;
    end
  end

  // The discard marks are set on the edge that ends the first cycle of hold,
  // so the search sees them in the second. The bit of that cycle does not
  // look at hold, so RESUME in the first cycle cannot cut it short.
  assign drained_moved = epoch_slots_drained != drained_last_q;
  assign hold_entry = epoch_slots_hold && !hold_last_q;
  assign hold_withheld = hold_entry && marked_older_q;
  assign pick_withheld = (drained_moved && next_epoch_older_q) || hold_withheld || marking_older_q;

  assign slots_egress_pick_valid = pick_valid_q && !pick_withheld;
  assign slots_egress_pick_slot = pick_slot_q;
  assign slots_egress_pick_write = write_q[pick_slot_q];
  assign slots_egress_pick_local = slot_local[pick_slot_q];

endmodule
