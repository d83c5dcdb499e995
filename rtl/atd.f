+incdir+rtl/include
rtl/pkg/atd_pkg.sv
rtl/wrap/atd_ram_sp.sv
rtl/wrap/atd_ram_1r1w.sv
rtl/wrap/atd_rst_sync.sv
rtl/common/atd_fifo.sv
rtl/common/atd_rr_arb.sv
rtl/ctrl/atd_seg_calc.sv
rtl/in/atd_in_cond.sv
rtl/in/atd_in_len.sv
rtl/in/atd_in_frame.sv
rtl/in/atd_depuncture.sv
rtl/in/atd_chan_mem.sv
rtl/in/atd_in_stage.sv
rtl/ilv/atd_ilv_load.sv
rtl/ilv/atd_ilv.sv
rtl/xmem/atd_xmem_bank.sv
rtl/xmem/atd_xmem_rd_net.sv
rtl/xmem/atd_xmem_wr_net.sv
rtl/xmem/atd_xmem.sv
rtl/ctrl/atd_crc.sv
rtl/ctrl/atd_iter_ctrl.sv
rtl/out/atd_out_stage.sv
rtl/siso/atd_siso_pkg.sv
rtl/siso/atd_maxstar.sv
rtl/siso/atd_acs.sv
rtl/siso/atd_llr_tree.sv
rtl/siso/atd_bmu.sv
rtl/siso/atd_tail.sv
rtl/siso/atd_bound_store.sv
rtl/siso/atd_siso_wbuf.sv
rtl/siso/atd_siso_ctrl.sv
rtl/siso/atd_ext_out.sv
rtl/siso/atd_siso.sv
rtl/regs/atd_desc_queue.sv
rtl/regs/atd_regs.sv
rtl/top/atd_top.sv
