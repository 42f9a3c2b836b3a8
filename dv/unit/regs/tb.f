rtl/cpt_pkg.sv
rtl/cpt_clock_gate.sv
rtl/cpt_regs.sv
rtl/checkers/cpt_reset_seen.sv
rtl/checkers/cpt_regs_checker.sv
dv/unit/regs/tb_regs.sv
dv/unit/regs/tb_regs_header.c
