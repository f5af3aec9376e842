[tasks]
round
bound
invariants_g1
round_g1
bound_g1
cover_g1
invariants_g4
round_g4
bound_g4
cover_g4
cover_free

[options]
round: mode bmc
round: depth 26
bound: mode prove
bound: depth 3
invariants_g1: mode prove
invariants_g1: depth 4
round_g1: mode bmc
round_g1: depth 26
bound_g1: mode prove
bound_g1: depth 3
cover_g1: mode cover
cover_g1: depth 30
invariants_g4: mode prove
invariants_g4: depth 4
round_g4: mode bmc
round_g4: depth 26
bound_g4: mode prove
bound_g4: depth 3
cover_g4: mode cover
cover_g4: depth 30
cover_free: mode cover
cover_free: depth 8
timeout 1200

[engines]
round: abc bmc3
bound: smtbmc yices
invariants_g1: smtbmc yices
round_g1: abc bmc3
bound_g1: smtbmc yices
cover_g1: smtbmc boolector
invariants_g4: smtbmc yices
round_g4: abc bmc3
bound_g4: smtbmc yices
cover_g4: smtbmc boolector
cover_free: smtbmc yices

[script]
round: read_slang -D FORMAL -G GROUP_WAIT_LIMIT=4 -G CREDIT_WAIT_LIMIT=2 -D GZWS_RETURN_BOUND=2 -D GZWS_POP_BOUND=2 -G GROUP_SIZE=2 -G FREE_START=1 -f sizes.f gzws_pkg.sv gzws_rr_arbiter.sv gzws_scheduler.sv gzws_scheduler_bound_checker.sv gzws_scheduler_formal.sv --top gzws_scheduler_formal
bound: read_slang -D FORMAL -G GROUP_WAIT_LIMIT=4 -G CREDIT_WAIT_LIMIT=2 -D GZWS_RETURN_BOUND=2 -D GZWS_POP_BOUND=2 -G GROUP_SIZE=2 -f sizes.f gzws_pkg.sv gzws_rr_arbiter.sv gzws_scheduler.sv gzws_scheduler_bound_checker.sv gzws_scheduler_formal.sv --top gzws_scheduler_formal
invariants_g1: read_slang -D FORMAL -G GROUP_WAIT_LIMIT=4 -G CREDIT_WAIT_LIMIT=2 -D GZWS_RETURN_BOUND=2 -D GZWS_POP_BOUND=2 -G GROUP_SIZE=1 -f sizes.f gzws_pkg.sv gzws_rr_arbiter.sv gzws_scheduler.sv gzws_scheduler_bound_checker.sv gzws_scheduler_formal.sv --top gzws_scheduler_formal
round_g1: read_slang -D FORMAL -G GROUP_WAIT_LIMIT=4 -G CREDIT_WAIT_LIMIT=2 -D GZWS_RETURN_BOUND=2 -D GZWS_POP_BOUND=2 -G GROUP_SIZE=1 -G FREE_START=1 -f sizes.f gzws_pkg.sv gzws_rr_arbiter.sv gzws_scheduler.sv gzws_scheduler_bound_checker.sv gzws_scheduler_formal.sv --top gzws_scheduler_formal
bound_g1: read_slang -D FORMAL -G GROUP_WAIT_LIMIT=4 -G CREDIT_WAIT_LIMIT=2 -D GZWS_RETURN_BOUND=2 -D GZWS_POP_BOUND=2 -G GROUP_SIZE=1 -f sizes.f gzws_pkg.sv gzws_rr_arbiter.sv gzws_scheduler.sv gzws_scheduler_bound_checker.sv gzws_scheduler_formal.sv --top gzws_scheduler_formal
cover_g1: read_slang -D FORMAL -G GROUP_WAIT_LIMIT=4 -G CREDIT_WAIT_LIMIT=2 -D GZWS_RETURN_BOUND=2 -D GZWS_POP_BOUND=2 -G GROUP_SIZE=1 -f sizes.f gzws_pkg.sv gzws_rr_arbiter.sv gzws_scheduler.sv gzws_scheduler_bound_checker.sv gzws_scheduler_formal.sv --top gzws_scheduler_formal
invariants_g4: read_slang -D FORMAL -G GROUP_WAIT_LIMIT=4 -G CREDIT_WAIT_LIMIT=2 -D GZWS_RETURN_BOUND=2 -D GZWS_POP_BOUND=2 -G GROUP_SIZE=4 -f sizes.f gzws_pkg.sv gzws_rr_arbiter.sv gzws_scheduler.sv gzws_scheduler_bound_checker.sv gzws_scheduler_formal.sv --top gzws_scheduler_formal
round_g4: read_slang -D FORMAL -G GROUP_WAIT_LIMIT=4 -G CREDIT_WAIT_LIMIT=2 -D GZWS_RETURN_BOUND=2 -D GZWS_POP_BOUND=2 -G GROUP_SIZE=4 -G FREE_START=1 -f sizes.f gzws_pkg.sv gzws_rr_arbiter.sv gzws_scheduler.sv gzws_scheduler_bound_checker.sv gzws_scheduler_formal.sv --top gzws_scheduler_formal
bound_g4: read_slang -D FORMAL -G GROUP_WAIT_LIMIT=4 -G CREDIT_WAIT_LIMIT=2 -D GZWS_RETURN_BOUND=2 -D GZWS_POP_BOUND=2 -G GROUP_SIZE=4 -f sizes.f gzws_pkg.sv gzws_rr_arbiter.sv gzws_scheduler.sv gzws_scheduler_bound_checker.sv gzws_scheduler_formal.sv --top gzws_scheduler_formal
cover_g4: read_slang -D FORMAL -G GROUP_WAIT_LIMIT=4 -G CREDIT_WAIT_LIMIT=2 -D GZWS_RETURN_BOUND=2 -D GZWS_POP_BOUND=2 -G GROUP_SIZE=4 -f sizes.f gzws_pkg.sv gzws_rr_arbiter.sv gzws_scheduler.sv gzws_scheduler_bound_checker.sv gzws_scheduler_formal.sv --top gzws_scheduler_formal
cover_free: read_slang -D FORMAL -G GROUP_WAIT_LIMIT=4 -G CREDIT_WAIT_LIMIT=2 -D GZWS_RETURN_BOUND=2 -D GZWS_POP_BOUND=2 -G GROUP_SIZE=2 -G FREE_START=1 -f sizes.f gzws_pkg.sv gzws_rr_arbiter.sv gzws_scheduler.sv gzws_scheduler_bound_checker.sv gzws_scheduler_formal.sv --top gzws_scheduler_formal
prep -top gzws_scheduler_formal
flatten
round: chformal -assert2assume c:l_* c:*.l_*
round: chformal -remove c:m_* c:*.m_* c:a_*
bound: chformal -assert2assume c:s_* c:*.s_*
invariants_g1: chformal -remove c:m_* c:*.m_* c:s_* c:*.s_* c:a_*
round_g1: chformal -assert2assume c:l_* c:*.l_*
round_g1: chformal -remove c:m_* c:*.m_* c:a_*
bound_g1: chformal -assert2assume c:s_* c:*.s_*
cover_g1: chformal -remove c:l_* c:*.l_* c:m_* c:*.m_* c:s_* c:*.s_* c:a_*
invariants_g4: chformal -remove c:m_* c:*.m_* c:s_* c:*.s_* c:a_*
round_g4: chformal -assert2assume c:l_* c:*.l_*
round_g4: chformal -remove c:m_* c:*.m_* c:a_*
bound_g4: chformal -assert2assume c:s_* c:*.s_*
cover_g4: chformal -remove c:l_* c:*.l_* c:m_* c:*.m_* c:s_* c:*.s_* c:a_*
cover_free: chformal -assert2assume c:l_* c:*.l_*
cover_free: chformal -remove c:m_* c:*.m_* c:s_* c:*.s_* c:a_*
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
