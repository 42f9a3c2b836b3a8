// Shootdown match of one page-TLB or 1 GiB entry

module cpt_page_tlb_inv_match
  import cpt_pkg::*;
(
    input  cmd_op_e               cmd_op,
    input  logic                  cmd_stage_vs,
    input  logic                  cmd_asid_all,
    input  logic       [PN_W-1:0] cmd_first_page,
    input  logic       [PN_W-1:0] cmd_last_page,
    input  stage_e                entry_stage,
    input  logic       [PN_W-1:0] entry_page,
    input  page_size_e            entry_leaf_size,
    input  logic                  entry_global,
    input  logic                  entry_asid_equal,
    input  logic                  entry_vmid_equal,
    output logic                  entry_match
);

  localparam int unsigned MEGA_BITS = 9;
  localparam int unsigned GIGA_BITS = 18;
  localparam int unsigned TERA_BITS = 27;

  logic [PN_W-1:0] leaf_mask;
  logic [PN_W-1:0] span_first;
  logic [PN_W-1:0] span_last;
  logic            span_overlap;
  logic            asid_selected;
  logic            vs_entry;

  // Entry span, rounded out to the leaf
  always_comb begin
    unique case (entry_leaf_size)
      SIZE_4K: leaf_mask = '0;
      SIZE_2M: leaf_mask = PN_W'((1 << MEGA_BITS) - 1);
      SIZE_1G: leaf_mask = PN_W'((1 << GIGA_BITS) - 1);
      default: leaf_mask = PN_W'((1 << TERA_BITS) - 1);
    endcase
  end

  assign span_first = entry_page & ~leaf_mask;
  assign span_last = entry_page | leaf_mask;
  assign span_overlap = (span_first <= cmd_last_page) && (cmd_first_page <= span_last);

  // Global entries are spared by commands that name an ASID
  assign asid_selected = cmd_asid_all || (entry_asid_equal && !entry_global);
  assign vs_entry = (entry_stage == STAGE_VS) || (entry_stage == STAGE_VSG);

  always_comb begin
    unique case (cmd_op)
      OP_INV_RANGE: begin
        if (cmd_stage_vs) begin
          entry_match = vs_entry && entry_vmid_equal && span_overlap && asid_selected;
        end else begin
          entry_match = (entry_stage == STAGE_S) && span_overlap && asid_selected;
        end
      end
      OP_INV_ASID: begin
        if (cmd_stage_vs) begin
          entry_match = vs_entry && entry_vmid_equal && asid_selected;
        end else begin
          entry_match = (entry_stage == STAGE_S) && asid_selected;
        end
      end
      // Combined entries are indexed by GVA, so every one of the VMID goes
      OP_INV_GPA: begin
        entry_match = entry_vmid_equal &&
            (((entry_stage == STAGE_G) && span_overlap) || (entry_stage == STAGE_VSG));
      end
      OP_INV_VMID: entry_match = entry_vmid_equal && (entry_stage != STAGE_S);
      OP_INV_ALL:  entry_match = 1'b1;
      default:     entry_match = 1'b0;
    endcase
  end

endmodule
