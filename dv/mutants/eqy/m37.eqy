# Line state of the placed super-block, m37

# The placement units, the merge of the attach copies into their layouts and the readers
# of the merged layouts are cut out of the tag pipeline, which reads the layout and owner
# of a placement nowhere else. The unnamed signals at the cut are named after their cells,
# so that the ports of the cut get the same names on both sides. Only the outputs that the
# faulty line reaches are compared. The layout register and owner of each placement are
# left unmatched, because the two layouts differ in the owner's entry, which the attach
# copy replaces. The victim listing is the same module on both sides and is kept as a
# black box.
[gold]
read_slang --keep-hierarchy --no-synthesis-define --ignore-assertions -DPLC_SETS=64 -DPLC_TAGS=8 -DPLC_SB_LINES=32 +incdir+gold/include gold/pkg/plc_pkg.sv gold/ram/plc_ram_1p.sv gold/ram/plc_ram_1r1w.sv gold/tag_pipe/plc_tag_bank.sv gold/tag_pipe/plc_tag_updates.sv gold/tag_pipe/plc_victim_list.sv gold/tag_pipe/plc_tag_decide.sv gold/tag_pipe/plc_tag_place.sv gold/tag_pipe/plc_tag_attach.sv gold/tag_pipe/plc_tag_lookup.sv gold/tag_pipe/plc_tag_pipe.sv --top plc_tag_pipe
hierarchy -top plc_tag_pipe
proc
cd plc_tag_pipe
select -set mask w:place_set %ci*:-[set_o,owner_o,state_o,level_o]
select -assert-none w:place_layout w:place_owner %u %co1 w:place_layout w:place_owner %u %d @mask %d
select -set readers w:place_set %co1 w:place_set %d
select -set scope @mask c:g_place* @readers %u %u
select -set outside c:* @scope %d
autoname @scope %x1 w:* %i @outside %x1 w:* %i %i
submod -name place_scope @scope
cd
hierarchy -top place_scope
blackbox plc_victim_list*
flatten
delete -port place_scope/w:place_layout place_scope/w:place_owner
select -set fault place_scope/a:src=*/plc_tag_place.sv:208.*
select -assert-min 1 @fault
select -set reach @fault %co*
delete -port place_scope/o:* @reach %d
opt_clean
check -assert

[gate]
read_slang --keep-hierarchy --no-synthesis-define --ignore-assertions -DPLC_SETS=64 -DPLC_TAGS=8 -DPLC_SB_LINES=32 +incdir+rtl/include rtl/pkg/plc_pkg.sv rtl/ram/plc_ram_1p.sv rtl/ram/plc_ram_1r1w.sv rtl/tag_pipe/plc_tag_bank.sv rtl/tag_pipe/plc_tag_updates.sv rtl/tag_pipe/plc_victim_list.sv rtl/tag_pipe/plc_tag_decide.sv rtl/tag_pipe/plc_tag_place.sv rtl/tag_pipe/plc_tag_attach.sv rtl/tag_pipe/plc_tag_lookup.sv rtl/tag_pipe/plc_tag_pipe.sv --top plc_tag_pipe
hierarchy -top plc_tag_pipe
proc
cd plc_tag_pipe
select -set mask w:place_set %ci*:-[set_o,owner_o,state_o,level_o]
select -assert-none w:place_layout w:place_owner %u %co1 w:place_layout w:place_owner %u %d @mask %d
select -set readers w:place_set %co1 w:place_set %d
select -set scope @mask c:g_place* @readers %u %u
select -set outside c:* @scope %d
autoname @scope %x1 w:* %i @outside %x1 w:* %i %i
submod -name place_scope @scope
cd
hierarchy -top place_scope
blackbox plc_victim_list*
flatten
delete -port place_scope/w:place_layout place_scope/w:place_owner
select -set fault place_scope/a:src=*/plc_tag_place.sv:208.*
select -assert-min 1 @fault
select -set reach @fault %co*
delete -port place_scope/o:* @reach %d
opt_clean
check -assert

[match *]
gold-nomatch *u_place.set_new
gold-nomatch *u_place.set_out_q
gold-nomatch *u_place.set_o
gold-nomatch place_layout
gold-nomatch *u_place.owner_q
gold-nomatch *u_place.owner_o
gold-nomatch place_owner

[collect *]
join *

[strategy pdr]
use sby
engine abc pdr
timeout 1500
