# prove, prove8: unbounded, k-induction of depth 1 with the strengthening in FV_INDUCTION
# cover: bmc of depth 20 that must reach every cover
# The data memories are cut, so their read data is free in every cycle. No control decision
# of the layer processor reads them, and a free word only adds behaviours. Every task runs with
# bitwuzla, because yices took a minute or more for each bmc step past step 15.
[tasks]
prove
prove8
cover

[options]
prove: mode prove
prove: depth 1
prove8: mode prove
prove8: depth 1
cover: mode cover
cover: depth 20

[engines]
smtbmc bitwuzla

[script]
prove: read_slang -D SYNTHESIS -D FV_INDUCTION -G Lanes=4 -G LlrWidth=5 -G Flight=4 --top atd_fv_ldpc_lpu atd_ldpc_pkg.sv atd_ram_1r1w.sv atd_ldpc_rotate.sv atd_ldpc_lpu_read.sv atd_ldpc_lpu_final.sv atd_ldpc_lpu_write.sv atd_ldpc_lpu.sv atd_fv_ldpc_lpu.sv
prove8: read_slang -D SYNTHESIS -D FV_INDUCTION -G Lanes=4 -G LlrWidth=5 -G Flight=8 --top atd_fv_ldpc_lpu atd_ldpc_pkg.sv atd_ram_1r1w.sv atd_ldpc_rotate.sv atd_ldpc_lpu_read.sv atd_ldpc_lpu_final.sv atd_ldpc_lpu_write.sv atd_ldpc_lpu.sv atd_fv_ldpc_lpu.sv
cover: read_slang -D SYNTHESIS -D FV_COVER -G Lanes=4 -G LlrWidth=5 -G Flight=4 --top atd_fv_ldpc_lpu atd_ldpc_pkg.sv atd_ram_1r1w.sv atd_ldpc_rotate.sv atd_ldpc_lpu_read.sv atd_ldpc_lpu_final.sv atd_ldpc_lpu_write.sv atd_ldpc_lpu.sv atd_fv_ldpc_lpu.sv
prep -top atd_fv_ldpc_lpu
cutpoint w:u_dut.u_read.sign_rdata w:u_dut.check_rdata w:u_dut.u_write.ram_word
splitcells
opt_clean

[files]
rtl/include/atd_assert.svh
rtl/wrap/atd_ram_1r1w.sv
rtl/ldpc/atd_ldpc_pkg.sv
rtl/ldpc/atd_ldpc_rotate.sv
rtl/ldpc/atd_ldpc_lpu_read.sv
rtl/ldpc/atd_ldpc_lpu_final.sv
rtl/ldpc/atd_ldpc_lpu_write.sv
rtl/ldpc/atd_ldpc_lpu.sv
formal/atd_fv_ldpc_lpu.sv
