yosys -import

set rtl $::env(LNH_RTL)
set build $::env(LNH_BUILD)
set work $::env(LNH_WORK)
set top lnh_hub_$build

proc lnh_lines {file} {
  set handle [open $file]
  set lines [split [string trim [read $handle]] "\n"]
  close $handle
  return $lines
}

# a yosys pattern matches [ and ] as a character class
proc lnh_pattern {name} {
  return [string map {[ \\[ ] \\]} $name]
}

# The RAM macros stand in for the large arrays, as in synthesis, so that the
# remaining arrays can be mapped to flip-flops and their asynchronous reads
# are followed like any other logic.
yosys read_slang -DLNH_NO_SVA -DSYNTHESIS -DLNH_FAKERAM -F $rtl/lnh_$build.f $rtl/common/lnh_fakeram_stubs.sv \
  --top $top --keep-hierarchy
yosys hierarchy -top $top
source syn/lnh_units.tcl
yosys proc
yosys flatten
yosys memory -nomap
yosys memory_map
yosys opt_clean

# outputs of every kept unit
yosys tee -q -o $work/modules.txt ls
set units {}
foreach line [lnh_lines $work/modules.txt] {
  set name [string trim $line]
  if {[string match {lnh_*$*} $name]} {
    lappend units $name
  }
}
if {[llength $units] == 0} {
  error "no kept unit in $top"
}

# inputs in the combinational input cone of each output
# Instances that differ only in their index and have the same paths share a
# line, which lists their indices.
set rows [dict create]
foreach unit [lsort -dictionary $units] {
  set pattern [lnh_pattern $unit]
  set instance [string map [list "$top." ""] [lindex [split $unit \$] 1]]
  yosys tee -q -o $work/outputs.txt select -list $pattern/o:*
  set outputs [lnh_lines $work/outputs.txt]
  if {[lindex $outputs 0] eq ""} {
    error "no outputs found in $unit"
  }
  foreach output $outputs {
    set port [lindex [split $output /] end]
    yosys tee -q -o $work/cone.txt select -list $pattern/$port %cie* $pattern/i:* %i
    set inputs {}
    foreach input [lnh_lines $work/cone.txt] {
      if {$input ne ""} {
        lappend inputs [lindex [split $input /] end]
      }
    }
    if {[llength $inputs] > 0} {
      set index [regexp -inline {\[[0-9]+\]} $instance]
      regsub {\[[0-9]+\]} $instance {[*]} kind
      dict lappend rows [list $kind $port [lsort $inputs]] [string trim [lindex $index 0] {[]}]
    }
  }
}

set result [open $work/unit_paths.txt w]
dict for {row indices} $rows {
  lassign $row kind port inputs
  set label [string map [list {[*]} "\[[join $indices ,]\]"] $kind]
  puts $result "$label $port <- [join $inputs { }]"
}
close $result
