# ============================================================================
# flow_cover.sby
# Reachability of the tracked events and of a full credit pool
# ============================================================================

[options]
mode cover
depth 40

[engines]
smtbmc bitwuzla

[script]
read_slang -D MACL_NO_ASSERT -I rtl/include rtl/sig/pkg/macl_sig_pkg.sv -f rtl/common/common.f -f rtl/sig/frontend/frontend.f -f rtl/sig/events/events.f macl_sig_flow_fv.sv --top macl_sig_flow_fv -G BeatBytes=2 -G RecordDepth=32 -G CheckInduct=0
prep -top macl_sig_flow_fv
flatten

[files]
rtl rtl
dv/sig/formal/macl_sig_flow_fv.sv
