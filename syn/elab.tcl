# ============================================================================
# elab.tcl
# Yosys elaboration check of one block and build
# ============================================================================

yosys -import

# ----------------------------------------------------------------------------
# Build selection
# ----------------------------------------------------------------------------
# Arguments: the block (macl_top or macl_sig_top) and the build (shipped or
# formal)
lassign $argv top build
switch -- $top {
  macl_top {
    set file_list rtl/macl.f
    set formal_params {-G RulesPerModule=2 -G V4Strides=3 -G V6Strides=6 -G BubbleSpacing=4
                       -G QueueDepth=4}
  }
  macl_sig_top {
    set file_list rtl/sig/sig.f
    set formal_params {-G BeatBytes=2 -G Class0Capacity=4 -G Class1Capacity=4
                       -G Class2Capacity=4}
  }
  default {
    error "unknown block '$top', expected macl_top or macl_sig_top"
  }
}
switch -- $build {
  shipped {
    set params {}
  }
  formal {
    set params $formal_params
  }
  default {
    error "unknown build '$build', expected shipped or formal"
  }
}

# ----------------------------------------------------------------------------
# Read and flatten
# ----------------------------------------------------------------------------
# The macros stay black boxes as in synthesis. Their simulation models
# return X on a read collision and would show up as undriven below.
read_slang -D SYNTHESIS --ignore-assertions {*}$params --top $top \
  -f $file_list -f rtl/models/models.f \
  --blackboxed-module fakeregfile_64x64 --blackboxed-module fakeram7_2048x39
hierarchy -check -top $top
yosys proc
flatten
opt_clean

# ----------------------------------------------------------------------------
# Checks
# ----------------------------------------------------------------------------
# latches
select -assert-none {t:$dlatch} {t:$adlatch} {t:$dlatchsr} {t:$sr}

# read_slang ties an undriven variable or port to X, which survives as a
# module-level connection to a constant with X bits. Array reads also
# produce X, but only inside cells, so those are not flagged.
set netlist [file tempfile netlist_path]
close $netlist
write_rtlil $netlist_path
set netlist [open $netlist_path]
set undriven {}
while {[gets $netlist line] >= 0} {
  if {[regexp {^  connect (\S+) (.*'[01xz]*x.*)$} $line -> wire value]} {
    lappend undriven $wire
  }
}
close $netlist
file delete $netlist_path
if {[llength $undriven] > 0} {
  error "undriven nets:\n  [join $undriven "\n  "]"
}

# combinational loops, conflicting drivers
check -assert
