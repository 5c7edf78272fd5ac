rtl/hif/svr_hif_ffs.sv
rtl/hif/svr_hif_pick.sv
rtl/hif/svr_hif_dec.sv
rtl/hif/svr_hif_pool.sv
rtl/hif/svr_hif_adm.sv
rtl/hif/svr_hif_haz.sv
rtl/hif/svr_hif_rdy.sv
rtl/hif/svr_hif_frame_wait.sv
rtl/hif/svr_hif_grant.sv
rtl/hif/svr_hif_disp.sv
rtl/hif/svr_hif_rob.sv
rtl/hif/svr_hif_wbuf.sv
rtl/hif/svr_hif.sv
