# unbounded, k-induction of depth 3 with the strengthening in FV_INDUCTION
[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D FV_INDUCTION -G NumEngines=2 -G BankDepth=4 -G ReqDepth=4 -G CommitBound=11 -G AcceptBound=2 --top atd_fv_xmem_wr_net atd_pkg.sv atd_fifo.sv atd_rr_arb.sv atd_xmem_wr_net.sv atd_fv_xmem_wr_net.sv
prep -top atd_fv_xmem_wr_net

[files]
rtl/include/atd_assert.svh
rtl/pkg/atd_pkg.sv
rtl/common/atd_fifo.sv
rtl/common/atd_rr_arb.sv
rtl/xmem/atd_xmem_wr_net.sv
formal/atd_fv_xmem_wr_net.sv
