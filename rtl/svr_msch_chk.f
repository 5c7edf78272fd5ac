rtl/msch/svr_msch_chk.sv
rtl/msch/svr_msch_age_chk.sv
