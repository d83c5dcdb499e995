# safety, bound: unbounded, k-induction of depth 3 with the strengthening in FV_INDUCTION
# accept, accept4, accept8: unbounded, k-induction of depth 3 with the strengthening in
# FV_ACCEPT_INDUCTION
# safety4, bound4, count4, safety8, bound8: unbounded, k-induction of depth 1 with the
# strengthening in FV_INDUCTION, count4, safety8 and bound8 with bitwuzla
# reach: bmc of depth 16 of the offer bound alone, one below the proved one, expected to fail
# the eight-engine tasks took 3 to 10 minutes here, longer under load, so they get 30 minutes
[tasks]
safety
bound
accept
accept4
accept8
safety4
bound4
count4: bitwuzla
safety8: bitwuzla
bound8: bitwuzla
reach

[options]
~reach: mode prove
safety: depth 3
bound: depth 3
accept: depth 3
accept4: depth 3
accept8: depth 3
safety4: depth 1
safety4: timeout 600
bound4: depth 1
bound4: timeout 600
count4: depth 1
count4: timeout 600
safety8: depth 1
safety8: timeout 1800
bound8: depth 1
bound8: timeout 1800
reach: mode bmc
reach: depth 16
reach: expect fail

[engines]
~bitwuzla: smtbmc yices
bitwuzla: smtbmc bitwuzla

[script]
safety: read_slang -D SYNTHESIS -D FV_INDUCTION -D FV_ONCE -D FV_COUNT -D FV_FLUSH -G NumEngines=2 -G BankDepth=4 --top atd_fv_xmem_rd_net atd_pkg.sv atd_fifo.sv atd_rr_arb.sv atd_xmem_rd_net.sv atd_fv_xmem_rd_net.sv
bound: read_slang -D SYNTHESIS -D FV_INDUCTION -D FV_BOUND -G NumEngines=2 -G BankDepth=4 -G ReadBound=21 --top atd_fv_xmem_rd_net atd_pkg.sv atd_fifo.sv atd_rr_arb.sv atd_xmem_rd_net.sv atd_fv_xmem_rd_net.sv
accept: read_slang -D SYNTHESIS -D FV_ACCEPT -D FV_ACCEPT_INDUCTION -G NumEngines=2 -G BankDepth=4 -G AcceptBound=4 --top atd_fv_xmem_rd_net atd_pkg.sv atd_fifo.sv atd_rr_arb.sv atd_xmem_rd_net.sv atd_fv_xmem_rd_net.sv
accept4: read_slang -D SYNTHESIS -D FV_ACCEPT -D FV_ACCEPT_INDUCTION -G NumEngines=4 -G BankDepth=4 -G AcceptBound=8 --top atd_fv_xmem_rd_net atd_pkg.sv atd_fifo.sv atd_rr_arb.sv atd_xmem_rd_net.sv atd_fv_xmem_rd_net.sv
accept8: read_slang -D SYNTHESIS -D FV_ACCEPT -D FV_ACCEPT_INDUCTION -G NumEngines=8 -G BankDepth=4 -G AcceptBound=16 --top atd_fv_xmem_rd_net atd_pkg.sv atd_fifo.sv atd_rr_arb.sv atd_xmem_rd_net.sv atd_fv_xmem_rd_net.sv
safety4: read_slang -D SYNTHESIS -D FV_INDUCTION -D FV_ONCE -D FV_FLUSH -G NumEngines=4 -G BankDepth=4 --top atd_fv_xmem_rd_net atd_pkg.sv atd_fifo.sv atd_rr_arb.sv atd_xmem_rd_net.sv atd_fv_xmem_rd_net.sv
bound4: read_slang -D SYNTHESIS -D FV_INDUCTION -D FV_BOUND -G NumEngines=4 -G BankDepth=4 -G ReadBound=39 --top atd_fv_xmem_rd_net atd_pkg.sv atd_fifo.sv atd_rr_arb.sv atd_xmem_rd_net.sv atd_fv_xmem_rd_net.sv
count4: read_slang -D SYNTHESIS -D FV_INDUCTION -D FV_COUNT -D FV_FLUSH -G NumEngines=4 -G BankDepth=4 --top atd_fv_xmem_rd_net atd_pkg.sv atd_fifo.sv atd_rr_arb.sv atd_xmem_rd_net.sv atd_fv_xmem_rd_net.sv
safety8: read_slang -D SYNTHESIS -D FV_INDUCTION -D FV_ONCE -D FV_FLUSH -G NumEngines=8 -G BankDepth=4 --top atd_fv_xmem_rd_net atd_pkg.sv atd_fifo.sv atd_rr_arb.sv atd_xmem_rd_net.sv atd_fv_xmem_rd_net.sv
bound8: read_slang -D SYNTHESIS -D FV_INDUCTION -D FV_BOUND -G NumEngines=8 -G BankDepth=4 -G ReadBound=75 --top atd_fv_xmem_rd_net atd_pkg.sv atd_fifo.sv atd_rr_arb.sv atd_xmem_rd_net.sv atd_fv_xmem_rd_net.sv
reach: read_slang -D SYNTHESIS -D FV_ACCEPT -G NumEngines=2 -G BankDepth=4 -G AcceptBound=3 --top atd_fv_xmem_rd_net atd_pkg.sv atd_fifo.sv atd_rr_arb.sv atd_xmem_rd_net.sv atd_fv_xmem_rd_net.sv
prep -top atd_fv_xmem_rd_net

[files]
rtl/include/atd_assert.svh
rtl/pkg/atd_pkg.sv
rtl/common/atd_fifo.sv
rtl/common/atd_rr_arb.sv
rtl/xmem/atd_xmem_rd_net.sv
formal/atd_fv_xmem_rd_net.sv
