# Victim selector proofs at TAGS=8 and SB_LINES=64 (run from the repository root)

[tasks]
positions stage comb
list_head stage comb sort_cut
list_entries stage comb sort_cut
list_order stage comb sort_cut
--pycode-begin--
for part, tags in (("choice_fit", "stage comb list_cut"), ("choice_run", "stage comb list_cut"), ("pick", "glue comb"), ("glue_overlap", "glue comb")):
  for index in range(8):
    output(f"{part}_{index} {tags} indexed")
--pycode-end--
result_hole stage comb choice_cut
result_lru stage comb choice_cut
result_max_min stage comb choice_cut
result_max_avg stage comb choice_cut
result_best_run stage comb choice_cut
order_match stage comb choice_cut
order_runs glue comb
choice_steps stage comb list_cut
pipeline_lru stage list_cut
transfer stage
glue_kept glue comb
cover_hole whole
overlap_lru overlap whole
overlap_max_avg overlap whole
overlap_max_min overlap whole
max_min whole
lru whole
cover whole

[options]
comb: mode bmc
comb: depth 1
pipeline_lru: mode prove
pipeline_lru: depth 5
transfer: mode prove
transfer: depth 5
overlap: mode prove
overlap: depth 6
max_min: mode prove
max_min: depth 6
lru: mode prove
lru: depth 6
cover: mode cover
cover: depth 6
cover_hole: mode cover
cover_hole: depth 6
timeout 1200

[engines]
smtbmc bitwuzla

[script]
positions: read_slang -DPLC_TAGS=8 +incdir+rtl/include rtl/pkg/plc_pkg.sv -f rtl/victim_sel/victim_sel.f dv/formal/plc_vsel_props_pkg.sv dv/formal/plc_vsel_stage_props.sv --top plc_vsel_stage_props --unroll-limit=100000 -G STAGE=0
list_head: read_slang -DPLC_TAGS=8 +incdir+rtl/include rtl/pkg/plc_pkg.sv -f rtl/victim_sel/victim_sel.f dv/formal/plc_vsel_props_pkg.sv dv/formal/plc_vsel_stage_props.sv --top plc_vsel_stage_props --unroll-limit=100000 -G STAGE=1 -G PART=1
list_entries: read_slang -DPLC_TAGS=8 +incdir+rtl/include rtl/pkg/plc_pkg.sv -f rtl/victim_sel/victim_sel.f dv/formal/plc_vsel_props_pkg.sv dv/formal/plc_vsel_stage_props.sv --top plc_vsel_stage_props --unroll-limit=100000 -G STAGE=1 -G PART=2
list_order: read_slang -DPLC_TAGS=8 +incdir+rtl/include rtl/pkg/plc_pkg.sv -f rtl/victim_sel/victim_sel.f dv/formal/plc_vsel_props_pkg.sv dv/formal/plc_vsel_stage_props.sv --top plc_vsel_stage_props --unroll-limit=100000 -G STAGE=1 -G PART=3
--pycode-begin--
if "indexed" in tags:
  part, index = task.rsplit("_", 1)
  if part == "pick":
    output(f"read_slang -DPLC_TAGS=8 +incdir+rtl/include rtl/pkg/plc_pkg.sv dv/formal/plc_vsel_props_pkg.sv dv/formal/plc_vsel_glue_props.sv --top plc_vsel_glue_props --unroll-limit=100000 -G STEP=1 -G INDEX={index}")
  elif part == "glue_overlap":
    output(f"read_slang -DPLC_TAGS=8 +incdir+rtl/include rtl/pkg/plc_pkg.sv dv/formal/plc_vsel_props_pkg.sv dv/formal/plc_vsel_glue_props.sv --top plc_vsel_glue_props --unroll-limit=100000 -G CHECK_KEPT=0 -G INDEX={index}")
  else:
    stage, number = {"list_order": (1, 3), "choice_fit": (3, 1), "choice_run": (3, 2)}[part]
    output(f"read_slang -DPLC_TAGS=8 +incdir+rtl/include rtl/pkg/plc_pkg.sv -f rtl/victim_sel/victim_sel.f dv/formal/plc_vsel_props_pkg.sv dv/formal/plc_vsel_stage_props.sv --top plc_vsel_stage_props --unroll-limit=100000 -G STAGE={stage} -G PART={number} -G INDEX={index}")
