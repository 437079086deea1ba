+incdir+rtl
+define+MVU_RAM_MACRO
syn/models/fakeregfile_128x64.sv
rtl/mvu_ram_1r1w.sv
dv/tb_coverage_reset.sv
dv/unit/vrf/ram/tb_ram.sv
dv/unit/vrf/ram_macro/tb_ram_macro.sv
