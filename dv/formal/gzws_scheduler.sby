[tasks]
invariants
bounded
cover

[options]
invariants: mode prove
invariants: depth 4
bounded: mode bmc
bounded: depth 48
cover: mode cover
cover: depth 30
timeout 1800

[engines]
invariants: smtbmc yices
bounded: abc bmc3
cover: smtbmc yices

[script]
read_slang -D FORMAL -D GZWS_GROUP_SIZE=2 -D GZWS_GROUP_WAIT_LIMIT=4 -D GZWS_CREDIT_WAIT_LIMIT=2 -f sizes.f gzws_pkg.sv gzws_rr_arbiter.sv gzws_scheduler.sv gzws_scheduler_bound_checker.sv gzws_scheduler_formal.sv --top gzws_scheduler_formal
prep -top gzws_scheduler_formal
flatten
invariants: chformal -remove c:a_wait_bound
bounded: chformal -remove c:l_* c:*.l_*
cover: chformal -remove c:l_* c:*.l_*
memory_map
opt -fast

[files]
dv/formal/sizes.f
rtl/gzws_pkg.sv
rtl/gzws_rr_arbiter.sv
rtl/gzws_scheduler.sv
dv/checkers/gzws_scheduler_bound_checker.sv
dv/formal/gzws_scheduler_formal.sv
