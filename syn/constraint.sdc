# Core clock and port timing for mvu_top and its units (ASAP7, picoseconds)

set clk_period 2500
set input_max  500
set input_min  50
set output_max 500
set output_min 0

create_clock -name core_clock -period $clk_period [get_ports clk_i]

set data_inputs [all_inputs -no_clocks]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs

# Port delays count from the clock at one of the unit's own registers, not
# from clk_i, because the registers across every port hang on the same clock
# tree. Counted from the bare port, an input that goes straight into a
# register would need hold buffers for the whole insertion delay. With ideal
# clocks, before the tree is built, both references are the same.
set reference [lindex [all_registers -edge_triggered -clock_pins] 0]

set_input_delay -max $input_max -clock core_clock -reference_pin $reference $data_inputs
set_input_delay -min $input_min -clock core_clock -reference_pin $reference $data_inputs
set_output_delay -max $output_max -clock core_clock -reference_pin $reference [all_outputs]
set_output_delay -min $output_min -clock core_clock -reference_pin $reference [all_outputs]

# rst_ni is timed like any other input, because the core deasserts it from a
# reset synchronizer on core_clock. Its net stays unbuffered until placement,
# so the synthesis report leaves paths from it out.
