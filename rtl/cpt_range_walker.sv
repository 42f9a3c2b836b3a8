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
  localparam int unsigned BEAT_W = 3;
  localparam int unsigned DEPTH_W = 3;
  // The GVA to GPA shift of a VS+G search lies between -2^36 and 2^38
  localparam int unsigned SHIFT_W = PN_W + 2;

  // Wide adds take two cycles, the low half first, so that no ripple carry
  // runs through more than about 22 bits in one cycle
  localparam int unsigned ADD_LOW_W = PPN_W / 2;
  localparam int unsigned ADD_HIGH_W = PPN_W - ADD_LOW_W;
  localparam int unsigned NODE_LOW_W = 6 + ADD_LOW_W;
  localparam int unsigned NODE_HIGH_W = NODE_ADDR_W - NODE_LOW_W;
  localparam int unsigned BOUND_LOW_W = SHIFT_W / 2;
  localparam int unsigned BOUND_HIGH_W = SHIFT_W - BOUND_LOW_W;
  localparam int unsigned GRANGE_HIGH_W = PN_W - BOUND_LOW_W;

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

  logic [BEAT_W-1:0] beat_q;
  logic header_leaf_q;
  logic [1:0] header_count_q;
  logic [1:0] child_q;
  logic base_below_q;
  logic found_q;
  logic take_attr_q;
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
  logic prev_load;
  logic prev_clk;

  span_t result_span_q;
  span_t result_span_d;
  attr_t result_attr_q;
  logic result_span_load;
  logic result_attr_load;
  logic result_span_clk;
  logic result_attr_clk;
  logic grange_valid_q;
  logic [PN_W-1:0] grange_base_q;
  logic [PN_W-1:0] grange_limit_q;
  logic [PN_W-1:0] grange_base_d;
  logic [PN_W-1:0] grange_limit_d;
  logic [BOUND_LOW_W-1:0] grange_base_low_q;
  logic [GRANGE_HIGH_W-1:0] grange_base_high_q;
  logic [BOUND_LOW_W-1:0] grange_limit_low_q;
  logic [GRANGE_HIGH_W-1:0] grange_limit_high_q;
  attr_t grange_attr_q;
  attr_t grange_attr_d;
  logic [ADD_LOW_W-1:0] grange_offset_low_q;
  logic [ADD_HIGH_W-1:0] grange_offset_high_q;
  pte_perm_t grange_perm_q;
  logic grange_offset_low_load;
  logic grange_offset_high_load;
  logic grange_offset_low_clk;
  logic grange_offset_high_clk;
  logic grange_base_low_load;
  logic grange_base_high_load;
  logic grange_limit_low_load;
  logic grange_limit_high_load;
  logic grange_attr_load;
  logic grange_base_low_clk;
  logic grange_base_high_clk;
  logic grange_limit_low_clk;
  logic grange_limit_high_clk;
  logic grange_attr_clk;

  logic [2:0] error_q;
  logic [2:0] error_d;

  // Beat decode
  logic beat_take;
  logic [PN_W-1:0] word_page;
  logic [PN_W-1:0] key;
  logic word_below_key;
  logic word_equals_key;
  logic word_above_prev;
  logic word_below_prev;
  logic header_beat;
  logic key_beat;
  logic child_beat;
  logic base_beat;
  logic limit_beat;
  logic attr_beat;
  logic word_used;
  logic word_malformed;
  logic header_bad_count;
  logic descriptor_hit;
  logic child_capture;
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
  logic carry_offset_q;
  logic carry_base_q;
  logic carry_limit_q;
  add_step_t add_step_q;
  add_step_t add_step_d;
  logic [ADD_LOW_W:0] gpa_low;
  logic [ADD_HIGH_W-1:0] gpa_high;
  logic [ADD_LOW_W:0] xlate_low;
  logic [ADD_HIGH_W-1:0] xlate_high;
  logic [ADD_LOW_W:0] offset_low;
  logic [ADD_HIGH_W-1:0] offset_high;
  logic [BOUND_LOW_W:0] base_low;
  logic [BOUND_HIGH_W-1:0] base_high;
  logic [BOUND_LOW_W:0] limit_low;
  logic [BOUND_HIGH_W-1:0] limit_high;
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

  // Beat decode. Beat 0 is the header. An internal node has keys in beats 1
  // to 3 and children in 4 to 7, a leaf has descriptors in beats 1 to 3 and
  // 4 to 6 as base, limit and attributes.
  assign beat_take = state_q == RWALK_BURST && axi_rwalk_beat_valid;
  assign word_page = axi_rwalk_beat_data[PN_W-1:0];
  assign key = descent_q == DESCENT_MAIN ? page_q : vs_node_page[PN_W-1:0];
  assign word_below_key = word_page < key;
  assign word_equals_key = word_page == key;
  assign word_above_prev = word_page > prev_q;
  assign word_below_prev = word_page < prev_q;

  assign header_beat = beat_q == '0;
  assign key_beat = !header_leaf_q && beat_q inside {3'd1, 3'd2, 3'd3};
  assign child_beat = !header_leaf_q && beat_q[2];
  assign base_beat = header_leaf_q && beat_q inside {3'd1, 3'd4};
  assign limit_beat = header_leaf_q && beat_q inside {3'd2, 3'd5};
  assign attr_beat = header_leaf_q && beat_q inside {3'd3, 3'd6};

  // Descriptor 1 of a leaf is used with a count of two, key k and child k of
  // an internal node with a count of k or more
  assign word_used = header_leaf_q ? !beat_q[2] || header_count_q == 2'd2 :
      beat_q[1:0] <= header_count_q;

  assign header_bad_count = axi_rwalk_beat_data[1] ?
      axi_rwalk_beat_data[3:2] inside {2'd0, 2'd3} : axi_rwalk_beat_data[3:2] == 2'd0;

  always_comb begin
    word_malformed = 1'b0;
    if (header_beat) begin
      word_malformed = !axi_rwalk_beat_data[0] || axi_rwalk_beat_data[63:4] != '0 ||
          header_bad_count;
    end else if (word_used) begin
      if (key_beat) begin
        word_malformed = axi_rwalk_beat_data[63:PN_W] != '0 || (beat_q != 3'd1 && !word_above_prev);
      end else if (child_beat) begin
        word_malformed = axi_rwalk_beat_data[63:PA_W] != '0 || axi_rwalk_beat_data[5:0] != '0;
      end else if (base_beat) begin
        word_malformed = axi_rwalk_beat_data[63:PN_W] != '0;
      end else if (limit_beat) begin
        word_malformed = axi_rwalk_beat_data[63:PN_W] != '0 || word_below_prev;
      end else if (attr_beat) begin
        word_malformed = axi_rwalk_beat_data[63] || axi_rwalk_beat_data[55:PPN_W] != '0;
      end
    end
  end

  assign descriptor_hit = beat_take && limit_beat && word_used && base_below_q &&
      !word_below_key && !found_q;
  assign child_capture = beat_take && child_beat && beat_q[1:0] == child_q;
  assign capture_into_vs = descent_q == DESCENT_MAIN && stage_q == STAGE_VSG;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_q <= '0;
      header_leaf_q <= 1'b0;
      header_count_q <= '0;
      child_q <= '0;
      base_below_q <= 1'b0;
      found_q <= 1'b0;
      take_attr_q <= 1'b0;
      malformed_q <= 1'b0;
      axi_error_q <= 1'b0;
    end else if (rwalk_axi_req_valid && axi_rwalk_req_ready) begin
      beat_q <= '0;
      header_leaf_q <= 1'b0;
      header_count_q <= '0;
      child_q <= '0;
      base_below_q <= 1'b0;
      found_q <= 1'b0;
      take_attr_q <= 1'b0;
      malformed_q <= 1'b0;
      axi_error_q <= 1'b0;
    end else if (beat_take) begin
      beat_q <= beat_q + 1'b1;
      malformed_q <= malformed_q || word_malformed;
      axi_error_q <= axi_error_q || axi_rwalk_beat_err;
      if (header_beat) begin
        header_leaf_q  <= axi_rwalk_beat_data[1];
        header_count_q <= axi_rwalk_beat_data[3:2];
      end
      if (key_beat && word_used && (word_below_key || word_equals_key)) begin
        child_q <= child_q + 1'b1;
      end
      if (base_beat) begin
        base_below_q <= word_below_key || word_equals_key;
      end
      if (limit_beat) begin
        take_attr_q <= descriptor_hit;
      end
      if (descriptor_hit) begin
        found_q <= 1'b1;
      end
    end
  end

  assign prev_load = beat_take && (key_beat || base_beat);

  cpt_clock_gate u_prev_gate (
      .clk      (clk),
      .enable   (prev_load),
      .gated_clk(prev_clk)
  );

  always_ff @(posedge prev_clk) begin
    prev_q <= word_page;
  end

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
  assign vs_node_covered = grange_valid_q && !vs_node_above_space &&
      grange_base_q <= vs_node_page[PN_W-1:0] && vs_node_page[PN_W-1:0] <= grange_limit_q;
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
  assign offset_low = {1'b0, result_attr_q.offset[ADD_LOW_W-1:0]} +
      {1'b0, grange_attr_q.offset[ADD_LOW_W-1:0]};
  assign offset_high = result_attr_q.offset[PPN_W-1:ADD_LOW_W] +
      grange_attr_q.offset[PPN_W-1:ADD_LOW_W] + ADD_HIGH_W'(carry_offset_q);

  // Each low half's carry is taken every cycle. The operands of an add hold
  // through its high half, except the G offset that the fill offset replaces,
  // and its carry is read in the very next cycle.
  always_ff @(posedge clk) begin
    carry_gpa_q <= gpa_low[ADD_LOW_W];
    carry_xlate_q <= xlate_low[ADD_LOW_W];
    carry_offset_q <= offset_low[ADD_LOW_W];
    carry_base_q <= base_low[BOUND_LOW_W];
    carry_limit_q <= limit_low[BOUND_LOW_W];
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
      req_addr_low_load = 1'b1;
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
  assign rwalk_axi_req_addr  = {req_addr_q, 6'b0};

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
      vs_node_low_load = 1'b1;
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

  assign result_attr_load = beat_take && attr_beat && take_attr_q && descent_q == DESCENT_MAIN;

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

  // Bounds of the G range in GVA space, low halves in BOUNDS_LOW and high
  // halves in BOUNDS_HIGH. The page is below 2^36 and its GPA below 2^38, so
  // the shift (GPA - page) is the low 40 bits of the VS offset taken as signed.
  // The lower bound is at most the page and the upper bound at least the
  // page, so a sign and a 36-bit overflow flag are all we keep beyond the low
  // bits.
  assign base_low = {1'b0, grange_base_q[BOUND_LOW_W-1:0]} +
      {1'b0, ~result_attr_q.offset[BOUND_LOW_W-1:0]} + (BOUND_LOW_W + 1)'(1);
  assign base_high = BOUND_HIGH_W'(grange_base_q[PN_W-1:BOUND_LOW_W]) +
      ~result_attr_q.offset[SHIFT_W-1:BOUND_LOW_W] + BOUND_HIGH_W'(carry_base_q);
  assign limit_low = {1'b0, grange_limit_q[BOUND_LOW_W-1:0]} +
      {1'b0, ~result_attr_q.offset[BOUND_LOW_W-1:0]} + (BOUND_LOW_W + 1)'(1);
  assign limit_high = BOUND_HIGH_W'(grange_limit_q[PN_W-1:BOUND_LOW_W]) +
      ~result_attr_q.offset[SHIFT_W-1:BOUND_LOW_W] + BOUND_HIGH_W'(carry_limit_q);

  // The add steps pick the data and the descriptor hit only enables, so the
  // beat compare stays off the data select
  always_comb begin
    grange_base_low_load = (descriptor_hit && descent_q != DESCENT_MAIN) || add_step_q.bounds;
    grange_base_high_load = (descriptor_hit && descent_q != DESCENT_MAIN) ||
        add_step_q.bounds_high;
    grange_base_d = prev_q;
    if (add_step_q.bounds) begin
      grange_base_d[BOUND_LOW_W-1:0] = base_low[BOUND_LOW_W-1:0];
    end
    if (add_step_q.bounds_high) begin
      grange_base_d[PN_W-1:BOUND_LOW_W] = {
        1'b0, base_high[BOUND_HIGH_W-1], base_high[VPN_W-BOUND_LOW_W-1:0]
      };
    end
  end

  always_comb begin
    grange_limit_low_load = (descriptor_hit && descent_q != DESCENT_MAIN) || add_step_q.bounds;
    grange_limit_high_load = (descriptor_hit && descent_q != DESCENT_MAIN) ||
        add_step_q.bounds_high;
    grange_limit_d = word_page;
    if (add_step_q.bounds) begin
      grange_limit_d[BOUND_LOW_W-1:0] = limit_low[BOUND_LOW_W-1:0];
    end
    if (add_step_q.bounds_high) begin
      grange_limit_d[PN_W-1:BOUND_LOW_W] = {
        1'b0,
        limit_high[BOUND_HIGH_W-1:VPN_W-BOUND_LOW_W] != '0,
        limit_high[VPN_W-BOUND_LOW_W-1:0]
      };
    end
  end

  // The fill offset o1 + o2 of a VS+G search replaces the final G offset, low
  // half in BOUNDS_HIGH and high half in OFFSET_HIGH. The fill takes its offset
  // through a select, which keeps both offset registers off the fan-out of the
  // range TLB's 32 entries.
  always_comb begin
    grange_attr_load = 1'b0;
    grange_offset_low_load = 1'b0;
    grange_offset_high_load = 1'b0;
    grange_attr_d = {axi_rwalk_beat_data[PPN_W-1:0], axi_rwalk_beat_data[62:56]};
    if (beat_take && attr_beat && take_attr_q && descent_q != DESCENT_MAIN) begin
      grange_attr_load = 1'b1;
      grange_offset_low_load = 1'b1;
      grange_offset_high_load = 1'b1;
    end else if (add_step_q.bounds_high) begin
      grange_offset_low_load = 1'b1;
      grange_attr_d.offset[ADD_LOW_W-1:0] = offset_low[ADD_LOW_W-1:0];
    end else if (add_step_q.offset_high) begin
      grange_offset_high_load = 1'b1;
      grange_attr_d.offset[PPN_W-1:ADD_LOW_W] = offset_high;
    end
  end

  cpt_clock_gate u_grange_base_low_gate (
      .clk      (clk),
      .enable   (grange_base_low_load),
      .gated_clk(grange_base_low_clk)
  );

  cpt_clock_gate u_grange_base_high_gate (
      .clk      (clk),
      .enable   (grange_base_high_load),
      .gated_clk(grange_base_high_clk)
  );

  cpt_clock_gate u_grange_limit_low_gate (
      .clk      (clk),
      .enable   (grange_limit_low_load),
      .gated_clk(grange_limit_low_clk)
  );

  cpt_clock_gate u_grange_limit_high_gate (
      .clk      (clk),
      .enable   (grange_limit_high_load),
      .gated_clk(grange_limit_high_clk)
  );

  cpt_clock_gate u_grange_attr_gate (
      .clk      (clk),
      .enable   (grange_attr_load),
      .gated_clk(grange_attr_clk)
  );

  cpt_clock_gate u_grange_offset_low_gate (
      .clk      (clk),
      .enable   (grange_offset_low_load),
      .gated_clk(grange_offset_low_clk)
  );

  cpt_clock_gate u_grange_offset_high_gate (
      .clk      (clk),
      .enable   (grange_offset_high_load),
      .gated_clk(grange_offset_high_clk)
  );

  always_ff @(posedge grange_base_low_clk) begin
    grange_base_low_q <= grange_base_d[BOUND_LOW_W-1:0];
  end

  always_ff @(posedge grange_base_high_clk) begin
    grange_base_high_q <= grange_base_d[PN_W-1:BOUND_LOW_W];
  end

  always_ff @(posedge grange_limit_low_clk) begin
    grange_limit_low_q <= grange_limit_d[BOUND_LOW_W-1:0];
  end

  always_ff @(posedge grange_limit_high_clk) begin
    grange_limit_high_q <= grange_limit_d[PN_W-1:BOUND_LOW_W];
  end

  assign grange_base_q  = {grange_base_high_q, grange_base_low_q};
  assign grange_limit_q = {grange_limit_high_q, grange_limit_low_q};

  always_ff @(posedge grange_attr_clk) begin
    grange_perm_q <= grange_attr_d.perm;
  end

  always_ff @(posedge grange_offset_low_clk) begin
    grange_offset_low_q <= grange_attr_d.offset[ADD_LOW_W-1:0];
  end

  always_ff @(posedge grange_offset_high_clk) begin
    grange_offset_high_q <= grange_attr_d.offset[PPN_W-1:ADD_LOW_W];
  end

  assign grange_attr_q = {grange_offset_high_q, grange_offset_low_q, grange_perm_q};

  // Intersection with the VS descriptor
  always_comb begin
    clip_base = grange_base_q[VPN_W-1:0];
    if (grange_base_q[VPN_W] || clip_base < result_span_q.base[VPN_W-1:0]) begin
      clip_base = result_span_q.base[VPN_W-1:0];
    end
    clip_limit = grange_limit_q[VPN_W-1:0];
    if (grange_limit_q[VPN_W] || clip_limit > result_span_q.limit[VPN_W-1:0]) begin
      clip_limit = result_span_q.limit[VPN_W-1:0];
    end
  end

  // Fill. A range whose every access faults is not filled: A clear at either
  // stage, or U clear at the G stage, where every access counts as a user one.
  // The page walk of each access then reports the fault.
  assign fill_virtual = stage_q != STAGE_S;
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
