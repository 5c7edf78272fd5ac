rtl/alloc/svr_alloc_chk.sv
rtl/alloc/svr_alloc_acct_chk.sv
rtl/alloc/svr_alloc_pool_chk.sv
rtl/alloc/svr_alloc_stack_chk.sv
