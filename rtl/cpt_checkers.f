rtl/checkers/cpt_range_tlb_checker.sv
