-f rtl/cpt_top.f
-f rtl/cpt_checkers.f
dv/tb/tb_pkg.sv
dv/tb/tb_core_reset.sv
dv/tb/tb_l1_port.sv
dv/tb/tb_axi_slave.sv
dv/ring16/tb_ring16.sv
dv/model/cpt_model.c
dv/model/cpt_model_walk.c
dv/model/cpt_model_cmd.c
dv/model/cpt_model_range.c
dv/ring16/tb_ring16_regs.c
