# ============================================================================
# index_formula.sby
# Signature index against the formula, any pilot word
# ============================================================================

[options]
mode prove
depth 1

# Boolector closes the induction step in seconds. Bitwuzla and yices did not
# finish it in 5 minutes.
[engines]
smtbmc boolector

[script]
read_slang -D MACL_NO_ASSERT -I rtl/include rtl/sig/pkg/macl_sig_pkg.sv -f rtl/common/common.f -f rtl/sig/index/index.f macl_sig_lookup_ref_pkg.sv macl_sig_ref_pipe.sv macl_sig_table_model.sv macl_sig_index_fv.sv --top macl_sig_index_fv -G BeatBytes=2 -G Class0Capacity=8 -G Class1Capacity=16 -G Class2Capacity=8 -G Formula=1
cutpoint w:u_dut.g_class*.pilot_p1
prep -top macl_sig_index_fv
flatten

[files]
rtl rtl
dv/sig/formal/lookup/macl_sig_lookup_ref_pkg.sv
dv/sig/formal/lookup/macl_sig_ref_pipe.sv
dv/sig/formal/lookup/macl_sig_table_model.sv
dv/sig/formal/lookup/macl_sig_index_fv.sv
