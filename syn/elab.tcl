# =============================================================================
# elab.tcl : Yosys elaboration check of the whole design
# =============================================================================
yosys -import

set file_list [lindex $argv 0]
set overrides [lindex $argv 1]

read_slang --top ptd_top -f $file_list {*}$overrides
hierarchy -check -top ptd_top

# read_slang ties an undriven net to x through a $buf cell or a module-level
# connection; the x defaults of its process multiplexers are not undriven
set rtlil_file "/tmp/ptd_elab_[pid].il"
write_rtlil $rtlil_file
set handle [open $rtlil_file r]
set undriven 0
set cell_type ""
while {[gets $handle line] >= 0} {
  if {[regexp {^  cell (\S+)} $line -> type]} {
    set cell_type $type
  } elseif {[regexp {^  end} $line]} {
    set cell_type ""
  }
  set x_value [regexp {^\s*connect .*[0-9]+'[01]*x} $line]
  if {$x_value && ($cell_type eq "\$buf" || [regexp {^  connect} $line])} {
    puts "undriven: $line"
    incr undriven
  }
}
close $handle
file delete $rtlil_file
if {$undriven > 0} {
  error "$undriven connections to undriven values"
}

yosys proc
flatten
opt_clean

# Multiple drivers and combinational loops
check -assert

# No latch may be inferred anywhere
select -assert-none {t:$dlatch} {t:$adlatch} {t:$dlatchsr} {t:$sr}
