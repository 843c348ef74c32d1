# ============================================================================
# update.mk
# Top-level bench of the update engine and control path
# ============================================================================

UPD_TB := dv/model/macl_model_pkg.sv \
          dv/tb/macl_tb_if.sv \
          dv/tb/macl_tb_pkg.sv \
          dv/tb/macl_tb_backdoor.sv \
          dv/tb/update/macl_upd_pkg.sv \
          dv/tb/update/tb_update.sv
UPD_C  := dv/model/macl_model.c \
          dv/tb/update/macl_regs_dpi.c

BENCHES   += upd
upd_TOP   := tb_update
upd_SRCS   = -f rtl/macl.f $(UPD_TB) $(abspath $(UPD_C)) \
             -CFLAGS -I$(abspath sw) -CFLAGS -I$(abspath dv/model) $(BIND_SRCS)
upd_FLAGS := dv/coverage/coverage_top.vlt --output-split-cfuncs 5000
upd_DEPS  := $(UPD_TB) $(UPD_C) dv/model/macl_model.h sw/macl_regs.h \
             $(wildcard dv/tb/*.svh) \
             dv/tb/update/macl_upd_regs_tests.svh \
             dv/tb/update/macl_upd_window_tests.svh

# A netlist run compiles these sources, without the backdoor and the bound
# checkers, with +define+MACL_NETLIST and the netlist's size as -G
# parameters, and runs +TEST=netlist only.
UPD_NETLIST_TB := $(filter-out dv/tb/macl_tb_backdoor.sv,$(UPD_TB))

UPD_TESTS := regmap:1 saturate:2 burst4:3 read_v6_write:4 mixed_catchall:5 \
             random_gaps:6 random_gaps:16 commit_shadow:7 read_twice:8 \
             bank_switch:9 errors:10 readback_fields:11 delete_action:12 \
             read_mode_write:13 read_supersede:14 reset_mid:15 irq:17 \
             reset_ready:18 default_action:19 netlist:20 override_race:21 \
             staging_race:22 mode_queued:23 bubbles:24 \
             action_rule:25 irq_clear_race:26 regsweep:27 axi_pace:28 \
             reset_axi:29 soak:30 read_other_row:31 mode_same:32 \
             queue_edge:33 action_unwritten:34 read_queued:35 irq_rb_race:36 \
             window_edges:48

UPD_TESTS += queue_drain:39
upd_DEPS  += dv/tb/update/macl_upd_drain_tests.svh

TESTS += $(addprefix upd:,$(UPD_TESTS))
