# OpenSTA script for through_paths.py: input-to-output paths of each unit under its budgets
# Environment: WC_LIB_FILES, THROUGH_NETLIST, THROUGH_JOBS (lines of "module delays_file"),
# THROUGH_MARGIN (ps)
foreach lib $::env(WC_LIB_FILES) {
  read_liberty $lib
}

set handle [open $::env(THROUGH_JOBS)]
set jobs [split [string trim [read $handle]] "\n"]
close $handle

proc print_paths {kind module paths} {
  foreach path $paths {
    set points [get_property $path points]
    set start [get_property [lindex $points 0] arrival]
    set end [get_property [lindex $points end] arrival]
    puts "$kind $module [get_full_name [get_property $path startpoint]]\
          [get_full_name [get_property $path endpoint]] $start $end [get_property $path slack]"
  }
}

# The netlist is read again for each unit, because linking one module drops the rest
foreach job $jobs {
  lassign $job module delays
  read_verilog $::env(THROUGH_NETLIST)
  link_design $module
  source $delays
  if {[llength $timed_inputs] == 0} {
    puts "done $module 0"
    continue
  }
  set inputs [get_ports $timed_inputs]

  # Worst input path into every output bit
  print_paths worst $module [find_timing_paths -from $inputs -to [all_outputs] \
                               -group_path_count 10000000 -endpoint_path_count 1]

  # Every path with less margin than asked, by its pins
  set low [find_timing_paths -from $inputs -to [all_outputs] -group_path_count 200000 \
             -endpoint_path_count 200000 -unique_paths_to_endpoint \
             -slack_max $::env(THROUGH_MARGIN)]
  print_paths low $module $low
  puts "done $module [llength $low]"
}
