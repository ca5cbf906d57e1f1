# Worst setup and hold slack of each scene, in the line that syn/check_flow.py reads
proc report_corner_slacks {scenes} {
  foreach scene $scenes {
    set setup [expr {[sta::worst_slack_scene $scene max] * 1e12}]
    set hold [expr {[sta::worst_slack_scene $scene min] * 1e12}]
    puts [format "corner %s setup %.1f ps hold %.1f ps" $scene $setup $hold]
  }
}
