# ============================================================================
# top.mk
# Top-level bench with the reference model
# ============================================================================

BENCHES   += top
top_TOP   := tb_top
top_SRCS   = -f rtl/macl.f dv/model/macl_model_pkg.sv dv/tb/macl_tb_if.sv \
             dv/tb/macl_tb_pkg.sv dv/tb/macl_tb_backdoor.sv dv/tb/tb_top.sv \
             dv/model/macl_model.c $(BIND_SRCS)
top_FLAGS := -Wno-MULTIDRIVEN --output-split-cfuncs 5000 dv/coverage/coverage_top.vlt
top_DEPS  := dv/model/macl_model.h $(wildcard dv/tb/*.svh dv/tb/tests/*.svh)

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

# Ports, checkers, bank-mode pairs and commands at the index edges
TESTS += top:credits:41
TESTS += top:checker_edges:42
TESTS += top:v6_full:43
TESTS += top:mixed_reverse:44
TESTS += top:switch_back:45
TESTS += top:field_bits:46
TESTS += top:override_mix:47
TESTS += top:withdraw:49
TESTS += top:soak:76
TESTS += top:all_match_v6:80
TESTS += top:reset_state:81
TESTS += top:ignored_bits:82
TESTS += top:switch_v6:83
TESTS += top:readback_load:84
TESTS += top:commit_then_write:85
TESTS += top:shadow_after_b:86
TESTS += top:bubble_reset:87

# ----------------------------------------------------------------------------
# Macro models at 256 rules per module
# ----------------------------------------------------------------------------
# Every table is loaded through the front door, because the behavioral arrays
# that the backdoor writes are not built here.
BENCHES         += top_macro
top_macro_TOP   := tb_top
top_macro_SRCS   = -f rtl/models/models.f $(top_SRCS)
top_macro_FLAGS := $(top_FLAGS) +incdir+rtl/include +define+MACL_MACRO_MODELS \
                   -GRulesPerModule=256
top_macro_DEPS  := $(top_DEPS) rtl/models/fakeregfile_64x64.sv rtl/models/fakeram7_2048x39.sv

TESTS += top_macro:frontdoor_v4:31
TESTS += top_macro:frontdoor_v6:32
TESTS += top_macro:key_types:33
TESTS += top_macro:index_edges:34
TESTS += top_macro:prefix:35
TESTS += top_macro:full_range:36
TESTS += top_macro:multi_checker:37
TESTS += top_macro:empty:38
TESTS += top_macro:bubble_reset:39
