yosys -import

set limit 0.90
set failures {}
source syn/unit_budget.tcl

proc names {args} {
  split [string trim [tee -q -s result.string select -list {*}$args]] "\n"
}

# Port and bit index of a split net (prdata#3), without its module
proc bit_of {name} {
  set name [lindex [split $name /] end]
  if {[regexp {^(.*)#([0-9]+)$} $name -> port index]} {
    return [list $port $index]
  }
  return [list $name 0]
}

# DESIGN
# Every unit keeps its own hierarchy and is flattened below it, as it is laid
# out alone. Bitwise cells are split into single-bit gates and every net into
# its bits, because select works on whole wires and cells. Arithmetic cells
# stay whole, so each of their output bits is taken to depend on every input.
read_slang -f rtl/wv_top.f --top wv_top --keep-hierarchy
hierarchy -check -top wv_top
yosys proc
setattr -mod -set keep_hierarchy 1 wv_top/t:wv_* %M
flatten -noscopeinfo
opt
delete wv_top
select -assert-none {t:$mem*} {t:$*latch*} {t:$sr}
pmuxtree
bmuxmap
demuxmap
simplemap
splitnets -ports -format #
insbuf

set units {}
set widths {}
foreach name [names A:keep_hierarchy] {
  if {![string match */* $name]} {
    set unit [regsub {\$.*$} $name {}]
    dict set units $unit $name
    foreach port [names $name/x:*] {
      dict incr widths "$unit [lindex [bit_of $port] 0]"
    }
  }
}
if {[dict size $units] == 0} {
  error "no units below wv_top"
}

# BUDGET OF EVERY BIT
# Ports that the budget leaves out keep 0.30, as in the SDC.
set delays {}
dict for {unit module} $units {
  if {![dict exists $unit_budget $unit]} {
    lappend failures "$unit has no entry in the budget"
  }
}
dict for {unit ports} $unit_budget {
  if {![dict exists $units $unit]} {
    lappend failures "$unit is in the budget but not in wv_top"
    continue
  }
  dict for {port shares} $ports {
    if {![dict exists $widths "$unit $port"]} {
      lappend failures "$unit has no port $port of the budget"
      continue
    }
    set width [dict get $widths "$unit $port"]
    if {[llength $shares] == 1} {
      set shares [list 0 [expr {$width - 1}] $shares]
    }
    set next 0
    foreach {first last share} $shares {
      if {![string is integer -strict $first] || ![string is integer -strict $last]
          || ![string is double -strict $share] || $first != $next || $last < $first
          || $share <= 0 || $share >= 1} {
        lappend failures "$unit $port: bad budget range $first $last $share"
        break
      }
      for {set bit $first} {$bit <= $last} {incr bit} {
        dict set delays "$unit $port $bit" $share
      }
      set next [expr {$last + 1}]
    }
    if {$next != $width} {
      lappend failures "$unit $port: budget covers bits 0 to [expr {$next - 1}] of $width"
    }
  }
}
if {[llength $failures] > 0} {
  puts "unit_ports: [join $failures "\nunit_ports: "]"
  exit 1
}

proc delay {unit bit} {
  set key [concat $unit $bit]
  expr {[dict exists $::delays $key] ? [dict get $::delays $key] : 0.30}
}

# FEEDTHROUGHS
# Only the cells on some path from an input to an output of the unit are
# kept, so the cone of each output bit is walked over a small netlist.
set pairs {}
set over {}
set count 0
dict for {unit module} $units {
  select -set through $module/i:* %coe* $module/o:* %cie* %i
  delete $module/* @through %d
  foreach output [names $module/o:*] {
    set output_delay [delay $unit [bit_of $output]]
    foreach input [names $output %cie* $module/i:* %i] {
      set sum [expr {[delay $unit [bit_of $input]] + $output_delay}]
      set key [list $unit [lindex [bit_of $input] 0] [lindex [bit_of $output] 0]]
      if {![dict exists $pairs $key] || $sum > [dict get $pairs $key]} {
        dict set pairs $key $sum
      }
      if {$sum > $limit + 1e-9} {
        dict incr over $key
      }
      incr count
    }
  }
}

# REPORT
foreach key [lsort [dict keys $pairs]] {
  puts [format "%-14s %-24s %-24s %.2f" {*}$key [dict get $pairs $key]]
}
dict for {key bits} $over {
  puts "unit_ports: [join $key { }] sums to [format %.2f [dict get $pairs $key]]\
    on $bits bit pairs, over $limit of the period"
}
puts "unit_ports: [dict size $units] units, $count feedthrough bit pairs in\
  [dict size $pairs] port pairs, [dict size $over] port pairs over $limit"
if {[dict size $over] > 0} {
  exit 2
}
