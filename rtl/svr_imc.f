-f rtl/svr_common.f
-f rtl/svr_hif.f
-f rtl/svr_csr.f
-f rtl/svr_mdc.f
-f rtl/svr_lcmp.f
-f rtl/svr_ldec.f
-f rtl/svr_msch.f
rtl/svr_imc.sv
