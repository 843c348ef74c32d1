# ============================================================================
# order.sby
# Result order and latency at the formal size
# ============================================================================

[options]
mode prove
depth 18

[engines]
smtbmc yices

[script]
read_slang -D MACL_NO_ASSERT -f rtl/macl.f macl_fv_pkg.sv macl_top_fv.sv macl_order_fv.sv --top macl_order_fv -G RulesPerModule=2 -G V4Strides=3 -G V6Strides=6 -G BubbleSpacing=4 -G QueueDepth=4
prep -top macl_order_fv
flatten
# The engine's slot request, initialization and intake enable, the bank
# modes and the match results are left free, so order and latency are proved
# for any value of them.
cutpoint w:u_fv.u_dut.slot_req w:u_fv.u_dut.init_done w:u_fv.u_dut.csr_intake_en w:u_fv.u_dut.bank_mode
cutpoint w:u_fv.u_dut.mod_hit_p4 w:u_fv.u_dut.mod_row_p4 w:u_fv.u_dut.ovr_cand_p4 w:u_fv.u_dut.ovr_act_a1
cutpoint w:u_fv.u_dut.act_op_g w:u_fv.u_dut.default_action

[files]
rtl rtl
dv/formal/macl_fv_pkg.sv
dv/formal/macl_top_fv.sv
dv/formal/macl_order_fv.sv
