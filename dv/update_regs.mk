# ============================================================================
# update_regs.mk
# Register, AXI and reset tests of the update bench
# ============================================================================

# index_range needs indices of 4R and more, so it runs at 128 rules per
# module only.
TESTS += upd:error_code:31 \
         upd:readback_states:32 \
         upd:reset_regs:33 \
         upd:axi_order:34 \
         upd:write_timing:35 \
         upd_small:index_range:36 \
         upd:shadow_after_b:37

upd_DEPS += dv/tb/update/macl_upd_shadow_tests.svh
