# ============================================================================
# crossings.tcl
# Netlist checks of the signals between blocks
# ============================================================================
yosys -import

# ============================================================================
# Cells
# ============================================================================
# Flip-flops of the ASAP7 sequential library. DFFASRHQNx1 alone has
# asynchronous set and reset pins (SETN, RESETN). Latches and clock gates are
# not storage here, so a cone runs through them, and the cell check fails on
# any of them. The macros read at the clock edge and end a cone as a
# flip-flop does.
set suffix      _ASAP7_75t_R
set plain_flops {DFFHQNx1 DFFHQNx2 DFFHQNx3 DFFHQx4 DFFLQNx1 DFFLQNx2 DFFLQNx3 DFFLQx4
                 SDFHx1 SDFHx2 SDFHx3 SDFHx4 SDFLx1 SDFLx2 SDFLx3 SDFLx4}
set async_flops {DFFASRHQNx1}
set macros      {fakeregfile_128x64 fakeregfile_64x64 fakeram7_256x256 fakeram7_64x256}
set outputs     {Q QN rdata_out rd_out}
set buffers     {BUF* INV* CKINVDC* HB*}
set sequential  {DFF* SDF* DHL* DLL* ICG*}

set plain_flops [lmap cell $plain_flops {string cat $cell $suffix}]
set async_flops [lmap cell $async_flops {string cat $cell $suffix}]
set storage     "[join [concat $plain_flops $async_flops $macros] ,]\[[join $outputs ,]\]"

# ============================================================================
# Netlist
# ============================================================================
proc types {names} {lmap name $names {string cat t: $name}}

# Libraries and netlist
proc load {netlist top libraries} {
  design -reset
  foreach library $libraries {read_liberty -lib $library}

  # Modules are read one at a time, so the parser holds the largest module
  # rather than the whole netlist. This saves a quarter of the memory.
  set module [file rootname $netlist].module.v
  set input  [open $netlist]
  set output [open $module w]
  set count  0
  while {[gets $input line] >= 0} {
    if {[string match "module *" $line] && [incr count] > 1} {
      close $output
      read_verilog $module
      set output [open $module w]
    }
    puts $output $line
  }
  close $input
  close $output
  read_verilog $module
  file delete $module
  hierarchy -top $top
  flatten
  yosys cd $top

  # Cones follow cells alone, so the connections left by flattening become
  # buffers, and every net is split into its bits.
  insbuf
  splitnets -ports -format _

  # Cell kinds
  select -set plain      {*}[types $::plain_flops]
  select -set async      {*}[types $::async_flops]
  select -set macro      {*}[types $::macros]
  select -set buffer     {*}[types $::buffers]
  select -set sequential {*}[types $::sequential]
  select -set logic      c:* @plain %d @async %d @macro %d @buffer %d t:\$_BUF_ %d t:\$scopeinfo %d
}

# ============================================================================
# Cones
# ============================================================================
proc count {args} {
  regexp {(\d+) objects} [tee -q -s result.string select -count {*}$args] -> number
  return $number
}

# Port bits in index order
proc bits {kind port} {
  set lines [split [tee -q -s result.string select -list $kind:${port}_*] "\n"]
  lsort -dictionary [lmap line [lsearch -all -inline -not $lines {}] {lindex [split $line /] end}]
}

# Combinational cone of port bits, with its storage cells
proc cone {direction names} {
  select -set start {*}[lmap name $names {string cat w: $name}]
  if {$direction eq "out"} {
    select -set cone @start %co*:-$::storage
  } else {
    select -set cone @start %ci*:-$::storage %ci1:+$::storage
  }
  foreach kind {plain async macro buffer logic} {
    dict set figures $kind [count @cone @$kind %i]
  }
  dict set figures inputs  [count @cone i:* %i @start %d]
  dict set figures outputs [count @cone o:* %i @start %d]
  dict set figures flops   [expr {[dict get $figures plain] + [dict get $figures async]}]
}

# One cone per bit, each figure as its range over the bits
proc cones {direction names} {
  set ranges {}
  foreach name $names {
    dict for {kind value} [cone $direction [list $name]] {dict lappend ranges $kind $value}
  }
  dict map {kind values} $ranges {
    set values [lsort -integer -unique $values]
    expr {[llength $values] > 1 ? "[lindex $values 0] to [lindex $values end]" : $values}
  }
}

# ============================================================================
# Checks
# ============================================================================
proc result {top signal ok text} {
  incr ::[expr {$ok ? "passed" : "failed"}]
  puts [format "%-4s %-12s %-12s %s" [expr {$ok ? "pass" : "FAIL"}] $top $signal $text]
}

# Storage cells all known
proc check_cells {top} {
  set flops [count @plain @async %u]
  set other [count @sequential @plain %d @async %d]
  result $top cells [expr {$flops > 0 && $other == 0}] \
    "flip-flops $flops, with set or reset [count @async], macros [count @macro], other sequential cells $other"
}

# Input bits each captured in one flip-flop
proc check_capture {top port} {
  set bits [bits i $port]
  set figures [cones out $bits]
  dict with figures {}
  result $top $port [expr {[llength $bits] && $flops eq "1" && $macro eq "0" && $outputs eq "0"}] \
    "[llength $bits] bits, per bit: flip-flops $flops, macros $macro, outputs $outputs"
}

# Output bits each from a flip-flop without set or reset
proc check_driver {top port} {
  set bits [bits o $port]
  set figures [cones in $bits]
  dict with figures {}
  set ok [expr {$plain eq "1" && $async eq "0" && $macro eq "0" && $logic eq "0" && $inputs eq "0"}]
  result $top $port [expr {[llength $bits] && $ok}] \
    "[llength $bits] bits, per bit: flip-flops without set or reset $plain, with $async,\
     buffers or inverters $buffer, other cells $logic, macros $macro, inputs $inputs"
}

# No output in the fan-out
proc check_isolated {top port} {
  set bits [bits i $port]
  set figures [cone out $bits]
  dict with figures {}
  result $top $port [expr {[llength $bits] && $flops && !$outputs}] \
    "[llength $bits] bits: flip-flops $flops, outputs $outputs"
}

# No set or reset in the fan-in
proc check_source {top port} {
  set bits [bits o $port]
  set figures [cone in $bits]
  dict with figures {}
  result $top $port [expr {[llength $bits] && $flops && !$async}] \
    "[llength $bits] bits: flip-flops $flops, with set or reset $async, inputs $inputs"
}

# ============================================================================
# Builds
# ============================================================================
# Arguments: the synthesis folder, then the name and libraries of each build
set checks {
  l2       {capture drain_req_i driver drain_ack_o}
  cluster  {isolated drain_ack_i source time_o}
  fabric   {isolated drain_ack_i source time_o}
  dispatch {isolated time_i}
}

set passed 0
set failed 0
foreach {build libraries} [lassign $argv folder] {
  set top sau_$build
  set netlist $folder/$build/$top.v
  if {![file exists $netlist]} {
    foreach {kind port} [dict get $checks $build] {result $top $port 0 "no netlist $netlist"}
    continue
  }
  load $netlist $top $libraries
  check_cells $top
  foreach {kind port} [dict get $checks $build] {check_$kind $top $port}
}

puts "$passed passed, $failed failed"
exit [expr {$failed > 0 || $passed == 0}]