--pycode-end--
result_hole: read_slang -DPLC_TAGS=8 +incdir+rtl/include rtl/pkg/plc_pkg.sv -f rtl/victim_sel/victim_sel.f dv/formal/plc_vsel_props_pkg.sv dv/formal/plc_vsel_stage_props.sv --top plc_vsel_stage_props --unroll-limit=100000 -G STAGE=4 -G POLICY=0 -G PART=1
result_lru: read_slang -DPLC_TAGS=8 +incdir+rtl/include rtl/pkg/plc_pkg.sv -f rtl/victim_sel/victim_sel.f dv/formal/plc_vsel_props_pkg.sv dv/formal/plc_vsel_stage_props.sv --top plc_vsel_stage_props --unroll-limit=100000 -G STAGE=4 -G POLICY=0
result_max_min: read_slang -DPLC_TAGS=8 +incdir+rtl/include rtl/pkg/plc_pkg.sv -f rtl/victim_sel/victim_sel.f dv/formal/plc_vsel_props_pkg.sv dv/formal/plc_vsel_stage_props.sv --top plc_vsel_stage_props --unroll-limit=100000 -G STAGE=4 -G POLICY=2
result_max_avg: read_slang -DPLC_TAGS=8 +incdir+rtl/include rtl/pkg/plc_pkg.sv -f rtl/victim_sel/victim_sel.f dv/formal/plc_vsel_props_pkg.sv dv/formal/plc_vsel_stage_props.sv --top plc_vsel_stage_props --unroll-limit=100000 -G STAGE=4 -G POLICY=1
result_best_run: read_slang -DPLC_TAGS=8 +incdir+rtl/include rtl/pkg/plc_pkg.sv -f rtl/victim_sel/victim_sel.f dv/formal/plc_vsel_props_pkg.sv dv/formal/plc_vsel_stage_props.sv --top plc_vsel_stage_props --unroll-limit=100000 -G STAGE=4 -G POLICY=2 -G PART=3
order_match: read_slang -DPLC_TAGS=8 +incdir+rtl/include rtl/pkg/plc_pkg.sv -f rtl/victim_sel/victim_sel.f dv/formal/plc_vsel_props_pkg.sv dv/formal/plc_vsel_stage_props.sv --top plc_vsel_stage_props --unroll-limit=100000 -G STAGE=4 -G PART=2
choice_steps: read_slang -DPLC_TAGS=8 +incdir+rtl/include rtl/pkg/plc_pkg.sv -f rtl/victim_sel/victim_sel.f dv/formal/plc_vsel_props_pkg.sv dv/formal/plc_vsel_stage_props.sv --top plc_vsel_stage_props --unroll-limit=100000 -G STAGE=3 -G PART=5
order_runs: read_slang -DPLC_TAGS=8 +incdir+rtl/include rtl/pkg/plc_pkg.sv dv/formal/plc_vsel_props_pkg.sv dv/formal/plc_vsel_glue_props.sv --top plc_vsel_glue_props --unroll-limit=100000 -G STEP=2
pipeline_lru: read_slang -DPLC_TAGS=8 +incdir+rtl/include rtl/pkg/plc_pkg.sv -f rtl/victim_sel/victim_sel.f dv/formal/plc_vsel_props_pkg.sv dv/formal/plc_vsel_stage_props.sv --top plc_vsel_stage_props --unroll-limit=100000 -G STAGE=2 -G POLICY=0
transfer: read_slang -DPLC_TAGS=8 +incdir+rtl/include rtl/pkg/plc_pkg.sv -f rtl/victim_sel/victim_sel.f dv/formal/plc_vsel_props_pkg.sv dv/formal/plc_vsel_stage_props.sv --top plc_vsel_stage_props --unroll-limit=100000 -G STAGE=5
glue_kept: read_slang -DPLC_TAGS=8 +incdir+rtl/include rtl/pkg/plc_pkg.sv dv/formal/plc_vsel_props_pkg.sv dv/formal/plc_vsel_glue_props.sv --top plc_vsel_glue_props --unroll-limit=100000 -G CHECK_OVERLAP=0
cover_hole: read_slang -DPLC_TAGS=8 +incdir+rtl/include rtl/pkg/plc_pkg.sv -f rtl/victim_sel/victim_sel.f dv/formal/plc_vsel_props_pkg.sv dv/formal/plc_victim_sel_props.sv --top plc_victim_sel_props -G CHECK_MAX_MIN=0 -G CHECK_LRU=0 -G SIZE=0 -G SORTED=0
overlap_lru: read_slang -DPLC_TAGS=8 +incdir+rtl/include rtl/pkg/plc_pkg.sv -f rtl/victim_sel/victim_sel.f dv/formal/plc_vsel_props_pkg.sv dv/formal/plc_victim_sel_props.sv --top plc_victim_sel_props -G CHECK_MAX_MIN=0 -G CHECK_LRU=0 -G POLICY=0 -G SIZE=32 -G SORTED=1
overlap_max_avg: read_slang -DPLC_TAGS=8 +incdir+rtl/include rtl/pkg/plc_pkg.sv -f rtl/victim_sel/victim_sel.f dv/formal/plc_vsel_props_pkg.sv dv/formal/plc_victim_sel_props.sv --top plc_victim_sel_props -G CHECK_MAX_MIN=0 -G CHECK_LRU=0 -G POLICY=1 -G SIZE=32 -G SORTED=1
overlap_max_min: read_slang -DPLC_TAGS=8 +incdir+rtl/include rtl/pkg/plc_pkg.sv -f rtl/victim_sel/victim_sel.f dv/formal/plc_vsel_props_pkg.sv dv/formal/plc_victim_sel_props.sv --top plc_victim_sel_props -G CHECK_MAX_MIN=0 -G CHECK_LRU=0 -G POLICY=2 -G SIZE=32 -G SORTED=1
max_min: read_slang -DPLC_TAGS=8 +incdir+rtl/include rtl/pkg/plc_pkg.sv -f rtl/victim_sel/victim_sel.f dv/formal/plc_vsel_props_pkg.sv dv/formal/plc_victim_sel_props.sv --top plc_victim_sel_props -G CHECK_OVERLAP=0 -G CHECK_LRU=0 -G POLICY=2 -G SIZE=32 -G SORTED=1
lru: read_slang -DPLC_TAGS=8 +incdir+rtl/include rtl/pkg/plc_pkg.sv -f rtl/victim_sel/victim_sel.f dv/formal/plc_vsel_props_pkg.sv dv/formal/plc_victim_sel_props.sv --top plc_victim_sel_props -G CHECK_OVERLAP=0 -G CHECK_MAX_MIN=0 -G POLICY=0 -G SIZE=-1 -G SORTED=1
cover: read_slang -DPLC_TAGS=8 +incdir+rtl/include rtl/pkg/plc_pkg.sv -f rtl/victim_sel/victim_sel.f dv/formal/plc_vsel_props_pkg.sv dv/formal/plc_victim_sel_props.sv --top plc_victim_sel_props -G SIZE=-1 -G SORTED=1
stage: hierarchy -top plc_vsel_stage_props
stage: proc
stage: flatten
sort_cut: cutpoint w:dut.u_place.u_sort.count_o w:dut.u_place.u_sort.pos_o
list_cut: cutpoint w:dut.u_place.r1_*_q w:dut.u_place.r1_valid_q %d
choice_cut: cutpoint w:dut.u_place.r2_*_q w:dut.u_place.r2_valid_q %d
stage: prep -top plc_vsel_stage_props
glue: prep -top plc_vsel_glue_props
whole: prep -top plc_victim_sel_props

[files]
rtl/include/plc_assert.svh rtl/include/plc_assert.svh
rtl/pkg/plc_pkg.sv rtl/pkg/plc_pkg.sv
rtl/victim_sel rtl/victim_sel
dv/formal/plc_vsel_props_pkg.sv dv/formal/plc_vsel_props_pkg.sv
dv/formal/plc_victim_sel_props.sv dv/formal/plc_victim_sel_props.sv
dv/formal/plc_vsel_stage_props.sv dv/formal/plc_vsel_stage_props.sv
dv/formal/plc_vsel_glue_props.sv dv/formal/plc_vsel_glue_props.sv
