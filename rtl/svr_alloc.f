rtl/alloc/svr_alloc_pkg.sv
rtl/alloc/svr_alloc_stack.sv
rtl/alloc/svr_alloc_acct.sv
rtl/alloc/svr_alloc_pool.sv
rtl/alloc/svr_alloc_free.sv
rtl/alloc/svr_alloc.sv
