# ============================================================================
# progress_intake.sby
# Intake and slot supply bounds at the formal size
# ============================================================================

[options]
mode prove
depth 18

[engines]
smtbmc yices

[script]
read_slang -D MACL_NO_ASSERT -f rtl/macl.f macl_fv_pkg.sv macl_top_fv.sv macl_progress_fv.sv --top macl_progress_fv -G RulesPerModule=2 -G V4Strides=3 -G V6Strides=6 -G BubbleSpacing=4 -G QueueDepth=4 -G CheckEngine=0
prep -top macl_progress_fv
flatten
# The slot request, initialization and intake enable are left free, so the
# intake bounds hold whatever the engine and registers do.
cutpoint w:u_fv.u_dut.slot_req w:u_fv.u_dut.init_done w:u_fv.u_dut.csr_intake_en

[files]
rtl rtl
dv/formal/macl_fv_pkg.sv
dv/formal/macl_top_fv.sv
dv/formal/macl_progress_fv.sv
