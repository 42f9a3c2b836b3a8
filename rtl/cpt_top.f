rtl/cpt_pkg.sv
rtl/cpt_reset_sync.sv
rtl/cpt_clock_gate.sv
rtl/cpt_ram_1rw.sv
rtl/cpt_plru_tree.sv
rtl/cpt_context_table.sv
rtl/cpt_lookup_slots.sv
rtl/cpt_lookup.sv
rtl/cpt_range_tlb.sv
rtl/cpt_giga_array.sv
rtl/cpt_page_tlb_inv_match.sv
rtl/cpt_page_tlb_inv.sv
rtl/cpt_page_tlb_valid.sv
rtl/cpt_page_tlb.sv
rtl/cpt_walk_cache.sv
rtl/cpt_fill_queue.sv
rtl/cpt_walk_step.sv
rtl/cpt_walk_probe.sv
rtl/cpt_page_walker.sv
rtl/cpt_axi_read.sv
rtl/cpt_range_node_decode.sv
rtl/cpt_range_grange.sv
rtl/cpt_range_walker.sv
rtl/cpt_shootdown.sv
rtl/cpt_ring_rx.sv
rtl/cpt_ring_node.sv
rtl/cpt_regs.sv
rtl/cpt_top.sv
