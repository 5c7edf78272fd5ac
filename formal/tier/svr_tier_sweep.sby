# ============================================================================
# svr_tier_sweep.sby : rest of the undisturbed sweep
# ============================================================================

[tasks]
bmc         bmc3   rtl   base
prove       pdr    rtl
tight_rest  bmc3   rtl
tight_err   bmc3   rtl
fault_keep  bmc3   faulty keep base
fault_low   bmc3   faulty low  base
cover       smtbmc rtl   base

[options]
bmc3: mode bmc
# The only lap starts in step 4 and a bound missed shows by step 45. After
# the rest nothing moves, so depth 48 covers every run.
bmc3: depth 48
pdr: mode prove
tight_rest: expect fail
tight_err: expect fail
faulty: expect fail
cover: mode cover
cover: depth 40

[engines]
bmc3: abc bmc3
pdr: abc pdr
smtbmc: smtbmc yices

[script]
base: read_slang -DSVR_FORMAL --top svr_tier_sweep_fv svr_pkg.sv svr_tier_pkg.sv svr_tier_sweep.sv svr_tier_sweep_prop.sv svr_tier_sweep_fv.sv
prove: read_slang -DSVR_FORMAL --top svr_tier_sweep_fv -G RestCheck=0 svr_pkg.sv svr_tier_pkg.sv svr_tier_sweep.sv svr_tier_sweep_prop.sv svr_tier_sweep_fv.sv
tight_rest: read_slang -DSVR_FORMAL --top svr_tier_sweep_fv -G RestLess=1 svr_pkg.sv svr_tier_pkg.sv svr_tier_sweep.sv svr_tier_sweep_prop.sv svr_tier_sweep_fv.sv
tight_err: read_slang -DSVR_FORMAL --top svr_tier_sweep_fv -G ErrLess=1 svr_pkg.sv svr_tier_pkg.sv svr_tier_sweep.sv svr_tier_sweep_prop.sv svr_tier_sweep_fv.sv
prep -top svr_tier_sweep_fv

[files]
build/formal/tier/pkg/svr_pkg.sv
rtl/tier/svr_tier_pkg.sv
rtl: rtl/tier/svr_tier_sweep.sv
keep: build/formal/tier/fault/keep/svr_tier_sweep.sv
low: build/formal/tier/fault/low/svr_tier_sweep.sv
formal/tier/svr_tier_sweep_prop.sv
formal/tier/svr_tier_sweep_fv.sv
