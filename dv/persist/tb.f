+incdir+dv/persist
-f rtl/cpt_persist_top.f
-f rtl/cpt_persist_checkers.f
dv/persist/tb_persist_pkg.sv
dv/persist/tb_persist_mem.sv
dv/persist/tb_persist.sv
dv/persist/model/cpt_persist_model.c
