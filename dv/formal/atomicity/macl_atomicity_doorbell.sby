# ============================================================================
# macl_atomicity_doorbell.sby
# Doorbell commit edge against the AXI handshakes
# ============================================================================

[options]
mode prove
depth 6

[engines]
smtbmc yices

[script]
read_slang -D MACL_NO_ASSERT -f rtl/macl.f macl_fv_pkg.sv macl_top_fv.sv macl_atomicity_model.sv macl_atomicity_doorbell_fv.sv --top macl_atomicity_doorbell_fv -G RulesPerModule=2 -G V4Strides=3 -G V6Strides=6 -G BubbleSpacing=4 -G QueueDepth=4
prep -top macl_atomicity_doorbell_fv
flatten
# The lookup datapath is left free. The properties concern the register
# slave and the engine's command port only.
cutpoint w:u_fv.u_dut.mod_hit_p4 w:u_fv.u_dut.mod_row_p4 w:u_fv.u_dut.tap_valid_r2 w:u_fv.u_dut.tap_bit_r2
chformal -cover -remove

[files]
rtl rtl
dv/formal/macl_fv_pkg.sv
dv/formal/macl_top_fv.sv
dv/formal/atomicity/macl_atomicity_model.sv
dv/formal/atomicity/macl_atomicity_doorbell_fv.sv
