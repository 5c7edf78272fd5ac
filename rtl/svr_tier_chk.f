rtl/tier/svr_tier_chk.sv
rtl/tier/svr_tier_ring_chk.sv
rtl/tier/svr_tier_sweep_chk.sv
