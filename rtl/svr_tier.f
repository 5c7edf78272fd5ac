rtl/tier/svr_tier_pkg.sv
rtl/tier/svr_tier_arb2.sv
rtl/tier/svr_tier_promo.sv
rtl/tier/svr_tier_ring_buf.sv
rtl/tier/svr_tier_ring_req.sv
rtl/tier/svr_tier_ring.sv
rtl/tier/svr_tier_rearm.sv
rtl/tier/svr_tier_sweep.sv
rtl/tier/svr_tier.sv
