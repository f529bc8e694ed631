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

# Drive and load of a neighbouring block (Interface document, Port timing), load in fF
set port_driving_cell BUFx2_ASAP7_75t_R
set port_driving_pin Y
set port_load 4.0

# The port delays count from the clock at one register of the block, because the neighbours
# of a placed block launch and capture on the same balanced tree, not at the clock pin. The
# first register of the reset synchronizer is taken. A design without one (a processor alone)
# takes the register whose name sorts first, so that the choice does not follow netlist order.
# Synthesis times an ideal clock, where the reference changes nothing, and it cannot apply
# -reference_pin, so it gets the delays on the clock pin.
set pre_placement [expr {[info exists ::env(CQ_PRE_PLACEMENT)] && $::env(CQ_PRE_PLACEMENT)}]
set reference_option {}
if {!$pre_placement} {
  set reference {}
  set first {}
  set first_name {}
  set synchronizer [expr {[llength [get_nets -quiet rst_n_sync]] > 0}]
  foreach pin [all_registers -clock_pins] {
    set name [get_full_name $pin]
    if {[string match {u_reset_sync.sync_q?0?*} $name]} {
      set reference $pin
      break
    }
    if {[string match {u_reset_sync.*} $name]} {
      set synchronizer 1
    }
    if {$first_name eq {} || [string compare $name $first_name] < 0} {
      set first $pin
      set first_name $name
    }
  }

  # Refuse a renamed synchronizer rather than fall back to another register
  if {[llength $reference] == 0} {
    if {$synchronizer} {
      error {the reset synchronizer has no register u_reset_sync.sync_q[0] to count port delays from}
    }
    set reference $first
  }
  puts "Port delays count from the clock at [get_full_name $reference]"
  set reference_option [list -reference_pin $reference]
}

# Input and output delays
set_input_delay -max $input_delay_max -clock core_clk {*}$reference_option $data_inputs
set_input_delay -min $input_delay_min -clock core_clk {*}$reference_option $data_inputs
set_output_delay -max $output_delay_max -clock core_clk {*}$reference_option [all_outputs]
set_output_delay -min $output_delay_min -clock core_clk {*}$reference_option [all_outputs]

# Port load and drive
set_driving_cell -lib_cell $port_driving_cell -pin $port_driving_pin $data_inputs
set_load $port_load [all_outputs]

# Leave only the asynchronous clears untimed before placement, because the reset tree is
# buffered in the layout, which times recovery and removal. A processor alone has no
# rst_n_sync.
if {$pre_placement} {
  set clears [all_registers -async_pins]
  set_false_path -from [get_ports $reset_port] -to $clears
  set synchronized_reset [get_nets -quiet rst_n_sync]
  if {[llength $synchronized_reset] > 0} {
    set_false_path -through $synchronized_reset -to $clears
  }
}
