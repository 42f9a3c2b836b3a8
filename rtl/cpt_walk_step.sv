// Page-walk step datapath
//
// One walk event per cycle goes through this logic. A start event picks the
// root table and the first PTE address, and a PTE return checks the PTE and
// either computes the next PTE address or ends the walk with its answer and
// fill. It is purely combinational and keeps no state of its own.

module cpt_walk_step
  import cpt_pkg::*;
(
    input  logic                          step_start,
    input  logic         [     PPN_W-1:0] walk_root_ppn,
    input  logic         [    ASID_W-1:0] walk_asid,
    input  logic         [    VMID_W-1:0] walk_vmid,
    input  xlate_e                        walk_xlate,
    input  logic         [      PN_W-1:0] walk_page,
    input  logic         [   EPOCH_W-1:0] walk_epoch,
    input  logic         [   LEVEL_W-1:0] walk_s1_level,
    input  logic         [   LEVEL_W-1:0] walk_g_level,
    input  logic         [      PN_W-1:0] walk_gpa,
    input  logic                          walk_implicit,
    input  logic         [AXI_DATA_W-1:0] pte_data,
    input  logic                          pte_err,
    output logic                          step_issue,
    output logic         [      PA_W-1:0] step_pte_addr,
    output logic         [   LEVEL_W-1:0] step_s1_level,
    output logic         [   LEVEL_W-1:0] step_g_level,
    output logic         [      PN_W-1:0] step_gpa,
    output logic                          step_implicit,
    output walk_result_t                  step_result,
    output logic                          step_fill_valid,
    output fill_t                         step_fill
);

  localparam int unsigned VPN_PART_W = 9;
  localparam int unsigned PTE_OFFSET_W = 3;
  localparam logic [LEVEL_W-1:0] ROOT_LEVEL = LEVEL_W'(LEVELS - 1);

  // RSW is left to software
  /* verilator lint_off UNUSEDSIGNAL */
  pte_t pte;
  /* verilator lint_on UNUSEDSIGNAL */
  logic single_stage;
  logic virt;
  logic reserved_set;
  logic invalid;
  logic leaf;
  logic misaligned;
  logic pointer_bad;
  logic page_fault;
  logic leaf_ok;
  logic [LEVEL_W-1:0] next_level;
  logic [PPN_W-1:0] leaf_ppn;
  logic [PPN_W-1:0] fill_ppn;
  logic [PN_W-1:0] fill_page;

  function automatic logic [VPN_PART_W-1:0] vpn_part(input logic [PN_W-1:0] page,
                                                     input logic [LEVEL_W-1:0] level);
    return page[level*VPN_PART_W+:VPN_PART_W];
  endfunction

  // Regime
  assign single_stage = walk_xlate inside {XLATE_S, XLATE_VS};
  assign virt = walk_xlate != XLATE_S;

  // PTE checks
  assign pte = pte_t'(pte_data);
  assign reserved_set = pte.n | (|pte.pbmt) | (|pte.reserved);
  assign invalid = !pte.v | (pte.perm.w & !pte.perm.r) | reserved_set;
  assign leaf = pte.perm.r | pte.perm.x;
  assign pointer_bad = (walk_s1_level == '0) | pte.perm.d | pte.perm.a | pte.perm.u;

  always_comb begin
    unique case (walk_s1_level)
      2'd0: misaligned = 1'b0;
      2'd1: misaligned = |pte.ppn[VPN_PART_W-1:0];
      2'd2: misaligned = |pte.ppn[2*VPN_PART_W-1:0];
      default: misaligned = |pte.ppn[3*VPN_PART_W-1:0];
    endcase
  end

  assign page_fault = invalid | (leaf ? misaligned : pointer_bad);
  assign leaf_ok = !pte_err & !page_fault & leaf;
  assign next_level = walk_s1_level - 1'b1;

  // Next position
  always_comb begin
    step_issue = 1'b0;
    step_pte_addr = {pte.ppn, vpn_part(walk_page, next_level), PTE_OFFSET_W'(0)};
    step_s1_level = next_level;
    step_g_level = walk_g_level;
    step_gpa = walk_gpa;
    step_implicit = walk_implicit;
    if (step_start) begin
      step_issue = single_stage;
      step_pte_addr = {walk_root_ppn, vpn_part(walk_page, ROOT_LEVEL), PTE_OFFSET_W'(0)};
      step_s1_level = ROOT_LEVEL;
      step_g_level = ROOT_LEVEL;
      // The G-stage position is loaded for nested walks, which answer access
      // fault at start until their G-stage steps are built.
      step_gpa = (walk_xlate == XLATE_VSG) ? walk_root_ppn[PN_W-1:0] :
          (walk_xlate == XLATE_G) ? walk_page : '0;
      step_implicit = walk_xlate == XLATE_VSG;
    end else begin
      step_issue = !pte_err & !invalid & !leaf & !pointer_bad;
    end
  end

  // Leaf PPN with the superpage offset taken from the page
  always_comb begin
    unique case (walk_s1_level)
      2'd0: begin
        leaf_ppn  = pte.ppn;
        fill_ppn  = pte.ppn;
        fill_page = walk_page;
      end
      2'd1: begin
        leaf_ppn  = {pte.ppn[PPN_W-1:VPN_PART_W], walk_page[VPN_PART_W-1:0]};
        fill_ppn  = pte.ppn;
        fill_page = {walk_page[PN_W-1:VPN_PART_W], VPN_PART_W'(0)};
      end
      2'd2: begin
        leaf_ppn  = {pte.ppn[PPN_W-1:2*VPN_PART_W], walk_page[2*VPN_PART_W-1:0]};
        fill_ppn  = pte.ppn;
        fill_page = {walk_page[PN_W-1:2*VPN_PART_W], (2 * VPN_PART_W)'(0)};
      end
      default: begin
        // A 512 GiB leaf is cached as the 1 GiB piece that holds the page
        leaf_ppn = {pte.ppn[PPN_W-1:3*VPN_PART_W], walk_page[3*VPN_PART_W-1:0]};
        fill_ppn = {
          pte.ppn[PPN_W-1:3*VPN_PART_W],
          walk_page[3*VPN_PART_W-1:2*VPN_PART_W],
          (2 * VPN_PART_W)'(0)
        };
        fill_page = {walk_page[PN_W-1:2*VPN_PART_W], (2 * VPN_PART_W)'(0)};
      end
    endcase
  end

  // Answer
  always_comb begin
    step_result = '0;
    step_result.gpa_page = step_gpa;
    step_result.implicit_access = step_implicit;
    step_result.fault_late = RESULT_OK;
    if (step_start || pte_err) begin
      step_result.fault_early = RESULT_ACCESS_FAULT;
    end else if (page_fault) begin
      step_result.fault_early = RESULT_PAGE_FAULT;
    end else begin
      step_result.fault_early = RESULT_OK;
      step_result.ppn = leaf_ppn;
      step_result.size = (walk_s1_level == ROOT_LEVEL) ? SIZE_1G : page_size_e'(walk_s1_level);
      step_result.perm_s1 = pte.perm;
    end
  end

  // Fill
  assign step_fill_valid = !step_start & leaf_ok & pte.perm.a;

  always_comb begin
    step_fill = '0;
    step_fill.stage = virt ? STAGE_VS : STAGE_S;
    step_fill.asid = walk_asid;
    step_fill.vmid = walk_vmid;
    step_fill.page = fill_page;
    step_fill.size = (walk_s1_level == ROOT_LEVEL) ? SIZE_1G : page_size_e'(walk_s1_level);
    step_fill.leaf_size = page_size_e'(walk_s1_level);
    step_fill.ppn = fill_ppn;
    step_fill.perm_s1 = pte.perm;
    step_fill.perm_g = '0;
    step_fill.epoch = walk_epoch;
  end

endmodule
