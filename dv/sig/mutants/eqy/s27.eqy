# s27: the extra pass of the power loop rewrites log[1] only
# The 256th power of the generator is 1 again, so the pass sets power[255],
# which is never read, and log[1] to 255, which gives the same inverse of 1
# modulo 255. The table is a constant, so the proof compares two tables.
[gold]
read_slang -D SYNTHESIS -I @ROOT@/rtl/include @GOLD@ --top macl_sig_sbox
prep -top macl_sig_sbox

[gate]
read_slang -D SYNTHESIS -I @ROOT@/rtl/include @GATE@ --top macl_sig_sbox
prep -top macl_sig_sbox

[collect *]
group *

[strategy simple]
use sat
depth 2
