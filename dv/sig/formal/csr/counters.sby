# ============================================================================
# counters.sby
# Signature register block event counters
# ============================================================================

[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -D MACL_NO_ASSERT -I rtl/include rtl/sig/pkg/macl_sig_pkg.sv -f rtl/sig/csr/csr.f macl_sig_csr_ref_pkg.sv macl_sig_csr_model.sv macl_sig_csr_sva.sv macl_sig_csr_fv.sv --top macl_sig_csr_fv -G CheckInduct=1 -G CheckAxi=0 -G CheckReads=0 -G CheckOutputs=0 -G CheckTable=0 -G CheckErrors=0
prep -top macl_sig_csr_fv
flatten

[files]
rtl rtl
dv/sig/formal/csr/macl_sig_csr_ref_pkg.sv
dv/sig/formal/csr/macl_sig_csr_model.sv
dv/sig/formal/csr/macl_sig_csr_sva.sv
dv/sig/formal/csr/macl_sig_csr_fv.sv
