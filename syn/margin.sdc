# Synthesis margin for the wires of the layout

# Synthesis builds for 90 % of the core period, because the synthesis tool
# otherwise spends any slack on area and the layout then has none left for
# wire delay. Only synthesis reads this file, and its reports time against
# the full period again.
set_clock_uncertainty -setup 260 [get_clocks core_clk]
