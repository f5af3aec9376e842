# opt_dff replaces the group register of the gate, reset to every warp and never
# loaded with one group, by that constant, so it matches the original's tie-off
[gold]
read_slang -DGZWS_VARIANT=0 ../../../../rtl/gzws_pkg.sv ../../../../rtl/gzws_rr_arbiter.sv ../../../../rtl/gzws_scheduler.sv --top gzws_scheduler
prep -top gzws_scheduler
memory_map
opt -full
opt_dff -sat
opt_clean

[gate]
read_slang -DGZWS_VARIANT=0 ../../../../rtl/gzws_pkg.sv ../../../../rtl/gzws_rr_arbiter.sv gate.sv --top gzws_scheduler
prep -top gzws_scheduler
memory_map
opt -full
opt_dff -sat
opt_clean

[strategy sat]
use sat
