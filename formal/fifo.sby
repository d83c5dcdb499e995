# unbounded, abc pdr
[tasks]
depth1
depth3
depth4

[options]
mode prove

[engines]
abc pdr

[script]
depth1: read_slang -D SYNTHESIS -G Depth=1 --top atd_fv_fifo atd_fifo.sv atd_fv_fifo.sv
depth3: read_slang -D SYNTHESIS -G Depth=3 --top atd_fv_fifo atd_fifo.sv atd_fv_fifo.sv
depth4: read_slang -D SYNTHESIS -G Depth=4 --top atd_fv_fifo atd_fifo.sv atd_fv_fifo.sv
prep -top atd_fv_fifo

[files]
rtl/include/atd_assert.svh
rtl/common/atd_fifo.sv
formal/atd_fv_fifo.sv
