[gold]
read_slang -I ../../../../rtl -G NUM_WARPS=16 -G WARP_WIDTH=64 -G NUM_LANES=16 -G NUM_REGS=64 -G GROUP_SIZE=16 -G GROUP_WAIT_LIMIT=64 -G CREDIT_WAIT_LIMIT=16 ../../../../rtl/gzws_pkg.sv ../../../../rtl/gzws_rr_arbiter.sv ../../../../rtl/gzws_scheduler.sv --top gzws_scheduler
prep -top gzws_scheduler
memory_map
opt_clean

[gate]
read_slang -I ../../../../rtl -G NUM_WARPS=16 -G WARP_WIDTH=64 -G NUM_LANES=16 -G NUM_REGS=64 -G GROUP_SIZE=16 -G GROUP_WAIT_LIMIT=64 -G CREDIT_WAIT_LIMIT=16 ../../../../rtl/gzws_pkg.sv ../../../../rtl/gzws_rr_arbiter.sv gate.sv --top gzws_scheduler
prep -top gzws_scheduler
memory_map
opt_clean

[strategy sat]
use sat
