rtl/cpt_pkg.sv
rtl/cpt_clock_gate.sv
rtl/cpt_lookup_slots.sv
rtl/cpt_lookup.sv
rtl/cpt_context_table.sv
rtl/checkers/cpt_reset_seen.sv
rtl/checkers/cpt_lookup_checker.sv
rtl/checkers/cpt_context_table_checker.sv
dv/unit/lookup/tb_lookup.sv
