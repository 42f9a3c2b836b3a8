rtl/cpt_pkg.sv
rtl/cpt_clock_gate.sv
rtl/cpt_regs.sv
rtl/cpt_ring_rx.sv
rtl/cpt_ring_node.sv
rtl/checkers/cpt_reset_seen.sv
rtl/checkers/cpt_regs_checker.sv
rtl/checkers/cpt_ring_node_checker.sv
dv/unit/ring/tb_ring.sv
