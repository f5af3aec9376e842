[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 22

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -G VARIANT=gzws_pkg::VARIANT_C -f sizes.f gzws_pkg.sv gzws_rr_arbiter.sv gzws_rr_pick.sv gzws_ram_1rw_tracked.sv gzws_subwarp_count.sv gzws_reconv_stack.sv gzws_reconv_barrier.sv gzws_reconv_merge.sv gzws_reconv_report.sv gzws_reconv.sv gzws_reconv_mask_checker.sv gzws_reconv_formal.sv --top gzws_reconv_formal
prep -top gzws_reconv_formal
flatten
memory_map
setundef -undriven -anyseq
opt -fast

[files]
dv/formal/sizes.f
rtl/gzws_pkg.sv
rtl/gzws_rr_arbiter.sv
rtl/gzws_rr_pick.sv
dv/formal/gzws_ram_1rw_tracked.sv
rtl/gzws_types.svh
rtl/gzws_subwarp_count.sv
rtl/gzws_reconv_stack.sv
rtl/gzws_reconv_barrier.sv
rtl/gzws_reconv_merge.sv
rtl/gzws_reconv_report.sv
rtl/gzws_reconv.sv
dv/checkers/gzws_reconv_mask_checker.sv
dv/formal/gzws_reconv_formal.sv
