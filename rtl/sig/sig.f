+incdir+rtl/include
rtl/sig/pkg/macl_sig_pkg.sv
-f rtl/common/common.f
-f rtl/sig/frontend/frontend.f
-f rtl/sig/hash/hash.f
-f rtl/sig/index/index.f
-f rtl/sig/verify/verify.f
-f rtl/sig/events/events.f
-f rtl/sig/csr/csr.f
rtl/sig/top/macl_sig_top.sv
