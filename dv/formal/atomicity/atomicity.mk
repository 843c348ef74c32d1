# ============================================================================
# atomicity.mk
# Update atomicity checkers for the top-level benches
# ============================================================================

BIND_SRCS += dv/formal/atomicity/macl_atomicity_model.sv \
             dv/formal/atomicity/macl_atomicity_sva.sv \
             dv/formal/atomicity/macl_atomicity_state_sva.sv \
             dv/formal/atomicity/macl_atomicity_slice_sva.sv
