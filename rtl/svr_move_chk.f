rtl/move/svr_copy_chk.sv
rtl/move/svr_copy_rd_chk.sv
rtl/rpk/svr_rpk_chk.sv
