# =============================================================================
# equiv_prove.tcl : equivalence of two canonical forms of one piece
# =============================================================================
yosys -import

set top   $::env(DESIGN_NAME)
set steps $::env(EQUIV_SEQ)

# =============================================================================
# Both sides
# =============================================================================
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

# =============================================================================
# Proof
# =============================================================================
# Induction over every matched signal at once closes most pieces in seconds,
# where equiv_simple alone took 20 minutes on the derm body. It runs on what
# induction leaves, and induction once more after it.
equiv_make gold gate equiv
hierarchy -top equiv
equiv_struct
equiv_induct {*}$::env(EQUIV_INDUCT_ARGS) -seq $steps
equiv_status
equiv_simple -seq $steps
equiv_induct {*}$::env(EQUIV_INDUCT_ARGS) -seq $steps
equiv_status -assert
