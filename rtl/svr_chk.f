-f rtl/svr_common_chk.f
rtl/hif/svr_hif_chk.sv
rtl/csr/svr_csr_chk.sv
rtl/mdc/svr_mdc_chk.sv
rtl/mdc/svr_mdc_data_chk.sv
rtl/mdc/svr_mdc_mshr_chk.sv
rtl/msch/svr_msch_chk.sv
rtl/lcmp/svr_lcmp_chk.sv
rtl/ldec/svr_ldec_chk.sv
rtl/mdc/svr_mdc_wb_chk.sv
rtl/mdc/svr_mdc_int_chk.sv
