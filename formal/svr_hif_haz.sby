# ============================================================================
# svr_hif_haz.sby : hazard-order proof of svr_hif_haz
# ============================================================================

[tasks]
prove         pdr    rtl    small base
fault_raw     pdr    faulty small base
fault_pair    pdr    faulty small base
tight_rar     pdr    rtl    small
tight_release pdr    rtl    small
tight_retire  pdr    rtl    small
cover         smtbmc rtl    small base
bmc_large     bmc    rtl    large

[options]
pdr: mode prove
faulty: expect fail
tight_rar: expect fail
tight_release: expect fail
tight_retire: expect fail
cover: mode cover
cover: depth 16
bmc_large: mode bmc
bmc_large: depth 14

[engines]
pdr: abc pdr
smtbmc: smtbmc yices
bmc: smtbmc bitwuzla

[script]
base: read_slang -DSVR_FORMAL --top svr_hif_haz_fv svr_pkg.sv svr_hif_ffs.sv svr_hif_pick.sv svr_hif_haz.sv svr_hif_haz_prop.sv svr_hif_haz_fv.sv
tight_rar: read_slang -DSVR_FORMAL --top svr_hif_haz_fv -G RarBound=1 svr_pkg.sv svr_hif_ffs.sv svr_hif_pick.sv svr_hif_haz.sv svr_hif_haz_prop.sv svr_hif_haz_fv.sv
tight_release: read_slang -DSVR_FORMAL --top svr_hif_haz_fv -G ProgressBound=2 svr_pkg.sv svr_hif_ffs.sv svr_hif_pick.sv svr_hif_haz.sv svr_hif_haz_prop.sv svr_hif_haz_fv.sv
tight_retire: read_slang -DSVR_FORMAL --top svr_hif_haz_fv -G RetireBound=0 svr_pkg.sv svr_hif_ffs.sv svr_hif_pick.sv svr_hif_haz.sv svr_hif_haz_prop.sv svr_hif_haz_fv.sv
bmc_large: read_slang -DSVR_FORMAL --top svr_hif_haz_fv -G ProgressBound=12 -G RetireBound=3 svr_pkg.sv svr_hif_ffs.sv svr_hif_pick.sv svr_hif_haz.sv svr_hif_haz_prop.sv svr_hif_haz_fv.sv
prep -top svr_hif_haz_fv

[files]
small: build/formal/pkg/svr_pkg.sv
large: build/formal/large/pkg/svr_pkg.sv
rtl/hif/svr_hif_ffs.sv
rtl/hif/svr_hif_pick.sv
rtl: rtl/hif/svr_hif_haz.sv
fault_raw: build/formal/fault/raw/svr_hif_haz.sv
fault_pair: build/formal/fault/pair/svr_hif_haz.sv
formal/svr_hif_haz_prop.sv
formal/svr_hif_haz_fv.sv
