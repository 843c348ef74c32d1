# m36: the extra loop pass past the queue end writes no bit of any vector
# The submodules are boxed, because the mutated line is in the engine's own
# logic. Their outputs are then free and equal on both sides, and their
# inputs are compared, which is stricter than comparing the whole engine.
[gold]
read_slang -D SYNTHESIS -I @ROOT@/rtl/include -f @GOLD_F@ --top macl_update_engine --keep-hierarchy -G RulesPerModule=2 -G V4Strides=3 -G V6Strides=6 -G QueueDepth=4
blackbox macl_delay* macl_override* macl_readback* macl_writeback*
prep -top macl_update_engine
opt_clean

[gate]
read_slang -D SYNTHESIS -I @ROOT@/rtl/include -f @GATE_F@ --top macl_update_engine --keep-hierarchy -G RulesPerModule=2 -G V4Strides=3 -G V6Strides=6 -G QueueDepth=4
blackbox macl_delay* macl_override* macl_readback* macl_writeback*
prep -top macl_update_engine
opt_clean

# One partition, as a partition per net takes hours on this module
[collect *]
group *

[strategy simple]
use sat
depth 2
