# ============================================================================
# atomicity_slice_resolve.sby
# Resolver from carried match bits by k-induction
# ============================================================================

[options]
mode prove
depth 16

[engines]
smtbmc yices

[script]
read_slang -D MACL_NO_ASSERT -f rtl/macl.f macl_atomicity_slice_fv.sv --top macl_atomicity_slice_fv -G RulesPerModule=2 -G V4Strides=3 -G V6Strides=6 -G BubbleSpacing=4 -G QueueDepth=4 -G CheckMatch=0 -G CheckAction=0 -G CheckMatchPipe=0 -G CheckActionPipe=0
prep -top macl_atomicity_slice_fv
flatten
# The table read data is left free, so the resolver is proved for any
# match vectors.
cutpoint w:u_dut.tbl_rdata_t1
chformal -cover -remove

[files]
rtl rtl
dv/formal/atomicity/macl_atomicity_slice_fv.sv
