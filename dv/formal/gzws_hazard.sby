[tasks]
pick
collect

[options]
mode bmc
depth 9

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -D GZWS_VARIANT=0 -f sizes.f gzws_pkg.sv gzws_rr_arbiter.sv gzws_scheduler.sv gzws_scoreboard.sv gzws_former.sv gzws_top_formal_checker.sv gzws_hazard_formal.sv --top gzws_hazard_formal
prep -top gzws_hazard_formal
flatten
memory_map
opt -fast
pick: chformal -remove a_hazard_collect
collect: chformal -remove a_hazard_pick a_hazard_issue

[files]
dv/formal/sizes.f
rtl/gzws_pkg.sv
rtl/gzws_rr_arbiter.sv
rtl/gzws_scheduler.sv
rtl/gzws_scoreboard.sv
rtl/gzws_former.sv
dv/checkers/gzws_top_formal_checker.sv
dv/formal/gzws_hazard_formal.sv
