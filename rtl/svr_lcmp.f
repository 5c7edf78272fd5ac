rtl/lcmp/svr_lcmp_delta.sv
rtl/lcmp/svr_lcmp_fit.sv
rtl/lcmp/svr_lcmp_pack.sv
rtl/lcmp/svr_lcmp.sv
