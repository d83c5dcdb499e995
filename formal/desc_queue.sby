# unbounded, abc pdr
[tasks]
order
bound

[options]
mode prove

[engines]
abc pdr

[script]
order: read_slang -D SYNTHESIS -G Depth=2 --top atd_fv_desc_queue atd_pkg.sv atd_desc_queue.sv atd_fv_desc_queue.sv
bound: read_slang -D SYNTHESIS -D FV_BOUND -G Depth=3 -G LeaveBound=3 --top atd_fv_desc_queue atd_pkg.sv atd_desc_queue.sv atd_fv_desc_queue.sv
prep -top atd_fv_desc_queue

[files]
rtl/include/atd_assert.svh
rtl/pkg/atd_pkg.sv
rtl/regs/atd_desc_queue.sv
formal/atd_fv_desc_queue.sv
