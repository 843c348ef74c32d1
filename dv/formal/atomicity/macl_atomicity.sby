[tasks]
bmc
cover

[options]
bmc: mode bmc
cover: mode cover
bmc: depth 26
cover: depth 23
multiclock off
bmc: aigsmt none

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
tcl read_design.tcl
prep -top macl_atomicity_fv
bmc: chformal -cover -remove

[file read_design.tcl]
yosys -import
set here [pwd]
set root $here
while {![file exists [file join $root rtl macl.f]]} {
  if {[file dirname $root] eq $root} {
    error "repository root not found above $here"
  }
  set root [file dirname $root]
}
cd $root
read_slang -D MACL_NO_ASSERT \
  -G RulesPerModule=2 -G V4Strides=3 -G V6Strides=6 -G BubbleSpacing=4 -G QueueDepth=4 \
  --top macl_atomicity_fv -f rtl/macl.f \
  dv/formal/atomicity/macl_atomicity_model.sv dv/formal/atomicity/macl_atomicity_fv.sv
cd $here
