# =============================================================================
# partition.tcl : cuts one layout partition out of its unit
# =============================================================================
# Yosys Tcl, run after elaboration with the unit as top. PMT_PARTITION names a
# row of partitions.tsv (pmt_box.core). The partition keeps the unit's module
# name, so that the flow's DESIGN_NAME and the unit SDC apply unchanged.

set table_path [file join [file dirname [info script]] partitions.tsv]
set partition $::env(PMT_PARTITION)
set unit [lindex [split $partition .] 0]

# -----------------------------------------------------------------------------
# Partition table
# -----------------------------------------------------------------------------
# Each row gives the partition's root instance in the unit (- for the unit
# itself), the instances of the root that form the partition alone (- for the
# whole root) and the instances of the root that are cut away (- for none)
set row {}
set table [open $table_path]
while {[gets $table line] >= 0} {
  if {[regexp {^\s*(#|$)} $line]} {
    continue
  }
  set fields [split $line \t]
  if {[llength $fields] != 4} {
    error "partitions.tsv: expected four tab-separated fields: $line"
  }
  if {[lindex $fields 0] eq $partition} {
    set row $fields
  }
}
close $table
if {$row eq {}} {
  error "partitions.tsv has no partition $partition"
}
lassign $row name root members cut

# Instance names hold generate indices, which a selection reads as patterns
proc pattern {name} {
  return [string map {[ \[ ] \]} $name]
}

# Names of a selection, read back through a scratch file
proc selected {args} {
  close [file tempfile path]
  yosys tee -q -o $path select {*}$args
  set listing [open $path]
  set names [split [string trim [read $listing]] \n]
  close $listing
  file delete $path
  return $names
}

proc select_each {module names} {
  set selection {}
  foreach name $names {
    yosys select -assert-min 1 $module/c:[pattern $name]
    lappend selection $module/c:[pattern $name]
  }
  return $selection
}

# -----------------------------------------------------------------------------
# Root
# -----------------------------------------------------------------------------
yosys hierarchy -top $unit
if {$root ne "-"} {
  set modules [selected -list-mod [pattern "*\$$unit.$root"]]
  if {[llength $modules] != 1 || [lindex $modules 0] eq ""} {
    error "partition $partition: root $root is not one instance of $unit"
  }
  set module [lindex $modules 0]
  yosys hierarchy -top $module
  yosys rename $module $unit
}

# Wires that connect only expressions get names from the cells around them,
# so that the cut's ports read as signals
yosys autoname $unit

# -----------------------------------------------------------------------------
# Cut
# -----------------------------------------------------------------------------
# Cut instances leave, and their pins become ports
if {$cut ne "-"} {
  set unit_ports {}
  foreach port [selected -list $unit/x:*] {
    lappend unit_ports [lindex [split $port /] end]
  }
  yosys select -set cut {*}[select_each $unit $cut]
  yosys expose -evert @cut

  # The clock and reset pins of the cut instances are the partition's own
  # clock and reset, not outputs
  yosys delete -port $unit/w:*.clk $unit/w:*.reset

  # A unit port wired straight to a cut instance belongs to that instance's
  # partition, so the pair leaves the ports here rather than feed through. A
  # unit input that also has loads here stays a port.
  yosys opt_clean $unit
  close [file tempfile dump]
  yosys select $unit
  yosys write_rtlil -selected $dump
  yosys select -clear
  set listing [open $dump]
  set connections [regexp -all -inline -line {^  connect \\(\S+) \\(\S+)$} [read $listing]]
  close $listing
  file delete $dump
  foreach {line driven driver} $connections {
    if {[lsearch -exact $unit_ports $driver] >= 0 && [lsearch -exact $unit_ports $driven] < 0} {
      yosys delete -port $unit/w:[pattern $driven]
      if {[llength [selected -list $unit/w:[pattern $driver] %co $unit/c:* %i]] == 0} {
        yosys delete -port $unit/w:[pattern $driver]
      }
    } elseif {[lsearch -exact $unit_ports $driven] >= 0 && [lsearch -exact $unit_ports $driver] < 0} {
      yosys delete -port $unit/w:[pattern $driven] $unit/w:[pattern $driver]
    }
  }
  yosys opt_clean $unit
}

# Members move into a module of their own, which becomes the top
if {$members ne "-"} {
  yosys select -set group {*}[select_each $unit $members]
  yosys proc $unit
  yosys memory_collect $unit
  yosys submod -name pmt_partition @group
  yosys rename $unit pmt_partition_unit
  yosys rename pmt_partition $unit
  yosys hierarchy -top $unit

  # Bits of a port wire that the rest of the unit drives (one entry of an
  # array of reports) are left open by the cut and tied low here
  yosys setundef -undriven -zero $unit
}

# -----------------------------------------------------------------------------
# Port names
# -----------------------------------------------------------------------------
# Generate indices in a port name would read as bus bits in the netlist and
# the SDC, so g_width[3].u_snr.out_snr becomes g_width_3.u_snr.out_snr, and
# the dollar signs of names made from expressions become underscores
set ports [selected -list $unit/x:*]
yosys cd $unit
foreach port $ports {
  set name [lindex [split $port /] end]
  set clean [string map {$ _} [regsub -all {\[(\d+)\]} $name {_\1}]]
  if {$clean ne $name} {
    yosys rename $name $clean
  }
}
yosys cd ..
yosys check -assert $unit
