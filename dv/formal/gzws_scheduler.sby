[options]
mode prove
timeout 300

[engines]
abc pdr

[script]
read_slang -D FORMAL -D GZWS_GROUP_SIZE=2 -f sizes.f gzws_pkg.sv gzws_rr_arbiter.sv gzws_scheduler.sv gzws_scheduler_bound_checker.sv gzws_scheduler_formal.sv --top gzws_scheduler_formal
prep -top gzws_scheduler_formal
flatten
memory_map
opt -fast

[files]
dv/formal/sizes.f
rtl/gzws_pkg.sv
rtl/gzws_rr_arbiter.sv
rtl/gzws_scheduler.sv
dv/checkers/gzws_scheduler_bound_checker.sv
dv/formal/gzws_scheduler_formal.sv
