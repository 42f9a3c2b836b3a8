rtl/cpt_pkg.sv
rtl/cpt_clock_gate.sv
rtl/cpt_shootdown.sv
rtl/checkers/cpt_reset_seen.sv
rtl/checkers/cpt_shootdown_checker.sv
dv/unit/shootdown/tb_shootdown.sv
