# ==============================================================================
# signoff.tcl
# Corner slacks and routing state of a layout
# ==============================================================================

# Written beside the flow's reports as 6_signoff.rpt, after extraction. The
# flow sources its hooks inside a procedure, so the file handle is global.

set ::signoff_file [open $::env(REPORTS_DIR)/6_signoff.rpt w]

proc signoff_line {name value} {
  puts $::signoff_file [format "%-22s %s" $name $value]
}

# ------------------------------------------------------------------------------
# Slack per corner
# ------------------------------------------------------------------------------

foreach corner $::env(CORNERS) {
  signoff_line "setup worst $corner" [format %.2f [worst_slack -max -corner $corner]]
  signoff_line "setup total $corner" [format %.2f [total_negative_slack -max -corner $corner]]
  signoff_line "hold worst $corner" [format %.2f [worst_slack -min -corner $corner]]
  signoff_line "hold total $corner" [format %.2f [total_negative_slack -min -corner $corner]]
}

# ------------------------------------------------------------------------------
# Routing
# ------------------------------------------------------------------------------

# A signal net with two or more pins and no wire is unrouted
set signal_nets 0
set unrouted_nets 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted_nets
  }
}
signoff_line "signal nets" $signal_nets
signoff_line "unrouted nets" $unrouted_nets

close $::signoff_file
