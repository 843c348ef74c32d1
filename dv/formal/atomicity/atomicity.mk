# ============================================================================
# atomicity.mk
# Update atomicity checker for the top-level benches
# ============================================================================

BIND_SRCS += dv/formal/atomicity/macl_atomicity_model.sv \
             dv/formal/atomicity/macl_atomicity_sva.sv \
             dv/formal/atomicity/macl_atomicity_state_sva.sv
