// Persist-ordering controller APB register block
//
// Decodes APB4 accesses with zero wait states and holds the configuration that
// ingress and egress read: ORDER_ENABLE, the four windows and the watchdog
// limit. RESUME and DRAIN leave as one-cycle pulses in the cycle after the APB
// transfer, and we keep DRAIN_BUSY here so that a second DRAIN is refused in
// the access phase. Status, the error log, interrupts and counters are built
// from events and state of the other units.

module cpt_persist_regs
  import cpt_persist_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic                   psel,
    input  logic                   penable,
    input  logic                   pwrite,
    input  logic [PAPB_ADDR_W-1:0] paddr,
    input  logic [PAPB_DATA_W-1:0] pwdata,
    input  logic [            3:0] pstrb,
    // The protection type is not checked
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [            2:0] pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [PAPB_DATA_W-1:0] prdata,
    output logic                   pready,
    output logic                   pslverr,

    output logic                      regs_ingress_order_enable,
    output window_t [NUM_WINDOWS-1:0] regs_ingress_windows,
    output logic    [  TIMEOUT_W-1:0] regs_egress_timeout,

    output logic regs_epoch_resume,
    output logic regs_epoch_drain,

    input logic                      epoch_regs_hold,
    input logic       [PEPOCH_W-1:0] epoch_regs_current_epoch,
    input logic       [PEPOCH_W-1:0] epoch_regs_drained_epoch,
    input logic       [ QUEUE_W-1:0] epoch_regs_open_barriers,
    input logic                      epoch_regs_drain_done,
    input logic                      epoch_regs_drain_error,
    input logic                      epoch_regs_log_valid,
    input error_log_t                epoch_regs_log,

    input logic                 egress_regs_timeout,
    input logic                 ingress_regs_malformed,
    input logic                 egress_regs_unexpected_b,
    input logic [PAXI_ID_W-1:0] egress_regs_unexpected_b_id,

    input logic       ingress_regs_persist_write,
    input logic [1:0] epoch_regs_barriers,
    input logic       egress_regs_discarded,
    input logic       egress_regs_bus_error,

    output logic irq
);

  localparam logic [PAPB_DATA_W-1:0] ID_VALUE = 32'h504F_4301;
  localparam int unsigned IRQ_W = 5;
  localparam int unsigned PAGE_LO_W = 32;
  localparam int unsigned PAGE_HI_W = PAGE_NUM_W - PAGE_LO_W;
  localparam int unsigned WINDOW_ENABLE_BIT = 31;

  // Register offsets
  localparam logic [PAPB_ADDR_W-1:0] ADDR_ID = 12'h000;
  localparam logic [PAPB_ADDR_W-1:0] ADDR_CONTROL = 12'h004;
  localparam logic [PAPB_ADDR_W-1:0] ADDR_STATUS = 12'h008;
  localparam logic [PAPB_ADDR_W-1:0] ADDR_COMMAND = 12'h00C;
  localparam logic [PAPB_ADDR_W-1:0] ADDR_IRQ_STATUS = 12'h010;
  localparam logic [PAPB_ADDR_W-1:0] ADDR_IRQ_ENABLE = 12'h014;
  localparam logic [PAPB_ADDR_W-1:0] ADDR_TIMEOUT = 12'h018;
  localparam logic [PAPB_ADDR_W-1:0] ADDR_ERROR_LOG = 12'h01C;
  localparam logic [PAPB_ADDR_W-1:0] ADDR_PERSIST_WRITES = 12'h020;
  localparam logic [PAPB_ADDR_W-1:0] ADDR_BARRIERS = 12'h024;
  localparam logic [PAPB_ADDR_W-1:0] ADDR_DISCARDED = 12'h028;
  localparam logic [PAPB_ADDR_W-1:0] ADDR_ERRORS = 12'h02C;
  localparam logic [PAPB_ADDR_W-1:0] ADDR_WINDOW_FIRST = 12'h040;
  localparam logic [PAPB_ADDR_W-1:0] ADDR_WINDOW_LAST = 12'h07C;

  // Word index inside a window's 16 bytes
  localparam logic [1:0] WINDOW_BASE_LO = 2'd0;
  localparam logic [1:0] WINDOW_BASE_HI = 2'd1;
  localparam logic [1:0] WINDOW_LIMIT_LO = 2'd2;
  localparam logic [1:0] WINDOW_LIMIT_HI = 2'd3;

  // Interrupt bits
  localparam int unsigned IRQ_WRITE_ERROR = 0;
  localparam int unsigned IRQ_TIMEOUT = 1;
  localparam int unsigned IRQ_DRAIN_DONE = 2;
  localparam int unsigned IRQ_MALFORMED = 3;
  localparam int unsigned IRQ_UNEXPECTED_B = 4;

  // Command bits
  localparam int unsigned COMMAND_RESUME = 0;
  localparam int unsigned COMMAND_DRAIN = 1;

  typedef enum logic [2:0] {
    ACCESS_RO,
    ACCESS_RW,
    ACCESS_WO,
    ACCESS_W1C,
    ACCESS_NONE
  } access_type_e;

  logic                                   apb_ready_q;
  logic                                   apb_access;
  logic                                   apb_read;
  logic                                   apb_write;
  access_type_e                           access_type;
  logic                                   window_address;
  logic         [$clog2(NUM_WINDOWS)-1:0] window_index;
  logic         [                    1:0] window_word;
  logic                                   command_write;
  logic                                   drain_request;
  logic                                   resume_request;
  logic                                   write_refused;
  logic                                   apb_error;
  logic                                   write_ok;
  logic         [        PAPB_DATA_W-1:0] read_data;

  logic                                   order_enable_q;
  logic         [          TIMEOUT_W-1:0] timeout_q;
  logic         [              IRQ_W-1:0] irq_enable_q;
  logic         [              IRQ_W-1:0] irq_status_q;
  logic         [              IRQ_W-1:0] irq_set;
  logic         [              IRQ_W-1:0] irq_clear;
  logic         [          PAGE_LO_W-1:0] base_lo_q             [NUM_WINDOWS];
  logic         [          PAGE_HI_W-1:0] base_hi_q             [NUM_WINDOWS];
  logic         [          PAGE_LO_W-1:0] limit_lo_q            [NUM_WINDOWS];
  logic         [          PAGE_HI_W-1:0] limit_hi_q            [NUM_WINDOWS];
  logic         [        NUM_WINDOWS-1:0] window_enable_q;
  logic         [        PAPB_DATA_W-1:0] window_read           [NUM_WINDOWS] [4];

  logic                                   control_write;
  logic                                   timeout_write;
  logic                                   irq_enable_write;
  logic                                   irq_status_write;
  logic                                   log_write;
  logic                                   log_clear;

  logic                                   resume_q;
  logic                                   drain_q;
  logic                                   drain_busy_q;
  logic                                   drain_done_q;
  logic                                   drain_error_q;
  logic                                   timeout_seen_q;
  logic         [        PAPB_DATA_W-1:0] status_value;

  logic                                   log_valid_q;
  error_log_t                             log_q;
  logic                                   log_open;
  logic                                   log_capture;
  logic                                   unexpected_capture;
  logic                                   unexpected_q;
  logic         [          PAXI_ID_W-1:0] unexpected_id_q;
  logic         [        PAPB_DATA_W-1:0] log_value;

  logic                                   persist_write_event_q;
  logic         [                    1:0] barrier_events_q;
  logic                                   discard_event_q;
  logic                                   bus_error_event_q;
  logic         [          COUNTER_W-1:0] persist_writes_q;
  logic         [          COUNTER_W-1:0] barriers_q;
  logic         [          COUNTER_W-1:0] discarded_q;
  logic         [          COUNTER_W-1:0] errors_q;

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
  assign window_address = (paddr >= ADDR_WINDOW_FIRST) && (paddr <= ADDR_WINDOW_LAST) &&
      (paddr[1:0] == 2'b00);
  assign window_index = paddr[5:4];
  assign window_word = paddr[3:2];

  always_comb begin
    if (window_address) begin
      access_type = ACCESS_RW;
    end else begin
      unique case (paddr)
        ADDR_ID, ADDR_STATUS, ADDR_PERSIST_WRITES, ADDR_BARRIERS, ADDR_DISCARDED, ADDR_ERRORS: begin
          access_type = ACCESS_RO;
        end
        ADDR_CONTROL, ADDR_IRQ_ENABLE, ADDR_TIMEOUT: access_type = ACCESS_RW;
        ADDR_COMMAND: access_type = ACCESS_WO;
        ADDR_IRQ_STATUS, ADDR_ERROR_LOG: access_type = ACCESS_W1C;
        default: access_type = ACCESS_NONE;
      endcase
    end
  end

  // Commands: both bits sit in byte 0
  assign command_write = (paddr == ADDR_COMMAND) && pstrb[0];
  assign drain_request = command_write && pwdata[COMMAND_DRAIN];
  assign resume_request = command_write && pwdata[COMMAND_RESUME];

  assign write_refused = (access_type == ACCESS_RO) || (drain_request && drain_busy_q);
  assign apb_error = apb_access && ((access_type == ACCESS_NONE) ||
                                    (pwrite ? write_refused : access_type == ACCESS_WO));
  assign write_ok = apb_write & !apb_error;
  assign pslverr = apb_error;

  // Configuration
  assign control_write = write_ok && (paddr == ADDR_CONTROL);
  assign timeout_write = write_ok && (paddr == ADDR_TIMEOUT);
  assign irq_enable_write = write_ok && (paddr == ADDR_IRQ_ENABLE);
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_enable_q <= 1'b0;
      timeout_q <= '0;
      irq_enable_q <= '0;
    end else begin
      if (control_write && pstrb[0]) begin
        order_enable_q <= pwdata[0];
      end
      for (int byte_index = 0; byte_index < TIMEOUT_W / 8; byte_index++) begin
        if (timeout_write && pstrb[byte_index]) begin
          timeout_q[byte_index*8+:8] <= pwdata[byte_index*8+:8];
        end
      end
      if (irq_enable_write && pstrb[0]) begin
        irq_enable_q <= pwdata[IRQ_W-1:0];
      end
    end
  end

  assign regs_ingress_order_enable = order_enable_q;
  assign regs_egress_timeout = timeout_q;

  // Windows
  for (genvar window = 0; window < NUM_WINDOWS; window++) begin : g_window
    logic       selected;
    logic [3:0] base_lo_write;
    logic [1:0] base_hi_write;
    logic       enable_write;
    logic [3:0] limit_lo_write;
    logic [1:0] limit_hi_write;

    assign selected = write_ok && window_address && (window_index == window);
    assign base_lo_write = {4{selected && (window_word == WINDOW_BASE_LO)}} & pstrb;
    assign base_hi_write = {2{selected && (window_word == WINDOW_BASE_HI)}} & pstrb[1:0];
    assign enable_write = selected && (window_word == WINDOW_BASE_HI) && pstrb[3];
    assign limit_lo_write = {4{selected && (window_word == WINDOW_LIMIT_LO)}} & pstrb;
    assign limit_hi_write = {2{selected && (window_word == WINDOW_LIMIT_HI)}} & pstrb[1:0];

    assign window_read[window][WINDOW_BASE_LO] = base_lo_q[window];
    assign window_read[window][WINDOW_BASE_HI] = {
      window_enable_q[window], (PAPB_DATA_W - 1 - PAGE_HI_W)'(0), base_hi_q[window]
    };
    assign window_read[window][WINDOW_LIMIT_LO] = limit_lo_q[window];
    assign window_read[window][WINDOW_LIMIT_HI] = PAPB_DATA_W'(limit_hi_q[window]);

    // Each strobed byte is written alone, so every byte is an enabled bank
    // of its own and needs no merge with the old value
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        base_lo_q[window] <= '0;
        base_hi_q[window] <= '0;
        window_enable_q[window] <= 1'b0;
        limit_lo_q[window] <= '0;
        limit_hi_q[window] <= '0;
      end else begin
        for (int byte_index = 0; byte_index < 4; byte_index++) begin
          if (base_lo_write[byte_index]) begin
            base_lo_q[window][byte_index*8+:8] <= pwdata[byte_index*8+:8];
          end
          if (limit_lo_write[byte_index]) begin
            limit_lo_q[window][byte_index*8+:8] <= pwdata[byte_index*8+:8];
          end
        end
        if (base_hi_write[0]) begin
          base_hi_q[window][7:0] <= pwdata[7:0];
        end
        if (base_hi_write[1]) begin
          base_hi_q[window][PAGE_HI_W-1:8] <= pwdata[PAGE_HI_W-1:8];
        end
        if (enable_write) begin
          window_enable_q[window] <= pwdata[WINDOW_ENABLE_BIT];
        end
        if (limit_hi_write[0]) begin
          limit_hi_q[window][7:0] <= pwdata[7:0];
        end
        if (limit_hi_write[1]) begin
          limit_hi_q[window][PAGE_HI_W-1:8] <= pwdata[PAGE_HI_W-1:8];
        end
      end
    end

    assign regs_ingress_windows[window] = '{
            enable: window_enable_q[window],
            base: {base_hi_q[window], base_lo_q[window]},
            limit: {limit_hi_q[window], limit_lo_q[window]}
        };
  end

  // Command pulses, one cycle after the transfer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      resume_q <= 1'b0;
      drain_q  <= 1'b0;
    end else begin
      resume_q <= write_ok && resume_request;
      drain_q  <= write_ok && drain_request;
    end
  end

  assign regs_epoch_resume = resume_q;
  assign regs_epoch_drain  = drain_q;

  // Status flags kept here. The epoch unit answers a drain no earlier than
  // the cycle of its pulse, so an acceptance and a completion never meet.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_busy_q   <= 1'b0;
      drain_done_q   <= 1'b0;
      drain_error_q  <= 1'b0;
      timeout_seen_q <= 1'b0;
    end else begin
      if (write_ok && drain_request) begin
        drain_busy_q <= 1'b1;
        drain_done_q <= 1'b0;
      end else if (epoch_regs_drain_done) begin
        drain_busy_q <= 1'b0;
        drain_done_q <= 1'b1;
      end

      if (epoch_regs_drain_done) begin
        drain_error_q <= epoch_regs_drain_error;
      end

      if (egress_regs_timeout) begin
        timeout_seen_q <= 1'b1;
      end else if (write_ok && resume_request) begin
        timeout_seen_q <= 1'b0;
      end
    end
  end

  assign status_value = {
    12'd0,
    epoch_regs_open_barriers,
    epoch_regs_drained_epoch,
    epoch_regs_current_epoch,
    3'd0,
    timeout_seen_q,
    drain_error_q,
    drain_done_q,
    drain_busy_q,
    epoch_regs_hold
  };

  // Unexpected B, one cycle later than its count. A failure seen in the same
  // handshake cycle reaches us from the epoch unit one cycle after its count,
  // so the two meet here and the log takes the failure.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unexpected_q    <= 1'b0;
      unexpected_id_q <= '0;
    end else begin
      unexpected_q <= egress_regs_unexpected_b;
      if (egress_regs_unexpected_b) begin
        unexpected_id_q <= egress_regs_unexpected_b_id;
      end
    end
  end

  // Error log, first failure kept until cleared; a failure in the clearing
  // cycle is taken
  assign log_write = write_ok && (paddr == ADDR_ERROR_LOG);
  assign log_clear = log_write && pstrb[3] && pwdata[PAPB_DATA_W-1];
  assign log_open = !log_valid_q || log_clear;
  assign log_capture = epoch_regs_log_valid && log_open;
  assign unexpected_capture = unexpected_q && !epoch_regs_log_valid && log_open;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      log_valid_q <= 1'b0;
      log_q <= '0;
    end else begin
      if (log_capture) begin
        log_valid_q <= 1'b1;
        log_q <= epoch_regs_log;
      end else if (unexpected_capture) begin
        log_valid_q <= 1'b1;
        log_q <= '{id: unexpected_id_q, epoch: '0, cause: CAUSE_UNEXPECTED_B};
      end else if (log_clear) begin
        log_valid_q <= 1'b0;
      end
    end
  end

  assign log_value = log_valid_q ? {1'b1, 20'd0, log_q.cause, log_q.epoch, log_q.id} : '0;

  // Interrupts; a new event wins over a clear in the same cycle
  assign irq_status_write = write_ok && (paddr == ADDR_IRQ_STATUS) && pstrb[0];
  assign irq_clear = irq_status_write ? pwdata[IRQ_W-1:0] : '0;

  always_comb begin
    irq_set = '0;
    irq_set[IRQ_WRITE_ERROR] = epoch_regs_log_valid && (epoch_regs_log.cause != CAUSE_TIMEOUT);
    irq_set[IRQ_TIMEOUT] = egress_regs_timeout;
    irq_set[IRQ_DRAIN_DONE] = epoch_regs_drain_done;
    irq_set[IRQ_MALFORMED] = ingress_regs_malformed;
    irq_set[IRQ_UNEXPECTED_B] = unexpected_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q <= '0;
    end else begin
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_set;
    end
  end

  assign irq = |(irq_status_q & irq_enable_q);

  // Counters
  // Events are registered once before the adds, because they come late in
  // the cycle from the other units and a 32-bit add takes most of a period.
  // A failing B and an unexpected B come from the one downstream B of a
  // cycle, so ERRORS never needs to add two.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      persist_write_event_q <= 1'b0;
      barrier_events_q <= '0;
      discard_event_q <= 1'b0;
      bus_error_event_q <= 1'b0;
    end else begin
      persist_write_event_q <= ingress_regs_persist_write;
      barrier_events_q <= epoch_regs_barriers;
      discard_event_q <= egress_regs_discarded;
      bus_error_event_q <= egress_regs_bus_error || egress_regs_unexpected_b;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      persist_writes_q <= '0;
      barriers_q <= '0;
      discarded_q <= '0;
      errors_q <= '0;
    end else begin
      if (persist_write_event_q) begin
        persist_writes_q <= persist_writes_q + 1'b1;
      end
      if (barrier_events_q != '0) begin
        barriers_q <= barriers_q + COUNTER_W'(barrier_events_q);
      end
      if (discard_event_q) begin
        discarded_q <= discarded_q + 1'b1;
      end
      if (bus_error_event_q) begin
        errors_q <= errors_q + 1'b1;
      end
    end
  end

  // Read data. An unmapped address or a read of COMMAND gets PSLVERR and
  // reads as zero.
  always_comb begin
    read_data = '0;
    if (window_address) begin
      read_data = window_read[window_index][window_word];
    end else begin
      unique case (paddr)
        ADDR_ID: read_data = ID_VALUE;
        ADDR_CONTROL: read_data = PAPB_DATA_W'(order_enable_q);
        ADDR_STATUS: read_data = status_value;
        ADDR_IRQ_STATUS: read_data = PAPB_DATA_W'(irq_status_q);
        ADDR_IRQ_ENABLE: read_data = PAPB_DATA_W'(irq_enable_q);
        ADDR_TIMEOUT: read_data = PAPB_DATA_W'(timeout_q);
        ADDR_ERROR_LOG: read_data = log_value;
        ADDR_PERSIST_WRITES: read_data = persist_writes_q;
        ADDR_BARRIERS: read_data = barriers_q;
        ADDR_DISCARDED: read_data = discarded_q;
        ADDR_ERRORS: read_data = errors_q;
        default: read_data = '0;
      endcase
    end
  end

  assign prdata = apb_read ? read_data : '0;

endmodule
