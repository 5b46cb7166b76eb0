# =============================================================================
# equiv_read.tcl : one side of a piece, read as the flow reads it
# =============================================================================
yosys -import

set top    $::env(DESIGN_NAME)
set output $::env(EQUIV_OUTPUT)

# =============================================================================
# Front end
# =============================================================================
# The same arguments as the synthesis preamble of the flow, with the macros
# of the Liberty files as black boxes
set blackboxes {}
foreach lib $::env(EQUIV_LIBS) {
  read_liberty -overwrite -setattr liberty_cell -lib $lib
}
foreach cell [split [string trim [tee -q -s result.string select -list-mod =A:liberty_cell]] "\n"] {
  if { $cell ne "" } {
    lappend blackboxes --blackboxed-module $cell
  }
}

read_slang -D SYNTHESIS --keep-hierarchy --compat=vcs --ignore-assertions --top $top \
  {*}$::env(EQUIV_DEFINES) {*}$::env(EQUIV_FILES) {*}$blackboxes
setattr -unset init
hierarchy -check -top $top

# Source files of every module before the cut, for the file list
write_rtlil $output.full.il

# =============================================================================
# Cut and canonical form
# =============================================================================
if { $::env(EQUIV_CUT_TCL) ne "" } {
  source $::env(EQUIV_CUT_TCL)
}
opt_clean -purge
write_rtlil $output.il
