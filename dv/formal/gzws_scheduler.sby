[tasks]
invariants
cover

[options]
invariants: mode prove
invariants: depth 4
cover: mode cover
cover: depth 30
timeout 1200

[engines]
invariants: smtbmc yices
cover: smtbmc boolector

[script]
invariants: read_slang -D FORMAL -G GROUP_WAIT_LIMIT=4 -G CREDIT_WAIT_LIMIT=2 -D GZWS_RETURN_BOUND=2 -D GZWS_POP_BOUND=2 -G GROUP_SIZE=2 -f sizes.f gzws_pkg.sv gzws_rr_arbiter.sv gzws_scheduler.sv gzws_scheduler_bound_checker.sv gzws_scheduler_formal.sv --top gzws_scheduler_formal
cover: read_slang -D FORMAL -G GROUP_WAIT_LIMIT=4 -G CREDIT_WAIT_LIMIT=2 -D GZWS_RETURN_BOUND=2 -D GZWS_POP_BOUND=2 -G GROUP_SIZE=2 -f sizes.f gzws_pkg.sv gzws_rr_arbiter.sv gzws_scheduler.sv gzws_scheduler_bound_checker.sv gzws_scheduler_formal.sv --top gzws_scheduler_formal
prep -top gzws_scheduler_formal
flatten
invariants: chformal -remove c:m_* c:*.m_* c:s_* c:*.s_* c:a_*
cover: chformal -remove c:l_* c:*.l_* c:m_* c:*.m_* c:s_* c:*.s_* c:a_*
memory_map
opt -fast

[files]
dv/formal/sizes.f
rtl/gzws_pkg.sv
rtl/gzws_rr_arbiter.sv
rtl/gzws_types.svh
rtl/gzws_scheduler.sv
dv/checkers/gzws_scheduler_bound_checker.sv
dv/formal/gzws_scheduler_formal.sv
