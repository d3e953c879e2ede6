# ============================================================================
# constraint.sdc : clock and port timing for unit synthesis
# ============================================================================

# ----------------------------------------------------------------------------
# Clock
# ----------------------------------------------------------------------------

# ASAP7 libraries use picoseconds and femtofarads
set clock_period     1876
set clock_port_name  i_clk

create_clock -name core_clock -period $clock_period [get_ports $clock_port_name]

# ----------------------------------------------------------------------------
# Port budgets
# ----------------------------------------------------------------------------

# Unit ports face other units' flops, so each side gets a fifth of the cycle
set input_delay_max  [expr {0.20 * $clock_period}]
set input_delay_min  [expr {0.02 * $clock_period}]
set output_delay_max [expr {0.20 * $clock_period}]
set output_delay_min [expr {0.02 * $clock_period}]

set data_inputs [all_inputs -no_clocks]

# Neighbouring units hang on the same clock tree, so port delays are measured
# from the clock pin of one of this unit's own flops. That pin has no latency
# before clock tree synthesis and the tree's insertion delay at each corner
# after it. Without this, every input misses hold by the insertion delay.
set reference_pin [lindex [get_pins -hierarchical */CLK] 0]

set_input_delay  -max $input_delay_max  -clock core_clock \
  -reference_pin $reference_pin $data_inputs
set_input_delay  -min $input_delay_min  -clock core_clock \
  -reference_pin $reference_pin $data_inputs
set_output_delay -max $output_delay_max -clock core_clock \
  -reference_pin $reference_pin [all_outputs]
set_output_delay -min $output_delay_min -clock core_clock \
  -reference_pin $reference_pin [all_outputs]

# ----------------------------------------------------------------------------
# Port electrical environment
# ----------------------------------------------------------------------------

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 3.9 [all_outputs]
