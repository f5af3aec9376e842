+incdir+rtl
rtl/gzws_pkg.sv
rtl/gzws_lsu_pkg.sv
rtl/gzws_ram_1rw.sv
rtl/gzws_rr_arbiter.sv
rtl/gzws_fifo.sv
rtl/gzws_lsu_addr.sv
rtl/gzws_lsu_coalesce.sv
rtl/gzws_lsu_tags.sv
rtl/gzws_lsu_mshr.sv
rtl/gzws_lsu_fill.sv
rtl/gzws_lsu_data.sv
rtl/gzws_lsu_gather.sv
rtl/gzws_lsu_memq.sv
rtl/gzws_lsu_csr.sv
rtl/gzws_lsu.sv
