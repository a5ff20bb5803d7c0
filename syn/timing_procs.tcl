# Timing report helpers

# Return the worst slack of the paths found, or none
# The slack is read at once, because the next search frees the path objects.
proc worst_path_slack {args} {
  set worst "none"
  foreach path [find_timing_paths {*}$args] {
    set slack [get_property $path slack]
    if {$worst == "none" || $slack < $worst} {
      set worst $slack
    }
  }
  return $worst
}

proc format_slack {value} {
  if {$value == "none"} {
    return "none"
  }
  return [format "%.1f" $value]
}
