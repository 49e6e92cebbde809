# Reset value of the fill count, m13

# Both designs start from their reset state. The fill count and the armed flags are left
# unmatched, because the two fill counts differ until an MSHR is set up.
[gold]
read_slang --no-synthesis-define --ignore-assertions +incdir+gold/include gold/pkg/plc_pkg.sv gold/miss_engine/plc_mshr_near.sv --top plc_mshr_near
prep -top plc_mshr_near
sim -clock clk_i -resetn rst_ni -rstlen 3 -n 2 -w

[gate]
read_slang --no-synthesis-define --ignore-assertions +incdir+rtl/include rtl/pkg/plc_pkg.sv rtl/miss_engine/plc_mshr_near.sv --top plc_mshr_near
prep -top plc_mshr_near
sim -clock clk_i -resetn rst_ni -rstlen 3 -n 2 -w

[match *]
gold-nomatch fills_left_q
gold-nomatch armed_q

[collect *]
join *

[strategy pdr]
use sby
engine abc pdr
noapply plc_mshr_near.fill_ok_o
noapply plc_mshr_near.idle_o
noapply plc_mshr_near.read_req

# Prove the outputs of the armed flags from the reset state, without x values
[strategy reset]
use sby
xprop off
engine abc pdr
apply plc_mshr_near.fill_ok_o
apply plc_mshr_near.idle_o
apply plc_mshr_near.read_req
