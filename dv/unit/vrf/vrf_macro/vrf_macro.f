+define+MVU_RAM_MACRO
syn/models/fakeregfile_128x64.sv
+incdir+rtl
rtl/mvu_pkg.sv
rtl/mvu_ram_1r1w.sv
rtl/mvu_vrf_spread.sv
rtl/mvu_vrf_age_arb.sv
rtl/mvu_vrf_lane.sv
rtl/mvu_vrf_opq.sv
rtl/mvu_vrf_collect.sv
rtl/mvu_vrf_read_arb.sv
rtl/mvu_vrf_write_arb.sv
rtl/mvu_vrf.sv
dv/tb_coverage_reset.sv
dv/unit/vrf/tb_vrf.sv
dv/unit/vrf/vrf_macro/tb_vrf_macro.sv
