[tasks]
read read prove
write write prove
read_cover read cover
write_cover write cover

[options]
prove: mode prove
prove: depth 1
cover: mode cover
cover: depth 1

[engines]
smtbmc bitwuzla

[script]
read: read_slang --single-unit -D SYNTHESIS -D FORMAL -I . mvu_pkg.sv mvu_vrf_age_arb.sv mvu_vrf_read_arb.sv mvu_vrf_write_arb.sv mvu_vrf_arb_check.sv mvu_vrf_arb_bind.sv vrf_arb_top.sv --top vrf_read_arb_top
write: read_slang --single-unit -D SYNTHESIS -D FORMAL -I . mvu_pkg.sv mvu_vrf_age_arb.sv mvu_vrf_read_arb.sv mvu_vrf_write_arb.sv mvu_vrf_arb_check.sv mvu_vrf_arb_bind.sv vrf_arb_top.sv --top vrf_write_arb_top
read: prep -top vrf_read_arb_top
write: prep -top vrf_write_arb_top

[files]
../../rtl/mvu_assert.svh
../../rtl/mvu_pkg.sv
../../rtl/mvu_vrf_age_arb.sv
../../rtl/mvu_vrf_read_arb.sv
../../rtl/mvu_vrf_write_arb.sv
mvu_formal.svh
mvu_vrf_arb_check.sv
mvu_vrf_arb_bind.sv
vrf_arb_top.sv
