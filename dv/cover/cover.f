dv/cover/plc_front_end_cover.sv
dv/cover/plc_tag_pipe_cover.sv
dv/cover/plc_tag_place_cover.sv
dv/cover/plc_tag_decide_cover.sv
dv/cover/plc_vsel_place_cover.sv
dv/cover/plc_predictor_cover.sv
dv/cover/plc_hazard_cam_cover.sv
dv/cover/plc_hold_queue_cover.sv
dv/cover/plc_near_sched_cover.sv
dv/cover/plc_csr_cover.sv
dv/cover/plc_slice_cover.sv
