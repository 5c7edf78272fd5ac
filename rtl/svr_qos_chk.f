rtl/qos/svr_qos_chk.sv
