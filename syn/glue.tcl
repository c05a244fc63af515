# The flow sources this for PNR_TOP=wv_top_glue after it reads the RTL, with
# the Yosys commands imported. The register windows have no run of their
# own, so they stay and are flattened.
set kept_units {wv_regs_cal wv_regs_nlt wv_regs_phase}

proc names {args} {
  split [string trim [tee -q -s result.string select -list {*}$args]] "\n"
}

# UNITS OUT
# Each port of a unit becomes a port of wv_top named unit__port, which the
# SDC times against that unit's budget.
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

# A bit of a kept port can still be a wire from one unit to another, which
# the two units' budgets time between them. Its buffer goes and the output
# bit is tied to 0, as the run has no gate on it to time.
delete wv_top/i:* %co1:+\$_BUF_\[A\] wv_top/o:* %ci1:+\$_BUF_\[Y\] %i wv_top/t:\$_BUF_ %i
setundef -undriven -zero wv_top
opt_clean -purge wv_top
hierarchy -top wv_top
check -assert
