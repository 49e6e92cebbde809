rtl/tag_pipe/plc_tag_bank.sv
rtl/tag_pipe/plc_tag_updates.sv
rtl/tag_pipe/plc_victim_list.sv
rtl/tag_pipe/plc_tag_decide.sv
rtl/tag_pipe/plc_tag_place.sv
rtl/tag_pipe/plc_tag_attach.sv
rtl/tag_pipe/plc_tag_lookup.sv
rtl/tag_pipe/plc_tag_pipe.sv
