+incdir+rtl
rtl/mvu_ram_1r1w.sv
dv/tb_coverage_reset.sv
dv/unit/vrf/ram/tb_ram.sv
