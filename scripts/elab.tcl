# ============================================================================
# elab.tcl : Yosys structural checks of one shipped build
# ============================================================================

set top   $::env(ELAB_TOP)
set files $::env(ELAB_FILES)

# Read with the macro view so that RAM wrappers bind to the ASAP7 blackboxes
yosys read_slang -DSYNTHESIS --top $top {*}$files
yosys hierarchy -check -top $top
yosys proc

# Latches are never intended in this design
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr

# Loops, undriven nets and conflicting drivers are errors
yosys check -assert
