# ============================================================================
# atomicity_slice_action.sby
# Watched rule snapshot against the shadow, action
# ============================================================================

[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang -D MACL_NO_ASSERT -f rtl/macl.f macl_atomicity_slice_fv.sv --top macl_atomicity_slice_fv -G RulesPerModule=2 -G V4Strides=3 -G V6Strides=6 -G BubbleSpacing=4 -G QueueDepth=4 -G CheckMatch=0 -G CheckMatchPipe=0 -G CheckActionPipe=0 -G CheckResolve=0
prep -top macl_atomicity_slice_fv
chformal -cover -remove

[files]
rtl rtl
dv/formal/atomicity/macl_atomicity_slice_fv.sv
