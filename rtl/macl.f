+incdir+rtl/include
rtl/pkg/macl_pkg.sv
-f rtl/common/common.f
-f rtl/frontend/frontend.f
-f rtl/range/range.f
-f rtl/table/table.f
-f rtl/reduce/reduce.f
-f rtl/resolver/resolver.f
-f rtl/update/update.f
-f rtl/csr/csr.f
rtl/top/macl_top.sv
