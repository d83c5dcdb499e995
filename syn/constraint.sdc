# times in ps, capacitances in fF, as in the asap7 standard cell libraries

# 533 MHz
set clk_period 1875
create_clock -name clk_i -period $clk_period [get_ports clk_i]

set inputs [all_inputs -no_clocks]
set outputs [all_outputs]

# every port is assumed to face a flop of the same clock in the surrounding chip, with 40 %
# of the cycle spent outside the block (clock to output, wiring and setup at the far end)
set_input_delay -max [expr {0.4 * $clk_period}] -clock clk_i $inputs
set_output_delay -max [expr {0.4 * $clk_period}] -clock clk_i $outputs

# for hold, the far flop can sit right at the boundary, so only its own clock to output
# delay is credited on inputs and only its hold time is charged on outputs
set_input_delay -min 40 -clock clk_i $inputs
set_output_delay -min -20 -clock clk_i $outputs

# boundary drive and load as the flow assumes in synthesis (BUFx2 driver, four BUFx2 inputs)
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
set_load 3.9 $outputs
