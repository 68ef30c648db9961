# ============================================================================
# elab.tcl : Yosys structural checks of one shipped build
# ============================================================================

set top    $::env(ELAB_TOP)
set files  $::env(ELAB_FILES)
set blocks {}
if {[info exists ::env(ELAB_BLOCKS)]} {
  set blocks $::env(ELAB_BLOCKS)
}

# Read with the macro view so that RAM wrappers bind to the ASAP7 blackboxes.
# read_slang flattens what it elaborates, so each block is first read as a
# black box and then elaborated once as a module of its own. Blocks are
# listed from the top down.
set block_args {}
foreach block $blocks {
  lappend block_args --blackboxed-module $block
}
yosys read_slang -DSYNTHESIS --top $top {*}$block_args {*}$files

# ----------------------------------------------------------------------------
# Blocks
# ----------------------------------------------------------------------------

# Every instance of a block must carry the same parameters, which are then
# the parameters of its one elaboration.
foreach block $blocks {
  set dump_file [file tempfile dump_path]
  close $dump_file
  yosys tee -q -o $dump_path dump t:$block
  set channel [open $dump_path]
  set dump [read $channel]
  close $channel
  file delete $dump_path

  set instances [regexp -all -line "^\\s*cell \\\\$block " $dump]
  if {$instances == 0} {
    error "elab: $top has no instance of $block"
  }
  set values [dict create]
  set matches [regexp -all -inline -line {^\s*parameter \\(\S+) (\d+'[01]+|\d+)$} $dump]
  foreach {line name value} $matches {
    dict lappend values $name $value
  }
  if {[llength $matches] != 3 * [regexp -all -line {^\s*parameter } $dump]} {
    error "elab: a parameter of $block has a value that cannot be passed on"
  }

  set overrides {}
  dict for {name list} $values {
    set distinct [lsort -unique $list]
    if {[llength $list] != $instances || [llength $distinct] != 1} {
      error "elab: instances of $block differ in parameter $name"
    }
    set value [lindex $distinct 0]
    if {[regexp {^(\d+)'(\S+)$} $value whole width bits]} {
      set value "$width'b$bits"
    }
    lappend overrides -G "$name=$value"
  }
  yosys log "elab: $block has $instances instances of one elaboration"

  set inner_args {}
  foreach inner [lrange $blocks [expr {[lsearch -exact $blocks $block] + 1}] end] {
    lappend inner_args --blackboxed-module $inner
  }
  yosys delete =$block
  yosys read_slang -DSYNTHESIS --top $block {*}$overrides {*}$inner_args {*}$files
  dict for {name list} $values {
    yosys setparam -unset $name t:$block
  }
}

# ----------------------------------------------------------------------------
# Checks
# ----------------------------------------------------------------------------

yosys hierarchy -check -top $top
yosys proc

# Latches are never intended in this design
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr

# Loops, undriven nets and conflicting drivers are errors
yosys check -assert

# check sees a loop only inside one module. A loop through an instance of a
# block of ELAB_LEAVES is ruled out by showing that no input of the block
# reaches an output without passing a flop.
set leaves {}
if {[info exists ::env(ELAB_LEAVES)]} {
  set leaves $::env(ELAB_LEAVES)
}
set flops {$dff,$dffe,$adff,$adffe,$aldff,$aldffe,$sdff,$sdffe,$sdffce,$dffsr,$dffsre}
foreach leaf $leaves {
  if {[lsearch -exact $blocks $leaf] < 0} {
    error "elab: $leaf is not a block of $top"
  }
  yosys select -assert-none $leaf/i:* %co*:-$flops $leaf/o:* %i
  yosys log "elab: no combinational path from an input to an output of $leaf"
}
