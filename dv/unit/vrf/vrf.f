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
+incdir+dv/formal
dv/formal/mvu_vrf_arb_check.sv
dv/formal/mvu_vrf_arb_bind.sv
dv/tb_coverage_reset.sv
dv/unit/vrf/tb_vrf.sv
