// Persist-ordering controller top
//
// Wires ingress, slot table, egress, epoch unit, registers and the data
// buffer. Every unit runs on the synchronized reset, and every valid and
// ready output is held low until the synchronizer releases.

module cpt_persist_top
  import cpt_persist_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            l2_awvalid,
    output logic                            l2_awready,
    input  paxi_aw_t                        l2_aw,
    input  logic                            l2_wvalid,
    output logic                            l2_wready,
    input  paxi_w_t                         l2_w,
    output logic                            l2_bvalid,
    input  logic                            l2_bready,
    output paxi_b_t                         l2_b,
    output logic                            mem_awvalid,
    input  logic                            mem_awready,
    output paxi_aw_t                        mem_aw,
    output logic                            mem_wvalid,
    input  logic                            mem_wready,
    output paxi_w_t                         mem_w,
    input  logic                            mem_bvalid,
    output logic                            mem_bready,
    input  paxi_b_t                         mem_b,
    input  logic                            barrier_valid,
    output logic                            barrier_ready,
    input  barrier_req_t                    barrier,
    output logic                            barrier_resp_valid,
    input  logic                            barrier_resp_ready,
    output barrier_resp_t                   barrier_resp,
    input  logic                            psel,
    input  logic                            penable,
    input  logic                            pwrite,
    input  logic          [PAPB_ADDR_W-1:0] paddr,
    input  logic          [PAPB_DATA_W-1:0] pwdata,
    input  logic          [            3:0] pstrb,
    input  logic          [            2:0] pprot,
    output logic          [PAPB_DATA_W-1:0] prdata,
    output logic                            pready,
    output logic                            pslverr,
    output logic                            irq
);

  logic core_rst_n;

  // Unit outputs before the reset gate
  logic ingress_l2_awready;
  logic ingress_l2_wready;
  logic egress_l2_bvalid;
  logic egress_mem_awvalid;
  logic egress_mem_wvalid;
  logic egress_mem_bready;
  logic epoch_barrier_ready;
  logic epoch_barrier_resp_valid;
  logic regs_pready;
  logic regs_irq;

  // Ingress
  logic ingress_slots_alloc_valid;
  logic [PSLOT_W-1:0] ingress_slots_alloc_slot;
  pslot_write_t ingress_slots_alloc_write;
  logic ingress_slots_filled_valid;
  logic [PSLOT_W-1:0] ingress_slots_filled_slot;
  logic ingress_epoch_persist_valid;
  logic [PEPOCH_W-1:0] ingress_epoch_persist_epoch;
  logic ingress_regs_malformed;
  logic ingress_regs_persist_write;
  logic ingress_buffer_write_valid;
  logic [BUFFER_ADDR_W-1:0] ingress_buffer_write_addr;
  logic [BEAT_STORE_W-1:0] ingress_buffer_write_data;

  // Slot table
  logic [NUM_PSLOTS-1:0] slots_ingress_free;
  logic slots_egress_pick_valid;
  logic [PSLOT_W-1:0] slots_egress_pick_slot;
  pslot_write_t slots_egress_pick_write;
  logic slots_egress_pick_local;

  // Egress
  logic egress_slots_issued_valid;
  logic [PSLOT_W-1:0] egress_slots_issued_slot;
  logic egress_slots_freed_valid;
  logic [PSLOT_W-1:0] egress_slots_freed_slot;
  logic egress_buffer_read_valid;
  logic [BUFFER_ADDR_W-1:0] egress_buffer_read_addr;
  logic [BEAT_STORE_W-1:0] buffer_egress_read_data;
  logic egress_epoch_b_valid;
  logic [PAXI_ID_W-1:0] egress_epoch_b_id;
  logic [PEPOCH_W-1:0] egress_epoch_b_epoch;
  logic egress_epoch_b_persistent;
  resp_e egress_epoch_b_resp;
  logic egress_epoch_expiry_valid;
  logic [PAXI_ID_W-1:0] egress_epoch_expiry_id;
  logic [PEPOCH_W-1:0] egress_epoch_expiry_epoch;
  logic egress_regs_timeout;
  logic egress_regs_discarded;
  logic egress_regs_bus_error;
  logic egress_regs_unexpected_b;
  logic [PAXI_ID_W-1:0] egress_regs_unexpected_b_id;

  // Epoch unit
  logic [PEPOCH_W-1:0] epoch_ingress_current;
  logic [PEPOCH_W-1:0] epoch_slots_drained;
  logic epoch_slots_hold;
  logic [NUM_PEPOCHS-1:0] epoch_slots_discard;
  logic epoch_regs_hold;
  logic [PEPOCH_W-1:0] epoch_regs_current_epoch;
  logic [PEPOCH_W-1:0] epoch_regs_drained_epoch;
  logic [QUEUE_W-1:0] epoch_regs_open_barriers;
  logic epoch_regs_drain_done;
  logic epoch_regs_drain_error;
  logic epoch_regs_log_valid;
  error_log_t epoch_regs_log;
  logic [1:0] epoch_regs_barriers;

  // Registers
  logic regs_ingress_order_enable;
  window_t [NUM_WINDOWS-1:0] regs_ingress_windows;
  logic [TIMEOUT_W-1:0] regs_egress_timeout;
  logic regs_epoch_resume;
  logic regs_epoch_drain;

  // Reset synchronizer
  cpt_reset_sync u_reset_sync (
      .clk      (clk),
      .rst_in_n (rst_n),
      .rst_out_n(core_rst_n)
  );

  // Handshake outputs stay low until the synchronizer releases
  assign l2_awready = core_rst_n && ingress_l2_awready;
  assign l2_wready = core_rst_n && ingress_l2_wready;
  assign l2_bvalid = core_rst_n && egress_l2_bvalid;
  assign mem_awvalid = core_rst_n && egress_mem_awvalid;
  assign mem_wvalid = core_rst_n && egress_mem_wvalid;
  assign mem_bready = core_rst_n && egress_mem_bready;
  assign barrier_ready = core_rst_n && epoch_barrier_ready;
  assign barrier_resp_valid = core_rst_n && epoch_barrier_resp_valid;
  assign pready = core_rst_n && regs_pready;
  assign irq = core_rst_n && regs_irq;

  cpt_persist_ingress u_ingress (
      .clk                        (clk),
      .rst_n                      (core_rst_n),
      .l2_awvalid                 (l2_awvalid),
      .l2_awready                 (ingress_l2_awready),
      .l2_aw                      (l2_aw),
      .l2_wvalid                  (l2_wvalid),
      .l2_wready                  (ingress_l2_wready),
      .l2_w                       (l2_w),
      .regs_ingress_order_enable  (regs_ingress_order_enable),
      .regs_ingress_windows       (regs_ingress_windows),
      .ingress_regs_malformed     (ingress_regs_malformed),
      .ingress_regs_persist_write (ingress_regs_persist_write),
      .epoch_ingress_current      (epoch_ingress_current),
      .ingress_epoch_persist_valid(ingress_epoch_persist_valid),
      .ingress_epoch_persist_epoch(ingress_epoch_persist_epoch),
      .slots_ingress_free         (slots_ingress_free),
      .ingress_slots_alloc_valid  (ingress_slots_alloc_valid),
      .ingress_slots_alloc_slot   (ingress_slots_alloc_slot),
      .ingress_slots_alloc_write  (ingress_slots_alloc_write),
      .ingress_slots_filled_valid (ingress_slots_filled_valid),
      .ingress_slots_filled_slot  (ingress_slots_filled_slot),
      .ingress_buffer_write_valid (ingress_buffer_write_valid),
      .ingress_buffer_write_addr  (ingress_buffer_write_addr),
      .ingress_buffer_write_data  (ingress_buffer_write_data)
  );

  cpt_persist_slots #(
      .NUM_SLOTS(NUM_PSLOTS),
      .SLOT_W   (PSLOT_W)
  ) u_slots (
      .clk                       (clk),
      .rst_n                     (core_rst_n),
      .ingress_slots_alloc_valid (ingress_slots_alloc_valid),
      .ingress_slots_alloc_slot  (ingress_slots_alloc_slot),
      .ingress_slots_alloc_write (ingress_slots_alloc_write),
      .ingress_slots_filled_valid(ingress_slots_filled_valid),
      .ingress_slots_filled_slot (ingress_slots_filled_slot),
      .slots_ingress_free        (slots_ingress_free),
      .slots_egress_pick_valid   (slots_egress_pick_valid),
      .slots_egress_pick_slot    (slots_egress_pick_slot),
      .slots_egress_pick_write   (slots_egress_pick_write),
      .slots_egress_pick_local   (slots_egress_pick_local),
      .egress_slots_issued_valid (egress_slots_issued_valid),
      .egress_slots_issued_slot  (egress_slots_issued_slot),
      .egress_slots_freed_valid  (egress_slots_freed_valid),
      .egress_slots_freed_slot   (egress_slots_freed_slot),
      .epoch_slots_drained       (epoch_slots_drained),
      .epoch_slots_hold          (epoch_slots_hold),
      .epoch_slots_discard       (epoch_slots_discard)
  );

  cpt_persist_egress u_egress (
      .clk                        (clk),
      .rst_n                      (core_rst_n),
      .slots_egress_pick_valid    (slots_egress_pick_valid),
      .slots_egress_pick_slot     (slots_egress_pick_slot),
      .slots_egress_pick_write    (slots_egress_pick_write),
      .slots_egress_pick_local    (slots_egress_pick_local),
      .egress_slots_issued_valid  (egress_slots_issued_valid),
      .egress_slots_issued_slot   (egress_slots_issued_slot),
      .egress_slots_freed_valid   (egress_slots_freed_valid),
      .egress_slots_freed_slot    (egress_slots_freed_slot),
      .egress_buffer_read_valid   (egress_buffer_read_valid),
      .egress_buffer_read_addr    (egress_buffer_read_addr),
      .buffer_egress_read_data    (buffer_egress_read_data),
      .mem_awvalid                (egress_mem_awvalid),
      .mem_awready                (mem_awready),
      .mem_aw                     (mem_aw),
      .mem_wvalid                 (egress_mem_wvalid),
      .mem_wready                 (mem_wready),
      .mem_w                      (mem_w),
      .mem_bvalid                 (mem_bvalid),
      .mem_bready                 (egress_mem_bready),
      .mem_b                      (mem_b),
      .l2_bvalid                  (egress_l2_bvalid),
      .l2_bready                  (l2_bready),
      .l2_b                       (l2_b),
      .egress_epoch_b_valid       (egress_epoch_b_valid),
      .egress_epoch_b_id          (egress_epoch_b_id),
      .egress_epoch_b_epoch       (egress_epoch_b_epoch),
      .egress_epoch_b_persistent  (egress_epoch_b_persistent),
      .egress_epoch_b_resp        (egress_epoch_b_resp),
      .egress_epoch_expiry_valid  (egress_epoch_expiry_valid),
      .egress_epoch_expiry_id     (egress_epoch_expiry_id),
      .egress_epoch_expiry_epoch  (egress_epoch_expiry_epoch),
      .epoch_egress_drained       (epoch_slots_drained),
      .regs_egress_timeout        (regs_egress_timeout),
      .egress_regs_timeout        (egress_regs_timeout),
      .egress_regs_discarded      (egress_regs_discarded),
      .egress_regs_bus_error      (egress_regs_bus_error),
      .egress_regs_unexpected_b   (egress_regs_unexpected_b),
      .egress_regs_unexpected_b_id(egress_regs_unexpected_b_id)
  );

  cpt_persist_epoch #(
      .PORT_ENTRIES(PORT_BARRIERS),
      .COUNT_W     (EPOCH_COUNT_W)
  ) u_epoch (
      .clk                        (clk),
      .rst_n                      (core_rst_n),
      .ingress_epoch_persist_valid(ingress_epoch_persist_valid),
      .ingress_epoch_persist_epoch(ingress_epoch_persist_epoch),
      .epoch_ingress_current      (epoch_ingress_current),
      .egress_epoch_b_valid       (egress_epoch_b_valid),
      .egress_epoch_b_id          (egress_epoch_b_id),
      .egress_epoch_b_epoch       (egress_epoch_b_epoch),
      .egress_epoch_b_persistent  (egress_epoch_b_persistent),
      .egress_epoch_b_resp        (egress_epoch_b_resp),
      .egress_epoch_expiry_valid  (egress_epoch_expiry_valid),
      .egress_epoch_expiry_id     (egress_epoch_expiry_id),
      .egress_epoch_expiry_epoch  (egress_epoch_expiry_epoch),
      .epoch_slots_drained        (epoch_slots_drained),
      .epoch_slots_hold           (epoch_slots_hold),
      .epoch_slots_discard        (epoch_slots_discard),
      .barrier_valid              (barrier_valid),
      .barrier_ready              (epoch_barrier_ready),
      .barrier                    (barrier),
      .barrier_resp_valid         (epoch_barrier_resp_valid),
      .barrier_resp_ready         (barrier_resp_ready),
      .barrier_resp               (barrier_resp),
      .regs_epoch_resume          (regs_epoch_resume),
      .regs_epoch_drain           (regs_epoch_drain),
      .epoch_regs_hold            (epoch_regs_hold),
      .epoch_regs_current_epoch   (epoch_regs_current_epoch),
      .epoch_regs_drained_epoch   (epoch_regs_drained_epoch),
      .epoch_regs_open_barriers   (epoch_regs_open_barriers),
      .epoch_regs_drain_done      (epoch_regs_drain_done),
      .epoch_regs_drain_error     (epoch_regs_drain_error),
      .epoch_regs_log_valid       (epoch_regs_log_valid),
      .epoch_regs_log             (epoch_regs_log),
      .epoch_regs_barriers        (epoch_regs_barriers)
  );

  cpt_persist_regs u_regs (
      .clk                        (clk),
      .rst_n                      (core_rst_n),
      .psel                       (psel),
      .penable                    (penable),
      .pwrite                     (pwrite),
      .paddr                      (paddr),
      .pwdata                     (pwdata),
      .pstrb                      (pstrb),
      .pprot                      (pprot),
      .prdata                     (prdata),
      .pready                     (regs_pready),
      .pslverr                    (pslverr),
      .irq                        (regs_irq),
      .regs_ingress_order_enable  (regs_ingress_order_enable),
      .regs_ingress_windows       (regs_ingress_windows),
      .regs_egress_timeout        (regs_egress_timeout),
      .regs_epoch_resume          (regs_epoch_resume),
      .regs_epoch_drain           (regs_epoch_drain),
      .epoch_regs_hold            (epoch_regs_hold),
      .epoch_regs_current_epoch   (epoch_regs_current_epoch),
      .epoch_regs_drained_epoch   (epoch_regs_drained_epoch),
      .epoch_regs_open_barriers   (epoch_regs_open_barriers),
      .epoch_regs_drain_done      (epoch_regs_drain_done),
      .epoch_regs_drain_error     (epoch_regs_drain_error),
      .epoch_regs_log_valid       (epoch_regs_log_valid),
      .epoch_regs_log             (epoch_regs_log),
      .egress_regs_timeout        (egress_regs_timeout),
      .ingress_regs_malformed     (ingress_regs_malformed),
      .ingress_regs_persist_write (ingress_regs_persist_write),
      .epoch_regs_barriers        (epoch_regs_barriers),
      .egress_regs_discarded      (egress_regs_discarded),
      .egress_regs_bus_error      (egress_regs_bus_error),
      .egress_regs_unexpected_b   (egress_regs_unexpected_b),
      .egress_regs_unexpected_b_id(egress_regs_unexpected_b_id)
  );

  cpt_persist_buffer u_buffer (
      .clk         (clk),
      .write_enable(ingress_buffer_write_valid),
      .write_addr  (ingress_buffer_write_addr),
      .write_data  (ingress_buffer_write_data),
      .read_enable (egress_buffer_read_valid),
      .read_addr   (egress_buffer_read_addr),
      .read_data   (buffer_egress_read_data)
  );

endmodule
