# =============================================================================
# equiv_sides.tcl : canonical forms of a piece as modules gold and gate
# =============================================================================
set top $::env(DESIGN_NAME)

# Cut sub-units are gone from both, so every remaining module is flattened.
# Memories are mapped to flops, which the SAT passes can model.
foreach side {gold gate} {
  design -reset
  read_rtlil $::env(EQUIV_[string toupper $side])
  hierarchy -top $top
  setattr -mod -unset keep_hierarchy
  yosys proc
  flatten
  opt_clean
  memory
  opt -fast
  stat
  yosys rename $top $side
  design -stash $side
}

design -reset
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
