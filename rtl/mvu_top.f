+incdir+rtl
rtl/mvu_pkg.sv
rtl/mvu_issue_pkg.sv
rtl/mvu_fma_pkg.sv
rtl/mvu_fdiv_pkg.sv
rtl/mvu_perm_pkg.sv
rtl/mvu_perm_move_pkg.sv
rtl/mvu_fifo.sv
rtl/mvu_ram_1r1w.sv
rtl/mvu_lzc.sv
rtl/mvu_issue_optable.sv
rtl/mvu_issue_decode.sv
rtl/mvu_issue_resolve.sv
rtl/mvu_issue_retire.sv
rtl/mvu_issue.sv
rtl/mvu_seq_sb.sv
rtl/mvu_seq.sv
rtl/mvu_vrf_age_arb.sv
rtl/mvu_vrf_read_arb.sv
rtl/mvu_vrf_collect.sv
rtl/mvu_vrf_spread.sv
rtl/mvu_vrf_opq.sv
rtl/mvu_vrf_write_arb.sv
rtl/mvu_vrf_lane.sv
rtl/mvu_vrf.sv
rtl/mvu_ialu_lane.sv
rtl/mvu_ialu.sv
rtl/mvu_imul_tree.sv
rtl/mvu_imul_lane.sv
rtl/mvu_imul_div.sv
rtl/mvu_imul.sv
rtl/mvu_fma_csa.sv
rtl/mvu_fma_front.sv
rtl/mvu_fma_core.sv
rtl/mvu_fma_lane.sv
rtl/mvu_fma_wb.sv
rtl/mvu_fma.sv
rtl/mvu_fdiv_est_table.sv
rtl/mvu_fdiv_elem.sv
rtl/mvu_fdiv_iter.sv
rtl/mvu_fdiv_lane.sv
rtl/mvu_fdiv.sv
rtl/mvu_perm_fadd.sv
rtl/mvu_perm_fwiden.sv
rtl/mvu_perm_red_elem.sv
rtl/mvu_perm_red_acc.sv
rtl/mvu_perm_red_alu.sv
rtl/mvu_perm_red_beat.sv
rtl/mvu_perm_red_step.sv
rtl/mvu_perm_red.sv
rtl/mvu_perm_move_step.sv
rtl/mvu_perm_move_pack.sv
rtl/mvu_perm_move_funnel.sv
rtl/mvu_perm_move_gather.sv
rtl/mvu_perm_move.sv
rtl/mvu_perm_mask_step.sv
rtl/mvu_perm_mask.sv
rtl/mvu_perm.sv
rtl/mvu_lsu_addr_elem.sv
rtl/mvu_lsu_addr_walk.sv
rtl/mvu_lsu_addr_send.sv
rtl/mvu_lsu_addr.sv
rtl/mvu_lsu_load_read.sv
rtl/mvu_lsu_load_merge.sv
rtl/mvu_lsu_load.sv
rtl/mvu_lsu_store_beat.sv
rtl/mvu_lsu_store.sv
rtl/mvu_lsu_data_skid.sv
rtl/mvu_lsu_data.sv
rtl/mvu_top.sv
