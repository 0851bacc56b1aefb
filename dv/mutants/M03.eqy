# Only register outputs and analyze keep their names. The merge tree of stage 1 alone has 80,000 named
# bits, and eqy would make a partition of each one.
[gold]
read_slang --top tj_bira_syn gold/rtl/tj_pkg.sv gold/rtl/tj_bira_if.sv gold/rtl/tj_bira_stage1.sv gold/rtl/tj_bira_sub.sv gold/rtl/tj_bira_pick.sv gold/rtl/tj_bira.sv syn/bira/tj_bira_syn.sv
prep -top tj_bira_syn -flatten
rename -hide w:*.* t:$dff %co:+[Q] w:* %i w:bira.analyze %u %d
opt_clean

[gate]
read_slang --top tj_bira_syn rtl/tj_pkg.sv rtl/tj_bira_if.sv rtl/tj_bira_stage1.sv rtl/tj_bira_sub.sv rtl/tj_bira_pick.sv rtl/tj_bira.sv syn/bira/tj_bira_syn.sv
prep -top tj_bira_syn -flatten
rename -hide w:*.* t:$dff %co:+[Q] w:* %i w:bira.analyze %u %d
opt_clean

# The verify flag differs after reset, so it is left unmatched. So are armed and the stage 1 valid,
# which decide when the flag is read, so all three share the partition where PDR finds the invariant.
[match *]
gold-nomatch /bira\.(.*\.)?(verify_mode|armed|s1_valid)/
gate-nomatch /bira\.(.*\.)?(verify_mode|armed|s1_valid)/

# one partition per register, not per bit
[partition *]
merge * \0

[strategy pdr]
use sby
engine abc pdr
