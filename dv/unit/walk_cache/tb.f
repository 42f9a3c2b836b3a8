rtl/cpt_pkg.sv
rtl/cpt_clock_gate.sv
rtl/cpt_walk_cache.sv
rtl/checkers/cpt_reset_seen.sv
rtl/checkers/cpt_walk_cache_checker.sv
dv/unit/walk_cache/tb_walk_cache.sv
