# ============================================================================
# s26.sby
# Row s26 against the unmutated matcher at the ports
# ============================================================================
# The read flag of the entry table resets high, so the read data register,
# which has no reset, loads the RAM output during reset and at the first edge
# after it. The register block samples that register only at the done of an
# entry read, and the readback registers are reset, so the ports show the
# same values in both versions.
#
# Both trees are read at the formal size and flattened, and nets of the same
# name are matched, except those that the row changes. The merged task proves
# each matched net by equiv_simple from the matched nets of the current and
# the previous cycle, merges the proved ones, and proves the nets left open by
# PDR from reset on the merged model. The base task checks the first cycle by
# BMC, with the matched registers equal at power-up.

[tasks]
base
merged

[options]
base: mode bmc
base: depth 1
merged: mode prove

[engines]
base: smtbmc yices
merged: abc pdr

[script]
# Unmutated tree
read_slang -D SYNTHESIS -f @GOLD_F@ macl_sig_top_eq_fv.sv --top macl_sig_top_eq_fv -G BeatBytes=2 -G Class0Capacity=8 -G Class1Capacity=16 -G Class2Capacity=8
hierarchy -top macl_sig_top_eq_fv
proc
flatten
memory_map
async2sync
opt_clean
rename macl_sig_top_eq_fv gold
design -stash gold

# Mutated tree
read_slang -D SYNTHESIS -f @GATE_F@ macl_sig_top_eq_fv.sv --top macl_sig_top_eq_fv -G BeatBytes=2 -G Class0Capacity=8 -G Class1Capacity=16 -G Class2Capacity=8
hierarchy -top macl_sig_top_eq_fv
proc
flatten
memory_map
async2sync
opt_clean
rename macl_sig_top_eq_fv gate
design -stash gate

# Matched nets
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make -blacklist s26.nomatch gold gate equiv
hierarchy -top equiv
merged: equiv_simple -seq 2
merged: equiv_status
merged: equiv_remove

# Registers without a reset power up equal in both trees, so their pairs
# are merged for the first cycle
base: opt_clean
base: select -set ff_q t:$dff* t:$sdff* %u %co:+[Q] w:* %i
base: select -set ff_gold @ff_q %co:+[A] t:$equiv %i
base: select -set ff_gate @ff_q %co:+[B] t:$equiv %i
base: equiv_remove -gold @ff_gold @ff_gate %i

# Open points as assertions
techmap -map macl_equiv_assert.v
opt_clean
stat

[file s26.nomatch]
u_top.u_verify.table_read_e1_q
u_top.u_verify.rdata_q
u_top.u_verify.entry_rdata_o
u_top.entry_rdata
u_top.u_csr.entry_rdata_i
u_top.u_csr.u_table.entry_rdata_i

[files]
@ROOT@/dv/sig/mutants/eqy/macl_sig_top_eq_fv.sv
@ROOT@/dv/sig/mutants/eqy/macl_equiv_assert.v
