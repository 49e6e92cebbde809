// Reference model interface

#ifndef PLC_REF_H
#define PLC_REF_H

#include <stdint.h>
#include "svdpi.h"

#ifdef __cplusplus
extern "C" {
#endif

// Set the build geometry and the slice strap; also performs plc_ref_reset.
void plc_ref_init(int sets, int tags, int sb_lines, int slice_id);

// Slice reset: clear tags, predictor, configuration and far memory to their reset state.
void plc_ref_reset(void);

// Far memory content at reset of the 64-byte line at line_addr (address >> 6). Word i
// (data bits 32i+31:32i) is A * 0x9E3779B1 + H * 0x85EBCA77 + (i + 1) * 0x01000193 modulo
// 2^32, where A is line_addr[31:0] and H is line_addr[63:32].
void plc_ref_far_pattern(int64_t line_addr, svBitVecVal *data);

// Visible entries, called in acceptance order.
// A legal read: expected data into data (512 bits); returns the expected RRESP.
int plc_ref_read(int64_t addr, int hint, svBitVecVal *data);
// A legal write (strb is 64 bits); returns the expected BRESP.
int plc_ref_write(int64_t addr, int hint, const svBitVecVal *data, const svBitVecVal *strb);
// Far read errors. The next far read of line_addr that a decision makes is to fail. Requests
// to that line decided after it get SLVERR until a full write to the line or the repair.
void plc_ref_fail_far_read(int64_t line_addr);
// A repair step of the failed super-block (set, tag); returns 0 when none is waiting there.
int plc_ref_repair(int set, int64_t tag);
// Failed super-blocks whose repair is not decided yet, and armed reads not decided yet.
int plc_ref_repairs_pending(void);
int plc_ref_armed_far_reads(void);

// A marker: offset is the register byte offset (0x008, 0x00C, 0x010, 0x014), value as written.
void plc_ref_marker(int offset, int value);
// A maintenance step of the walker for one set (flush = 1, invalidate = 0) over [lo, hi].
void plc_ref_maint(int set, int flush, int64_t lo, int64_t hi);

// Decision events (structural decisions and maintenance steps) in order, laid out as
// plc_pkg::trace_t without its order field. Returns 0 when none is pending.
int plc_ref_event_pop(svBitVecVal *trace);
// Width in bits of a popped decision event ($bits(plc_pkg::trace_t) - 32).
int plc_ref_trace_width(void);

// Expected far writes (write-backs) in order of decision. Returns 0 when none is pending.
int plc_ref_writeback_pop(int64_t *line_addr, svBitVecVal *data);

// Tag dump: entry i (0 .. count-1) of a set, sorted by start. Returns 0 past the last one.
// Fields as read through DBG_DATA0..7 (data0, tag, start, key, state[127:0] in state[4]).
int plc_ref_dump(int set, int i, int *data0, int *tag, int *start, int *key, svBitVecVal *state);

// Placement of a super-block miss of need lines (section 8) over per-way arrays of 16
// (entries past tags ignored). Returns the placement slot and the evicted ways as a mask.
void plc_ref_place(int tags, const int *valid, const int *start, const int *size,
                   const int *rank, int policy, int need, int *place, int *evict_mask);

// Block-miss case (section 6.4) for resident way: case 0 grow, 1 relocate, 2 evict;
// neighbor way and its new start (relocate).
void plc_ref_bm_case(int tags, const int *valid, const int *start, const int *size, int way,
                     int *bm_case, int *neighbor, int *new_start);

// Counter value as the register at offset (0x100 .. 0x144) would read after drain.
int plc_ref_counter(int offset);

#ifdef __cplusplus
}
#endif

#endif
