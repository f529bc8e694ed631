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

# The port delays count from the clock at one register of the block, because the neighbours
# of a placed block launch and capture on the same balanced tree, not at the clock pin. The
# first register of the reset synchronizer is taken, or the first register of a design
# without one (a processor alone).
set reference {}
foreach pin [all_registers -clock_pins] {
  if {[string match {u_reset_sync.sync_q?0?*} [get_full_name $pin]]} {
    set reference $pin
    break
  }
}
if {[llength $reference] == 0} {
  set reference [lindex [all_registers -clock_pins] 0]
}

# Synthesis times an ideal clock, where the reference changes nothing, and it cannot apply
# -reference_pin, so it gets the delays on the clock pin.
set reference_option [list -reference_pin $reference]
if {[info exists ::env(CQ_PRE_PLACEMENT)] && $::env(CQ_PRE_PLACEMENT)} {
  set reference_option {}
}

# Input and output delays
set_input_delay -max $input_delay_max -clock core_clk {*}$reference_option $data_inputs
set_input_delay -min $input_delay_min -clock core_clk {*}$reference_option $data_inputs
set_output_delay -max $output_delay_max -clock core_clk {*}$reference_option [all_outputs]
set_output_delay -min $output_delay_min -clock core_clk {*}$reference_option [all_outputs]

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
