[tasks]
r
c

[options]
mode bmc
depth 13

[engines]
abc bmc3

[script]
r: read_slang -D FORMAL -D GZWS_VARIANT=0 -f sizes.f gzws_pkg.sv gzws_former.sv gzws_top_formal_checker.sv gzws_former_formal.sv --top gzws_former_formal
c: read_slang -D FORMAL -D GZWS_VARIANT=1 -f sizes.f gzws_pkg.sv gzws_former.sv gzws_top_formal_checker.sv gzws_former_formal.sv --top gzws_former_formal
prep -top gzws_former_formal
flatten
memory_map
opt -fast

[files]
dv/formal/sizes.f
rtl/gzws_pkg.sv
rtl/gzws_former.sv
dv/checkers/gzws_top_formal_checker.sv
dv/formal/gzws_former_formal.sv
