# ============================================================================
# formal.mk
# Signature matcher flow proofs and their checker
# ============================================================================

# The formal target of dv/formal/formal.mk runs every file of FORMAL_SBY. This
# fragment is included after it, so the lists below extend its own.
FORMAL_SBY  += $(sort $(shell find dv/sig/formal -name '*.sby' ! -name config.sby))
FORMAL_DIRS += dv/sig/formal dv/sig/formal/lookup dv/sig/formal/csr

# Checkers for the signature matcher top-level bench, bound into macl_sig_top
# and macl_sig_csr
SIG_BIND_SRCS := dv/sig/formal/macl_sig_flow_sva.sv dv/sig/formal/macl_sig_flow_bind.sv \
                 dv/sig/formal/csr/macl_sig_csr_ref_pkg.sv dv/sig/formal/csr/macl_sig_csr_model.sv \
                 dv/sig/formal/csr/macl_sig_csr_sva.sv \
                 dv/sig/formal/csr/macl_sig_csr_bind.sv

# Lookup path checkers, bound into every hash, index and verify unit of a bench
# that lists them after the package
SIG_LOOKUP_BIND_SRCS := dv/sig/formal/lookup/macl_sig_lookup_ref_pkg.sv \
                        dv/sig/formal/lookup/macl_sig_ref_pipe.sv \
                        dv/sig/formal/lookup/macl_sig_table_model.sv \
                        dv/sig/formal/lookup/macl_sig_hash_sva.sv \
                        dv/sig/formal/lookup/macl_sig_index_sva.sv \
                        dv/sig/formal/lookup/macl_sig_verify_sva.sv \
                        dv/sig/formal/lookup/macl_sig_lookup_bind.sv

# ----------------------------------------------------------------------------
# Checker on the front end, delay line and events, random traffic
# ----------------------------------------------------------------------------
SIG_FLOW_SRCS := +incdir+rtl/include rtl/sig/pkg/macl_sig_pkg.sv -f rtl/common/common.f \
                 -f rtl/sig/frontend/frontend.f -f rtl/sig/events/events.f \
                 dv/sig/formal/macl_sig_flow_sva.sv dv/sig/formal/tb_sig_flow.sv

# Formal size
BENCHES        += sig_flow
sig_flow_TOP   := tb_sig_flow
sig_flow_SRCS  := $(SIG_FLOW_SRCS)
sig_flow_FLAGS := -GBeatBytes=2
sig_flow_DEPS  := dv/sig/formal/macl_sig_flow_sva.sv dv/sig/formal/tb_sig_flow.sv

# Shipped size
BENCHES             += sig_flow_full
sig_flow_full_TOP   := tb_sig_flow
sig_flow_full_SRCS  := $(SIG_FLOW_SRCS)
sig_flow_full_FLAGS := -GBeatBytes=8
sig_flow_full_DEPS  := dv/sig/formal/macl_sig_flow_sva.sv dv/sig/formal/tb_sig_flow.sv

TESTS += sig_flow:random:1 sig_flow:random:2 sig_flow_full:random:3
