[gold]
read_slang -I ../../../../rtl ../../../../rtl/gzws_pkg.sv ../../../../rtl/gzws_lsu_pkg.sv ../../../../rtl/gzws_lsu_coalesce.sv --top gzws_lsu_coalesce
prep -top gzws_lsu_coalesce
memory_map
opt_clean

[gate]
read_slang -I ../../../../rtl ../../../../rtl/gzws_pkg.sv ../../../../rtl/gzws_lsu_pkg.sv gate.sv --top gzws_lsu_coalesce
prep -top gzws_lsu_coalesce
memory_map
opt_clean

[strategy sat]
use sat
