hsd_pkg.sv
hsd_reset_sync.sv
hsd_ram_sp.sv
hsd_ram_1r1w.sv
hsd_alloc_ctrl.sv
hsd_ingest_walk.sv
hsd_ingest_out.sv
hsd_ingest.sv
hsd_qr_pkg.sv
hsd_qr_rsqrt_rom.sv
hsd_qr_recip_rom.sv
hsd_qr_diag.sv
hsd_qr_delay.sv
hsd_qr_row.sv
hsd_qr_node.sv
hsd_qr_babai.sv
hsd_qr_wchain.sv
hsd_qr_tree.sv
hsd_qr_select.sv
hsd_qr_ctrl.sv
hsd_qr.sv
hsd_rotate_pkg.sv
hsd_rotate_slice.sv
hsd_rotate_sqdist.sv
hsd_rotate_recip.sv
hsd_rotate_cost.sv
hsd_rotate_leaf.sv
hsd_rotate.sv
hsd_lookahead_pkg.sv
hsd_lookahead_moment_rom.sv
hsd_lookahead_recip_rom.sv
hsd_lookahead_recip.sv
hsd_lookahead_delay.sv
hsd_lookahead_dim.sv
hsd_lookahead_weight.sv
hsd_lookahead_match.sv
hsd_lookahead_pre.sv
hsd_lookahead_conj.sv
hsd_lookahead_term.sv
hsd_lookahead_row.sv
hsd_lookahead_metric.sv
hsd_lookahead_choose.sv
hsd_lookahead_chain.sv
hsd_lookahead.sv
hsd_rstore.sv
hsd_dispatch.sv
hsd_engine_pkg.sv
hsd_engine_min.sv
hsd_engine_dim.sv
hsd_engine_square.sv
hsd_engine_level.sv
hsd_engine_bound.sv
hsd_engine_enum.sv
hsd_engine_turn.sv
hsd_engine_operand.sv
hsd_engine_topup.sv
hsd_engine_done.sv
hsd_engine_cost.sv
hsd_leaf.sv
hsd_engine.sv
hsd_llr_arb.sv
hsd_llr.sv
hsd_rob.sv
hsd_rob_apr.sv
hsd_egress.sv
hsd_top.sv
