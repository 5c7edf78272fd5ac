rtl/rpk/svr_rpk.sv
