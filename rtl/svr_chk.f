-f rtl/svr_common_chk.f
rtl/hif/svr_hif_chk.sv
rtl/csr/svr_csr_chk.sv
-f rtl/svr_mdc_chk.f
-f rtl/svr_msch_chk.f
rtl/lcmp/svr_lcmp_chk.sv
rtl/ldec/svr_ldec_chk.sv
-f rtl/svr_alloc_chk.f
-f rtl/svr_move_chk.f
-f rtl/svr_tier_chk.f
-f rtl/svr_qos_chk.f
