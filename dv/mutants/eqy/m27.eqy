# m27: the extra mask entry read past the array end is never valid
[gold]
read_slang -D SYNTHESIS -I @ROOT@/rtl/include @ROOT@/rtl/pkg/macl_pkg.sv @ROOT@/rtl/reduce/macl_prio_enc.sv @GOLD@ --top macl_match_reduce -G RulesPerModule=4 -G V4Strides=3 -G V6Strides=6
prep -top macl_match_reduce
flatten

[gate]
read_slang -D SYNTHESIS -I @ROOT@/rtl/include @ROOT@/rtl/pkg/macl_pkg.sv @ROOT@/rtl/reduce/macl_prio_enc.sv @GATE@ --top macl_match_reduce -G RulesPerModule=4 -G V4Strides=3 -G V6Strides=6
prep -top macl_match_reduce
flatten

# One partition, which sat proves in seconds
[collect *]
group *

[strategy simple]
use sat
depth 2
