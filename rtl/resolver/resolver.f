rtl/resolver/macl_resolver.sv
