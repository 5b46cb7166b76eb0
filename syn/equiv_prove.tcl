# =============================================================================
# equiv_prove.tcl : equivalence of two canonical forms of one piece
# =============================================================================
yosys -import

set steps $::env(EQUIV_SEQ)

source [file join [file dirname [info script]] equiv_sides.tcl]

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
