[tasks]
free
reset_alu

[options]
mode bmc
free: depth 44
reset_alu: depth 56
timeout 1200

[engines]
abc bmc3

[script]
free: read_slang -D FORMAL -D GZWS_GROUP_SIZE=2 -D GZWS_GROUP_WAIT_LIMIT=4 -D GZWS_CREDIT_WAIT_LIMIT=2 -G FREE_START=1 -f sizes.f gzws_pkg.sv gzws_rr_arbiter.sv gzws_scheduler.sv gzws_scheduler_bound_checker.sv gzws_scheduler_formal.sv --top gzws_scheduler_formal
reset_alu: read_slang -D FORMAL -D GZWS_GROUP_SIZE=2 -D GZWS_GROUP_WAIT_LIMIT=4 -D GZWS_CREDIT_WAIT_LIMIT=2 -G ALU_HEADS=1 -f sizes.f gzws_pkg.sv gzws_rr_arbiter.sv gzws_scheduler.sv gzws_scheduler_bound_checker.sv gzws_scheduler_formal.sv --top gzws_scheduler_formal
prep -top gzws_scheduler_formal
flatten
free: chformal -assert2assume c:l_* c:*.l_*
reset_alu: chformal -remove c:l_* c:*.l_*
memory_map
opt -fast

[files]
dv/formal/sizes.f
rtl/gzws_pkg.sv
rtl/gzws_rr_arbiter.sv
rtl/gzws_scheduler.sv
dv/checkers/gzws_scheduler_bound_checker.sv
dv/formal/gzws_scheduler_formal.sv
