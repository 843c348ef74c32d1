# m36: the extra loop pass past the queue end writes no bit of any vector
[gold]
read_slang -D SYNTHESIS -I @ROOT@/rtl/include -f @GOLD_F@ --top macl_update_engine -G RulesPerModule=2 -G V4Strides=3 -G V6Strides=6 -G QueueDepth=4
prep -top macl_update_engine
flatten
opt_clean

[gate]
read_slang -D SYNTHESIS -I @ROOT@/rtl/include -f @GATE_F@ --top macl_update_engine -G RulesPerModule=2 -G V4Strides=3 -G V6Strides=6 -G QueueDepth=4
prep -top macl_update_engine
flatten
opt_clean

# One partition: the two netlists differ in no matched entity, and a
# partition per entity takes hours on this module
[collect *]
group *

[strategy simple]
use sat
depth 2
