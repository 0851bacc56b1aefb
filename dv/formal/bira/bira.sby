[tasks]
prove
result
exit

[options]
prove: mode prove
result: mode bmc
result: depth 9
exit: mode bmc
exit: depth 7

[engines]
prove: abc pdr
result: abc bmc3
exit: abc bmc3

[script]
read_slang --top fv_bira -D FORMAL tj_pkg.sv tj_bira_if.sv tj_bira_stage1.sv tj_bira_sub.sv tj_bira_pick.sv tj_bira.sv fv_bira.sv
prep -top fv_bira
prove: select -set dropped c:a_verdict c:a_repair_covers c:a_must_repair c:a_no_cover_when_unrepairable c:a_early_exit c:a_no_cover_when_all_failed
result: select -set dropped c:a_* c:a_verdict c:a_repair_covers c:a_must_repair c:a_no_cover_when_unrepairable %u %u %u %d
exit: select -set dropped c:a_* c:a_early_exit c:a_no_cover_when_all_failed %u %d
chformal -assert -remove @dropped

[files]
../../../rtl/tj_pkg.sv
../../../rtl/tj_bira_if.sv
../../../rtl/tj_bira_stage1.sv
../../../rtl/tj_bira_sub.sv
../../../rtl/tj_bira_pick.sv
../../../rtl/tj_bira.sv
fv_bira.sv
