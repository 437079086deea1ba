+incdir+rtl
+incdir+dv/ref
rtl/mvu_pkg.sv
rtl/mvu_perm_pkg.sv
rtl/mvu_perm_move_pkg.sv
rtl/mvu_fifo.sv
rtl/mvu_ram_1r1w.sv
rtl/mvu_lzc.sv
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
dv/ref/mvu_ref_fp_pkg.sv
dv/ref/mvu_ref_pkg.sv
dv/tb_coverage_reset.sv
dv/unit/perm/tb_perm.sv
