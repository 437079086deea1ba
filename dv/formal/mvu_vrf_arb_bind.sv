// Bank rules bound into both arbiters of mvu_vrf
bind mvu_vrf_read_arb mvu_vrf_read_arb_check u_read_arb_check (.*);
bind mvu_vrf_write_arb mvu_vrf_write_arb_check u_write_arb_check (.*);
