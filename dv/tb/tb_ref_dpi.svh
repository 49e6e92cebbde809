// Reference model imports

import "DPI-C" function void plc_ref_init(
  input int sets,
  input int tags,
  input int sb_lines,
  input int slice_id
);
import "DPI-C" function void plc_ref_reset();
import "DPI-C" function void plc_ref_far_pattern(
  input longint line_addr,
  output bit [511:0] data
);
import "DPI-C" function int plc_ref_read(
  input longint addr,
  input int hint,
  output bit [511:0] data
);
import "DPI-C" function int plc_ref_write(
  input longint addr,
  input int hint,
  input bit [511:0] data,
  input bit [63:0] strb
);
import "DPI-C" function void plc_ref_marker(
  input int offset,
  input int value
);
import "DPI-C" function void plc_ref_maint(
  input int set,
  input int flush,
  input longint lo,
  input longint hi
);
import "DPI-C" function int plc_ref_trace_width();
import "DPI-C" function int plc_ref_event_pop(output bit [EVENT_W-1:0] trace);
import "DPI-C" function int plc_ref_writeback_pop(
  output longint line_addr,
  output bit [511:0] data
);
import "DPI-C" function int plc_ref_dump(
  input int set,
  input int i,
  output int data0,
  output int tag,
  output int start,
  output int key,
  output bit [127:0] state
);
import "DPI-C" function int plc_ref_counter(input int offset);
import "DPI-C" function void plc_ref_fail_far_read(input longint line_addr);
import "DPI-C" function int plc_ref_repair(
  input int set,
  input longint tag
);
import "DPI-C" function int plc_ref_repairs_pending();
import "DPI-C" function int plc_ref_armed_far_reads();
