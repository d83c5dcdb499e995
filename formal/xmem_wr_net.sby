# two: unbounded, k-induction of depth 3 with the strengthening in FV_INDUCTION
# four: bounded, bmc of depth 6
# order, four_prove, count4, eight_prove: unbounded, k-induction of depth 1 with the
# strengthening in FV_INDUCTION, count4 and eight_prove with bitwuzla
# the eight-engine tasks took 3 to 10 minutes here, longer under load, so they get 30 minutes
[tasks]
two
four
order
four_prove
count4: bitwuzla
eight_prove: bitwuzla

[options]
two: mode prove
two: depth 3
four: mode bmc
four: depth 6
order: mode prove
order: depth 1
order: timeout 600
four_prove: mode prove
four_prove: depth 1
four_prove: timeout 600
count4: mode prove
count4: depth 1
count4: timeout 600
eight_prove: mode prove
eight_prove: depth 1
eight_prove: timeout 1800

[engines]
~bitwuzla: smtbmc yices
bitwuzla: smtbmc bitwuzla

[script]
two: read_slang -D SYNTHESIS -D FV_INDUCTION -D FV_ONCE -D FV_BOUND -D FV_COUNT -G NumEngines=2 -G BankDepth=4 -G ReqDepth=4 -G CommitBound=11 -G AcceptBound=2 --top atd_fv_xmem_wr_net atd_pkg.sv atd_fifo.sv atd_rr_arb.sv atd_xmem_wr_net.sv atd_fv_xmem_wr_net.sv
four: read_slang -D SYNTHESIS -D FV_ONCE -G NumEngines=4 -G BankDepth=4 -G ReqDepth=4 --top atd_fv_xmem_wr_net atd_pkg.sv atd_fifo.sv atd_rr_arb.sv atd_xmem_wr_net.sv atd_fv_xmem_wr_net.sv
order: read_slang -D SYNTHESIS -D FV_INDUCTION -D FV_ONCE -D FV_ORDER -G NumEngines=2 -G BankDepth=4 -G ReqDepth=4 --top atd_fv_xmem_wr_net atd_pkg.sv atd_fifo.sv atd_rr_arb.sv atd_xmem_wr_net.sv atd_fv_xmem_wr_net.sv
four_prove: read_slang -D SYNTHESIS -D FV_INDUCTION -D FV_ONCE -D FV_ORDER -D FV_BOUND -G NumEngines=4 -G BankDepth=4 -G ReqDepth=4 -G CommitBound=21 -G AcceptBound=4 --top atd_fv_xmem_wr_net atd_pkg.sv atd_fifo.sv atd_rr_arb.sv atd_xmem_wr_net.sv atd_fv_xmem_wr_net.sv
count4: read_slang -D SYNTHESIS -D FV_INDUCTION -D FV_COUNT -G NumEngines=4 -G BankDepth=4 -G ReqDepth=4 --top atd_fv_xmem_wr_net atd_pkg.sv atd_fifo.sv atd_rr_arb.sv atd_xmem_wr_net.sv atd_fv_xmem_wr_net.sv
eight_prove: read_slang -D SYNTHESIS -D FV_INDUCTION -D FV_ONCE -D FV_ORDER -D FV_BOUND -G NumEngines=8 -G BankDepth=4 -G ReqDepth=4 -G CommitBound=41 -G AcceptBound=8 --top atd_fv_xmem_wr_net atd_pkg.sv atd_fifo.sv atd_rr_arb.sv atd_xmem_wr_net.sv atd_fv_xmem_wr_net.sv
prep -top atd_fv_xmem_wr_net

[files]
rtl/include/atd_assert.svh
rtl/pkg/atd_pkg.sv
rtl/common/atd_fifo.sv
rtl/common/atd_rr_arb.sv
rtl/xmem/atd_xmem_wr_net.sv
formal/atd_fv_xmem_wr_net.sv
