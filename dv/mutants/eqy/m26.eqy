# m26: an out-of-range write to the pad registers is dropped
# Width 64 is the smallest encoder with a pad stage (Stages 4). The shipped
# 1,024-bit encoder has none, so the line is not elaborated there.
[gold]
read_slang -D SYNTHESIS -I @ROOT@/rtl/include @ROOT@/rtl/pkg/macl_pkg.sv @GOLD@ --top macl_prio_enc -G Width=64
prep -top macl_prio_enc

[gate]
read_slang -D SYNTHESIS -I @ROOT@/rtl/include @ROOT@/rtl/pkg/macl_pkg.sv @GATE@ --top macl_prio_enc -G Width=64
prep -top macl_prio_enc

# One partition. A partition per matched net runs sby several hundred times.
[collect *]
group *

[strategy simple]
use sat
depth 2
