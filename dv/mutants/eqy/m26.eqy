# m26: an out-of-range write to the pad registers is dropped
[gold]
read_slang -D SYNTHESIS -I @ROOT@/rtl/include @ROOT@/rtl/pkg/macl_pkg.sv @GOLD@ --top macl_prio_enc -G Width=64
prep -top macl_prio_enc

[gate]
read_slang -D SYNTHESIS -I @ROOT@/rtl/include @ROOT@/rtl/pkg/macl_pkg.sv @GATE@ --top macl_prio_enc -G Width=64
prep -top macl_prio_enc

[strategy sby]
use sby
depth 10
engine smtbmc yices
