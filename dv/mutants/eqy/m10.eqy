# m10: extra table reads of a bank the lookup does not search; the reduction
# zeroes such a bank, so the block's outputs are unchanged
[gold]
read_slang -D SYNTHESIS -I @ROOT@/rtl/include -f @GOLD_F@ --top macl_top -G RulesPerModule=2 -G V4Strides=3 -G V6Strides=6 -G BubbleSpacing=4
prep -top macl_top
flatten
memory -nomap

[gate]
read_slang -D SYNTHESIS -I @ROOT@/rtl/include -f @GATE_F@ --top macl_top -G RulesPerModule=2 -G V4Strides=3 -G V6Strides=6 -G BubbleSpacing=4
prep -top macl_top
flatten
memory -nomap

[strategy sby]
use sby
depth 20
engine smtbmc yices
