rtl/ldec/svr_ldec_pkg.sv
rtl/ldec/svr_ldec_psum.sv
rtl/ldec/svr_ldec_wram.sv
rtl/ldec/svr_ldec_form.sv
rtl/ldec/svr_ldec_locate.sv
rtl/ldec/svr_ldec_unpack.sv
rtl/ldec/svr_ldec_expand.sv
rtl/ldec/svr_ldec_return.sv
rtl/ldec/svr_ldec.sv
