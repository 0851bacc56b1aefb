[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
read_slang --top fv_pipe -G STAGES=4 -D FORMAL tj_link_pipe.sv fv_pipe.sv
prep -top fv_pipe

[files]
../../../rtl/tj_link_pipe.sv
fv_pipe.sv
