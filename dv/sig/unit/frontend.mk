# ============================================================================
# frontend.mk
# Unit bench of the signature front end
# ============================================================================

FRONTEND_TB := $(SIG_UNIT_COMMON) dv/sig/unit/frontend/tb_sig_frontend_harness.sv \
               dv/sig/unit/frontend/tb_sig_frontend.sv

# Shipped width with 32 credits, formal width with 4
BENCHES        += frontend
frontend_TOP   := tb_sig_frontend
frontend_SRCS  := +incdir+rtl/include rtl/sig/pkg/macl_sig_pkg.sv \
                  -f rtl/sig/frontend/frontend.f $(FRONTEND_TB)
frontend_FLAGS :=
frontend_DEPS  := $(FRONTEND_TB) rtl/sig/pkg/macl_sig_pkg.sv rtl/sig/frontend/frontend.f \
                  $(shell cat rtl/sig/frontend/frontend.f 2> /dev/null)

TESTS += frontend:random:1 frontend:random:2
TESTS += frontend:framing:3 frontend:long:4 frontend:drain:5
TESTS += frontend:starve:6 frontend:reset:7 frontend:reset:8
