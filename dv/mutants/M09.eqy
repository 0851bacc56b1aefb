# The collar at a small geometry is proved whole, with only its ports matched, so a failure comes with
# a trace of the whole collar rather than of one register between cut points.
[gold]
read_slang --top tj_collar -G ADDR_BITS=8 -G WIDTH=8 -G LATENCY=2 -G SPARE_ROWS=1 -G SPARE_COLS=1 gold/rtl/tj_pkg.sv gold/rtl/tj_collar.sv
prep -top tj_collar

[gate]
read_slang --top tj_collar -G ADDR_BITS=8 -G WIDTH=8 -G LATENCY=2 -G SPARE_ROWS=1 -G SPARE_COLS=1 rtl/tj_pkg.sv rtl/tj_collar.sv
prep -top tj_collar

[match *]
nodefault
gold-match *_i,*_o,clk,rst_n

# one partition per port, not per bit
[partition *]
merge * \0

[strategy pdr]
use sby
engine abc pdr
