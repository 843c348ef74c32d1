# ============================================================================
# macl_atomicity_state.sby
# Committed rule set against queue, tables and actions
# ============================================================================

[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -D MACL_NO_ASSERT -f rtl/macl.f macl_fv_pkg.sv macl_top_fv.sv macl_atomicity_state_fv.sv --top macl_atomicity_state_fv -G RulesPerModule=2 -G V4Strides=3 -G V6Strides=6 -G BubbleSpacing=4 -G QueueDepth=4 -G AssumeState=0 -G CheckLookup=0
prep -top macl_atomicity_state_fv
flatten
# Memories become flip-flops, which the induction handles far better than
# arrays.
memory_map
opt_clean
# Doorbell commands and readback release are left free, so the invariants
# hold for any command sequence, Read rule included.
cutpoint w:u_fv.u_dut.cmd_valid w:u_fv.u_dut.cmd w:u_fv.u_dut.rb_release
# The lookup datapath is left free as well (read addresses, match results,
# override outputs, action read data, result buffer). The invariants do not
# read it, and only the valid bits of the lookups in flight remain.
cutpoint w:u_fv.u_dut.tbl_addr_k3 w:u_fv.u_dut.k2_strides w:u_fv.u_dut.src_hit_k1 w:u_fv.u_dut.dst_hit_k1
cutpoint w:u_fv.u_dut.mod_hit_p4 w:u_fv.u_dut.mod_row_p4 w:u_fv.u_dut.tap_valid_r2 w:u_fv.u_dut.tap_bit_r2
cutpoint w:u_fv.u_dut.ovr_mask_r1 w:u_fv.u_dut.flush_r1 w:u_fv.u_dut.ovr_cand_p4 w:u_fv.u_dut.ovr_act_a1
cutpoint w:u_fv.u_dut.act_rvalid_a2 w:u_fv.u_dut.act_rdata_a2 w:u_fv.u_dut.res_valid_o w:u_fv.u_dut.csr_intake_en

[files]
rtl rtl
dv/formal/macl_fv_pkg.sv
dv/formal/macl_top_fv.sv
dv/formal/atomicity/macl_atomicity_state_fv.sv
