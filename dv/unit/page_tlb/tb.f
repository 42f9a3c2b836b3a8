rtl/cpt_pkg.sv
rtl/cpt_clock_gate.sv
rtl/cpt_ram_1rw.sv
rtl/cpt_reset_sync.sv
rtl/cpt_page_tlb_inv_match.sv
rtl/cpt_giga_array.sv
rtl/cpt_page_tlb_inv.sv
rtl/cpt_page_tlb_valid.sv
rtl/cpt_page_tlb.sv
rtl/checkers/cpt_reset_seen.sv
rtl/checkers/cpt_page_tlb_checker.sv
rtl/checkers/cpt_page_tlb_valid_checker.sv
dv/unit/page_tlb/tb_page_tlb.sv
