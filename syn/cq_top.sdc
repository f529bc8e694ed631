# Collioure-QLDPC decoder constraints

set clock_port clk
set reset_port rst_n
set clock_period 2083

# Clock at 480 MHz
create_clock -name core_clk -period $clock_period [get_ports $clock_port]
set_clock_uncertainty 50 [get_clocks core_clk]

# Port budgets in ps
set input_delay_max 625
set input_delay_min 50
set output_delay_max 625
set output_delay_min 50

set data_inputs [all_inputs -no_clocks]

# Input and output delays
set_input_delay -max $input_delay_max -clock core_clk $data_inputs
set_input_delay -min $input_delay_min -clock core_clk $data_inputs
set_output_delay -max $output_delay_max -clock core_clk [all_outputs]
set_output_delay -min $output_delay_min -clock core_clk [all_outputs]

# Time data pins only before placement, because the reset tree is not buffered
# until then. Synthesis sets CQ_PRE_PLACEMENT; the layout times reset recovery.
# A design without the reset synchronizer (a processor alone) has no rst_n_sync.
if {[info exists ::env(CQ_PRE_PLACEMENT)] && $::env(CQ_PRE_PLACEMENT)} {
  set_false_path -from [get_ports $reset_port]
  set synchronized_reset [get_nets -quiet rst_n_sync]
  if {[llength $synchronized_reset] > 0} {
    set_false_path -through $synchronized_reset
  }
}
