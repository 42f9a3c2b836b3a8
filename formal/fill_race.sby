[tasks]
prove

[options]
mode prove
depth 10

[engines]
smtbmc bitwuzla

[script]
read_slang --top cpt_fill_race_formal cpt_pkg.sv cpt_clock_gate.sv cpt_plru_tree.sv cpt_walk_cache.sv cpt_walk_step.sv cpt_walk_probe.sv cpt_fill_queue.sv cpt_page_walker.sv cpt_shootdown.sv cpt_walker_formal.sv cpt_fill_race_formal.sv
prep -top cpt_fill_race_formal
cutpoint cpt_walk_cache
flatten
formalff -declockgate
opt_clean

[files]
rtl/cpt_pkg.sv
rtl/cpt_clock_gate.sv
rtl/cpt_plru_tree.sv
rtl/cpt_walk_cache.sv
rtl/cpt_walk_step.sv
rtl/cpt_walk_probe.sv
rtl/cpt_fill_queue.sv
rtl/cpt_page_walker.sv
rtl/cpt_shootdown.sv
formal/cpt_walker_formal.sv
formal/cpt_fill_race_formal.sv
