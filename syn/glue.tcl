# Glue of wv_top for a layout run of its own (make pnr PNR_TOP=wv_top_glue).
# The flow sources this after it reads the design, with Yosys commands
# imported. Every unit that has its own layout run leaves, and each of its
# ports that the remaining logic reads or drives becomes a port of wv_top
# named unit__port, which the SDC times against that unit's budget. The
# register windows, which have no run of their own, stay in and are
# flattened.
set kept_units {wv_regs_cal wv_regs_nlt wv_regs_phase}

proc names {args} {
  split [string trim [tee -q -s result.string select -list {*}$args]] "\n"
}

# UNITS OUT
set everted {}
foreach cell [names wv_top/t:wv_*] {
  set instance [lindex [split $cell /] end]
  set module [lsearch -inline -not [names $cell %M] */*]
  set unit [regsub {\$.*$} $module {}]
  if {$unit ni $kept_units} {
    setattr -mod -set keep_hierarchy 1 $module
    dict set everted $instance $unit
  }
}
flatten wv_top
expose -evert wv_top/t:wv_*
opt_clean wv_top

# PORT NAMES
yosys cd wv_top
foreach port [names x:*] {
  if {[regexp {^wv_top/([^.]+)\.(.+)$} $port -> instance name]} {
    if {![dict exists $everted $instance]} {
      error "glue port $port belongs to no unit"
    }
    yosys rename "$instance.$name" "[dict get $everted $instance]__$name"
  }
}
yosys cd ..

# A port that reaches no gate or flop of the glue, and drives no port that
# does, is a wire between units or between a unit and a pin. It belongs to
# the routing of the chip and leaves this run.
insbuf wv_top
set needed [names wv_top/c:* wv_top/t:\$_BUF_ %d %x wv_top/x:* %i \
              %ci*:+\$_BUF_\[A,Y\] wv_top/x:* %i]
foreach port [names wv_top/x:*] {
  if {$port ni $needed} {
    delete -port $port
  }
}
opt_clean -purge wv_top
hierarchy -top wv_top
check -assert
