// Page-walk step datapath
//
// One walk event per cycle goes through this logic. A start event picks the
// first table, and a PTE return (from memory, or a G-stage leaf replayed from
// the walk cache) checks the PTE and either computes the next read or ends the
// walk with its answer and fill. Nested walks interleave the G-stage walk of
// each VS table address with the VS read, then translate the final GPA. The
// logic is combinational; the walker holds the position between events.

module cpt_walk_step
  import cpt_pkg::*;
(
    input  logic                          step_start,
    input  logic                          step_from_cache,
    input  logic         [     PPN_W-1:0] walk_s1_root_ppn,
    input  logic         [     PPN_W-3:0] walk_g_root_high,
    input  logic         [    ASID_W-1:0] walk_asid,
    input  logic         [    VMID_W-1:0] walk_vmid,
    input  xlate_e                        walk_xlate,
    input  logic         [      PN_W-1:0] walk_page,
    input  logic         [   EPOCH_W-1:0] walk_epoch,
    input  logic                          walk_g_active,
    input  logic         [   LEVEL_W-1:0] walk_s1_level,
    input  logic         [   LEVEL_W-1:0] walk_g_level,
    input  logic         [      PN_W-1:0] walk_gpa,
    input  logic                          walk_implicit,
    input  pte_perm_t                     walk_s1_perm,
    input  logic         [AXI_DATA_W-1:0] pte_data,
    input  logic                          pte_err,
    output logic                          step_issue,
    output logic                          step_probe_s1,
    output logic                          step_probe_g,
    output logic         [      PA_W-1:0] step_pte_addr,
    output logic                          step_g_active,
    output logic         [   LEVEL_W-1:0] step_s1_level,
    output logic         [   LEVEL_W-1:0] step_g_level,
    output logic         [      PN_W-1:0] step_gpa,
    output logic                          step_implicit,
    output pte_perm_t                     step_s1_perm,
    output walk_result_t                  step_result,
    output logic                          step_fill_valid,
    output fill_t                         step_fill,
    output logic                          step_s1_cache_fill,
    output logic         [   LEVEL_W-1:0] step_s1_cache_level,
    output logic         [     PPN_W-1:0] step_s1_cache_ppn,
    output logic                          step_g_cache_fill,
    output logic         [   LEVEL_W-1:0] step_g_cache_level,
    output logic         [     PPN_W-1:0] step_g_cache_ppn,
    output pte_perm_t                     step_g_cache_perm
);

  localparam int unsigned VPN_PART_W = 9;
  localparam int unsigned G_ROOT_INDEX_W = VPN_PART_W + 2;
  localparam int unsigned PTE_OFFSET_W = 3;
  localparam logic [LEVEL_W-1:0] ROOT_LEVEL = LEVEL_W'(LEVELS - 1);

  // RSW is left to software
  /* verilator lint_off UNUSEDSIGNAL */
  pte_t pte;
  /* verilator lint_on UNUSEDSIGNAL */
  logic nested;
  logic reserved_set;
  logic invalid;
  logic leaf;
  logic misaligned;
  logic [LEVELS-1:0] low_set;
  logic pointer_bad;
  logic malformed;
  logic pte_good;
  logic [LEVEL_W-1:0] level;
  logic [LEVEL_W-1:0] next_level;
  logic [PN_W-1:0] level_page;
  logic [PPN_W-1:0] leaf_ppn;
  logic implicit_denied;
  logic gpa_too_wide;
  page_size_e s1_size;
  page_size_e g_size;
  page_size_e fill_size;
  logic [PPN_W-1:0] size_mask;

  function automatic logic [VPN_PART_W-1:0] vpn_part(input logic [PN_W-1:0] page,
                                                     input logic [LEVEL_W-1:0] part);
    return page[part*VPN_PART_W+:VPN_PART_W];
  endfunction

  // Page-number bits below a leaf at this level
  function automatic logic [PPN_W-1:0] level_mask(input logic [LEVEL_W-1:0] leaf_level);
    logic [PPN_W-1:0] mask;
    for (int b = 0; b < PPN_W; b++) begin
      mask[b] = b < int'(leaf_level) * VPN_PART_W;
    end
    return mask;
  endfunction

  // The G-stage root is 16 KiB with an 11-bit index, so hgatp.PPN[1:0] are ignored
  function automatic logic [PA_W-1:0] g_root_addr(input logic [PPN_W-3:0] root_high,
                                                  input logic [G_ROOT_INDEX_W-1:0] index);
    return {root_high, index, PTE_OFFSET_W'(0)};
  endfunction

  function automatic page_size_e size_cap(input logic [LEVEL_W-1:0] leaf_level);
    return (leaf_level == ROOT_LEVEL) ? SIZE_1G : page_size_e'(leaf_level);
  endfunction

  // PTE checks, the same at both stages
  assign nested = walk_xlate == XLATE_VSG;
  assign level = walk_g_active ? walk_g_level : walk_s1_level;
  assign level_page = walk_g_active ? walk_gpa : walk_page;
  assign next_level = level - 1'b1;

  assign pte = pte_t'(pte_data);
  assign reserved_set = pte.n | (|pte.pbmt) | (|pte.reserved);
  assign invalid = !pte.v | (pte.perm.w & !pte.perm.r) | reserved_set;
  assign leaf = pte.perm.r | pte.perm.x;
  assign pointer_bad = (level == '0) | pte.perm.d | pte.perm.a | pte.perm.u;
  // The level comes late through the walk select, so the PTE's low bits are
  // reduced for every level first and the level only picks the result.
  always_comb begin
    for (int l = 0; l < LEVELS; l++) begin
      low_set[l] = |(pte.ppn & level_mask(LEVEL_W'(l)));
    end
  end

  assign misaligned = low_set[level];
  assign malformed = invalid | (leaf ? misaligned : pointer_bad);

  assign leaf_ppn = (pte.ppn & ~level_mask(level)) | (PPN_W'(level_page) & level_mask(level));

  // An implicit read of a VS table needs R, A and U at the G leaf; MXR does not apply
  assign implicit_denied = !pte.perm.r | !pte.perm.a | !pte.perm.u;

  // A guest table or final page beyond the 50-bit guest space
  assign gpa_too_wide = |pte.ppn[PPN_W-1:PN_W];

  // Sizes
  assign s1_size = size_cap(walk_s1_level);
  assign g_size = size_cap(walk_g_level);

  always_comb begin
    unique case (walk_xlate)
      XLATE_G:   fill_size = g_size;
      XLATE_VSG: fill_size = (g_size < s1_size) ? g_size : s1_size;
      default:   fill_size = s1_size;
    endcase
  end

  assign size_mask = level_mask(LEVEL_W'(fill_size));

  // Next position. The position is written only with a read to issue, so the
  // PTE checks gate the issue alone and stay off the position multiplexers.
  assign pte_good  = !pte_err && !malformed;

  always_comb begin
    step_issue = 1'b0;
    step_probe_s1 = 1'b0;
    step_probe_g = 1'b0;
    step_pte_addr = {pte.ppn, vpn_part(level_page, next_level), PTE_OFFSET_W'(0)};
    step_g_active = walk_g_active;
    step_s1_level = walk_s1_level;
    step_g_level = next_level;
    step_gpa = walk_gpa;
    step_implicit = walk_implicit;
    step_s1_perm = walk_s1_perm;

    if (step_start) begin
      step_s1_level = ROOT_LEVEL;
      step_g_level  = ROOT_LEVEL;
      step_s1_perm  = '0;
      unique case (walk_xlate)
        XLATE_G: begin
          step_issue = 1'b1;
          step_probe_g = 1'b1;
          step_g_active = 1'b1;
          step_gpa = walk_page;
          step_implicit = 1'b0;
          step_pte_addr = g_root_addr(walk_g_root_high, walk_page[PN_W-1-:G_ROOT_INDEX_W]);
        end
        XLATE_VSG: begin
          step_issue = !(|walk_s1_root_ppn[PPN_W-1:PN_W]);
          step_probe_s1 = 1'b1;
          step_probe_g = 1'b1;
          step_g_active = 1'b1;
          step_gpa = walk_s1_root_ppn[PN_W-1:0];
          step_implicit = 1'b1;
          step_pte_addr = g_root_addr(walk_g_root_high, walk_s1_root_ppn[PN_W-1-:G_ROOT_INDEX_W]);
        end
        default: begin
          step_issue = 1'b1;
          step_probe_s1 = 1'b1;
          step_g_active = 1'b0;
          step_gpa = '0;
          step_implicit = 1'b0;
          step_pte_addr = {walk_s1_root_ppn, vpn_part(walk_page, ROOT_LEVEL), PTE_OFFSET_W'(0)};
        end
      endcase
    end else if (walk_g_active) begin
      if (!leaf) begin
        // Next G-stage level
        step_issue = pte_good;
      end else if (walk_implicit) begin
        // VS table found: read its PTE at the host address
        step_issue = pte_good & !implicit_denied;
        step_g_active = 1'b0;
        step_pte_addr = {leaf_ppn, vpn_part(walk_page, walk_s1_level), PTE_OFFSET_W'(0)};
      end
    end else if (!leaf) begin
      step_s1_level = next_level;
      if (nested) begin
        // Translate the next VS table address through the G stage
        step_issue = pte_good & !gpa_too_wide;
        step_probe_g = 1'b1;
        step_g_active = 1'b1;
        step_g_level = ROOT_LEVEL;
        step_gpa = pte.ppn[PN_W-1:0];
        step_implicit = 1'b1;
        step_pte_addr = g_root_addr(walk_g_root_high, pte.ppn[PN_W-1-:G_ROOT_INDEX_W]);
      end else begin
        step_issue = pte_good;
        step_g_level = walk_g_level;
        step_pte_addr = {pte.ppn, vpn_part(walk_page, next_level), PTE_OFFSET_W'(0)};
      end
    end else if (nested) begin
      // VS leaf: translate the final GPA
      step_issue = pte_good & !gpa_too_wide;
      step_probe_g = 1'b1;
      step_g_active = 1'b1;
      step_g_level = ROOT_LEVEL;
      step_gpa = leaf_ppn[PN_W-1:0];
      step_implicit = 1'b0;
      step_s1_perm = pte.perm;
      step_pte_addr = g_root_addr(walk_g_root_high, leaf_ppn[PN_W-1-:G_ROOT_INDEX_W]);
    end
  end

  // Answer
  always_comb begin
    step_result = '0;
    step_result.fault_early = RESULT_OK;
    step_result.fault_late = RESULT_OK;
    if (walk_xlate inside {XLATE_G, XLATE_VSG}) begin
      step_result.gpa_page = walk_gpa;
    end

    if (step_start) begin
      // Only a VS root beyond the 50-bit guest space ends a walk at its start
      step_result.fault_early = RESULT_GUEST_PAGE_FAULT;
      step_result.gpa_page = walk_s1_root_ppn[PN_W-1:0];
      step_result.implicit_access = 1'b1;
    end else if (pte_err && nested && walk_g_active && !walk_implicit) begin
      // Found in the final GPA's translation, so it ranks below the stage-1 check
      step_result.fault_late = RESULT_ACCESS_FAULT;
      step_result.perm_s1 = walk_s1_perm;
    end else if (pte_err) begin
      step_result.fault_early = RESULT_ACCESS_FAULT;
    end else if (walk_g_active) begin
      if (malformed || (walk_implicit && implicit_denied)) begin
        if (walk_implicit || walk_xlate == XLATE_G) begin
          step_result.fault_early = RESULT_GUEST_PAGE_FAULT;
          step_result.implicit_access = walk_implicit;
        end else begin
          step_result.fault_late = RESULT_GUEST_PAGE_FAULT;
          step_result.perm_s1 = walk_s1_perm;
        end
      end else begin
        step_result.ppn = leaf_ppn;
        step_result.size = fill_size;
        step_result.perm_s1 = walk_s1_perm;
        step_result.perm_g = pte.perm;
      end
    end else if (malformed) begin
      step_result.fault_early = RESULT_PAGE_FAULT;
    end else if (!leaf) begin
      // A VS table address beyond the 50-bit guest space
      step_result.fault_early = RESULT_GUEST_PAGE_FAULT;
      step_result.gpa_page = pte.ppn[PN_W-1:0];
      step_result.implicit_access = 1'b1;
    end else if (nested) begin
      // A final GPA beyond the 50-bit guest space
      step_result.fault_late = RESULT_GUEST_PAGE_FAULT;
      step_result.gpa_page = leaf_ppn[PN_W-1:0];
      step_result.perm_s1 = pte.perm;
    end else begin
      step_result.ppn = leaf_ppn;
      step_result.size = fill_size;
      step_result.perm_s1 = pte.perm;
    end
  end

  // TLB fill, from the leaf that ends a walk without a fault
  always_comb begin
    step_fill_valid = 1'b0;
    step_fill = '0;
    step_fill.asid = walk_asid;
    step_fill.vmid = walk_vmid;
    step_fill.page = walk_page & ~PN_W'(size_mask);
    step_fill.size = fill_size;
    step_fill.ppn = leaf_ppn & ~size_mask;
    step_fill.epoch = walk_epoch;
    unique case (walk_xlate)
      XLATE_S: begin
        step_fill.stage = STAGE_S;
        step_fill.leaf_size = page_size_e'(walk_s1_level);
        step_fill.perm_s1 = pte.perm;
        step_fill_valid = !walk_g_active & pte.perm.a;
      end
      XLATE_VS: begin
        step_fill.stage = STAGE_VS;
        step_fill.leaf_size = page_size_e'(walk_s1_level);
        step_fill.perm_s1 = pte.perm;
        step_fill_valid = !walk_g_active & pte.perm.a;
      end
      XLATE_G: begin
        step_fill.stage = STAGE_G;
        step_fill.leaf_size = page_size_e'(walk_g_level);
        step_fill.perm_g = pte.perm;
        step_fill_valid = walk_g_active & pte.perm.a;
      end
      default: begin
        step_fill.stage = STAGE_VSG;
        step_fill.leaf_size = page_size_e'(walk_s1_level);
        step_fill.perm_s1 = walk_s1_perm;
        step_fill.perm_g = pte.perm;
        step_fill_valid = walk_g_active & !walk_implicit & walk_s1_perm.a & pte.perm.a;
      end
    endcase
    if (step_start || pte_err || malformed || !leaf) begin
      step_fill_valid = 1'b0;
    end
  end

  // Walk-cache fills. A stage-1 entry at level L holds the host table of level
  // L-1. A G-stage entry holds a pointer, or a leaf that served a VS table read.
  always_comb begin
    step_s1_cache_fill = 1'b0;
    step_g_cache_fill  = 1'b0;
    if (!step_start && pte_good) begin
      if (walk_g_active) begin
        if (!leaf) begin
          step_g_cache_fill = !step_from_cache;
        end else if (walk_implicit && !implicit_denied) begin
          step_g_cache_fill  = !step_from_cache;
          step_s1_cache_fill = walk_s1_level != ROOT_LEVEL;
        end
      end else if (!leaf && !nested) begin
        step_s1_cache_fill = 1'b1;
      end
    end
  end

  // Payloads, which matter only with a fill
  assign step_s1_cache_level = walk_g_active ? walk_s1_level + 1'b1 : walk_s1_level;
  assign step_s1_cache_ppn = walk_g_active ? leaf_ppn : pte.ppn;
  assign step_g_cache_level = walk_g_level;
  assign step_g_cache_ppn = pte.ppn;
  assign step_g_cache_perm = leaf ? pte.perm : '0;

endmodule
