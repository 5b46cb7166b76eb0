# =============================================================================
# equiv_reset.tcl : two canonical forms of one piece compared from reset
# =============================================================================
yosys -import

set reset  $::env(EQUIV_RESET)
set cycles $::env(EQUIV_RESET_CYCLES)
set depth  $::env(EQUIV_RESET_DEPTH)

read_verilog -formal [file join [file dirname [info script]] equiv_check.v]
yosys proc
chformal -lower
design -stash check_map

source [file join [file dirname [info script]] equiv_sides.tcl]

# =============================================================================
# Check model
# =============================================================================
# Every flop becomes a plain $dff with its enable and reset in front of it, so
# a hold reads the register through its $equiv cell. Each $equiv cell then
# drives the gold value and asserts A == B. Both sides thus read the gold
# copy of every register matched by name and start from the same state in
# it. A register of one side without a match starts free.
dffunmap
equiv_make gold gate equiv
hierarchy -top equiv
techmap -map %check_map t:\$equiv
opt_clean
select -assert-none t:\$equiv
select -assert-min 1 t:\$assert
stat

# =============================================================================
# Bounded check from reset
# =============================================================================
# Reset is held low for the first cycles and is free after them. The first
# cycle shows the free power-up state and is not compared, every later one
# is. A cell without a SAT model, such as a macro, stops the check with an
# error.
set hold {}
for {set step 1} {$step <= $cycles} {incr step} {
  lappend hold -set-at $step $reset 0
}
sat -seq $depth {*}$hold -prove-asserts -prove-skip 1 -show-inputs -verify equiv
