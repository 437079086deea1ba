+incdir+dv/ref
+incdir+rtl
rtl/mvu_pkg.sv
dv/ref/mvu_ref_fp_pkg.sv
dv/ref/mvu_ref_pkg.sv
dv/unit/ref/ref_perm/tb_ref_perm.sv
