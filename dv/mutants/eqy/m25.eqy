# reset value of a hit flag that is only read together with the lookup's valid bit
[gold]
read_slang -D SYNTHESIS -I @ROOT@/rtl/include @ROOT@/rtl/pkg/macl_pkg.sv @ROOT@/rtl/common/macl_fifo.sv @ROOT@/rtl/common/macl_ram_1rw.sv @GOLD@ --top macl_resolver -G RulesPerModule=2
prep -top macl_resolver
flatten
memory -nomap

[gate]
read_slang -D SYNTHESIS -I @ROOT@/rtl/include @ROOT@/rtl/pkg/macl_pkg.sv @ROOT@/rtl/common/macl_fifo.sv @ROOT@/rtl/common/macl_ram_1rw.sv @GATE@ --top macl_resolver -G RulesPerModule=2
prep -top macl_resolver
flatten
memory -nomap

[strategy sby]
use sby
depth 12
engine smtbmc yices
