[tasks]
prove

[options]
mode prove

[engines]
abc pdr

[script]
read_slang --top cpt_shootdown_formal cpt_pkg.sv cpt_clock_gate.sv cpt_shootdown.sv cpt_shootdown_formal.sv
prep -top cpt_shootdown_formal
flatten
formalff -declockgate
opt_clean

[files]
rtl/cpt_pkg.sv
rtl/cpt_clock_gate.sv
rtl/cpt_shootdown.sv
formal/cpt_shootdown_formal.sv
