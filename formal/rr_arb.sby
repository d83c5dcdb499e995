# unbounded, abc pdr
[tasks]
req2
req3
req5
req8

[options]
mode prove

[engines]
abc pdr

[script]
req2: read_slang -D SYNTHESIS -G NumReq=2 --top atd_fv_rr_arb atd_rr_arb.sv atd_fv_rr_arb.sv
req3: read_slang -D SYNTHESIS -G NumReq=3 --top atd_fv_rr_arb atd_rr_arb.sv atd_fv_rr_arb.sv
req5: read_slang -D SYNTHESIS -G NumReq=5 --top atd_fv_rr_arb atd_rr_arb.sv atd_fv_rr_arb.sv
req8: read_slang -D SYNTHESIS -G NumReq=8 --top atd_fv_rr_arb atd_rr_arb.sv atd_fv_rr_arb.sv
prep -top atd_fv_rr_arb

[files]
rtl/include/atd_assert.svh
rtl/common/atd_rr_arb.sv
formal/atd_fv_rr_arb.sv
