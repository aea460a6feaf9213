# Children that are laid out on their own (TF_CUT) are cut at their ports.
# Each connection to such a child becomes a port of this unit, so the budgets
# of syn/constraint.sdc apply at the cut as they do at the ports of a whole
# unit. slang gives every instance a module of its own, named after its
# module and instance path, so each keeps its own port widths.
if { [env_var_exists_and_non_empty TF_CUT] } {
  set top $::env(DESIGN_NAME)
  set modules [tee -q -s result.string select -list-mod "*"]
  set children {}
  foreach module $::env(TF_CUT) {
    lappend children {*}[lsearch -all -inline -glob $modules "$module\$*"]
  }
  if { [llength $children] > 0 } {
    blackbox {*}$children
    flatten
    foreach child $children {
      expose -evert "$top/t:$child"
    }
    opt_clean
    splitnets -ports "$top/w:*"
    opt_clean

    # A port bit that only passes a net through this unit, from one cut or
    # port to another, is a wire of the level above and holds no logic of
    # the unit, so it gets no pin here. This also drops the clock feeds of
    # the children, which have their own clock.
    select -set through "$top/i:*" %co1 "$top/o:*" %i
    delete -port @through
    opt_clean
    select -set loaded "$top/c:*" %ci1 "$top/o:*" %ci1 %u "$top/i:*" %i
    select -set unloaded "$top/i:*" @loaded %d "$top/w:clk" %d
    delete -port @unloaded
    opt_clean
    select -clear
    tee -o $::env(REPORTS_DIR)/cut_ports.txt select -count "$top/i:*" "$top/o:*"
  }
}
