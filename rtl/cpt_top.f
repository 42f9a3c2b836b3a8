rtl/cpt_pkg.sv
rtl/cpt_reset_sync.sv
rtl/cpt_clock_gate.sv
rtl/cpt_ram_1rw.sv
rtl/cpt_plru_tree.sv
rtl/cpt_range_tlb.sv
rtl/cpt_top.sv
