rtl/checkers/cpt_reset_seen.sv
rtl/checkers/cpt_bump_ghost.sv
rtl/checkers/cpt_context_table_checker.sv
rtl/checkers/cpt_lookup_checker.sv
rtl/checkers/cpt_range_tlb_checker.sv
rtl/checkers/cpt_page_tlb_checker.sv
rtl/checkers/cpt_page_tlb_valid_checker.sv
rtl/checkers/cpt_walk_cache_checker.sv
rtl/checkers/cpt_page_walker_checker.sv
rtl/checkers/cpt_axi_read_checker.sv
rtl/checkers/cpt_shootdown_checker.sv
rtl/checkers/cpt_ring_node_checker.sv
rtl/checkers/cpt_regs_checker.sv
rtl/checkers/cpt_range_walker_checker.sv
rtl/checkers/cpt_fill_race_checker.sv
rtl/checkers/cpt_shootdown_bound_checker.sv
