# Elaborate the whole design and fail on latches, loops and bad drivers
yosys read_slang -D SYNTHESIS -f rtl/mvu_top.f --top mvu_top
yosys hierarchy -check -top mvu_top
yosys proc
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$sr t:\$dlatchsr
yosys flatten
yosys opt_clean
yosys check -assert
yosys stat
