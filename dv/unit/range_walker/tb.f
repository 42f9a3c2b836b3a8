rtl/cpt_pkg.sv
rtl/cpt_clock_gate.sv
rtl/cpt_range_node_decode.sv
rtl/cpt_range_grange.sv
rtl/cpt_range_walker.sv
rtl/cpt_axi_read.sv
rtl/checkers/cpt_reset_seen.sv
rtl/checkers/cpt_range_walker_checker.sv
rtl/checkers/cpt_axi_read_checker.sv
dv/unit/range_walker/tb_range_walker_pkg.sv
dv/unit/range_walker/tb_range_memory.sv
dv/unit/range_walker/tb_range_walker.sv
