rtl/csr/svr_csr_pkg.sv
rtl/csr/svr_csr_err.sv
rtl/csr/svr_csr_cnt.sv
rtl/csr/svr_csr_part.sv
rtl/csr/svr_csr_cmd.sv
rtl/csr/svr_csr.sv
