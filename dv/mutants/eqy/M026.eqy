[gold]
read_slang -DGZWS_VARIANT=0 ../../../../rtl/gzws_pkg.sv ../../../../rtl/gzws_rr_arbiter.sv ../../../../rtl/gzws_scheduler.sv --top gzws_scheduler
prep -top gzws_scheduler
memory_map
opt_clean

[gate]
read_slang -DGZWS_VARIANT=0 ../../../../rtl/gzws_pkg.sv ../../../../rtl/gzws_rr_arbiter.sv gate.sv --top gzws_scheduler
prep -top gzws_scheduler
memory_map
opt_clean

[strategy sat]
use sat
