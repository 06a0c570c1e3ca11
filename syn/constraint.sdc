# Maunder-CCB timing constraints

# Clock (ps)
set clk_period 2500
create_clock -name clk -period $clk_period [get_ports clk]

# Port delays
# The PHY and APB launch and capture on clk outside the block. The maximum of
# 500 ps leaves the neighbour a fifth of the cycle for its flop and wiring. An
# input's minimum of 50 ps stands for the neighbour's shortest clock-to-output.
# An output's minimum of 0 takes the capturing flop's hold time as 0. Once the
# neighbour is known, set it to minus that hold time.
set io_delay_max 500
set input_delay_min 50
set output_delay_min 0
set data_inputs [all_inputs -no_clocks]

set_input_delay -max $io_delay_max -clock clk $data_inputs
set_input_delay -min $input_delay_min -clock clk $data_inputs
set_output_delay -max $io_delay_max -clock clk [all_outputs]
set_output_delay -min $output_delay_min -clock clk [all_outputs]

# Port loads
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 1.0 [all_outputs]

# Asynchronous reset
# In a top, rst_n reaches only the clear pins of mcb_reset_sync and is not
# timed. The synchronizer's output is timed by recovery and removal. In a unit,
# rst_n stands for that output and keeps the input delays above.
if {[llength [get_cells -hierarchical -quiet *u_reset_sync*]]} {
  set_false_path -from [get_ports rst_n]
}
