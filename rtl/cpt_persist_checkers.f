rtl/persist/checkers/cpt_persist_ingress_checker.sv
rtl/persist/checkers/cpt_persist_slots_checker.sv
rtl/persist/checkers/cpt_persist_trackers_checker.sv
rtl/persist/checkers/cpt_persist_egress_checker.sv
rtl/persist/checkers/cpt_persist_epoch_checker.sv
rtl/persist/checkers/cpt_persist_regs_checker.sv
rtl/persist/checkers/cpt_persist_top_checker.sv
