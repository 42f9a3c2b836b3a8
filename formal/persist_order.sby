[tasks]
prove

[options]
mode prove
depth 6

[engines]
smtbmc bitwuzla

[script]
read_slang --top cpt_persist_order_formal cpt_persist_pkg.sv cpt_clock_gate.sv cpt_persist_slots.sv cpt_persist_epoch.sv cpt_persist_order_formal.sv
prep -top cpt_persist_order_formal
flatten
formalff -declockgate
opt_clean

[files]
rtl/persist/cpt_persist_pkg.sv
rtl/cpt_clock_gate.sv
rtl/persist/cpt_persist_slots.sv
rtl/persist/cpt_persist_epoch.sv
formal/cpt_persist_order_formal.sv
