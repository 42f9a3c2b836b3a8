// Persist testbench shared helpers and the reference model's DPI entry points

package tb_persist_pkg;

  // Reference model
  import "DPI-C" function void cptp_model_reset();
  import "DPI-C" function void cptp_model_begin_cycle(longint unsigned cycle);
  import "DPI-C" function int cptp_model_apb_check(int write, int addr, int unsigned wdata,
                                                   int strb, int unsigned rdata, int slverr);
  import "DPI-C" function int cptp_model_l2_b(int id, int resp);
  import "DPI-C" function int cptp_model_barrier_resp(int tag, int error);
  import "DPI-C" function void cptp_model_barrier_resp_shown(int tag);
  import "DPI-C" function int cptp_model_mem_aw(int id, longint unsigned addr, int len, int size,
                                                int burst, int lock, int cache, int prot, int qos);
  import "DPI-C" function int cptp_model_mem_w(longint unsigned data_lo, longint unsigned data_hi,
                                               int strb, int last);
  import "DPI-C" function int cptp_model_mem_b(int id, int resp);
  import "DPI-C" function int cptp_model_l2_aw(int id, longint unsigned addr, int len, int size,
                                               int burst, int lock, int cache, int prot, int qos);
  import "DPI-C" function int cptp_model_l2_w(longint unsigned data_lo, longint unsigned data_hi,
                                              int strb, int last);
  import "DPI-C" function int cptp_model_barrier(int kind, int tag);
  import "DPI-C" function int cptp_model_apb_write(int addr, int unsigned wdata, int strb,
                                                   int slverr);
  import "DPI-C" function int cptp_model_end_cycle(int l2_awvalid, int l2_awready, int l2_wvalid,
                                                   int l2_wready, int barrier_valid,
                                                   int barrier_ready, int mem_awvalid,
                                                   int mem_wvalid, int resp_valid, int l2_bvalid,
                                                   int irq);
  import "DPI-C" function string cptp_model_message();
  import "DPI-C" function void cptp_model_snapshot_begin();
  import "DPI-C" function void cptp_model_snapshot_pending(int issue_number);
  import "DPI-C" function int cptp_model_snapshot_check();
  import "DPI-C" function int cptp_model_classify(longint unsigned addr);
  import "DPI-C" function int cptp_model_malformed(longint unsigned addr, int len, int size,
                                                   int burst);
  import "DPI-C" function int cptp_model_live_writes();
  import "DPI-C" function int cptp_model_open_barriers();
  import "DPI-C" function int cptp_model_hold();
  import "DPI-C" function int cptp_model_epoch();
  import "DPI-C" function int cptp_model_drained();
  import "DPI-C" function int cptp_model_quiet();
  import "DPI-C" function int unsigned cptp_model_register(int addr);
  import "DPI-C" function longint unsigned cptp_model_stat(int which);
  import "DPI-C" function int cptp_model_reg_offset(string name);
  import "DPI-C" function int cptp_model_b_unexpected_safe(int id);
  import "DPI-C" function longint unsigned cptp_model_expiry_due();
  import "DPI-C" function void cptp_model_age_check(int slack, int strict);
  import "DPI-C" function int cptp_model_trackers();
  import "DPI-C" function real cptp_model_line_rate(int latency);

  // Model statistics
  localparam int STAT_WRITES = 0;
  localparam int STAT_PERSISTENT = 1;
  localparam int STAT_MALFORMED = 2;
  localparam int STAT_DISCARDED = 3;
  localparam int STAT_FORWARDED = 4;
  localparam int STAT_BARRIERS = 5;
  localparam int STAT_DURABLE_ANSWERS = 6;
  localparam int STAT_DURABLE_ERRORS = 7;
  localparam int STAT_HOLDS = 8;
  localparam int STAT_EXPIRIES = 9;
  localparam int STAT_DRAINS = 10;
  localparam int STAT_SNAPSHOTS = 11;
  localparam int STAT_ERROR_BS = 12;
  localparam int STAT_UNEXPECTED_BS = 13;
  localparam int STAT_AGE_CHECKS = 14;
  localparam int STAT_ANSWER_ORDER_CHECKS = 15;
  localparam int STAT_HANDOFF_CHECKS = 16;
  localparam int STAT_HOLD_READY_CHECKS = 17;

  // B responses that the memory sends on purpose. STRAY_SAFE waits until
  // its ID has no write outstanding downstream and none that the block may
  // issue soon. STRAY_NOW only waits for the first, for a test whose writes
  // of the ID are held by their epoch. STRAY_TO_OLDEST is the B of the ID's
  // oldest outstanding write, sent ahead of that write's latency.
  typedef enum int {
    STRAY_SAFE,
    STRAY_NOW,
    STRAY_TO_OLDEST
  } stray_mode_e;

  // Failures
  int error_count = 0;
  int error_limit = 20;

  // A Verilator run ends at its first $error, so the verdict goes out first
  function automatic void fail(string message);
    error_count++;
`ifdef VERILATOR
    $display("TEST FAILED: %s", message);
`endif
    $error("%s", message);
    if (error_count >= error_limit) begin
      $fatal(1, "TEST FAILED: %0d errors", error_count);
    end
  endfunction

  // xorshift64* so that a seed gives the same stimulus in every simulator
  longint unsigned rng_state;

  function automatic void rng_seed(int unsigned seed);
    rng_state = 64'h9E37_79B9_7F4A_7C15 ^ {32'h0, seed} ^ ({32'h0, seed} << 29);
    if (rng_state == 0) rng_state = 64'h1;
  endfunction

  function automatic longint unsigned rng_next();
    rng_state = rng_state ^ (rng_state >> 12);
    rng_state = rng_state ^ (rng_state << 25);
    rng_state = rng_state ^ (rng_state >> 27);
    return rng_state * 64'h2545_F491_4F6C_DD1D;
  endfunction

  function automatic int unsigned rand_range(int unsigned low, int unsigned high);
    longint unsigned span;
    span = longint'(high) - longint'(low) + 1;
    return low + int'((rng_next() >> 11) % span);
  endfunction

  function automatic bit chance(int unsigned percent);
    return rand_range(0, 99) < percent;
  endfunction

endpackage
