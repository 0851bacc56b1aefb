[tasks]
induct
result
exit

[options]
induct: mode prove
induct: depth 5
result: mode bmc
result: depth 9
exit: mode bmc
exit: depth 7

[engines]
induct: smtbmc bitwuzla
result: abc bmc3
exit: abc bmc3

[script]
read_slang --top fv_bira -D FORMAL tj_pkg.sv tj_bira_if.sv tj_bira_stage1.sv tj_bira_sub.sv tj_bira_pick.sv tj_bira.sv fv_bira.sv
prep -top fv_bira
induct: select -set dropped c:a_verdict c:a_early_exit
result: select -set dropped c:a_* c:a_verdict %d c:h_* %u
exit: select -set dropped c:a_* c:a_early_exit %d c:h_* %u
chformal -assert -remove @dropped

[files]
../../../rtl/tj_pkg.sv
../../../rtl/tj_bira_if.sv
../../../rtl/tj_bira_stage1.sv
../../../rtl/tj_bira_sub.sv
../../../rtl/tj_bira_pick.sv
../../../rtl/tj_bira.sv
fv_bira.sv
