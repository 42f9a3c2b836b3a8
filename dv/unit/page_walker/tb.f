rtl/cpt_pkg.sv
rtl/cpt_clock_gate.sv
rtl/cpt_walk_cache.sv
rtl/cpt_walk_step.sv
rtl/cpt_walk_probe.sv
rtl/cpt_fill_queue.sv
rtl/cpt_page_walker.sv
rtl/cpt_axi_read.sv
rtl/checkers/cpt_reset_seen.sv
rtl/checkers/cpt_bump_ghost.sv
rtl/checkers/cpt_walk_cache_checker.sv
rtl/checkers/cpt_page_walker_checker.sv
rtl/checkers/cpt_axi_read_checker.sv
dv/unit/page_walker/tb_page_walker_pkg.sv
dv/unit/page_walker/tb_axi_memory.sv
dv/unit/page_walker/tb_page_walker.sv
