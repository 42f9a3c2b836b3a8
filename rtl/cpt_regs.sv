// APB register block
//
// Decodes APB4 accesses, holds the staged shootdown command and pushes it to
// the ring node when CMD_OP is written. It keeps the sequence numbers software
// sees: COMPLETE_SEQ follows the node's in-order retirements one step per
// cycle and stops below a failed command until FAIL_ACK. Retirements past a
// pending failure are remembered in a small map indexed by sequence number, so
// we refuse a push once SEQ_WINDOW commands are past COMPLETE_SEQ.

module cpt_regs
  import cpt_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic                  psel,
    input  logic                  penable,
    input  logic                  pwrite,
    input  logic [APB_ADDR_W-1:0] paddr,
    input  logic [APB_DATA_W-1:0] pwdata,
    // Every write is a full word and the protection type is not checked
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [           3:0] pstrb,
    input  logic [           2:0] pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [APB_DATA_W-1:0] prdata,
    output logic                  pready,
    output logic                  pslverr,

    input logic [NODE_W-1:0] node_id,

    output logic                   regs_ring_push_valid,
    input  logic                   ring_regs_push_ready,
    output cmd_t                   regs_ring_push_cmd,
    output logic [      SEQ_W-1:0] regs_ring_push_seq,
    output logic [RING_TIME_W-1:0] regs_ring_timeout,

    input logic             ring_regs_retire_valid,
    input logic [SEQ_W-1:0] ring_regs_retire_seq,
    input logic             ring_regs_retire_failed,
    input logic [      2:0] ring_regs_queue_count,
    input logic             ring_regs_in_flight,
    input logic             ring_regs_purging,

    input logic [2:0] rwalk_regs_error,
    input logic [1:0] ring_regs_error,

    output logic irq
);

  localparam int unsigned SEQ_WINDOW = 8;
  localparam int unsigned WINDOW_W = $clog2(SEQ_WINDOW);
  localparam int unsigned IRQ_W = 3;
  localparam int unsigned ERROR_W = 5;
  localparam int unsigned LEN_W = 51;
  localparam int unsigned SUM_LOW_W = 20;
  localparam int unsigned SUM_HIGH_W = PN_W + 2 - SUM_LOW_W;
  localparam logic [APB_DATA_W-1:0] ID_VALUE = 32'h4354_0100;

  // Register offsets
  localparam int unsigned WORD_MSB = 6;
  localparam logic [APB_ADDR_W-1:0] ADDR_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] ADDR_NODE_ID = 12'h004;
  localparam logic [APB_ADDR_W-1:0] ADDR_CMD_BASE_LO = 12'h010;
  localparam logic [APB_ADDR_W-1:0] ADDR_CMD_BASE_HI = 12'h014;
  localparam logic [APB_ADDR_W-1:0] ADDR_CMD_LEN_LO = 12'h018;
  localparam logic [APB_ADDR_W-1:0] ADDR_CMD_LEN_HI = 12'h01C;
  localparam logic [APB_ADDR_W-1:0] ADDR_CMD_ASID = 12'h020;
  localparam logic [APB_ADDR_W-1:0] ADDR_CMD_VMID = 12'h024;
  localparam logic [APB_ADDR_W-1:0] ADDR_CMD_OP = 12'h028;
  localparam logic [APB_ADDR_W-1:0] ADDR_SUBMIT_SEQ = 12'h030;
  localparam logic [APB_ADDR_W-1:0] ADDR_COMPLETE_SEQ = 12'h034;
  localparam logic [APB_ADDR_W-1:0] ADDR_STATUS = 12'h038;
  localparam logic [APB_ADDR_W-1:0] ADDR_FAIL_ACK = 12'h03C;
  localparam logic [APB_ADDR_W-1:0] ADDR_IRQ_STATUS = 12'h040;
  localparam logic [APB_ADDR_W-1:0] ADDR_IRQ_ENABLE = 12'h044;
  localparam logic [APB_ADDR_W-1:0] ADDR_TIMEOUT = 12'h048;
  localparam logic [APB_ADDR_W-1:0] ADDR_ERROR = 12'h04C;

  typedef enum logic [2:0] {
    ACCESS_RO,
    ACCESS_RW,
    ACCESS_WO,
    ACCESS_W1C,
    ACCESS_NONE
  } access_type_e;

  logic                           apb_ready_q;
  logic                           apb_access;
  logic                           apb_read;
  logic                           apb_write;
  access_type_e                   access_type;
  logic                           write_refused;
  logic                           apb_error;
  logic                           write_ok;
  logic         [ APB_DATA_W-1:0] read_data;

  logic         [           19:0] base_lo_q;
  logic         [           17:0] base_hi_q;
  logic         [           31:0] len_lo_q;
  logic         [           18:0] len_hi_q;
  logic                           len_lo_zero_q;
  logic                           len_offset_zero_q;
  logic                           len_hi_zero_q;
  logic                           asid_all_q;
  logic         [     ASID_W-1:0] asid_q;
  logic                           vmid_all_q;
  logic         [     VMID_W-1:0] vmid_q;
  logic                           base_lo_write;
  logic                           base_hi_write;
  logic                           len_lo_write;
  logic                           len_hi_write;
  logic                           asid_write;
  logic                           vmid_write;
  logic                           timeout_write;
  logic                           base_lo_clk;
  logic                           base_hi_clk;
  logic                           len_lo_clk;
  logic                           len_hi_clk;
  logic                           asid_clk;
  logic                           vmid_clk;
  logic                           timeout_clk;
  logic         [RING_TIME_W-1:0] timeout_q;

  cmd_op_e                        push_op;
  logic                           push_op_known;
  logic                           push_allowed;
  logic                           op_write;
  logic         [     LEN_W-13:0] length_pages;
  logic         [       PN_W+1:0] last_page_sum;
  logic         [       PN_W+1:0] sum_plain;
  logic         [       PN_W+1:0] sum_carry;
  logic         [    SUM_LOW_W:0] sum_low;
  logic         [    SUM_LOW_W:0] sum_low_q;
  logic                           sum_low_load;
  logic                           sum_low_clk;
  logic         [ SUM_HIGH_W-1:0] sum_high;
  logic         [       PN_W-1:0] base_page;
  logic         [       PN_W-1:0] first_page;
  logic         [       PN_W-1:0] last_page;

  logic         [      SEQ_W-1:0] submit_seq_q;
  logic         [      SEQ_W-1:0] complete_seq_q;
  logic         [     WINDOW_W:0] retired_ahead_q;
  logic         [     WINDOW_W:0] retired_ahead_kept;
  logic         [      SEQ_W-1:0] next_complete_seq;
  logic         [      SEQ_W-1:0] window_used;
  logic         [ SEQ_WINDOW-1:0] failed_map_q;
  logic                           fail_pending_q;
  logic                           fail_ack;
  logic                           complete_step;
  logic                           fail_step;
  logic                           next_failed;

  logic         [      IRQ_W-1:0] irq_status_q;
  logic         [      IRQ_W-1:0] irq_enable_q;
  logic         [      IRQ_W-1:0] irq_set;
  logic         [      IRQ_W-1:0] irq_clear;
  logic         [    ERROR_W-1:0] error_q;
  logic         [    ERROR_W-1:0] error_set;
  logic         [    ERROR_W-1:0] error_clear;
  logic         [ APB_DATA_W-1:0] status_value;

  // APB handshake
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_ready_q <= 1'b0;
    end else begin
      apb_ready_q <= 1'b1;
    end
  end

  assign pready = apb_ready_q;
  assign apb_access = psel & penable & apb_ready_q;
  assign apb_read = apb_access & !pwrite;
  assign apb_write = apb_access & pwrite;

  // Decode
  always_comb begin
    unique case (paddr)
      ADDR_ID, ADDR_NODE_ID, ADDR_SUBMIT_SEQ, ADDR_COMPLETE_SEQ, ADDR_STATUS: begin
        access_type = ACCESS_RO;
      end
      ADDR_CMD_BASE_LO, ADDR_CMD_BASE_HI, ADDR_CMD_LEN_LO, ADDR_CMD_LEN_HI, ADDR_CMD_ASID,
          ADDR_CMD_VMID, ADDR_IRQ_ENABLE, ADDR_TIMEOUT: begin
        access_type = ACCESS_RW;
      end
      ADDR_CMD_OP, ADDR_FAIL_ACK: access_type = ACCESS_WO;
      ADDR_IRQ_STATUS, ADDR_ERROR: access_type = ACCESS_W1C;
      default: access_type = ACCESS_NONE;
    endcase
  end

  assign write_refused = (access_type == ACCESS_RO) ||
      ((paddr == ADDR_CMD_OP) && !(push_op_known && push_allowed));
  assign apb_error = apb_access && ((access_type == ACCESS_NONE) || (pwrite && write_refused));
  assign write_ok = apb_write & !apb_error;
  assign pslverr = apb_error;

  // Staging registers
  assign base_lo_write = write_ok && (paddr == ADDR_CMD_BASE_LO);
  assign base_hi_write = write_ok && (paddr == ADDR_CMD_BASE_HI);
  assign len_lo_write = write_ok && (paddr == ADDR_CMD_LEN_LO);
  assign len_hi_write = write_ok && (paddr == ADDR_CMD_LEN_HI);
  assign asid_write = write_ok && (paddr == ADDR_CMD_ASID);
  assign vmid_write = write_ok && (paddr == ADDR_CMD_VMID);
  assign timeout_write = write_ok && (paddr == ADDR_TIMEOUT);

  cpt_clock_gate u_base_lo_gate (
      .clk      (clk),
      .enable   (base_lo_write),
      .gated_clk(base_lo_clk)
  );

  cpt_clock_gate u_base_hi_gate (
      .clk      (clk),
      .enable   (base_hi_write),
      .gated_clk(base_hi_clk)
  );

  cpt_clock_gate u_len_lo_gate (
      .clk      (clk),
      .enable   (len_lo_write),
      .gated_clk(len_lo_clk)
  );

  cpt_clock_gate u_len_hi_gate (
      .clk      (clk),
      .enable   (len_hi_write),
      .gated_clk(len_hi_clk)
  );

  cpt_clock_gate u_asid_gate (
      .clk      (clk),
      .enable   (asid_write),
      .gated_clk(asid_clk)
  );

  cpt_clock_gate u_vmid_gate (
      .clk      (clk),
      .enable   (vmid_write),
      .gated_clk(vmid_clk)
  );

  cpt_clock_gate u_timeout_gate (
      .clk      (clk),
      .enable   (timeout_write),
      .gated_clk(timeout_clk)
  );

  always_ff @(posedge base_lo_clk or negedge rst_n) begin
    if (!rst_n) base_lo_q <= '0;
    else base_lo_q <= pwdata[31:12];
  end

  always_ff @(posedge base_hi_clk or negedge rst_n) begin
    if (!rst_n) base_hi_q <= '0;
    else base_hi_q <= pwdata[17:0];
  end

  // Zero flags of the length are kept with it, to take the wide compares
  // off the push path
  always_ff @(posedge len_lo_clk or negedge rst_n) begin
    if (!rst_n) begin
      len_lo_q <= '0;
      len_lo_zero_q <= 1'b1;
      len_offset_zero_q <= 1'b1;
    end else begin
      len_lo_q <= pwdata;
      len_lo_zero_q <= pwdata == '0;
      len_offset_zero_q <= pwdata[11:0] == '0;
    end
  end

  always_ff @(posedge len_hi_clk or negedge rst_n) begin
    if (!rst_n) begin
      len_hi_q <= '0;
      len_hi_zero_q <= 1'b1;
    end else begin
      len_hi_q <= pwdata[18:0];
      len_hi_zero_q <= pwdata[18:0] == '0;
    end
  end

  always_ff @(posedge asid_clk or negedge rst_n) begin
    if (!rst_n) begin
      asid_all_q <= 1'b0;
      asid_q <= '0;
    end else begin
      asid_all_q <= pwdata[16];
      asid_q <= pwdata[ASID_W-1:0];
    end
  end

  always_ff @(posedge vmid_clk or negedge rst_n) begin
    if (!rst_n) begin
      vmid_all_q <= 1'b0;
      vmid_q <= '0;
    end else begin
      vmid_all_q <= pwdata[16];
      vmid_q <= pwdata[VMID_W-1:0];
    end
  end

  always_ff @(posedge timeout_clk or negedge rst_n) begin
    if (!rst_n) timeout_q <= '0;
    else timeout_q <= pwdata[RING_TIME_W-1:0];
  end

  assign regs_ring_timeout = timeout_q;

  // Command built from the staging registers
  assign push_op = cmd_op_e'(pwdata[2:0]);
  assign push_op_known = push_op inside {OP_INV_RANGE, OP_INV_ASID, OP_INV_GPA, OP_INV_VMID,
                                         OP_INV_ALL};
  assign window_used = submit_seq_q - complete_seq_q;
  assign push_allowed = ring_regs_push_ready && (window_used < SEQ_W'(SEQ_WINDOW));
  assign op_write = write_ok && (paddr == ADDR_CMD_OP);

  assign length_pages = {len_hi_q, len_lo_q[31:12]};
  assign base_page = {base_hi_q, base_lo_q};

  // Last page of base + length - 1, in pages two bits wider than a page
  // number, so a carry past the top of the address space saturates. Adding
  // all ones is folded into a carry-save step. Synthesis builds ripple adders,
  // and 40 bits of ripple do not fit in one cycle before the queue, so the low
  // half is summed in the setup phase of every transfer and registered with
  // its carry, and the high half is summed in the access phase. The staging
  // registers cannot change between the two phases.
  assign sum_plain = ~((PN_W + 2)'(base_page) ^ (PN_W + 2)'(length_pages));
  assign sum_carry = {(PN_W + 1)'(base_page) | length_pages, 1'b0};
  assign sum_low = {1'b0, sum_plain[SUM_LOW_W-1:0]} + {1'b0, sum_carry[SUM_LOW_W-1:0]} +
      (SUM_LOW_W + 1)'(!len_offset_zero_q);
  assign sum_low_load = psel && !penable;

  cpt_clock_gate u_sum_low_gate (
      .clk      (clk),
      .enable   (sum_low_load),
      .gated_clk(sum_low_clk)
  );

  always_ff @(posedge sum_low_clk or negedge rst_n) begin
    if (!rst_n) sum_low_q <= '0;
    else sum_low_q <= sum_low;
  end

  assign sum_high = sum_plain[PN_W+1:SUM_LOW_W] + sum_carry[PN_W+1:SUM_LOW_W] +
      SUM_HIGH_W'(sum_low_q[SUM_LOW_W]);
  assign last_page_sum = {sum_high, sum_low_q[SUM_LOW_W-1:0]};

  always_comb begin
    first_page = '0;
    last_page  = '1;
    if (push_op inside {OP_INV_RANGE, OP_INV_GPA}) begin
      first_page = (push_op == OP_INV_RANGE) ? {2'b00, base_page[VPN_W-1:0]} : base_page;
      if (len_lo_zero_q && len_hi_zero_q) begin
        last_page = first_page;
      end else if (last_page_sum[PN_W+1:PN_W] == '0) begin
        last_page = last_page_sum[PN_W-1:0];
      end
    end
  end

  assign regs_ring_push_valid = op_write;
  assign regs_ring_push_seq = submit_seq_q + 1'b1;
  assign regs_ring_push_cmd = '{
          op: push_op,
          stage_vs: pwdata[4],
          asid_all: asid_all_q,
          vmid_all: vmid_all_q,
          asid: asid_q,
          vmid: vmid_q,
          first_page: first_page,
          last_page: last_page
      };

  // Sequence numbers
  assign fail_ack = write_ok && (paddr == ADDR_FAIL_ACK) && pwdata[0] && fail_pending_q;
  assign next_complete_seq = complete_seq_q + 1'b1;
  assign next_failed = failed_map_q[next_complete_seq[WINDOW_W-1:0]];
  assign complete_step = !fail_pending_q && (retired_ahead_q != '0) && !next_failed;
  assign fail_step = !fail_pending_q && (retired_ahead_q != '0) && next_failed;

  // A retirement arrives late in the cycle from the ring node, so it only
  // picks between two counts formed without it
  assign retired_ahead_kept = retired_ahead_q - (WINDOW_W + 1)'(fail_ack || complete_step);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      submit_seq_q <= '0;
      complete_seq_q <= '0;
      retired_ahead_q <= '0;
      failed_map_q <= '0;
      fail_pending_q <= 1'b0;
    end else begin
      if (op_write) begin
        submit_seq_q <= regs_ring_push_seq;
      end

      if (ring_regs_retire_valid) begin
        failed_map_q[ring_regs_retire_seq[WINDOW_W-1:0]] <= ring_regs_retire_failed;
      end

      // Retired commands not yet past COMPLETE_SEQ; the ring node retires in order
      retired_ahead_q <= ring_regs_retire_valid ? retired_ahead_kept + 1'b1 : retired_ahead_kept;

      if (fail_ack) begin
        complete_seq_q <= next_complete_seq;
        fail_pending_q <= 1'b0;
      end else if (complete_step) begin
        complete_seq_q <= next_complete_seq;
      end else if (fail_step) begin
        fail_pending_q <= 1'b1;
      end
    end
  end

  // Interrupts and error bits; a new event wins over a clear in the same cycle
  assign error_set = {ring_regs_error, rwalk_regs_error};
  assign error_clear = (write_ok && (paddr == ADDR_ERROR)) ? pwdata[ERROR_W-1:0] : '0;
  assign irq_set = {error_set != '0, fail_step, complete_step};
  assign irq_clear = (write_ok && (paddr == ADDR_IRQ_STATUS)) ? pwdata[IRQ_W-1:0] : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_q      <= '0;
      irq_status_q <= '0;
      irq_enable_q <= '0;
    end else begin
      error_q      <= (error_q & ~error_clear) | error_set;
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_set;
      if (write_ok && (paddr == ADDR_IRQ_ENABLE)) begin
        irq_enable_q <= pwdata[IRQ_W-1:0];
      end
    end
  end

  assign irq = |(irq_status_q & irq_enable_q);

  // Status
  assign status_value = {
    fail_pending_q ? next_complete_seq : SEQ_W'(0),
    9'd0,
    fail_pending_q,
    ring_regs_purging,
    ring_regs_in_flight,
    !push_allowed,
    ring_regs_queue_count
  };

  // Read data, decoded on the word index alone. An unmapped address gets
  // PSLVERR, so its data is don't-care.
  always_comb begin
    read_data = '0;
    unique case (paddr[WORD_MSB:2])
      ADDR_ID[WORD_MSB:2]: read_data = ID_VALUE;
      ADDR_NODE_ID[WORD_MSB:2]: read_data = APB_DATA_W'(node_id);
      ADDR_CMD_BASE_LO[WORD_MSB:2]: read_data = {base_lo_q, 12'h000};
      ADDR_CMD_BASE_HI[WORD_MSB:2]: read_data = APB_DATA_W'(base_hi_q);
      ADDR_CMD_LEN_LO[WORD_MSB:2]: read_data = len_lo_q;
      ADDR_CMD_LEN_HI[WORD_MSB:2]: read_data = APB_DATA_W'(len_hi_q);
      ADDR_CMD_ASID[WORD_MSB:2]: read_data = APB_DATA_W'({asid_all_q, asid_q});
      ADDR_CMD_VMID[WORD_MSB:2]: read_data = APB_DATA_W'({vmid_all_q, 2'b00, vmid_q});
      ADDR_SUBMIT_SEQ[WORD_MSB:2]: read_data = APB_DATA_W'(submit_seq_q);
      ADDR_COMPLETE_SEQ[WORD_MSB:2]: read_data = APB_DATA_W'(complete_seq_q);
      ADDR_STATUS[WORD_MSB:2]: read_data = status_value;
      ADDR_IRQ_STATUS[WORD_MSB:2]: read_data = APB_DATA_W'(irq_status_q);
      ADDR_IRQ_ENABLE[WORD_MSB:2]: read_data = APB_DATA_W'(irq_enable_q);
      ADDR_TIMEOUT[WORD_MSB:2]: read_data = APB_DATA_W'(timeout_q);
      ADDR_ERROR[WORD_MSB:2]: read_data = APB_DATA_W'(error_q);
      default: read_data = '0;
    endcase
  end

  assign prdata = apb_read ? read_data : '0;

endmodule
