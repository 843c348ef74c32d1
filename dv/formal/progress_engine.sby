# ============================================================================
# progress_engine.sby
# Write-back and readback bounds at the formal size
# ============================================================================

[options]
mode prove
depth 18

[engines]
smtbmc yices

[script]
read_slang -D MACL_NO_ASSERT -f rtl/macl.f macl_fv_pkg.sv macl_top_fv.sv macl_progress_fv.sv --top macl_progress_fv -G RulesPerModule=2 -G V4Strides=3 -G V6Strides=6 -G BubbleSpacing=4 -G QueueDepth=4 -G CheckIntake=0
prep -top macl_progress_fv
flatten
# Slots, doorbell commands and readback release are left free. The bounds
# count slots, so they hold for any key traffic and any command sequence.
cutpoint w:u_fv.u_dut.k2_valid w:u_fv.u_dut.cmd_valid w:u_fv.u_dut.cmd w:u_fv.u_dut.rb_release

[files]
rtl rtl
dv/formal/macl_fv_pkg.sv
dv/formal/macl_top_fv.sv
dv/formal/macl_progress_fv.sv
