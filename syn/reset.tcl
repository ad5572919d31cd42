# Paths from the reset port FROM, per check: the number of endpoints, the worst slack and its path.
proc reset_figures { corner from } {
  if { ![llength $from] } {
    error "no reset port"
  }
  puts "corner $corner"
  foreach {check delay} {setup max hold min} {
    set worst ""
    set count 0
    foreach path_end [find_timing_paths -path_delay $delay -from $from -scenes $corner \
                        -group_path_count 1000000 -endpoint_path_count 1] {
      incr count
      set slack [get_property $path_end slack]
      if { $worst == "" || $slack < $worst } {
        set worst $slack
        set start [get_full_name [get_property $path_end startpoint]]
        set end [get_full_name [get_property $path_end endpoint]]
      }
    }
    puts "reset_${check}_endpoints $count"
    if { $count > 0 } {
      puts [format "reset_%s_wns %.1f" $check $worst]
      puts "reset_${check}_worst $start $end"
    }
  }
}
