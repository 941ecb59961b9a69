# Legalizer search for every placement step

# Steps other than detailed placement legalize with the default search of 500
# sites and 100 rows. A cell that lands in the strip under a row of
# register-file macros at the die edge needs some 130 rows to leave it, so
# every call without arguments searches up to 60 um instead.
if {[info commands plk_detailed_placement] == ""} {
  rename detailed_placement plk_detailed_placement
  proc detailed_placement {args} {
    if {[llength $args] == 0} {
      set args {-max_displacement 60}
    }
    plk_detailed_placement {*}$args
  }
}
