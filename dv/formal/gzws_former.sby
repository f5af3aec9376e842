[tasks]
r_prove r prove
c_prove c prove
r_cover r cover
c_cover c cover

[options]
prove: mode prove
prove: depth 10
cover: mode cover
cover: depth 14
vcd_sim on

[engines]
smtbmc yices

[script]
r: read_slang -D FORMAL -G VARIANT=gzws_pkg::VARIANT_R -f sizes.f gzws_pkg.sv gzws_former.sv gzws_top_formal_checker.sv gzws_former_formal.sv --top gzws_former_formal
c: read_slang -D FORMAL -G VARIANT=gzws_pkg::VARIANT_C -f sizes.f gzws_pkg.sv gzws_former.sv gzws_top_formal_checker.sv gzws_former_formal.sv --top gzws_former_formal
prep -top gzws_former_formal
flatten
memory_map
opt -fast

[files]
dv/formal/sizes.f
rtl/gzws_pkg.sv
rtl/gzws_types.svh
rtl/gzws_former.sv
dv/checkers/gzws_top_formal_checker.sv
dv/formal/gzws_former_lemmas.svh
dv/formal/gzws_former_formal.sv
