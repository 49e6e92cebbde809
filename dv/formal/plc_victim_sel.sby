# Victim selector proofs at TAGS=8 and SB_LINES=64 (run from the repository root)

[tasks]
overlap_lru overlap
overlap_max_avg overlap
overlap_max_min overlap
max_min
lru
cover

[options]
~cover: mode prove
cover: mode cover
depth 6
timeout 600

[engines]
smtbmc bitwuzla

[script]
overlap_lru: read_slang -DPLC_TAGS=8 +incdir+rtl/include rtl/pkg/plc_pkg.sv -f rtl/victim_sel/victim_sel.f dv/formal/plc_vsel_props_pkg.sv dv/formal/plc_victim_sel_props.sv --top plc_victim_sel_props -G CHECK_MAX_MIN=0 -G CHECK_LRU=0 -G POLICY=0 -G SIZE=32 -G SORTED=1
overlap_max_avg: read_slang -DPLC_TAGS=8 +incdir+rtl/include rtl/pkg/plc_pkg.sv -f rtl/victim_sel/victim_sel.f dv/formal/plc_vsel_props_pkg.sv dv/formal/plc_victim_sel_props.sv --top plc_victim_sel_props -G CHECK_MAX_MIN=0 -G CHECK_LRU=0 -G POLICY=1 -G SIZE=32 -G SORTED=1
overlap_max_min: read_slang -DPLC_TAGS=8 +incdir+rtl/include rtl/pkg/plc_pkg.sv -f rtl/victim_sel/victim_sel.f dv/formal/plc_vsel_props_pkg.sv dv/formal/plc_victim_sel_props.sv --top plc_victim_sel_props -G CHECK_MAX_MIN=0 -G CHECK_LRU=0 -G POLICY=2 -G SIZE=32 -G SORTED=1
max_min: read_slang -DPLC_TAGS=8 +incdir+rtl/include rtl/pkg/plc_pkg.sv -f rtl/victim_sel/victim_sel.f dv/formal/plc_vsel_props_pkg.sv dv/formal/plc_victim_sel_props.sv --top plc_victim_sel_props -G CHECK_OVERLAP=0 -G CHECK_LRU=0 -G POLICY=2 -G SIZE=32 -G SORTED=1
lru: read_slang -DPLC_TAGS=8 +incdir+rtl/include rtl/pkg/plc_pkg.sv -f rtl/victim_sel/victim_sel.f dv/formal/plc_vsel_props_pkg.sv dv/formal/plc_victim_sel_props.sv --top plc_victim_sel_props -G CHECK_OVERLAP=0 -G CHECK_MAX_MIN=0 -G POLICY=0 -G SIZE=-1 -G SORTED=1
cover: read_slang -DPLC_TAGS=8 +incdir+rtl/include rtl/pkg/plc_pkg.sv -f rtl/victim_sel/victim_sel.f dv/formal/plc_vsel_props_pkg.sv dv/formal/plc_victim_sel_props.sv --top plc_victim_sel_props -G SIZE=-1 -G SORTED=1
prep -top plc_victim_sel_props

[files]
rtl/include/plc_assert.svh rtl/include/plc_assert.svh
rtl/pkg/plc_pkg.sv rtl/pkg/plc_pkg.sv
rtl/victim_sel rtl/victim_sel
dv/formal/plc_vsel_props_pkg.sv dv/formal/plc_vsel_props_pkg.sv
dv/formal/plc_victim_sel_props.sv dv/formal/plc_victim_sel_props.sv
