// Range walker
//
// After a page-walk fill we search the range table of the fill's regime for
// its page and, if a descriptor covers it, fill the range TLB. Each node is
// one eight-beat burst that we check and decode as the beats arrive, keeping
// only the few words that matter, and the node's outcome is acted on in the
// cycle after its last beat. Under VS+G every VS node address goes through a
// G range (found by a nested G search when the last one does not cover it),
// and the VS descriptor is finally intersected with the G range of its GPA.
// After a burst each cycle does one bound compare or half of one wide add.
// The node decode (cpt_range_node_decode) and the G range with its bound and
// offset adds (cpt_range_grange) are modules of their own.

module cpt_range_walker
  import cpt_pkg::*;
(
    input  logic                                     clk,
    input  logic                                     rst_n,
    // Only the range-table roots are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  snapshot_t                                lookup_snapshot,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic         [           1:0]            ctx_cur_valid,
    input  logic         [           1:0][CTX_W-1:0] ctx_cur_idx,
    input  logic                                     walker_rwalk_trigger_valid,
    // The stage and page of the fill start a search, the rest is not needed
    /* verilator lint_off UNUSEDSIGNAL */
    input  fill_t                                    walker_rwalk_trigger,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                     sd_walker_bump,
    output logic                                     rwalk_axi_req_valid,
    input  logic                                     axi_rwalk_req_ready,
    output logic         [      PA_W-1:0]            rwalk_axi_req_addr,
    input  logic                                     axi_rwalk_beat_valid,
    input  logic         [AXI_DATA_W-1:0]            axi_rwalk_beat_data,
    input  logic                                     axi_rwalk_beat_last,
    input  logic                                     axi_rwalk_beat_err,
    output logic                                     rwalk_rtlb_fill_valid,
    input  logic                                     rtlb_rwalk_fill_ready,
    output range_entry_t                             rwalk_rtlb_fill,
    output logic                                     rwalk_lookup_idle,
    output logic         [           2:0]            rwalk_regs_error
);

  localparam int unsigned NODE_ADDR_W = PA_W - 6;
  localparam int unsigned DEPTH_W = 3;

  // Wide adds take two cycles, the low half first, so that no ripple carry
  // runs through more than about 22 bits in one cycle
  localparam int unsigned ADD_LOW_W = PPN_W / 2;
  localparam int unsigned ADD_HIGH_W = PPN_W - ADD_LOW_W;
  localparam int unsigned NODE_LOW_W = 6 + ADD_LOW_W;
  localparam int unsigned NODE_HIGH_W = NODE_ADDR_W - NODE_LOW_W;

  localparam logic [DEPTH_W-1:0] DEPTH_LAST = DEPTH_W'(RANGE_DEPTH_MAX - 1);

  // Error bits
  localparam int unsigned ERROR_MALFORMED = 0;
  localparam int unsigned ERROR_AXI = 1;
  localparam int unsigned ERROR_DEPTH = 2;

  typedef enum logic [4:0] {
    RWALK_IDLE,
    RWALK_ISSUE,
    RWALK_BURST,
    RWALK_DECIDE,
    RWALK_COVER,
    RWALK_XLATE,
    RWALK_XLATE_HIGH,
    RWALK_GPA_SUM,
    RWALK_GPA_SUM_HIGH,
    RWALK_GPA_ROOT,
    RWALK_BOUNDS_LOW,
    RWALK_BOUNDS_HIGH,
    RWALK_OFFSET_HIGH,
    RWALK_CLIP,
    RWALK_FILL
  } rwalk_state_e;

  // Which table search the current node belongs to
  typedef enum logic [1:0] {
    DESCENT_MAIN,
    DESCENT_NODE,
    DESCENT_FINAL
  } descent_e;

  typedef struct packed {
    logic [PN_W-1:0] base;
    logic [PN_W-1:0] limit;
  } span_t;

  // One flop per add step, so that the adds' selects come straight from flops
  typedef struct packed {
    logic xlate;
    logic xlate_high;
    logic gpa;
    logic gpa_high;
    logic bounds;
    logic bounds_high;
    logic offset_high;
  } add_step_t;

  typedef struct packed {
    logic [PPN_W-1:0] offset;
    pte_perm_t        perm;
  } attr_t;

  rwalk_state_e state_q;
  rwalk_state_e state_d;
  descent_e descent_q;
  descent_e descent_d;
  stage_e stage_q;
  logic stale_q;
  logic stale;
  logic start;
  logic root_enabled;
  range_root_t start_root;

  logic start_clk;
  logic [PN_W-1:0] page_q;

  logic header_leaf_q;
  logic found_q;
  logic malformed_q;
  logic axi_error_q;
  logic [DEPTH_W-1:0] depth_main_q;
  logic [DEPTH_W-1:0] depth_g_q;
  logic [DEPTH_W-1:0] depth;

  logic [NODE_ADDR_W-1:0] req_addr_q;
  logic [NODE_ADDR_W-1:0] req_addr_d;
  logic [NODE_LOW_W-1:0] req_addr_low_q;
  logic [NODE_HIGH_W-1:0] req_addr_high_q;
  logic req_addr_low_load;
  logic req_addr_high_load;
  logic req_addr_low_clk;
  logic req_addr_high_clk;
  logic [NODE_ADDR_W-1:0] vs_node_q;
  logic [NODE_ADDR_W-1:0] vs_node_d;
  logic [NODE_LOW_W-1:0] vs_node_low_q;
  logic [NODE_HIGH_W-1:0] vs_node_high_q;
  logic vs_node_low_load;
  logic vs_node_high_load;
  logic vs_node_low_clk;
  logic vs_node_high_clk;
  logic [PN_W-1:0] prev_q;

  span_t result_span_q;
  span_t result_span_d;
  attr_t result_attr_q;
  logic result_span_load;
  logic result_attr_load;
  logic result_span_clk;
  logic result_attr_clk;
  logic grange_valid_q;
  logic grange_range_load;
  logic grange_attr_take;
  logic [PPN_W-1:0] grange_offset;
  pte_perm_t grange_perm;
  logic vs_node_in_range;
  attr_t grange_attr_q;

  logic [2:0] error_q;
  logic [2:0] error_d;

  // Node beats
  logic beat_take;
  logic burst_start;
  logic [PN_W-1:0] word_page;
  logic [PN_W-1:0] key;
  logic descriptor_hit;
  logic child_capture;
  logic attr_take;
  logic capture_into_vs;
  logic descend;
  logic leaf_found;
  logic node_failed;

  // Translation of VS node addresses and the final GPA
  logic [PPN_W-1:0] vs_node_page;
  logic vs_node_above_space;
  logic vs_node_covered;
  logic vs_node_denied;
  logic cover_hit_q;
  logic cover_denied_q;
  logic carry_gpa_q;
  logic carry_xlate_q;
  add_step_t add_step_q;
  add_step_t add_step_d;
  logic [ADD_LOW_W:0] gpa_low;
  logic [ADD_HIGH_W-1:0] gpa_high;
  logic [ADD_LOW_W:0] xlate_low;
  logic [ADD_HIGH_W-1:0] xlate_high;
  logic [VPN_W-1:0] clip_base;
  logic [VPN_W-1:0] clip_limit;
  logic g_search_start;
  logic fill_ctx_valid;
  logic fill_virtual;
  logic fill_faults;

  // Start
  always_comb begin
    case (walker_rwalk_trigger.stage)
      STAGE_S: start_root = lookup_snapshot.range_root_s;
      STAGE_G: start_root = lookup_snapshot.range_root_g;
      default: start_root = lookup_snapshot.range_root_vs;
    endcase
  end

  assign root_enabled = start_root.enable &&
      (walker_rwalk_trigger.stage != STAGE_VSG || lookup_snapshot.range_root_g.enable);
  assign start = state_q == RWALK_IDLE && walker_rwalk_trigger_valid && root_enabled;

  cpt_clock_gate u_start_gate (
      .clk      (clk),
      .enable   (start),
      .gated_clk(start_clk)
  );

  always_ff @(posedge start_clk) begin
    page_q <= walker_rwalk_trigger.page;
  end

  // Staleness. The epoch moves only on a bump, so a bump seen since the
  // start, that of the start cycle included, is all we need to know.
  assign stale = stale_q || sd_walker_bump;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stale_q <= 1'b0;
    end else if (start) begin
      stale_q <= sd_walker_bump;
    end else if (state_q != RWALK_IDLE && stale) begin
      stale_q <= 1'b1;
    end
  end

  // Node beats
  assign beat_take = state_q == RWALK_BURST && axi_rwalk_beat_valid;
  assign word_page = axi_rwalk_beat_data[PN_W-1:0];
  assign key = descent_q == DESCENT_MAIN ? page_q : vs_node_page[PN_W-1:0];
  assign burst_start = rwalk_axi_req_valid && axi_rwalk_req_ready;
  assign capture_into_vs = descent_q == DESCENT_MAIN && stage_q == STAGE_VSG;

  cpt_range_node_decode u_decode (
      .clk           (clk),
      .rst_n         (rst_n),
      .burst_start   (burst_start),
      .beat_take     (beat_take),
      .beat_data     (axi_rwalk_beat_data),
      .beat_err      (axi_rwalk_beat_err),
      .key           (key),
      .header_leaf_q (header_leaf_q),
      .found_q       (found_q),
      .malformed_q   (malformed_q),
      .axi_error_q   (axi_error_q),
      .child_capture (child_capture),
      .descriptor_hit(descriptor_hit),
      .attr_take     (attr_take),
      .prev_q        (prev_q)
  );

  // Node outcome, acted on in the cycle after the last beat. An AXI error
  // outranks a malformed word, because the data of an error beat is not
  // the node's.
  assign depth = descent_q == DESCENT_MAIN ? depth_main_q : depth_g_q;
  assign node_failed = axi_error_q || malformed_q;
  assign descend = !node_failed && !header_leaf_q && depth != DEPTH_LAST;
  assign leaf_found = !node_failed && header_leaf_q && found_q;

  // A stale search reports no error, because the shootdown that made it
  // stale may have caught the table in the middle of a change
  always_comb begin
    error_d = '0;
    if (state_q == RWALK_DECIDE && !stale) begin
      error_d[ERROR_AXI] = axi_error_q;
      error_d[ERROR_MALFORMED] = !axi_error_q && malformed_q;
      error_d[ERROR_DEPTH] = !node_failed && !header_leaf_q && depth == DEPTH_LAST;
    end
  end

  // VS node address through the last G range. A node read is an implicit
  // G-stage access, so the range must give R, A and U (MXR does not apply).
  assign vs_node_page = vs_node_q[NODE_ADDR_W-1:6];
  assign vs_node_above_space = vs_node_page[PPN_W-1:PN_W] != '0;
  assign vs_node_covered = grange_valid_q && !vs_node_above_space && vs_node_in_range;
  assign vs_node_denied = !grange_attr_q.perm.r || !grange_attr_q.perm.a || !grange_attr_q.perm.u;

  // The compare is registered in COVER, and XLATE only adds
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cover_hit_q <= 1'b0;
      cover_denied_q <= 1'b0;
    end else if (state_q == RWALK_COVER) begin
      cover_hit_q <= vs_node_covered;
      cover_denied_q <= vs_node_denied;
    end
  end

  // Wide adds, each in two halves with the carry of the low half registered
  assign gpa_low = {1'b0, page_q[ADD_LOW_W-1:0]} + {1'b0, result_attr_q.offset[ADD_LOW_W-1:0]};
  assign gpa_high = ADD_HIGH_W'(page_q[PN_W-1:ADD_LOW_W]) +
      result_attr_q.offset[PPN_W-1:ADD_LOW_W] + ADD_HIGH_W'(carry_gpa_q);
  assign xlate_low = {1'b0, vs_node_page[ADD_LOW_W-1:0]} +
      {1'b0, grange_attr_q.offset[ADD_LOW_W-1:0]};
  assign xlate_high = vs_node_page[PPN_W-1:ADD_LOW_W] + grange_attr_q.offset[PPN_W-1:ADD_LOW_W] +
      ADD_HIGH_W'(carry_xlate_q);

  // Each low half's carry is taken every cycle, and the operands of an add
  // hold through its high half
  always_ff @(posedge clk) begin
    carry_gpa_q   <= gpa_low[ADD_LOW_W];
    carry_xlate_q <= xlate_low[ADD_LOW_W];
  end

  // Control
  always_comb begin
    state_d   = state_q;
    descent_d = descent_q;
    case (state_q)
      RWALK_IDLE: begin
        if (start) begin
          descent_d = DESCENT_MAIN;
          state_d   = walker_rwalk_trigger.stage == STAGE_VSG ? RWALK_COVER : RWALK_ISSUE;
        end
      end
      RWALK_ISSUE: begin
        if (axi_rwalk_req_ready) state_d = RWALK_BURST;
      end
      RWALK_BURST: begin
        if (axi_rwalk_beat_valid && axi_rwalk_beat_last) state_d = RWALK_DECIDE;
      end
      RWALK_DECIDE: begin
        state_d = RWALK_IDLE;
        if (!stale && descend) begin
          state_d = capture_into_vs ? RWALK_COVER : RWALK_ISSUE;
        end else if (!stale && leaf_found) begin
          case (descent_q)
            DESCENT_MAIN: begin
              // A range past the 36-bit VPN space cannot be held
              if (result_span_q.limit[PN_W-1:VPN_W] != '0) begin
                state_d = RWALK_IDLE;
              end else if (stage_q == STAGE_VSG) begin
                state_d = RWALK_GPA_SUM;
              end else begin
                state_d = RWALK_FILL;
              end
            end
            DESCENT_NODE: state_d = RWALK_COVER;
            default: state_d = RWALK_BOUNDS_LOW;
          endcase
        end
      end
      RWALK_COVER: state_d = stale ? RWALK_IDLE : RWALK_XLATE;
      // A node that the G range covers but does not let us read ends the
      // search, like one that no G range covers
      RWALK_XLATE: begin
        if (stale || (cover_hit_q ? cover_denied_q : vs_node_above_space)) begin
          state_d = RWALK_IDLE;
        end else begin
          state_d   = cover_hit_q ? RWALK_XLATE_HIGH : RWALK_ISSUE;
          descent_d = cover_hit_q ? DESCENT_MAIN : DESCENT_NODE;
        end
      end
      RWALK_XLATE_HIGH: state_d = stale ? RWALK_IDLE : RWALK_ISSUE;
      RWALK_GPA_SUM: state_d = stale ? RWALK_IDLE : RWALK_GPA_SUM_HIGH;
      RWALK_GPA_SUM_HIGH: state_d = stale ? RWALK_IDLE : RWALK_GPA_ROOT;
      RWALK_GPA_ROOT: begin
        if (stale || vs_node_above_space) begin
          state_d = RWALK_IDLE;
        end else begin
          state_d   = RWALK_ISSUE;
          descent_d = DESCENT_FINAL;
        end
      end
      RWALK_BOUNDS_LOW: state_d = stale ? RWALK_IDLE : RWALK_BOUNDS_HIGH;
      RWALK_BOUNDS_HIGH: state_d = stale ? RWALK_IDLE : RWALK_OFFSET_HIGH;
      RWALK_OFFSET_HIGH: state_d = stale ? RWALK_IDLE : RWALK_CLIP;
      RWALK_CLIP: state_d = stale ? RWALK_IDLE : RWALK_FILL;
      RWALK_FILL: begin
        if (stale || !fill_ctx_valid || fill_faults || rtlb_rwalk_fill_ready) state_d = RWALK_IDLE;
      end
      default: state_d = RWALK_IDLE;
    endcase
  end

  // Also taken on the way to IDLE, where it does no harm
  assign g_search_start = (state_q == RWALK_XLATE && !cover_hit_q) || state_q == RWALK_GPA_ROOT;

  always_comb begin
    add_step_d.xlate = state_d == RWALK_XLATE;
    add_step_d.xlate_high = state_d == RWALK_XLATE_HIGH;
    add_step_d.gpa = state_d == RWALK_GPA_SUM;
    add_step_d.gpa_high = state_d == RWALK_GPA_SUM_HIGH;
    add_step_d.bounds = state_d == RWALK_BOUNDS_LOW;
    add_step_d.bounds_high = state_d == RWALK_BOUNDS_HIGH;
    add_step_d.offset_high = state_d == RWALK_OFFSET_HIGH;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      add_step_q <= '0;
    end else begin
      add_step_q <= add_step_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q   <= RWALK_IDLE;
      descent_q <= DESCENT_MAIN;
      stage_q   <= STAGE_S;
      error_q   <= '0;
    end else begin
      state_q   <= state_d;
      descent_q <= descent_d;
      error_q   <= error_d;
      if (start) stage_q <= walker_rwalk_trigger.stage;
    end
  end

  // Depth of the main search and of the current G search
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      depth_main_q <= '0;
      depth_g_q <= '0;
    end else begin
      if (start) begin
        depth_main_q <= '0;
      end else if (state_q == RWALK_DECIDE && descend && descent_q == DESCENT_MAIN) begin
        depth_main_q <= depth_main_q + 1'b1;
      end
      if (g_search_start) begin
        depth_g_q <= '0;
      end else if (state_q == RWALK_DECIDE && descend && descent_q != DESCENT_MAIN) begin
        depth_g_q <= depth_g_q + 1'b1;
      end
    end
  end

  // Node address on the AR channel
  always_comb begin
    req_addr_low_load = 1'b0;
    req_addr_high_load = 1'b0;
    req_addr_d = axi_rwalk_beat_data[PA_W-1:6];
    if (start) begin
      req_addr_low_load = 1'b1;
      req_addr_high_load = 1'b1;
      req_addr_d = start_root.node;
    end else if (child_capture && !capture_into_vs) begin
      req_addr_low_load  = 1'b1;
      req_addr_high_load = 1'b1;
    end else if (add_step_q.xlate && cover_hit_q) begin
      req_addr_low_load = 1'b1;
      req_addr_d[NODE_LOW_W-1:0] = {xlate_low[ADD_LOW_W-1:0], vs_node_q[5:0]};
    end else if (add_step_q.xlate_high) begin
      req_addr_high_load = 1'b1;
      req_addr_d[NODE_ADDR_W-1:NODE_LOW_W] = xlate_high;
    end else if (g_search_start) begin
      req_addr_low_load = 1'b1;
      req_addr_high_load = 1'b1;
      req_addr_d = lookup_snapshot.range_root_g.node;
    end
  end

  cpt_clock_gate u_req_addr_low_gate (
      .clk      (clk),
      .enable   (req_addr_low_load),
      .gated_clk(req_addr_low_clk)
  );

  cpt_clock_gate u_req_addr_high_gate (
      .clk      (clk),
      .enable   (req_addr_high_load),
      .gated_clk(req_addr_high_clk)
  );

  always_ff @(posedge req_addr_low_clk) begin
    req_addr_low_q <= req_addr_d[NODE_LOW_W-1:0];
  end

  always_ff @(posedge req_addr_high_clk) begin
    req_addr_high_q <= req_addr_d[NODE_ADDR_W-1:NODE_LOW_W];
  end

  assign req_addr_q = {req_addr_high_q, req_addr_low_q};

  assign rwalk_axi_req_valid = state_q == RWALK_ISSUE;
  assign rwalk_axi_req_addr = {req_addr_q, 6'b0};

  // VS node address (a GPA), later the GPA page of the final G search
  always_comb begin
    vs_node_low_load = 1'b0;
    vs_node_high_load = 1'b0;
    vs_node_d = axi_rwalk_beat_data[PA_W-1:6];
    if (start) begin
      vs_node_low_load = 1'b1;
      vs_node_high_load = 1'b1;
      vs_node_d = lookup_snapshot.range_root_vs.node;
    end else if (child_capture && capture_into_vs) begin
      vs_node_low_load  = 1'b1;
      vs_node_high_load = 1'b1;
    end else if (add_step_q.gpa) begin
      vs_node_low_load = 1'b1;
      vs_node_d[NODE_LOW_W-1:0] = {gpa_low[ADD_LOW_W-1:0], 6'b0};
    end else if (add_step_q.gpa_high) begin
      vs_node_high_load = 1'b1;
      vs_node_d[NODE_ADDR_W-1:NODE_LOW_W] = gpa_high;
    end
  end

  cpt_clock_gate u_vs_node_low_gate (
      .clk      (clk),
      .enable   (vs_node_low_load),
      .gated_clk(vs_node_low_clk)
  );

  cpt_clock_gate u_vs_node_high_gate (
      .clk      (clk),
      .enable   (vs_node_high_load),
      .gated_clk(vs_node_high_clk)
  );

  always_ff @(posedge vs_node_low_clk) begin
    vs_node_low_q <= vs_node_d[NODE_LOW_W-1:0];
  end

  always_ff @(posedge vs_node_high_clk) begin
    vs_node_high_q <= vs_node_d[NODE_ADDR_W-1:NODE_LOW_W];
  end

  assign vs_node_q = {vs_node_high_q, vs_node_low_q};

  // The main descriptor, and the combined range after clipping
  always_comb begin
    result_span_load = 1'b0;
    result_span_d = {prev_q, word_page};
    if (descriptor_hit && descent_q == DESCENT_MAIN) begin
      result_span_load = 1'b1;
    end else if (state_q == RWALK_CLIP) begin
      result_span_load = 1'b1;
      result_span_d = {PN_W'(clip_base), PN_W'(clip_limit)};
    end
  end

  assign result_attr_load = attr_take && descent_q == DESCENT_MAIN;

  cpt_clock_gate u_result_span_gate (
      .clk      (clk),
      .enable   (result_span_load),
      .gated_clk(result_span_clk)
  );

  cpt_clock_gate u_result_attr_gate (
      .clk      (clk),
      .enable   (result_attr_load),
      .gated_clk(result_attr_clk)
  );

  always_ff @(posedge result_span_clk) begin
    result_span_q <= result_span_d;
  end

  always_ff @(posedge result_attr_clk) begin
    result_attr_q <= {axi_rwalk_beat_data[PPN_W-1:0], axi_rwalk_beat_data[62:56]};
  end

  // G range: the last one found, reused while it covers the VS nodes. The
  // fill offset overwrites its offset from BOUNDS_HIGH on, so it is dropped
  // there.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grange_valid_q <= 1'b0;
    end else if (start || g_search_start || add_step_q.bounds_high) begin
      grange_valid_q <= 1'b0;
    end else if (state_q == RWALK_DECIDE && leaf_found && descent_q != DESCENT_MAIN) begin
      grange_valid_q <= 1'b1;
    end
  end

  // G range registers, its bound adds and the fill offset add
  assign grange_range_load = descriptor_hit && descent_q != DESCENT_MAIN;
  assign grange_attr_take  = attr_take && descent_q != DESCENT_MAIN;

  cpt_range_grange u_grange (
      .clk             (clk),
      .range_load      (grange_range_load),
      .attr_load       (grange_attr_take),
      .bounds_step     (add_step_q.bounds),
      .bounds_high_step(add_step_q.bounds_high),
      .offset_high_step(add_step_q.offset_high),
      .base_page       (prev_q),
      .limit_page      (word_page),
      .beat_data       (axi_rwalk_beat_data),
      .vs_offset       (result_attr_q.offset),
      .vs_node_page    (vs_node_page[PN_W-1:0]),
      .vs_span_base    (result_span_q.base[VPN_W-1:0]),
      .vs_span_limit   (result_span_q.limit[VPN_W-1:0]),
      .grange_offset   (grange_offset),
      .grange_perm     (grange_perm),
      .vs_node_in_range(vs_node_in_range),
      .clip_base       (clip_base),
      .clip_limit      (clip_limit)
  );

  assign grange_attr_q  = {grange_offset, grange_perm};

  // Fill. A range whose every access faults is not filled: A clear at either
  // stage, or U clear at the G stage, where every access counts as a user one.
  // The page walk of each access then reports the fault.
  assign fill_virtual   = stage_q != STAGE_S;
  assign fill_ctx_valid = ctx_cur_valid[fill_virtual];

  always_comb begin
    case (stage_q)
      STAGE_G: fill_faults = !result_attr_q.perm.a || !result_attr_q.perm.u;
      STAGE_VSG:
      fill_faults = !result_attr_q.perm.a || !grange_attr_q.perm.a || !grange_attr_q.perm.u;
      default: fill_faults = !result_attr_q.perm.a;
    endcase
  end

  assign rwalk_rtlb_fill_valid = state_q == RWALK_FILL && fill_ctx_valid && !fill_faults && !stale;

  always_comb begin
    rwalk_rtlb_fill.valid = 1'b1;
    rwalk_rtlb_fill.stage = stage_q;
    rwalk_rtlb_fill.ctx = ctx_cur_idx[fill_virtual];
    rwalk_rtlb_fill.base = result_span_q.base[VPN_W-1:0];
    rwalk_rtlb_fill.limit = result_span_q.limit[VPN_W-1:0];
    rwalk_rtlb_fill.offset = stage_q == STAGE_VSG ? grange_attr_q.offset : result_attr_q.offset;
    rwalk_rtlb_fill.perm_s1 = stage_q == STAGE_G ? '0 : result_attr_q.perm;
    case (stage_q)
      STAGE_G:   rwalk_rtlb_fill.perm_g = result_attr_q.perm;
      STAGE_VSG: rwalk_rtlb_fill.perm_g = grange_attr_q.perm;
      default:   rwalk_rtlb_fill.perm_g = '0;
    endcase
  end

  assign rwalk_lookup_idle = state_q == RWALK_IDLE;
  assign rwalk_regs_error  = error_q;

endmodule
