// Shootdown side of the testbench: fence port, APB, ring loop, L1 invalidate and command scoreboard

module tb_command_agent
  import cpt_pkg::*;
  import tb_pkg::*;
(
  input  logic                  clk,
  input  logic                  core_run,
  input  logic                  core_steady,
  input  longint unsigned       cycle,
  input  context_t              ctx,
  input  logic [NODE_W-1:0]     node_id,

  output logic                  fence_valid,
  input  logic                  fence_ready,
  output fence_req_t            fence_req,
  input  logic                  fence_done,

  input  logic                  l1_inv_valid,
  input  cmd_t                  l1_inv,
  output logic                  itlb_inv_ack,
  output logic                  dtlb_inv_ack,

  output logic                  psel,
  output logic                  penable,
  output logic                  pwrite,
  output logic [APB_ADDR_W-1:0] paddr,
  output logic [APB_DATA_W-1:0] pwdata,
  output logic [3:0]            pstrb,
  output logic [2:0]            pprot,
  input  logic [APB_DATA_W-1:0] prdata,
  input  logic                  pready,
  input  logic                  pslverr,

  output logic                  ring_in_valid,
  input  logic                  ring_in_ready,
  output logic [FLIT_W-1:0]     ring_in_flit,
  output logic                  ring_in_start,
  input  logic                  ring_out_valid,
  output logic                  ring_out_ready,
  input  logic [FLIT_W-1:0]     ring_out_flit,
  input  logic                  ring_out_start,

  input  logic                  irq
);

  localparam int LINK_DEPTH = 4;

  // Command kinds, for the shootdown figures
  localparam int KIND_FENCE = 0;
  localparam int KIND_QUEUE = 1;

  typedef struct {
    cmd_t            cmd;
    cmd_t            l1_cmd;
    int              kind;
    int unsigned     seq;
    longint unsigned serial;
    longint unsigned issue_cycle;
    bit              in_l1;
    bit              applied;
    bit              lost;
    longint unsigned applied_cycle;
    longint unsigned done_cycle;
  } command_t;

  // Register map, read from the C header through the model
  int unsigned CPT_REG_ID;
  int unsigned CPT_REG_NODE_ID;
  int unsigned CPT_REG_CMD_BASE_LO;
  int unsigned CPT_REG_CMD_BASE_HI;
  int unsigned CPT_REG_CMD_LEN_LO;
  int unsigned CPT_REG_CMD_LEN_HI;
  int unsigned CPT_REG_CMD_ASID;
  int unsigned CPT_REG_CMD_VMID;
  int unsigned CPT_REG_CMD_OP;
  int unsigned CPT_REG_SUBMIT_SEQ;
  int unsigned CPT_REG_COMPLETE_SEQ;
  int unsigned CPT_REG_STATUS;
  int unsigned CPT_REG_FAIL_ACK;
  int unsigned CPT_REG_IRQ_STATUS;
  int unsigned CPT_REG_IRQ_ENABLE;
  int unsigned CPT_REG_TIMEOUT;
  int unsigned CPT_REG_ERROR;
  int unsigned CPT_ID_RESET;
  int unsigned CPT_CMD_BASE_LO_MASK;
  int unsigned CPT_CMD_BASE_HI_MASK;
  int unsigned CPT_CMD_LEN_HI_MASK;
  int unsigned CPT_CMD_ASID_MASK;
  int unsigned CPT_CMD_ASID_ALL;
  int unsigned CPT_CMD_VMID_MASK;
  int unsigned CPT_CMD_VMID_ALL;
  int unsigned CPT_CMD_OP_MASK;
  int unsigned CPT_CMD_OP_STAGE_VS;
  int unsigned CPT_SEQ_MASK;
  int unsigned CPT_STATUS_QUEUE_COUNT_MASK;
  int unsigned CPT_STATUS_IN_FLIGHT;
  int unsigned CPT_STATUS_PURGING;
  int unsigned CPT_STATUS_FAIL_PENDING;
  int unsigned CPT_IRQ_COMPLETE;
  int unsigned CPT_IRQ_FAILED;
  int unsigned CPT_IRQ_MASK;

  // Knobs. A fixed delay of zero or more replaces the random one.
  int unsigned     ack_delay_max;
  int              ack_delay_fixed;
  int unsigned     link_percent;

  // Issued commands, oldest first
  command_t        commands[$];
  int              fence_index;
  bit              fence_busy;
  int unsigned     fences_done;
  int unsigned     unmatched;

  // L1 invalidate in progress. An invalidate that matches both the open fence and the oldest
  // matching queue command has two candidates until the ports show which command it was.
  bit              inv_active;
  int              inv_index;
  int              inv_fence;
  int              inv_queue;
  cmd_t            inv_cmd;
  int unsigned     itlb_delay;
  int unsigned     dtlb_delay;
  bit              itlb_sent;
  bit              dtlb_sent;
  bit              itlb_seen;
  bit              dtlb_seen;
  int              retire_queue[$];

  // Completed invalidate with two candidates, and the pairing counts
  bit              pair_pending;
  int              pair_fence;
  int              pair_queue;
  longint unsigned pair_cycle;
  int unsigned     pairs_ambiguous;
  int unsigned     pairs_to_fence;
  int unsigned     pairs_to_queue;
  int unsigned     pairs_not_lowest;
  longint unsigned pairs_wait_max;

  // Staged APB command registers, as software wrote them
  int unsigned     staged_base_lo;
  int unsigned     staged_base_hi;
  int unsigned     staged_len_lo;
  int unsigned     staged_len_hi;
  int unsigned     staged_asid;
  int unsigned     staged_vmid;
  int unsigned     submit_seq;
  bit              apb_busy;

  // Ring link
  logic [FLIT_W:0] link[$];
  int              out_flit_index;
  int              out_command;
  int unsigned     markers_seen;
  int unsigned     commands_sent;
  bit              out_stalled;
  logic [FLIT_W:0] out_stalled_flit;
  int unsigned     resets_seen;
  longint unsigned inv_rise_cycle;

  initial begin
    CPT_REG_ID = cpt_model_register("CPT_REG_ID");
    CPT_REG_NODE_ID = cpt_model_register("CPT_REG_NODE_ID");
    CPT_REG_CMD_BASE_LO = cpt_model_register("CPT_REG_CMD_BASE_LO");
    CPT_REG_CMD_BASE_HI = cpt_model_register("CPT_REG_CMD_BASE_HI");
    CPT_REG_CMD_LEN_LO = cpt_model_register("CPT_REG_CMD_LEN_LO");
    CPT_REG_CMD_LEN_HI = cpt_model_register("CPT_REG_CMD_LEN_HI");
    CPT_REG_CMD_ASID = cpt_model_register("CPT_REG_CMD_ASID");
    CPT_REG_CMD_VMID = cpt_model_register("CPT_REG_CMD_VMID");
    CPT_REG_CMD_OP = cpt_model_register("CPT_REG_CMD_OP");
    CPT_REG_SUBMIT_SEQ = cpt_model_register("CPT_REG_SUBMIT_SEQ");
    CPT_REG_COMPLETE_SEQ = cpt_model_register("CPT_REG_COMPLETE_SEQ");
    CPT_REG_STATUS = cpt_model_register("CPT_REG_STATUS");
    CPT_REG_FAIL_ACK = cpt_model_register("CPT_REG_FAIL_ACK");
    CPT_REG_IRQ_STATUS = cpt_model_register("CPT_REG_IRQ_STATUS");
    CPT_REG_IRQ_ENABLE = cpt_model_register("CPT_REG_IRQ_ENABLE");
    CPT_REG_TIMEOUT = cpt_model_register("CPT_REG_TIMEOUT");
    CPT_REG_ERROR = cpt_model_register("CPT_REG_ERROR");
    CPT_ID_RESET = cpt_model_register("CPT_ID_RESET");
    CPT_CMD_BASE_LO_MASK = cpt_model_register("CPT_CMD_BASE_LO_MASK");
    CPT_CMD_BASE_HI_MASK = cpt_model_register("CPT_CMD_BASE_HI_MASK");
    CPT_CMD_LEN_HI_MASK = cpt_model_register("CPT_CMD_LEN_HI_MASK");
    CPT_CMD_ASID_MASK = cpt_model_register("CPT_CMD_ASID_MASK");
    CPT_CMD_ASID_ALL = cpt_model_register("CPT_CMD_ASID_ALL");
    CPT_CMD_VMID_MASK = cpt_model_register("CPT_CMD_VMID_MASK");
    CPT_CMD_VMID_ALL = cpt_model_register("CPT_CMD_VMID_ALL");
    CPT_CMD_OP_MASK = cpt_model_register("CPT_CMD_OP_MASK");
    CPT_CMD_OP_STAGE_VS = cpt_model_register("CPT_CMD_OP_STAGE_VS");
    CPT_SEQ_MASK = cpt_model_register("CPT_SEQ_MASK");
    CPT_STATUS_QUEUE_COUNT_MASK = cpt_model_register("CPT_STATUS_QUEUE_COUNT_MASK");
    CPT_STATUS_IN_FLIGHT = cpt_model_register("CPT_STATUS_IN_FLIGHT");
    CPT_STATUS_PURGING = cpt_model_register("CPT_STATUS_PURGING");
    CPT_STATUS_FAIL_PENDING = cpt_model_register("CPT_STATUS_FAIL_PENDING");
    CPT_IRQ_COMPLETE = cpt_model_register("CPT_IRQ_COMPLETE");
    CPT_IRQ_FAILED = cpt_model_register("CPT_IRQ_FAILED");
    CPT_IRQ_MASK = cpt_model_register("CPT_IRQ_MASK");
    ack_delay_max = 4;
    ack_delay_fixed = -1;
    link_percent = 80;
    fence_index = -1;
    fence_busy = 0;
    fences_done = 0;
    unmatched = 0;
    inv_active = 0;
    inv_index = -1;
    inv_fence = -1;
    inv_queue = -1;
    inv_cmd = '0;
    pair_pending = 0;
    pair_fence = -1;
    pair_queue = -1;
    pair_cycle = 0;
    pairs_ambiguous = 0;
    pairs_to_fence = 0;
    pairs_to_queue = 0;
    pairs_not_lowest = 0;
    pairs_wait_max = 0;
    itlb_sent = 0;
    dtlb_sent = 0;
    itlb_seen = 0;
    dtlb_seen = 0;
    itlb_delay = 0;
    dtlb_delay = 0;
    out_flit_index = 0;
    out_command = -1;
    markers_seen = 0;
    commands_sent = 0;
    out_stalled = 0;
    out_stalled_flit = '0;
    resets_seen = 0;
    inv_rise_cycle = 0;
    apb_busy = 0;
    clear_staged();
    fence_valid = 0;
    fence_req = '0;
    itlb_inv_ack = 0;
    dtlb_inv_ack = 0;
    psel = 0;
    penable = 0;
    pwrite = 0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
    ring_in_valid = 0;
    ring_in_flit = '0;
    ring_in_start = 0;
    ring_out_ready = 0;
  end

  function automatic void clear_staged();
    staged_base_lo = 0;
    staged_base_hi = 0;
    staged_len_lo = 0;
    staged_len_hi = 0;
    staged_asid = 0;
    staged_vmid = 0;
    submit_seq = 0;
  endfunction

  function automatic int open_commands();
    int count = 0;
    foreach (commands[i]) count += int'(!commands[i].applied && !commands[i].lost);
    return count;
  endfunction

  function automatic bit idle();
    return open_commands() == 0 && !fence_busy && !inv_active && !pair_pending &&
           retire_queue.size() == 0;
  endfunction

  function automatic int add_command(cmd_t cmd, int kind, int unsigned seq);
    command_t record;
    longint unsigned first_page;
    longint unsigned last_page;
    record.cmd = cmd;
    cpt_model_l1_span(cmd_header(cmd), longint'(cmd.first_page), longint'(cmd.last_page),
                      first_page, last_page);
    record.l1_cmd = cmd;
    record.l1_cmd.first_page = first_page[PN_W-1:0];
    record.l1_cmd.last_page = last_page[PN_W-1:0];
    record.kind = kind;
    record.seq = seq;
    record.serial = cpt_model_update_serial();
    record.issue_cycle = cycle;
    record.in_l1 = 0;
    record.applied = 0;
    record.lost = 0;
    record.applied_cycle = 0;
    record.done_cycle = 0;
    commands.push_back(record);
    commands_issued++;
    return commands.size() - 1;
  endfunction

  // Fields that an L1 reads for each opcode must equal the model's, the rest are free
  function automatic bit l1_matches(cmd_t want, cmd_t seen);
    if (seen.op != want.op) return 0;
    case (want.op)
      OP_INV_RANGE, OP_INV_ASID: begin
        if (seen.stage_vs != want.stage_vs || seen.asid_all != want.asid_all) return 0;
        if (!want.asid_all && seen.asid != want.asid) return 0;
        if (want.stage_vs && seen.vmid != want.vmid) return 0;
        if (want.op == OP_INV_RANGE) begin
          return seen.first_page == want.first_page && seen.last_page == want.last_page;
        end
        return seen.first_page[26:0] == '0 && seen.last_page[26:0] == '1;
      end
      OP_INV_GPA: begin
        if (seen.vmid_all != want.vmid_all || (!want.vmid_all && seen.vmid != want.vmid)) return 0;
        return seen.first_page == want.first_page && seen.last_page == want.last_page;
      end
      OP_INV_VMID: return seen.vmid_all == want.vmid_all && (want.vmid_all || seen.vmid == want.vmid);
      default: return 1;
    endcase
  endfunction

  // Reset loses every command the node holds and ends a fence without its done pulse.
  // Reset also empties every TLB, so no old translation survives it.
  function automatic void lose_all();
    foreach (commands[i]) begin
      if (!commands[i].applied) commands[i].lost = 1;
    end
    fence_busy = 0;
    fence_index = -1;
    inv_active = 0;
    pair_pending = 0;
    retire_queue.delete();
    cpt_model_retire_all();
    commands_applied = commands_issued;
    range_reset_cycle = cycle;
  endfunction

  // A command is applied once both L1s have acknowledged its invalidate
  function automatic void command_applied(int index, longint unsigned at_cycle);
    commands[index].in_l1 = 0;
    commands[index].applied = 1;
    commands[index].applied_cycle = at_cycle;
    retire_queue.push_back(index);
  endfunction

  // The engine applies one command at a time, so a completed invalidate with two candidates
  // belonged to the fence when fence_done pulses before the engine raises another invalidate.
  // It belonged to the queue command when another invalidate is raised first, or when that
  // command is forwarded on the ring, which happens only after it is complete here. Its old
  // values are retired only then, so a response accepted in between may still carry them.
  function automatic void settle_pair(bit to_fence);
    int chosen;
    int other;
    if (!pair_pending) return;
    chosen = to_fence ? pair_fence : pair_queue;
    other = to_fence ? pair_queue : pair_fence;
    commands[other].in_l1 = 0;
    command_applied(chosen, pair_cycle);
    if (to_fence) pairs_to_fence++;
    else pairs_to_queue++;
    if (chosen > other) pairs_not_lowest++;
    if (cycle - pair_cycle > pairs_wait_max) pairs_wait_max = cycle - pair_cycle;
    pair_pending = 0;
  endfunction

  // Fence port
  always @(posedge clk) begin
    if (!core_run) begin
      fence_valid <= 0;
    end else begin
      if (fence_valid && fence_ready === 1'b1) begin
        longint unsigned header;
        longint unsigned first_page;
        longint unsigned last_page;
        if (fence_busy) fail("fence accepted while another fence is in progress");
        cpt_model_fence_command(int'(fence_req.kind), fence_req.rs1, int'(fence_req.rs1_zero),
                                int'(fence_req.rs2), int'(fence_req.rs2_zero),
                                int'(ctx.hgatp.vmid), header, first_page, last_page);
        fence_index = add_command(cmd_from_words(header, first_page, last_page), KIND_FENCE, 0);
        fence_busy = 1;
        fence_valid <= 0;
      end
      if ($isunknown(fence_done)) fail("fence_done unknown");
      if (fence_done === 1'b1 && fence_busy && pair_pending && pair_fence == fence_index) begin
        settle_pair(1);
      end
      if (fence_done === 1'b1) begin
        if (!fence_busy) begin
          fail("fence_done without a fence in progress");
        end else if (!commands[fence_index].applied || commands[fence_index].in_l1) begin
          fail($sformatf("fence_done before both L1s acknowledged the fence's invalidate: %s",
                         cmd_text(commands[fence_index].cmd)));
        end
        if (fence_busy) begin
          commands[fence_index].done_cycle = cycle;
          fence_busy = 0;
          fences_done++;
        end
      end
    end
  end

  task automatic fence(fence_kind_e kind, longint unsigned rs1, bit rs1_zero, int unsigned rs2,
                       bit rs2_zero, bit wait_done = 1);
    fence_req_t request;
    int unsigned waited = 0;
    // Inputs change only at a falling edge, as a flop's output would, so that
    // the clock gates of the block see them in the low phase
    do @(negedge clk); while (fence_busy || fence_valid);
    request.kind = kind;
    request.rs1 = rs1_zero ? 64'h0 : rs1;
    request.rs1_zero = rs1_zero;
    request.rs2 = rs2_zero ? '0 : ASID_W'(rs2);
    request.rs2_zero = rs2_zero;
    fence_req = request;
    fence_valid = 1;
    while (fence_valid) @(negedge clk);
    if (!wait_done) return;
    while (fence_busy && core_run) begin
      @(negedge clk);
      if (++waited > 20000) begin
        fail($sformatf("fence %s not done after %0d cycles", cmd_text(commands[fence_index].cmd),
                       waited));
        return;
      end
    end
  endtask

  // L1 invalidate: each L1 acknowledges once after a short random delay
  always @(posedge clk) begin
    bit completed;
    completed = 0;
    if (!core_run) begin
      inv_active = 0;
      itlb_inv_ack <= 0;
      dtlb_inv_ack <= 0;
    end else begin
      if (itlb_inv_ack) itlb_seen = 1;
      if (dtlb_inv_ack) dtlb_seen = 1;
      itlb_inv_ack <= 0;
      dtlb_inv_ack <= 0;
      if ($isunknown(l1_inv_valid)) fail("l1_inv_valid unknown");
      if (fence_done === 1'b1 && fence_busy && pair_pending && pair_fence == fence_index) begin
        settle_pair(1);
      end

      if (inv_active && itlb_seen && dtlb_seen) begin
        // The node has seen both acknowledges at this edge. The command counts as complete
        // from the next cycle on, so that a response taken in this same cycle may still be old.
        completed = 1;
        inv_active = 0;
        if (inv_index >= 0) begin
          command_applied(inv_index, cycle);
        end else if (inv_fence >= 0) begin
          pair_pending = 1;
          pair_fence = inv_fence;
          pair_queue = inv_queue;
          pair_cycle = cycle;
        end
      end else if (inv_active && l1_inv_valid !== 1'b1 && core_steady) begin
        fail("l1_inv_valid dropped before both L1s acknowledged");
        inv_active = 0;
      end else if (inv_active && l1_inv_valid === 1'b1 && l1_inv !== inv_cmd) begin
        fail($sformatf("l1_inv changed while valid: was %s, now %s", cmd_text(inv_cmd),
                       cmd_text(l1_inv)));
      end

      if (!completed && !inv_active && l1_inv_valid === 1'b1) begin
        // A new invalidate without a fence_done since the last one ends that pairing
        settle_pair(0);
        inv_active = 1;
        inv_cmd = l1_inv;
        inv_index = -1;
        inv_fence = -1;
        inv_queue = -1;

        // Candidates: the open fence and the oldest matching queue command
        foreach (commands[i]) begin
          if (!commands[i].applied && !commands[i].lost && !commands[i].in_l1 &&
              l1_matches(commands[i].l1_cmd, l1_inv)) begin
            if (commands[i].kind == KIND_FENCE && inv_fence < 0) inv_fence = i;
            if (commands[i].kind == KIND_QUEUE && inv_queue < 0) inv_queue = i;
          end
        end
        if (inv_fence >= 0 && inv_queue >= 0) begin
          pairs_ambiguous++;
          commands[inv_fence].in_l1 = 1;
          commands[inv_queue].in_l1 = 1;
        end else begin
          inv_index = inv_fence >= 0 ? inv_fence : inv_queue;
          inv_fence = -1;
          inv_queue = -1;
        end
        if (inv_index < 0 && inv_fence < 0) begin
          unmatched++;
          fail($sformatf("l1_inv carries no issued command: %s", cmd_text(l1_inv)));
          foreach (commands[i]) begin
            if (!commands[i].applied && !commands[i].lost) begin
              $display("  open command %0d: %s (L1 form %s)", i, cmd_text(commands[i].cmd),
                       cmd_text(commands[i].l1_cmd));
            end
          end
        end else if (inv_index >= 0) begin
          commands[inv_index].in_l1 = 1;
        end
        itlb_delay = rand_range(0, ack_delay_max);
        dtlb_delay = rand_range(0, ack_delay_max);
        if (ack_delay_fixed >= 0) begin
          itlb_delay = ack_delay_fixed;
          dtlb_delay = ack_delay_fixed;
        end
        inv_rise_cycle = cycle;
        itlb_sent = 0;
        dtlb_sent = 0;
        itlb_seen = 0;
        dtlb_seen = 0;
      end

      if (inv_active) begin
        if (!itlb_sent) begin
          if (itlb_delay == 0) begin
            itlb_inv_ack <= 1;
            itlb_sent = 1;
          end else itlb_delay--;
        end
        if (!dtlb_sent) begin
          if (dtlb_delay == 0) begin
            dtlb_inv_ack <= 1;
            dtlb_sent = 1;
          end else dtlb_delay--;
        end
      end
    end
  end

  // Completed commands retire the old values they cover
  always @(negedge clk) begin
    int index;
    while (retire_queue.size() > 0) begin
      index = retire_queue.pop_front();
      void'(cpt_model_retire(cmd_header(commands[index].cmd), longint'(commands[index].cmd.first_page),
                             longint'(commands[index].cmd.last_page), commands[index].serial));
      done_commands.push_back('{cmd_header(commands[index].cmd),
                                longint'(commands[index].cmd.first_page),
                                longint'(commands[index].cmd.last_page),
                                commands[index].issue_cycle});
      commands_applied++;
    end
  end

  // APB
  task automatic apb_access(bit write, logic [APB_ADDR_W-1:0] address, int unsigned data,
                            output int unsigned read_data, output bit error);
    int unsigned waited = 0;
    while (apb_busy) @(negedge clk);
    apb_busy = 1;
    @(negedge clk);
    psel = 1;
    penable = 0;
    pwrite = write;
    paddr = address;
    pwdata = data;
    pstrb = 4'hf;
    pprot = 3'b000;
    @(negedge clk);
    penable = 1;
    @(posedge clk);
    while (pready !== 1'b1) begin
      if (waited == 0) fail($sformatf("pready low in the access phase at %h", address));
      if (++waited > 16) break;
      @(posedge clk);
    end
    read_data = prdata;
    error = pslverr === 1'b1;
    if (pready === 1'b1 && $isunknown({prdata, pslverr})) begin
      fail($sformatf("APB prdata or pslverr unknown at %h", address));
    end

    // A push takes the next sequence number
    if (write && address == CPT_REG_CMD_OP && !error && core_run) begin
      longint unsigned header;
      longint unsigned first_page;
      longint unsigned last_page;
      cpt_model_apb_command(staged_base_lo, staged_base_hi, staged_len_lo, staged_len_hi,
                            staged_asid, staged_vmid, data, header, first_page, last_page);
      submit_seq = (submit_seq + 1) & CPT_SEQ_MASK;
      void'(add_command(cmd_from_words(header, first_page, last_page), KIND_QUEUE, submit_seq));
    end
    if (write && !error) begin
      case (address)
        CPT_REG_CMD_BASE_LO: staged_base_lo = data & CPT_CMD_BASE_LO_MASK;
        CPT_REG_CMD_BASE_HI: staged_base_hi = data & CPT_CMD_BASE_HI_MASK;
        CPT_REG_CMD_LEN_LO: staged_len_lo = data;
        CPT_REG_CMD_LEN_HI: staged_len_hi = data & CPT_CMD_LEN_HI_MASK;
        CPT_REG_CMD_ASID: staged_asid = data & (CPT_CMD_ASID_MASK | CPT_CMD_ASID_ALL);
        CPT_REG_CMD_VMID: staged_vmid = data & (CPT_CMD_VMID_MASK | CPT_CMD_VMID_ALL);
        default: ;
      endcase
    end
    @(negedge clk);
    psel = 0;
    penable = 0;
    apb_busy = 0;
  endtask

  task automatic apb_write(logic [APB_ADDR_W-1:0] address, int unsigned data);
    int unsigned unused;
    bit error;
    apb_access(1, address, data, unused, error);
    if (error) fail($sformatf("APB write of %h to %h answered PSLVERR", data, address));
  endtask

  task automatic apb_read(logic [APB_ADDR_W-1:0] address, output int unsigned data);
    bit error;
    apb_access(0, address, 0, data, error);
    if (error) fail($sformatf("APB read of %h answered PSLVERR", address));
  endtask

  // Stage and push one command, returning its sequence number
  task automatic push_command(int unsigned op, bit stage_vs, int unsigned asid, bit asid_all,
                              int unsigned vmid, bit vmid_all, longint unsigned base,
                              longint unsigned length, output int unsigned seq);
    apb_write(CPT_REG_CMD_BASE_LO, int'(base[31:0]) & CPT_CMD_BASE_LO_MASK);
    apb_write(CPT_REG_CMD_BASE_HI, int'(base >> 32) & CPT_CMD_BASE_HI_MASK);
    apb_write(CPT_REG_CMD_LEN_LO, int'(length[31:0]));
    apb_write(CPT_REG_CMD_LEN_HI, int'(length >> 32) & CPT_CMD_LEN_HI_MASK);
    apb_write(CPT_REG_CMD_ASID, (asid & CPT_CMD_ASID_MASK) | (asid_all ? CPT_CMD_ASID_ALL : 0));
    apb_write(CPT_REG_CMD_VMID, (vmid & CPT_CMD_VMID_MASK) | (vmid_all ? CPT_CMD_VMID_ALL : 0));
    apb_write(CPT_REG_CMD_OP, (op & CPT_CMD_OP_MASK) | (stage_vs ? CPT_CMD_OP_STAGE_VS : 0));
    seq = submit_seq;
  endtask

  function automatic int find_queued(int unsigned seq);
    for (int i = commands.size() - 1; i >= 0; i--) begin
      if (commands[i].kind == KIND_QUEUE && commands[i].seq == seq && !commands[i].lost) return i;
    end
    return -1;
  endfunction

  // Poll COMPLETE_SEQ until it reaches seq. Everything up to it is then complete everywhere,
  // which on a one-node ring means applied here.
  task automatic wait_complete(int unsigned seq, int unsigned limit = 20000);
    int unsigned complete;
    int unsigned status;
    int unsigned waited = 0;
    int index;
    do begin
      apb_read(CPT_REG_COMPLETE_SEQ, complete);
      complete &= CPT_SEQ_MASK;
      waited += 3;
      if (waited > limit) begin
        apb_read(CPT_REG_STATUS, status);
        fail($sformatf("COMPLETE_SEQ %0d did not reach %0d in %0d cycles, STATUS %h", complete,
                       seq, limit, status));
        return;
      end
    end while (((seq - complete) & CPT_SEQ_MASK) != 0 && ((seq - complete) & CPT_SEQ_MASK) < 16'h8000);
    foreach (commands[i]) begin
      if (commands[i].kind == KIND_QUEUE && !commands[i].lost && !commands[i].applied &&
          ((seq - commands[i].seq) & CPT_SEQ_MASK) < 16'h8000) begin
        fail($sformatf("COMPLETE_SEQ %0d covers command %0d, not yet applied at this node: %s",
                       complete, commands[i].seq, cmd_text(commands[i].cmd)));
      end
    end
    index = find_queued(seq);
    if (index >= 0) commands[index].done_cycle = cycle;
  endtask

  // Ring loop: what the node sends comes back to it through a short link with random stalls
  always @(posedge clk) begin
    bit take;
    take = 0;
    if (ring_in_valid && ring_in_ready === 1'b1) void'(link.pop_front());
    if (ring_out_valid === 1'b1 && ring_out_ready) begin
      check_out_flit(ring_out_flit, ring_out_start);
      link.push_back({ring_out_start, ring_out_flit});
    end
    if ($isunknown(ring_out_valid) && core_run) fail("ring_out_valid unknown");
    if (out_stalled && core_steady &&
        (ring_out_valid !== 1'b1 || {ring_out_start, ring_out_flit} !== out_stalled_flit)) begin
      fail("ring flit withdrawn or changed before ring_out_ready");
    end
    out_stalled = ring_out_valid === 1'b1 && !ring_out_ready && core_run;
    out_stalled_flit = {ring_out_start, ring_out_flit};

    // A flit offered stays offered until taken
    if (!(ring_in_valid && ring_in_ready !== 1'b1)) begin
      if (link.size() > 0 && chance(link_percent)) begin
        ring_in_valid <= 1;
        {ring_in_start, ring_in_flit} <= link[0];
      end else begin
        ring_in_valid <= 0;
      end
    end
    ring_out_ready <= link.size() < LINK_DEPTH && chance(link_percent);
  end

  // Every flit the node sends for its own commands carries what was pushed
  function automatic void check_out_flit(logic [FLIT_W-1:0] flit, logic start);
    if (start) begin
      if (out_flit_index != 0 && out_flit_index != 3) begin
        fail($sformatf("ring start flit after %0d flits of a command", out_flit_index));
      end
      out_flit_index = 1;
      out_command = -1;
      if (flit[63:61] == 3'd0) begin
        markers_seen++;
        out_flit_index = 3;
      end else begin
        if (flit[57:54] != node_id) fail($sformatf("ring header with initiator %0d", flit[57:54]));
        if (flit[7:0] != 0) fail($sformatf("ring header reserved bits %h", flit[7:0]));
        out_command = find_queued(int'(flit[53:38]));
        if (out_command >= 0 && pair_pending && pair_queue == out_command) settle_pair(0);
        if (out_command < 0) begin
          fail($sformatf("ring header for sequence %0d, which was never pushed", flit[53:38]));
        end else begin
          cmd_t want;
          want = commands[out_command].cmd;
          if (flit[63:61] != want.op || flit[60] != want.stage_vs || flit[59] != want.asid_all ||
              flit[58] != want.vmid_all || (!want.asid_all && flit[37:22] != want.asid) ||
              flit[21:8] != want.vmid) begin
            fail($sformatf("ring header %h for %s", flit, cmd_text(want)));
          end
        end
        commands_sent++;
      end
    end else begin
      if (out_flit_index == 0 || out_flit_index >= 3) begin
        fail($sformatf("ring page flit %h without a header", flit));
      end else if (out_command >= 0 && (commands[out_command].cmd.op == OP_INV_RANGE ||
                                         commands[out_command].cmd.op == OP_INV_GPA)) begin
        // Other opcodes ignore base and length, so their page flits are free
        longint unsigned page;
        page = out_flit_index == 1 ? longint'(commands[out_command].cmd.first_page) :
                                     longint'(commands[out_command].cmd.last_page);
        if (flit != page) begin
          fail($sformatf("ring page flit %0d is %h, expected %h", out_flit_index, flit, page));
        end
      end
      out_flit_index++;
    end
  endfunction

  // Reset, at the first edge at which the block is in reset
  bit in_reset = 1'b1;

  always @(posedge clk) begin
    if (!core_run && !in_reset) begin
      lose_all();
      clear_staged();
      out_flit_index = 0;
      resets_seen++;
    end
    in_reset = !core_run;
  end

endmodule
