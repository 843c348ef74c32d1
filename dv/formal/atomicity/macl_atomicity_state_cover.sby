# ============================================================================
# macl_atomicity_state_cover.sby
# Update races reached from reset
# ============================================================================

[options]
mode cover
depth 40
# Witness files only. Writing VCD traces of this design takes minutes.
vcd off

[engines]
smtbmc bitwuzla

[script]
read_slang -D MACL_NO_ASSERT -f rtl/macl.f macl_fv_pkg.sv macl_top_fv.sv macl_atomicity_state_fv.sv --top macl_atomicity_state_fv -G RulesPerModule=2 -G V4Strides=3 -G V6Strides=6 -G BubbleSpacing=4 -G QueueDepth=4 -G CheckLookup=1 -G AssumeState=0
prep -top macl_atomicity_state_fv
flatten
# Memories become flip-flops, as in the proofs.
memory_map
opt_clean
# Doorbell commands and readback release are left free, as in the proofs.
# Nothing is assumed but reset, so every trace is one the block can run.
cutpoint w:u_fv.u_dut.cmd_valid w:u_fv.u_dut.cmd w:u_fv.u_dut.rb_release
chformal -assert -remove

[files]
rtl rtl
dv/formal/macl_fv_pkg.sv
dv/formal/macl_top_fv.sv
dv/formal/atomicity/macl_atomicity_state_fv.sv
