# ============================================================================
# hier.tcl : elaborate the layout top once for every unit
# ============================================================================

# Slang keeps one module per instance, named by its instance path, so the
# RTLIL written here holds every unit at the parameters of the layout build.
# The RAM macros stay black boxes, as in the flow's own read.
yosys -import

set macro_args {}
foreach macro $::env(PNR_MACROS) {
  lappend macro_args --blackboxed-module $macro
}

read_slang -D SYNTHESIS --keep-hierarchy --compat=vcs --ignore-assertions \
  --top $::env(PNR_TOP) {*}$macro_args {*}$::env(PNR_FILES)
setattr -unset init

hierarchy -check -top $::env(PNR_TOP)
write_rtlil $::env(PNR_HIER_DIR)/design.part
file rename -force $::env(PNR_HIER_DIR)/design.part $::env(PNR_HIER_DIR)/design.rtlil
