rtl/persist/cpt_persist_pkg.sv
rtl/cpt_reset_sync.sv
rtl/cpt_clock_gate.sv
rtl/persist/cpt_persist_buffer.sv
rtl/persist/cpt_persist_ingress.sv
rtl/persist/cpt_persist_slots.sv
rtl/persist/cpt_persist_trackers.sv
rtl/persist/cpt_persist_egress.sv
rtl/persist/cpt_persist_epoch.sv
rtl/persist/cpt_persist_regs.sv
rtl/persist/cpt_persist_top.sv
