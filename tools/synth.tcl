# Synthesis of the decoder

if {[llength $argv] != 4} {
  puts "usage: synth.tcl TOP FILE_LIST SDC OUTPUT_FOLDER"
  exit 2
}
lassign $argv top file_list sdc_file out_dir
file mkdir $out_dir

# Read a file list as -F does
proc read_file_list {path} {
  set base [file dirname [file normalize $path]]
  set handle [open $path r]
  set text [read $handle]
  close $handle
  set files {}
  set defines {}
  set includes {}
  foreach line [split $text "\n"] {
    regsub {(//|#).*$} $line {} line
    set words [regexp -all -inline {\S+} $line]
    for {set i 0} {$i < [llength $words]} {incr i} {
      set word [lindex $words $i]
      if {$word eq "-F" || $word eq "-f"} {
        incr i
        set nested [lindex $words $i]
        if {$word eq "-F" && [file pathtype $nested] eq "relative"} {
          set nested [file join $base $nested]
        }
        lassign [read_file_list $nested] more_files more_defines more_includes
        lappend files {*}$more_files
        lappend defines {*}$more_defines
        lappend includes {*}$more_includes
      } elseif {[string match +define+* $word]} {
        lappend defines {*}[lrange [split $word +] 2 end]
      } elseif {[string match +incdir+* $word]} {
        foreach dir [lrange [split $word +] 2 end] {
          if {$dir ne ""} { lappend includes [file join $base $dir] }
        }
      } elseif {[string match -* $word] || [string match +* $word]} {
        puts "ERROR: unsupported word '$word' in $path"
        exit 1
      } else {
        lappend files [file join $base $word]
      }
    }
  }
  return [list $files $defines $includes]
}

# Check that a report holds a line
proc require_line {path pattern what} {
  if {![file exists $path]} {
    puts "ERROR: report $path is missing ($what)"
    exit 1
  }
  set handle [open $path r]
  set text [read $handle]
  close $handle
  if {![regexp -line -- $pattern $text]} {
    puts "ERROR: report $path lacks $what"
    exit 1
  }
}

# Name a cell with dots alone, also across the borders of kept units
proc flat_name {cell} {
  return [string map {/ .} [get_full_name $cell]]
}

# Libraries, standard cells first because the first library read sets the time unit
set libs [concat $::env(SYNTH_LIBS) [expr {[info exists ::env(SYNTH_MACRO_LIBS)] ? $::env(SYNTH_MACRO_LIBS) : ""}]]
if {[llength $libs] == 0} {
  puts "ERROR: SYNTH_LIBS is empty"
  exit 1
}
foreach lib $libs {
  read_liberty $lib
}
if {[info exists ::env(SYNTH_DONT_USE)] && $::env(SYNTH_DONT_USE) ne ""} {
  set_dont_use $::env(SYNTH_DONT_USE)
}
if {[info exists ::env(SYNTH_THREADS)]} {
  set_thread_count $::env(SYNTH_THREADS)
}

# Keep the named units with the ports of their text, each built in place, so that the
# equivalence checker can take the design unit by unit
if {[info exists ::env(SYNTH_KEEP_MODULES)] && $::env(SYNTH_KEEP_MODULES) ne ""} {
  set_keep_hierarchy -in_place {*}$::env(SYNTH_KEEP_MODULES)
}

# Sources
lassign [read_file_list $file_list] files defines includes
set options [list -top $top -ignore_assertions]
foreach define $defines { lappend options -define $define }
foreach dir $includes { lappend options -include $dir }
read_rtl {*}$options {*}$files

# Settings and constraints
set_reset_inputs rst_n
set_design_rules -same_polarity
read_sdc $sdc_file

# Keep the inner stages for the equivalence check when the layout asks for them
if {[info exists ::env(SYNTH_STAGES)] && $::env(SYNTH_STAGES)} {
  synthesize -stages $out_dir/stages
} else {
  synthesize
}

# Netlist and reports
write_netlist $out_dir/$top.v
report_results > $out_dir/results.rpt
report_design_area > $out_dir/area.rpt
report_cell_usage > $out_dir/cells.rpt
report_memories > $out_dir/memories.rpt
report_checks -path_count 10 > $out_dir/timing.rpt
report_estimate > $out_dir/estimate.rpt

require_line $out_dir/results.rpt {^area\s+[0-9.]+} "the cell area"
require_line $out_dir/results.rpt {^worst slack\s+\S+} "the worst slack"
require_line $out_dir/area.rpt {^area\s+[0-9.]+} "the design area"
require_line $out_dir/memories.rpt {^# generated-by} "its head line"

# Add up macro area
set cell_area 0.0
set macro_area 0.0
set macros {}
foreach cell [get_cells *] {
  set area [get_property $cell area]
  if {$area eq ""} { set area 0.0 }
  if {[get_property $cell is_macro]} {
    set macro_area [expr {$macro_area + $area}]
    lappend macros [list [flat_name $cell] [get_property $cell ref_name] $area]
  } else {
    set cell_area [expr {$cell_area + $area}]
  }
}

# Classify storage by instance name
proc storage_kind {name} {
  if {[regexp -nocase {post} $name]} { return posterior }
  if {[regexp -nocase {prior|chan} $name]} { return prior }
  if {[regexp -nocase {cmsg|msg|message|v2c} $name]} { return message }
  return other
}

# Bins are input data: a name with the word bin or bins, split at dots and underscores
proc is_bin_storage {name} {
  return [regexp -nocase {(^|[._])bins?(_|\.|\[|$)} $name]
}

# Name the part of the bin path that holds a register or an array
proc bin_part {name is_register} {
  if {!$is_register} { return "bin queue" }
  if {[regexp {^u_ingest\.} $name]} { return "assembly register" }
  if {[regexp -nocase {buf} $name]} { return "bin buffer" }
  return "other bins"
}

# Count the flops of every RAM wrapper, whose array is named mem_q
set wrapper_bits [dict create]
foreach cell [get_cells *.mem_q*] {
  if {[regexp {^(.*)\.mem_q} [flat_name $cell] -> instance]} {
    dict incr wrapper_bits $instance
  }
}

# Count the other registers that hold bins or soft prior tables, by register name
set table_bits [dict create]
set bin_register_bits [dict create]
foreach cell [all_registers -cells] {
  set name [flat_name $cell]
  if {[get_property $cell is_macro] || [regexp {\.mem_q} $name]} { continue }
  regsub {\$.*$} $name {} register
  regsub {(\[[0-9]+\])+$} $register {} register
  if {$register eq ""} { continue }
  set leaf [lindex [split $register .] end]
  if {[regexp {^u_cfg_tables\.[a-z_]*soft_prior[a-z_]*_q$} $register]} {
    dict incr table_bits $register
  } elseif {[is_bin_storage $leaf]} {
    dict incr bin_register_bits $register
  }
}

set storage {}
set bins {}
array set kind_bits {message 0 posterior 0 prior 0 other 0}
array set part_bits {{assembly register} 0 {bin queue} 0 {bin buffer} 0 {other bins} 0}
dict for {instance bits} $wrapper_bits {
  if {[is_bin_storage $instance]} {
    set part [bin_part $instance 0]
    lappend bins [list $instance $part flops $bits]
    incr part_bits($part) $bits
    continue
  }
  set kind [storage_kind $instance]
  lappend storage [list $instance $kind flops $bits]
  incr kind_bits($kind) $bits
}
dict for {register bits} $table_bits {
  lappend storage [list $register prior flops $bits]
  incr kind_bits(prior) $bits
}
dict for {register bits} $bin_register_bits {
  set part [bin_part $register 1]
  lappend bins [list $register $part flops $bits]
  incr part_bits($part) $bits
}

# A macro counts its whole capacity, depth times width from its name
foreach macro $macros {
  lassign $macro name ref area
  if {[regexp {(\d+)x(\d+)$} $ref -> depth width]} {
    set bits [expr {$depth * $width}]
    if {[is_bin_storage $name]} {
      set part [bin_part $name 0]
      lappend bins [list $name $part $ref $bits]
      incr part_bits($part) $bits
      continue
    }
    set kind [storage_kind $name]
    lappend storage [list $name $kind $ref $bits]
    incr kind_bits($kind) $bits
  }
}

if {[llength $storage] == 0} {
  puts "ERROR: no RAM wrapper storage was found in the netlist"
  exit 1
}
# Only the whole block holds the configuration tables, so a unit alone has no soft prior table
if {$top eq "cq_top" && [dict size $table_bits] == 0} {
  puts "ERROR: no soft prior table was found in the netlist"
  exit 1
}

# Write the summary
set handle [open $out_dir/summary.rpt w]
puts $handle "Synthesis summary for $top"
puts $handle ""
puts $handle [format "%-28s %12.3f um2" "Cell area" $cell_area]
puts $handle [format "%-28s %12.3f um2" "Macro area" $macro_area]
puts $handle [format "%-28s %12s ps" "Setup slack, ideal clock" [format %.1f [sta::worst_slack -max]]]
puts $handle [format "%-28s %12d" "Macros" [llength $macros]]
puts $handle ""
puts $handle "Storage"
puts $handle [format "%-60s %-10s %-18s %9s" Instance Kind Form Bits]
foreach row [lsort -dictionary -index 0 $storage] {
  lassign $row name kind form bits
  puts $handle [format "%-60s %-10s %-18s %9d" $name $kind $form $bits]
}
puts $handle ""
set store_bits [expr {$kind_bits(message) + $kind_bits(posterior) + $kind_bits(prior)}]
foreach kind {message posterior prior other} {
  puts $handle [format "%-28s %12d bits" "Total $kind" $kind_bits($kind)]
}
puts $handle [format "%-28s %12d bits" "Message, posterior, prior" $store_bits]
puts $handle ""
puts $handle "Bins, input data not counted above"
puts $handle [format "%-60s %-18s %-18s %9s" Instance Part Form Bits]
foreach row [lsort -dictionary -index 0 $bins] {
  lassign $row name part form bits
  puts $handle [format "%-60s %-18s %-18s %9d" $name $part $form $bits]
}
puts $handle ""
set bin_bits 0
foreach part {{assembly register} {bin queue} {bin buffer} {other bins}} {
  if {$part eq "other bins" && $part_bits($part) == 0} { continue }
  set figure [expr {$part_bits($part) > 0 ? "$part_bits($part) bits" : "none found"}]
  puts $handle [format "%-28s %17s" "Total $part" $figure]
  incr bin_bits $part_bits($part)
}
puts $handle [format "%-28s %12d bits" "Bins" $bin_bits]
close $handle

require_line $out_dir/summary.rpt {^Cell area\s+[0-9.]+} "the cell area"
require_line $out_dir/summary.rpt {^Macro area\s+[0-9.]+} "the macro area"
require_line $out_dir/summary.rpt {^Message, posterior, prior\s+[0-9]+} "the storage total"
require_line $out_dir/summary.rpt {^Bins\s+[0-9]+} "the bin total"
puts "Summary written to $out_dir/summary.rpt"
