# =============================================================================
# cut.tcl : sub-units cut out of a layout piece
# =============================================================================
# Each instance in PTD_CUT is laid out in a piece of its own, so it is removed
# here and its connections become ports of the piece. Instance paths start
# below the wrapper, with a dot between levels (u_derm.u_expand).
set top $::env(DESIGN_NAME)

# Kept apart while the rest is flattened. Brackets of generate indices would
# read as character classes in a selection, so they match any one character.
set patterns {}
foreach path $::env(PTD_CUT) {
  lappend patterns [string map {[ ? ] ?} $path]
}
foreach pattern $patterns {
  setattr -mod -set keep_hierarchy 1 "*\$$top.$pattern"
}
flatten

proc selected { selection } {
  return [split [string trim [tee -q -s result.string select -list {*}$selection]] "\n"]
}

# =============================================================================
# Input bits each sub-unit reads
# =============================================================================
# A stage reads only its own fields of a wide token. In the whole unit the
# logic feeding the other fields is removed, so it is removed here as well:
# a copy of the sub-unit is cleaned up and the bits it never reads are listed.
proc unread_inputs { module } {
  copy $module ptd_probe
  yosys proc ptd_probe
  opt -purge ptd_probe
  splitnets -ports ptd_probe
  insbuf ptd_probe
  set read [selected {ptd_probe/c:* %ci1 ptd_probe/i:* %i}]
  set unread {}
  foreach wire [selected ptd_probe/i:*] {
    if { [lsearch -exact $read $wire] < 0 } {
      lappend unread [string range $wire [string length ptd_probe/] end]
    }
  }
  delete ptd_probe
  return $unread
}

# =============================================================================
# Cut
# =============================================================================
foreach pattern $patterns {
  if { [llength [selected "$top/c:$pattern"]] != 1 } {
    error "cut.tcl: no single instance $pattern in $top"
  }
  set unread [unread_inputs [lindex [selected "*\$$top.$pattern"] 0]]

  expose -evert "$top/c:$pattern"

  # Clock stays an input only, and unread bits are no ports. The sub-unit's
  # reset is kept here, because a reset gated in the piece must leave it as a
  # port. The piece's own reset passes straight through and goes with the
  # feedthroughs below.
  set drop [list "$top/w:$pattern.clk"]
  set split {}
  foreach bit $unread {
    if { [regexp {^(.*)\[[0-9]+\]$} $bit -> wire] } {
      if { [lsearch -exact $split $wire] < 0 } {
        lappend split $wire
      }
    }
    lappend drop "$top/w:$pattern.[string map {[ ? ] ?} $bit]"
  }
  foreach wire $split {
    splitnets -ports "$top/w:$pattern.$wire"
  }
  delete -port {*}$drop
}

# =============================================================================
# Feedthroughs
# =============================================================================
# A signal between a port of the unit and a cut sub-unit passes through the
# piece without logic. It is wired straight to the sub-unit's own piece, so
# both ports are dropped, the input only where nothing else loads it.
opt_clean -purge $top
splitnets -ports $top
insbuf $top
select -set through {*}"$top/i:* %co1:+\$_BUF_\[A\] $top/o:* %ci1:+\$_BUF_\[Y\] %i $top/t:\$_BUF_ %i"
select -set through_out {*}"@through %co1 $top/o:* %i"
select -set through_in {*}"@through %ci1 $top/i:* %i"
select -set loaded_in {*}"@through_in %co1 @through_in %d @through %d %ci1 @through_in %i"
delete -port @through_out @through_in @loaded_in %d
opt_clean $top
hierarchy -top $top
