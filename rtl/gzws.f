+incdir+rtl
rtl/gzws_pkg.sv
rtl/gzws_ram_1rw.sv
rtl/gzws_rr_arbiter.sv
rtl/gzws_rr_pick.sv
rtl/gzws_fifo.sv
rtl/gzws_launch.sv
rtl/gzws_ibuf.sv
rtl/gzws_scheduler.sv
rtl/gzws_scoreboard.sv
rtl/gzws_subwarp_count.sv
rtl/gzws_reconv_stack.sv
rtl/gzws_reconv_barrier.sv
rtl/gzws_reconv_merge.sv
rtl/gzws_reconv_report.sv
rtl/gzws_reconv.sv
rtl/gzws_former.sv
rtl/gzws_collector.sv
rtl/gzws_bank_arbiter.sv
rtl/gzws_regfile.sv
rtl/gzws_operand.sv
rtl/gzws_dispatch.sv
rtl/gzws_write_slots.sv
rtl/gzws_writeback.sv
rtl/gzws_csr.sv
rtl/gzws_top.sv
