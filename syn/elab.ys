# Elaboration check of the simulation view
read_slang --no-synthesis-define --ignore-assertions -f rtl/plc_slice.f --top plc_slice
hierarchy -check -top plc_slice
proc
check -assert
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr
