rtl/cpt_pkg.sv
rtl/cpt_clock_gate.sv
rtl/cpt_plru_tree.sv
rtl/cpt_range_tlb.sv
rtl/checkers/cpt_reset_seen.sv
rtl/checkers/cpt_range_tlb_checker.sv
dv/unit/range_tlb/tb_range_tlb.sv
