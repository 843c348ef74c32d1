# ============================================================================
# top.mk
# Top-level bench with the reference model
# ============================================================================

BENCHES   += top
top_TOP   := tb_top
top_SRCS   = -f rtl/macl.f dv/model/macl_model_pkg.sv dv/tb/macl_tb_if.sv \
             dv/tb/macl_tb_pkg.sv dv/tb/macl_tb_backdoor.sv dv/tb/tb_top.sv \
             dv/model/macl_model.c $(BIND_SRCS)
top_FLAGS := -Wno-MULTIDRIVEN --output-split-cfuncs 5000
top_DEPS  := dv/model/macl_model.h

# Directed
TESTS += top:selfcheck:1
TESTS += top:empty:11
TESTS += top:prefix:12
TESTS += top:full_range:13
TESTS += top:multi_checker:14
TESTS += top:all_match:15
TESTS += top:index_edges:16
TESTS += top:mixed:17
TESTS += top:reset:18
TESTS += top:reset:19
TESTS += top:bank_switch:20
TESTS += top:key_types:30

# Random, full tables, front door
TESTS += top:random_full:21
TESTS += top:random_full:22
TESTS += top:mixed:28
TESTS += top:latency:23
TESTS += top:throughput:24
TESTS += top:throughput:29
TESTS += top:stall:25
TESTS += top:frontdoor_v4:26
TESTS += top:frontdoor_v6:27
