rtl/common/svr_pkg.sv
rtl/common/svr_rst_sync.sv
rtl/common/svr_fifo.sv
rtl/common/svr_rr_arb.sv
rtl/common/svr_ram_1p.sv
rtl/common/svr_ram_1r1w.sv
