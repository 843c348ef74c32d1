# ============================================================================
# elab.tcl
# Yosys elaboration check of the shipped and formal-size builds
# ============================================================================

yosys -import
set build [lindex $argv 0]
if {$build eq "formal"} {
  set params {-G RulesPerModule=2 -G V4Strides=3 -G V6Strides=6 -G BubbleSpacing=4 -G QueueDepth=4}
} else {
  set params {}
}

# macro models are black boxes here
read_slang -D SYNTHESIS --ignore-unknown-modules {*}$params --top macl_top -f rtl/macl.f
hierarchy -check -top macl_top
proc
flatten
opt_clean

# no latch, no combinational loop, no undriven or multiply driven net
select -assert-none t:$dlatch t:$dlatchsr t:$sr
check -assert
