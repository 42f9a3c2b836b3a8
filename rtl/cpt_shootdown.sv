// Shootdown engine
//
// We take one command at a time, alternating between the fence port and the
// ring node, and hold the front end until its pipeline has been empty for two
// cycles. Then the epoch is bumped and the responses still waiting in their
// slots are noted. The TLBs and walk caches are invalidated while those
// responses drain, and the L1 invalidate goes out once they have all been
// accepted.

module cpt_shootdown
  import cpt_pkg::*;
(
    input logic     clk,
    input logic     rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only hgatp.VMID is read, for HFENCE.VVMA
    input context_t ctx,
    /* verilator lint_on UNUSEDSIGNAL */

    // Fence port
    input  logic       fence_valid,
    output logic       fence_ready,
    input  fence_req_t fence_req,
    output logic       fence_done,

    // Ring or local command
    input  logic ring_sd_cmd_valid,
    output logic sd_ring_cmd_ready,
    input  cmd_t ring_sd_cmd,
    output logic sd_ring_done,

    // Front end
    output logic                 sd_lookup_hold,
    input  logic                 lookup_sd_idle,
    input  logic [NUM_SLOTS-1:0] lookup_sd_resp_pending,
    output logic                 sd_lookup_key_load,
    output logic [     PN_W-1:0] sd_lookup_key_page,

    // Walker and walk caches
    output logic               sd_walker_bump,
    output cmd_t               sd_walker_cmd,
    output logic               sd_walker_wc_inv_valid,
    output logic [NUM_CTX-1:0] sd_walker_wc_inv_ctx,

    // Context table
    output cmd_t               sd_ctx_cmd,
    input  logic [NUM_CTX-1:0] ctx_sd_match,
    input  logic [NUM_CTX-1:0] ctx_sd_vm_match,

    // Page TLB
    output logic      sd_ptlb_inv_valid,
    input  logic      ptlb_sd_inv_ready,
    output ptlb_inv_t sd_ptlb_inv,
    input  logic      ptlb_sd_inv_done,
    input  logic      ptlb_sd_split_possible,

    // Range TLB
    output logic               sd_rtlb_inv_valid,
    output cmd_t               sd_rtlb_inv_cmd,
    output logic [NUM_CTX-1:0] sd_rtlb_ctx_match,
    output logic [NUM_CTX-1:0] sd_rtlb_ctx_vm_match,
    input  logic               rtlb_sd_inv_done,

    // L1 invalidate
    output logic l1_inv_valid,
    output cmd_t l1_inv,
    input  logic itlb_inv_ack,
    input  logic dtlb_inv_ack
);

  // An L1 can hold a piece of a leaf up to 512 GiB, which is 2^27 pages
  localparam int unsigned TERA_PAGE_SHIFT = 27;
  localparam logic [PN_W-1:0] TERA_PAGE_MASK = (PN_W'(1) << TERA_PAGE_SHIFT) - PN_W'(1);
  localparam logic [PN_W-1:0] VA_TOP_PAGE = PN_W'({VPN_W{1'b1}});
  localparam logic [PN_W-1:0] GPA_TOP_PAGE = '1;
  localparam int unsigned FENCE_PAGE_LSB = 12;
  localparam int unsigned GVMA_PAGE_LSB = 10;

  typedef enum logic [2:0] {
    SD_IDLE   = 3'd0,
    SD_DRAIN  = 3'd1,
    SD_BUMP   = 3'd2,
    SD_APPLY  = 3'd3,
    SD_FINISH = 3'd4
  } sd_state_e;

  // Fence mapping
  function automatic cmd_t fence_cmd(input fence_req_t fence, input logic [VMID_W-1:0] vmid);
    cmd_t cmd;
    cmd = '0;
    unique case (fence.kind)
      FENCE_SFENCE_VMA, FENCE_HFENCE_VVMA: begin
        cmd.stage_vs = fence.kind == FENCE_HFENCE_VVMA;
        cmd.vmid = cmd.stage_vs ? vmid : '0;
        cmd.asid_all = fence.rs2_zero;
        cmd.asid = fence.rs2_zero ? '0 : fence.rs2;
        if (fence.rs1_zero) begin
          cmd.op = OP_INV_ASID;
          cmd.last_page = VA_TOP_PAGE;
        end else begin
          cmd.op = OP_INV_RANGE;
          cmd.first_page = PN_W'(fence.rs1[FENCE_PAGE_LSB+:VPN_W]);
          cmd.last_page = cmd.first_page;
        end
      end
      FENCE_HFENCE_GVMA: begin
        cmd.vmid_all = fence.rs2_zero;
        cmd.vmid = fence.rs2_zero ? '0 : fence.rs2[VMID_W-1:0];
        if (fence.rs1_zero) begin
          cmd.op = OP_INV_VMID;
          cmd.last_page = GPA_TOP_PAGE;
        end else begin
          cmd.op = OP_INV_GPA;
          cmd.first_page = fence.rs1[GVMA_PAGE_LSB+:PN_W];
          cmd.last_page = cmd.first_page;
        end
      end
      // The one undefined kind flushes everything to stay safe
      default: begin
        cmd.op = OP_INV_ALL;
        cmd.last_page = GPA_TOP_PAGE;
      end
    endcase
    return cmd;
  endfunction

  // Opcodes 0, 6 and 7 are applied as INV_ALL
  function automatic cmd_t ring_cmd(input cmd_t cmd);
    cmd_t applied;
    applied = cmd;
    if (!(cmd.op inside {OP_INV_RANGE, OP_INV_ASID, OP_INV_GPA, OP_INV_VMID, OP_INV_ALL})) begin
      applied.op = OP_INV_ALL;
    end
    return applied;
  endfunction

  sd_state_e                      state_q;
  sd_state_e                      state_d;
  logic                           engine_free_q;
  logic                           prefer_fence_q;
  logic                           from_fence_q;
  logic                           fence_accept;
  logic                           ring_accept;
  logic                           cmd_accept;
  cmd_t                           cmd_q;
  cmd_t                           cmd_d;

  logic                           idle_prev_q;
  logic                           bump;

  logic           [  NUM_CTX-1:0] match_q;
  logic           [  NUM_CTX-1:0] vm_match_q;
  ptlb_inv_mode_e                 ptlb_mode_q;
  ptlb_inv_mode_e                 ptlb_mode_d;
  logic                           span_short;
  logic                           ptlb_valid_q;
  logic                           ptlb_done_q;
  logic                           rtlb_valid_q;
  logic                           rtlb_done_q;
  logic                           wc_valid_q;

  logic           [NUM_SLOTS-1:0] resp_wait_q;
  logic           [NUM_SLOTS-1:0] resp_wait_d;
  logic                           l1_valid_q;
  logic                           l1_done_q;
  logic                           itlb_acked_q;
  logic                           dtlb_acked_q;
  logic                           l1_acked;
  logic                           apply_done;

  // Source choice
  assign fence_ready = engine_free_q && (prefer_fence_q || !ring_sd_cmd_valid);
  assign sd_ring_cmd_ready = engine_free_q && (!prefer_fence_q || !fence_valid);
  assign fence_accept = fence_valid && fence_ready;
  assign ring_accept = ring_sd_cmd_valid && sd_ring_cmd_ready;
  assign cmd_accept = fence_accept || ring_accept;

  assign cmd_d = fence_accept ? fence_cmd(fence_req, ctx.hgatp.vmid) : ring_cmd(ring_sd_cmd);

  logic cmd_clk;

  cpt_clock_gate u_cmd_gate (
      .clk      (clk),
      .enable   (cmd_accept),
      .gated_clk(cmd_clk)
  );

  always_ff @(posedge cmd_clk) begin
    cmd_q <= cmd_d;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prefer_fence_q <= 1'b0;
      from_fence_q   <= 1'b0;
    end else if (cmd_accept) begin
      prefer_fence_q <= !fence_accept;
      from_fence_q   <= fence_accept;
    end
  end

  // Sequence
  assign bump = state_q == SD_BUMP;

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      SD_IDLE: begin
        if (cmd_accept) begin
          state_d = SD_DRAIN;
        end
      end
      SD_DRAIN: begin
        if (lookup_sd_idle && idle_prev_q) begin
          state_d = SD_BUMP;
        end
      end
      SD_BUMP:   state_d = SD_APPLY;
      SD_APPLY: begin
        if (apply_done) begin
          state_d = SD_FINISH;
        end
      end
      SD_FINISH: state_d = SD_IDLE;
      default:   state_d = SD_IDLE;
    endcase
  end

  // Idle cycles count from the first held cycle, because a request taken in
  // the accept cycle is still on its way into stage 1 then.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q       <= SD_IDLE;
      engine_free_q <= 1'b0;
      idle_prev_q   <= 1'b0;
    end else begin
      state_q       <= state_d;
      engine_free_q <= state_d == SD_IDLE;
      idle_prev_q   <= (state_q == SD_DRAIN) && lookup_sd_idle;
    end
  end

  // Context masks and probe choice, taken at the bump
  assign span_short = (cmd_q.last_page >= cmd_q.first_page) &&
      ((cmd_q.last_page - cmd_q.first_page) < PN_W'(PROBE_MAX_PAGES));

  always_comb begin
    if (cmd_q.op == OP_INV_ALL) begin
      ptlb_mode_d = PTLB_INV_CLEAR;
    end else if ((cmd_q.op == OP_INV_RANGE) && span_short &&
                 (!cmd_q.stage_vs || !ptlb_sd_split_possible)) begin
      ptlb_mode_d = PTLB_INV_PROBE;
    end else begin
      ptlb_mode_d = PTLB_INV_SCAN;
    end
  end

  logic match_clk;

  cpt_clock_gate u_match_gate (
      .clk      (clk),
      .enable   (bump),
      .gated_clk(match_clk)
  );

  always_ff @(posedge match_clk) begin
    match_q    <= ctx_sd_match;
    vm_match_q <= ctx_sd_vm_match;
  end

  // Range TLB, walk caches and page TLB
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ptlb_mode_q  <= PTLB_INV_SCAN;
      ptlb_valid_q <= 1'b0;
      ptlb_done_q  <= 1'b0;
      rtlb_valid_q <= 1'b0;
      rtlb_done_q  <= 1'b0;
      wc_valid_q   <= 1'b0;
    end else begin
      rtlb_valid_q <= bump;
      wc_valid_q   <= bump;
      if (bump) begin
        ptlb_mode_q  <= ptlb_mode_d;
        ptlb_valid_q <= 1'b1;
        ptlb_done_q  <= 1'b0;
        rtlb_done_q  <= 1'b0;
      end else begin
        if (ptlb_sd_inv_ready) begin
          ptlb_valid_q <= 1'b0;
        end
        if (ptlb_sd_inv_done) begin
          ptlb_done_q <= 1'b1;
        end
        if (rtlb_sd_inv_done) begin
          rtlb_done_q <= 1'b1;
        end
      end
    end
  end

  assign sd_ptlb_inv_valid = ptlb_valid_q;
  assign sd_ptlb_inv = '{
          mode: ptlb_mode_q,
          cmd: cmd_q,
          ctx_match: match_q,
          ctx_vm_match: vm_match_q
      };

  // The range TLB compares against the front end's key register, so we load
  // the last page there in the bump cycle and the first page in the next
  assign sd_lookup_key_load = bump || rtlb_valid_q;
  assign sd_lookup_key_page = rtlb_valid_q ? cmd_q.first_page : cmd_q.last_page;

  assign sd_rtlb_inv_valid = rtlb_valid_q;
  assign sd_rtlb_inv_cmd = cmd_q;
  assign sd_rtlb_ctx_match = match_q;
  assign sd_rtlb_ctx_vm_match = vm_match_q;

  assign sd_walker_wc_inv_valid = wc_valid_q;

  always_comb begin
    unique case (cmd_q.op)
      OP_INV_RANGE, OP_INV_ASID: begin
        sd_walker_wc_inv_ctx = cmd_q.asid_all ? vm_match_q : match_q;
      end
      OP_INV_GPA, OP_INV_VMID: sd_walker_wc_inv_ctx = vm_match_q;
      default: sd_walker_wc_inv_ctx = '1;
    endcase
  end

  // Response drain and L1 invalidate. A slot counts only if it held a
  // response at the start of the bump cycle and is still waiting, so a walk
  // answered after the bump cannot hold the invalidate back.
  always_comb begin
    if (bump) begin
      resp_wait_d = lookup_sd_resp_pending;
    end else begin
      resp_wait_d = resp_wait_q & lookup_sd_resp_pending;
    end
  end

  assign l1_acked = l1_valid_q && (itlb_acked_q || itlb_inv_ack) && (dtlb_acked_q || dtlb_inv_ack);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      resp_wait_q  <= '0;
      l1_valid_q   <= 1'b0;
      l1_done_q    <= 1'b0;
      itlb_acked_q <= 1'b0;
      dtlb_acked_q <= 1'b0;
    end else begin
      resp_wait_q <= resp_wait_d;
      if (bump) begin
        l1_done_q <= 1'b0;
      end else if (l1_acked) begin
        l1_done_q <= 1'b1;
      end
      if (l1_acked) begin
        l1_valid_q <= 1'b0;
      end else if ((bump || ((state_q == SD_APPLY) && !l1_valid_q && !l1_done_q)) &&
                   (resp_wait_d == '0)) begin
        l1_valid_q <= 1'b1;
      end
      if (!l1_valid_q || l1_acked) begin
        itlb_acked_q <= 1'b0;
        dtlb_acked_q <= 1'b0;
      end else begin
        itlb_acked_q <= itlb_acked_q || itlb_inv_ack;
        dtlb_acked_q <= dtlb_acked_q || dtlb_inv_ack;
      end
    end
  end

  assign l1_inv_valid = l1_valid_q;

  always_comb begin
    l1_inv = cmd_q;
    if (cmd_q.op inside {OP_INV_RANGE, OP_INV_ASID}) begin
      l1_inv.first_page = cmd_q.first_page & ~TERA_PAGE_MASK;
      l1_inv.last_page  = cmd_q.last_page | TERA_PAGE_MASK;
    end
  end

  // Completion
  assign apply_done = (ptlb_done_q || ptlb_sd_inv_done) && (rtlb_done_q || rtlb_sd_inv_done) &&
      (l1_done_q || l1_acked);

  assign fence_done = (state_q == SD_FINISH) && from_fence_q;
  assign sd_ring_done = (state_q == SD_FINISH) && !from_fence_q;

  // Shared outputs
  assign sd_lookup_hold = state_q != SD_IDLE;
  assign sd_walker_bump = bump;
  assign sd_walker_cmd = cmd_q;
  assign sd_ctx_cmd = cmd_q;

endmodule
