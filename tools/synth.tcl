# make passes every setting in the environment
set out_dir $env(SYN_OUT)

# LIBRARIES
# The standard cells come first, since the first library sets the units.
read_liberty -dont_use $env(SYN_DONT_USE) {*}$env(SYN_CELL_LIBS)
read_liberty {*}$env(SYN_MACRO_LIBS)
read_lef {*}$env(SYN_LEFS)

# SOURCES
set params {}
foreach word $env(SYN_PARAMS) {
    lappend params -parameter [string range $word 2 end]
}
read_rtl -top pln_top {*}$params {*}$env(SYN_FILES)

# SETTINGS
set_thread_count $env(SYN_THREADS)
set_keep_hierarchy {*}$env(SYN_KEEP)
set_design_rules -same_polarity -rebuild $env(SYN_REBUILD)

# Nets that reach eight or more register and macro pins get their buffer trees
# here and keep them. Left to layout, they stay single cells in the netlist and
# the path reports show them nanoseconds late.
set_layout_estimate -figures {pin_trees 8 hand_over 0}

read_sdc $env(SYN_SDC)

synthesize -stages $out_dir/stages

# REPORTS
report_results > $out_dir/results.txt
report_cell_usage > $out_dir/cells.txt
report_estimate > $out_dir/estimate.txt
report_checks -path_count 10 > $out_dir/paths.txt
report_checks -path_count 10 -format end > $out_dir/ends.txt

write_netlist $out_dir/pln_top.v

# AREA BY UNIT
# Cells are named by the instance path of their unit; the protection engine is
# counted apart from the rest of pln_pi.
set cell_area [dict create]
set macro_area [dict create]
foreach cell [get_cells *] {
    set name [get_full_name $cell]
    if {[string match u_pi/u_engine/* $name]} {
        set unit u_pi/u_engine
    } elseif {![regexp {^(u_[a-z]+)/} $name -> unit]} {
        set unit top
    }
    set kind [expr {[get_property $cell is_macro] ? "macro_area" : "cell_area"}]
    set sum [expr {[dict exists [set $kind] $unit] ? [dict get [set $kind] $unit] : 0.0}]
    dict set $kind $unit [expr {$sum + [get_property $cell area]}]
}

set total_cells 0.0
set total_macros 0.0
dict for {unit area} $cell_area { set total_cells [expr {$total_cells + $area}] }
dict for {unit area} $macro_area { set total_macros [expr {$total_macros + $area}] }
set units [lsort [dict keys $cell_area]]

# WORST PATHS
# Depth counts the cells after the launching register.
proc path_rows {file} {
    set channel [open $file]
    set text [read $channel]
    close $channel
    set rows {}
    foreach block [lrange [split [string map {Endpoint \x01} $text] \x01] 1 end] {
        regexp {^ (\S+), slack (\S+)} $block -> end slack
        regexp {Startpoint (\S+),} $block -> start
        set depth [expr {[regexp -all -line { -> } $block] - 1}]
        lappend rows [list $slack $depth $start $end]
    }
    return $rows
}

proc estimate_slack {file} {
    set channel [open $file]
    set text [read $channel]
    close $channel
    set worst 1e30
    foreach {match slack} [regexp -all -inline -line {^Path from .* slack (\S+)$} $text] {
        set worst [expr {min($worst, $slack)}]
    }
    return $worst
}

set unit_ends [dict create]
foreach pin [all_registers -data_pins] {
    set name [get_full_name $pin]
    if {[string match u_pi/u_engine/* $name]} {
        dict lappend unit_ends u_pi/u_engine $pin
    } elseif {[regexp {^(u_[a-z]+)/} $name -> unit]} {
        dict lappend unit_ends $unit $pin
    }
}

set unit_rows {}
dict for {unit pins} $unit_ends {
    set file $out_dir/worst_[string map {/ _} $unit].txt
    report_checks -path_count 1 -to $pins > $file
    foreach row [path_rows $file] {
        lappend unit_rows [linsert $row 0 $unit]
    }
}

# SUMMARY
set channel [open $out_dir/summary.txt w]
puts $channel "build [file tail $out_dir]"
puts $channel [format "standard-cell area %.1f um2, macro area %.1f um2" $total_cells $total_macros]
puts $channel [format "worst setup slack %.1f ps by the layout estimate" [estimate_slack $out_dir/estimate.txt]]
puts $channel [format "worst setup slack %.1f ps with an ideal clock" [worst_slack]]

puts $channel ""
puts $channel [format "%-16s %10s %6s %10s" unit cells share macros]
foreach unit $units {
    set area [dict get $cell_area $unit]
    set macros [expr {[dict exists $macro_area $unit] ? [dict get $macro_area $unit] : 0.0}]
    puts $channel [format "%-16s %10.1f %5.1f%% %10.1f" $unit $area [expr {100.0 * $area / $total_cells}] $macros]
}

puts $channel ""
puts $channel "worst endpoints"
foreach row [path_rows $out_dir/paths.txt] {
    lassign $row slack depth start end
    puts $channel [format "%10.1f %5d  %s -> %s" $slack $depth $start $end]
}

puts $channel ""
puts $channel "worst path into each unit"
foreach row [lsort -real -index 1 $unit_rows] {
    lassign $row unit slack depth start end
    puts $channel [format "%-16s %10.1f %5d  %s -> %s" $unit $slack $depth $start $end]
}
close $channel
