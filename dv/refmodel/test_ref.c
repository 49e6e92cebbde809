// Reference model self-test

#include <stdarg.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "plc_ref.h"

#define WORDS 16
#define MAX_TAGS 16
#define MAX_LINES 64

enum { ABSENT = 0, FETCHED = 1, CLEAN = 2, DIRTY = 3 };
enum { LRU_EXPAND = 0, MAX_AVG = 1, MAX_MIN = 2 };
enum { SB_MISS = 1, BM_GROW = 2, BM_RELOCATE = 3, BM_EVICT = 4, MAINT = 5, REPAIR = 6 };

static int passed;
static int failed;
static int case_failed;

static int geo_sets;
static int geo_tags;
static int geo_lines;
static int geo_slice;
static int geo_set_w;
static int geo_line_w;
static int geo_tag_w;

typedef struct {
  int kind;
  int set;
  uint64_t tag;
  int start;
  int mask;
  uint64_t evict_tag[MAX_TAGS];
  int evict_start[MAX_TAGS];
  int reloc;
} trace_view_t;

typedef struct {
  int rank;
  int level;
  int valid;
  int tag;
  int start;
  int key;
  int size;
  int state[MAX_LINES];
} dump_view_t;

// Checking

static void expect(int condition, const char *format, ...) {
  va_list args;
  if (condition) return;
  case_failed++;
  if (case_failed > 20) return;
  printf("  FAIL: ");
  va_start(args, format);
  vprintf(format, args);
  va_end(args);
  printf("\n");
}

static void begin_case(const char *name) {
  case_failed = 0;
  printf("case: %s\n", name);
}

static void end_case(void) {
  if (case_failed)
    failed++;
  else
    passed++;
  printf("  %s\n", case_failed ? "failed" : "ok");
}

// Geometry and addresses

static int log2_int(int value) {
  int bits = 0;
  while ((1 << bits) < value) bits++;
  return bits;
}

static void setup(int sets, int tags, int sb_lines, int slice) {
  geo_sets = sets;
  geo_tags = tags;
  geo_lines = sb_lines;
  geo_slice = slice;
  geo_set_w = log2_int(sets);
  geo_line_w = log2_int(sb_lines);
  geo_tag_w = 48 - 6 - geo_line_w - 3 - geo_set_w;
  plc_ref_init(sets, tags, sb_lines, slice);
}

static int64_t line_addr(uint64_t tag, int set, int line) {
  uint64_t value = (tag << geo_set_w) | (uint64_t)set;
  value = (value << 3) | (uint64_t)geo_slice;
  return (int64_t)((value << geo_line_w) | (uint64_t)line);
}

static int64_t address(uint64_t tag, int set, int line) { return line_addr(tag, set, line) << 6; }

static uint64_t fp_lines(int lines) { return lines >= 64 ? ~0ull : (1ull << lines) - 1; }

static void set_default_fp(uint64_t footprint) {
  plc_ref_marker(0x010, (int)(uint32_t)footprint);
  plc_ref_marker(0x014, (int)(uint32_t)(footprint >> 32));
}

static void read_line(uint64_t tag, int set, int line, int hint, svBitVecVal *data) {
  svBitVecVal scratch[WORDS];
  int resp = plc_ref_read(address(tag, set, line), hint, data ? data : scratch);
  expect(resp == 0, "read response %d", resp);
}

static void write_line(uint64_t tag, int set, int line, int hint, const svBitVecVal *data,
                       const svBitVecVal *strb) {
  int resp = plc_ref_write(address(tag, set, line), hint, data, strb);
  expect(resp == 0, "write response %d", resp);
}

static void fill_data(svBitVecVal *data, uint32_t seed) {
  int word;
  for (word = 0; word < WORDS; word++) data[word] = seed * 0x01010101u + (uint32_t)word * 0x11u;
}

static const svBitVecVal full_strb[2] = {0xFFFFFFFFu, 0xFFFFFFFFu};

// Decoding of events and dumps

static uint64_t get_bits(const svBitVecVal *vector, int position, int width) {
  uint64_t value = 0;
  int i;
  for (i = 0; i < width; i++) {
    int bit = position + i;
    value |= (uint64_t)((vector[bit / 32] >> (bit % 32)) & 1) << i;
  }
  return value;
}

// Walk the fields down from the most significant bit, as the packed struct declares them.
static int pop_event(trace_view_t *view) {
  svBitVecVal trace[32];
  int position;
  int i;
  memset(trace, 0xA5, sizeof(trace));
  if (!plc_ref_event_pop(trace)) return 0;
  position = plc_ref_trace_width();
  position -= 3;
  view->kind = (int)get_bits(trace, position, 3);
  position -= geo_set_w;
  view->set = (int)get_bits(trace, position, geo_set_w);
  position -= geo_tag_w;
  view->tag = get_bits(trace, position, geo_tag_w);
  position -= 8;
  view->start = (int)get_bits(trace, position, 8);
  position -= geo_tags;
  view->mask = (int)get_bits(trace, position, geo_tags);
  for (i = geo_tags - 1; i >= 0; i--) {
    position -= geo_tag_w;
    view->evict_tag[i] = get_bits(trace, position, geo_tag_w);
  }
  for (i = geo_tags - 1; i >= 0; i--) {
    position -= 8;
    view->evict_start[i] = (int)get_bits(trace, position, 8);
  }
  position -= 8;
  view->reloc = (int)get_bits(trace, position, 8);
  expect(position == 0, "event fields end at bit %d", position);
  return 1;
}

static int dump_entry(int set, int i, dump_view_t *view) {
  svBitVecVal state[4];
  int data0;
  int line;
  if (!plc_ref_dump(set, i, &data0, &view->tag, &view->start, &view->key, state)) return 0;
  view->valid = data0 & 1;
  view->level = (data0 >> 2) & 3;
  view->rank = (data0 >> 4) & 15;
  view->size = 0;
  for (line = 0; line < MAX_LINES; line++) {
    view->state[line] = (int)get_bits(state, 2 * line, 2);
    if (view->state[line] != ABSENT) view->size++;
  }
  return 1;
}

static int dump_count(int set) {
  dump_view_t view;
  int count = 0;
  while (dump_entry(set, count, &view)) count++;
  return count;
}

// Find the dumped entry of a tag
static int dump_tag(int set, uint64_t tag, dump_view_t *view) {
  int i;
  for (i = 0; dump_entry(set, i, view); i++)
    if ((uint64_t)view->tag == tag) return 1;
  return 0;
}

static void drain_events(void) {
  trace_view_t view;
  while (pop_event(&view)) {
  }
}

static void expect_event(int kind, int set, uint64_t tag, int start, int count,
                         const uint64_t *evict_tag, const int *evict_start, int reloc) {
  trace_view_t view;
  int i;
  if (!pop_event(&view)) {
    expect(0, "missing event of kind %d", kind);
    return;
  }
  expect(view.kind == kind, "event kind %d, expected %d", view.kind, kind);
  expect(view.set == set, "event set %d, expected %d", view.set, set);
  expect(view.tag == tag, "event tag %llu, expected %llu", (unsigned long long)view.tag,
         (unsigned long long)tag);
  expect(view.start == start, "event start %d, expected %d", view.start, start);
  expect(view.mask == (1 << count) - 1, "event mask 0x%x, expected %d entries", view.mask, count);
  for (i = 0; i < count; i++) {
    expect(view.evict_tag[i] == evict_tag[i], "evict_tag[%d] %llu, expected %llu", i,
           (unsigned long long)view.evict_tag[i], (unsigned long long)evict_tag[i]);
    expect(view.evict_start[i] == evict_start[i], "evict_start[%d] %d, expected %d", i,
           view.evict_start[i], evict_start[i]);
  }
  for (i = count; i < geo_tags; i++)
    expect(view.evict_tag[i] == 0 && view.evict_start[i] == 0, "unused evict slot %d not zero", i);
  expect(view.reloc == reloc, "reloc_start %d, expected %d", view.reloc, reloc);
}

static void expect_no_event(void) {
  trace_view_t view;
  memset(&view, 0, sizeof(view));
  expect(!pop_event(&view), "unexpected event of kind %d", view.kind);
}

static void expect_pattern(const svBitVecVal *data, int64_t line) {
  svBitVecVal pattern[WORDS];
  plc_ref_far_pattern(line, pattern);
  expect(memcmp(data, pattern, sizeof(pattern)) == 0, "data of line 0x%llx is not the far pattern",
         (unsigned long long)line);
}

// Cases on the full model

static void case_reset_and_pattern(void) {
  svBitVecVal data[WORDS];
  begin_case("reset state and far pattern");
  setup(64, 8, 64, 0);

  // Check the pattern formula on hand-worked words
  plc_ref_far_pattern(0, data);
  expect(data[0] == 0x01000193u, "line 0 word 0 0x%08x", data[0]);
  expect(data[1] == 0x02000326u, "line 0 word 1 0x%08x", data[1]);
  plc_ref_far_pattern(1, data);
  expect(data[0] == 0x9F377B44u, "line 1 word 0 0x%08x", data[0]);
  plc_ref_far_pattern(0x100000000ll, data);
  expect(data[0] == 0x86EBCC0Au, "line 2^32 word 0 0x%08x", data[0]);

  // Check counters at reset
  expect(plc_ref_counter(0x100) == 0, "HITS at reset");
  expect(plc_ref_counter(0x144) == 64 * 256, "HOLE_SLOTS at reset %d", plc_ref_counter(0x144));
  expect(plc_ref_counter(0x12C) == -1, "FAR_FORWARDS is not predicted");
  expect(plc_ref_counter(0x130) == -1, "RAW_WAITS is not predicted");
  expect(plc_ref_counter(0x134) == -1, "ERR_NEAR_RD is not predicted");
  expect(plc_ref_trace_width() == 3 + 6 + 27 + 8 + 8 + 8 * 27 + 8 * 8 + 8, "trace width %d",
         plc_ref_trace_width());
  end_case();
}

static void case_sb_miss_hit_grow(void) {
  svBitVecVal data[WORDS];
  dump_view_t view;
  int line;
  begin_case("super-block miss, hit and grow");
  setup(64, 8, 64, 0);

  // Miss with the reset default footprint
  read_line(1, 3, 5, 0x1234, data);
  expect_pattern(data, line_addr(1, 3, 5));
  expect_event(SB_MISS, 3, 1, 0, 0, NULL, NULL, 0);
  expect(dump_entry(3, 0, &view), "entry present");
  expect(view.valid == 1 && view.rank == 0 && view.level == 0, "data0 fields");
  expect(view.start == 0 && view.size == 16, "start %d size %d", view.start, view.size);
  expect(view.key == (0x1234 << 6 | 5), "key 0x%x", view.key);
  for (line = 0; line < 64; line++) {
    int want = line == 5 ? CLEAN : line < 16 ? FETCHED : ABSENT;
    expect(view.state[line] == want, "line %d state %d, expected %d", line, view.state[line], want);
  }
  expect(plc_ref_counter(0x104) == 1 && plc_ref_counter(0x118) == 1, "miss counters");
  expect(plc_ref_counter(0x11C) == 16, "LINES_FETCHED %d", plc_ref_counter(0x11C));
  expect(plc_ref_counter(0x144) == 64 * 256 - 16, "HOLE_SLOTS %d", plc_ref_counter(0x144));

  // Hit on a fetched line
  read_line(1, 3, 7, 0x1234, data);
  expect_pattern(data, line_addr(1, 3, 7));
  expect_no_event();
  dump_entry(3, 0, &view);
  expect(view.state[7] == CLEAN, "hit moves fetched to clean");
  expect(plc_ref_counter(0x100) == 1, "HITS %d", plc_ref_counter(0x100));

  // Grow a sole resident
  read_line(1, 3, 20, 0x1234, data);
  expect_pattern(data, line_addr(1, 3, 20));
  expect_event(BM_GROW, 3, 1, 0, 0, NULL, NULL, 0);
  dump_entry(3, 0, &view);
  expect(view.size == 17 && view.state[20] == CLEAN, "grown to %d", view.size);
  expect(plc_ref_counter(0x108) == 1, "BM_GROW %d", plc_ref_counter(0x108));
  expect(plc_ref_counter(0x11C) == 17, "LINES_FETCHED %d", plc_ref_counter(0x11C));
  expect(plc_ref_counter(0x144) == 64 * 256 - 17, "HOLE_SLOTS %d", plc_ref_counter(0x144));

  // Grow into a gap left between two residents
  read_line(2, 3, 0, 0x99, NULL);
  expect_event(SB_MISS, 3, 2, 17, 0, NULL, NULL, 0);
  read_line(3, 3, 0, 0x99, NULL);
  expect_event(SB_MISS, 3, 3, 33, 0, NULL, NULL, 0);
  plc_ref_maint(3, 0, address(2, 3, 0), address(2, 3, 0));
  drain_events();
  read_line(1, 3, 30, 0x1234, NULL);
  expect_event(BM_GROW, 3, 1, 0, 0, NULL, NULL, 0);
  end_case();
}

static void case_relocate(void) {
  const uint64_t c_tag[1] = {3};
  const int c_start[1] = {32};
  const uint64_t e_tag[1] = {5};
  const int e_start[1] = {64};
  dump_view_t view;
  uint64_t tag;
  begin_case("block miss case 2, smallest gap and tie");
  setup(64, 8, 64, 0);

  // Pack six 16-line residents from slot 0
  for (tag = 1; tag <= 6; tag++) {
    read_line(tag, 7, 0, 0x10, NULL);
    expect_event(SB_MISS, 7, tag, (int)(tag - 1) * 16, 0, NULL, NULL, 0);
  }

  // Open two equal gaps at 32 and 64
  plc_ref_maint(7, 0, address(3, 7, 0), address(3, 7, 0));
  expect_event(MAINT, 7, 0, 0, 1, c_tag, c_start, 0);
  plc_ref_maint(7, 1, address(5, 7, 0), address(5, 7, 0));
  expect_event(MAINT, 7, 0, 0, 1, e_tag, e_start, 0);
  expect(plc_ref_writeback_pop(&(int64_t){0}, (svBitVecVal[WORDS]){0}) == 0,
         "clean flush writes nothing back");

  // Block miss on the first resident moves the second to slot 32
  read_line(1, 7, 40, 0x10, NULL);
  expect_event(BM_RELOCATE, 7, 1, 0, 0, NULL, NULL, 32);
  expect(plc_ref_counter(0x10C) == 1, "BM_RELOCATE %d", plc_ref_counter(0x10C));
  expect(dump_tag(7, 1, &view) && view.start == 0 && view.size == 17, "S start %d size %d",
         view.start, view.size);
  expect(dump_tag(7, 2, &view) && view.start == 32 && view.size == 16, "N start %d", view.start);
  expect(dump_entry(7, 1, &view) && view.tag == 2, "dump sorted by start");
  expect(plc_ref_counter(0x144) == 64 * 256 - 65, "HOLE_SLOTS %d", plc_ref_counter(0x144));
  end_case();
}

static void case_evict_neighbor(void) {
  svBitVecVal data[WORDS];
  svBitVecVal back[WORDS];
  const uint64_t n_tag[1] = {2};
  const int n_start[1] = {32};
  int64_t back_addr;
  dump_view_t view;
  uint64_t tag;
  int i;
  begin_case("block miss case 3 with dirty neighbour");
  setup(64, 8, 64, 0);
  set_default_fp(fp_lines(32));

  // Fill the row with eight 32-line residents
  for (tag = 1; tag <= 8; tag++) read_line(tag, 9, 0, (int)tag, NULL);
  drain_events();
  expect(plc_ref_counter(0x144) == 63 * 256, "row full");

  // Dirty the neighbour and miss on a line of the first resident
  fill_data(data, 0x42);
  write_line(2, 9, 5, 2, data, full_strb);
  expect_no_event();
  read_line(1, 9, 40, 1, NULL);
  expect_event(BM_EVICT, 9, 1, 0, 1, n_tag, n_start, 0);
  expect(plc_ref_counter(0x110) == 1, "BM_EVICT %d", plc_ref_counter(0x110));
  expect(plc_ref_counter(0x120) == 2 && plc_ref_counter(0x124) == 30, "used %d unused %d",
         plc_ref_counter(0x120), plc_ref_counter(0x124));
  expect(plc_ref_counter(0x144) == 63 * 256 + 31, "HOLE_SLOTS %d", plc_ref_counter(0x144));

  // Check the write-back
  expect(plc_ref_writeback_pop(&back_addr, back), "write-back present");
  expect(back_addr == line_addr(2, 9, 5), "write-back address 0x%llx",
         (unsigned long long)back_addr);
  expect(memcmp(back, data, sizeof(data)) == 0, "write-back data");
  expect(!plc_ref_writeback_pop(&back_addr, back), "one write-back only");
  expect(plc_ref_counter(0x128) == 1, "WRITEBACKS %d", plc_ref_counter(0x128));

  // Check ranks after the eviction
  expect(dump_count(9) == 7, "seven residents left");
  for (i = 0; dump_entry(9, i, &view); i++) {
    int want = view.tag == 1 ? 0 : 9 - view.tag;
    expect(view.rank == want, "tag %d rank %d, expected %d", view.tag, view.rank, want);
  }

  // Neighbour's footprint was learned at eviction
  read_line(1, 10, 0, 2, NULL);
  expect(dump_tag(10, 1, &view) && view.size == 2 && view.state[5] == FETCHED,
         "learned footprint size %d", view.size);
  expect(plc_ref_counter(0x114) == 1, "PRED_HITS %d", plc_ref_counter(0x114));

  // Refetch returns the written data
  read_line(2, 9, 5, 2, back);
  expect(memcmp(back, data, sizeof(data)) == 0, "data after write-back");
  end_case();
}

static void case_placement_rules(void) {
  int valid[16] = {0};
  int start[16] = {0};
  int size[16] = {0};
  int rank[16] = {0};
  int place;
  int mask;
  int bm_case;
  int neighbor;
  int new_start;
  int i;
  begin_case("placement with a free tag, smallest gap and ties");

  // Empty row
  plc_ref_place(8, valid, start, size, rank, LRU_EXPAND, 10, &place, &mask);
  expect(place == 0 && mask == 0, "empty row place %d mask 0x%x", place, mask);

  // Gaps of 20 at slot 20, 20 at slot 80 and 136 at slot 120, ways out of slot order
  valid[5] = 1, start[5] = 0, size[5] = 20, rank[5] = 0;
  valid[2] = 1, start[2] = 40, size[2] = 40, rank[2] = 1;
  valid[0] = 1, start[0] = 100, size[0] = 20, rank[0] = 2;
  plc_ref_place(8, valid, start, size, rank, MAX_MIN, 20, &place, &mask);
  expect(place == 20 && mask == 0, "tie goes to slot 20, got %d mask 0x%x", place, mask);
  plc_ref_place(8, valid, start, size, rank, MAX_MIN, 21, &place, &mask);
  expect(place == 120 && mask == 0, "need 21 goes to slot 120, got %d", place);
  plc_ref_place(8, valid, start, size, rank, MAX_MIN, 12, &place, &mask);
  expect(place == 20 && mask == 0, "need 12 goes to slot 20, got %d", place);

  // A larger gap before a smaller one in slot order
  start[5] = 0, size[5] = 10;
  plc_ref_place(8, valid, start, size, rank, MAX_MIN, 20, &place, &mask);
  expect(place == 80, "smallest gap wins over the earlier one, got %d", place);

  // No free tag evicts even though a gap fits
  for (i = 0; i < 8; i++) {
    valid[i] = 1;
    start[i] = 24 * i;
    size[i] = 24;
    rank[i] = i;
  }
  plc_ref_place(8, valid, start, size, rank, MAX_MIN, 20, &place, &mask);
  expect(mask == 0x80 && place == 168, "all tags valid evicts way 7, got 0x%x at %d", mask, place);

  // Ignore entries past the tag count
  plc_ref_place(4, valid, start, size, rank, MAX_MIN, 20, &place, &mask);
  expect(mask == 0x8 && place == 72, "four tags evicts way 3, got 0x%x at %d", mask, place);

  // Block-miss cases, S is way 3 and N is way 1
  memset(valid, 0, sizeof(valid));
  valid[3] = 1, start[3] = 0, size[3] = 16;
  valid[1] = 1, start[1] = 16, size[1] = 16;
  valid[6] = 1, start[6] = 48, size[6] = 64;
  valid[0] = 1, start[0] = 112, size[0] = 64;
  valid[4] = 1, start[4] = 176, size[4] = 64;
  plc_ref_bm_case(8, valid, start, size, 3, &bm_case, &neighbor, &new_start);
  expect(bm_case == 1 && neighbor == 1 && new_start == 32,
         "equal gaps relocate after N to 32, got %d %d %d", bm_case, neighbor, new_start);
  plc_ref_bm_case(8, valid, start, size, 1, &bm_case, &neighbor, &new_start);
  expect(bm_case == 0 && neighbor == 6, "N itself grows, got %d %d", bm_case, neighbor);

  // Smaller gap wins over a lower one
  start[6] = 56, size[6] = 56;
  plc_ref_bm_case(8, valid, start, size, 3, &bm_case, &neighbor, &new_start);
  expect(bm_case == 1 && new_start == 240, "relocate to 240, got %d %d", bm_case, new_start);

  // Same layout turned by 200 slots, one resident across the row end
  for (i = 0; i < 8; i++) start[i] = (start[i] + 200) & 255;
  start[6] = 248, size[6] = 64;
  plc_ref_bm_case(8, valid, start, size, 3, &bm_case, &neighbor, &new_start);
  expect(bm_case == 1 && new_start == 184, "relocate to 184, got %d %d", bm_case, new_start);

  // No gap anywhere evicts N
  for (i = 0; i < 8; i++) start[i] = (start[i] + 56) & 255;
  start[6] = 32, size[6] = 80;
  size[4] = 80;
  plc_ref_bm_case(8, valid, start, size, 3, &bm_case, &neighbor, &new_start);
  expect(bm_case == 2 && neighbor == 1, "evict, got %d %d", bm_case, neighbor);
  end_case();
}

static void case_wrap(void) {
  dump_view_t view;
  uint64_t tag;
  int valid[16] = {0};
  int start[16] = {0};
  int size[16] = {0};
  int rank[16] = {0};
  int place;
  int mask;
  int i;
  begin_case("wrap-around past slot 255");
  setup(64, 8, 64, 0);
  set_default_fp(fp_lines(32));

  // Seven residents at 0..223, then free the first
  for (tag = 1; tag <= 7; tag++) read_line(tag, 40, 0, 0x20, NULL);
  plc_ref_maint(40, 0, address(1, 40, 0), address(1, 40, 0));
  drain_events();

  // A 48-line block goes to 224 and wraps to slot 15
  set_default_fp(fp_lines(48));
  read_line(8, 40, 0, 0x21, NULL);
  expect_event(SB_MISS, 40, 8, 224, 0, NULL, NULL, 0);
  expect(dump_entry(40, 6, &view) && view.tag == 8 && view.start == 224 && view.size == 48,
         "wrapped resident last in dump");
  expect(dump_entry(40, 0, &view) && view.tag == 2, "first in dump is tag 2");

  // Grow across the row end
  read_line(8, 40, 50, 0x21, NULL);
  expect_event(BM_GROW, 40, 8, 224, 0, NULL, NULL, 0);

  // Next block goes into the 15 slots left at 17
  set_default_fp(fp_lines(14));
  read_line(9, 40, 0, 0x22, NULL);
  expect_event(SB_MISS, 40, 9, 17, 0, NULL, NULL, 0);
  expect(plc_ref_counter(0x144) == 64 * 256 - 255, "HOLE_SLOTS %d", plc_ref_counter(0x144));

  // A run that wraps under LRU-expand
  for (i = 0; i < 8; i++) {
    valid[i] = 1;
    start[i] = 32 * i;
    size[i] = 32;
    rank[i] = i == 7 ? 7 : i == 0 ? 6 : i;
  }
  rank[6] = 0;
  plc_ref_place(8, valid, start, size, rank, LRU_EXPAND, 64, &place, &mask);
  expect(mask == 0x81 && place == 224, "wrapped run 0x%x at %d", mask, place);

  // A resident across the row end ahead of the chosen run
  for (i = 0; i < 8; i++) start[i] = (32 * i + 240) & 255;
  plc_ref_place(8, valid, start, size, rank, LRU_EXPAND, 64, &place, &mask);
  expect(mask == 0x81 && place == 208, "shifted wrapped run 0x%x at %d", mask, place);
  plc_ref_place(8, valid, start, size, rank, MAX_MIN, 64, &place, &mask);
  expect(mask == 0x81 && place == 208, "max-min wrapped run 0x%x at %d", mask, place);
  end_case();
}

// Worked example of Efficient Memory Architecture Design for Emerging Technologies, section
// 2.3.1. Eight equal residents A..H in slot order have ranks 4,6,1,7,2,3,5,0 and the new
// block is twice their size.
static void case_thesis_example(void) {
  static const int letter_rank[8] = {4, 6, 1, 7, 2, 3, 5, 0};
  static const int touch_order[8] = {3, 1, 6, 0, 5, 4, 2, 7};
  static const char *policy_name[3] = {"LRU-expand", "MaxAvg", "MaxMin"};
  int valid[16] = {0};
  int start[16] = {0};
  int size[16] = {0};
  int rank[16] = {0};
  int policy;
  int place;
  int mask;
  int i;
  begin_case("policies on the worked example of the reference thesis");

  for (i = 0; i < 8; i++) {
    valid[i] = 1;
    start[i] = 32 * i;
    size[i] = 32;
    rank[i] = letter_rank[i];
  }

  for (policy = 0; policy < 3; policy++) {
    const uint64_t de_tag[2] = {4, 5};
    const int de_start[2] = {96, 128};
    const uint64_t ab_tag[2] = {1, 2};
    const int ab_start[2] = {0, 32};
    dump_view_t view;
    int want_mask = policy == LRU_EXPAND ? 0x18 : 0x03;
    int want_place = policy == LRU_EXPAND ? 96 : 0;

    // Selector rule on the explicit layout
    printf("  %s\n", policy_name[policy]);
    plc_ref_place(8, valid, start, size, rank, policy, 64, &place, &mask);
    expect(mask == want_mask && place == want_place, "%s evicts 0x%x at %d", policy_name[policy],
           mask, place);

    // Same layout built through requests, tags 1..8 for A..H
    setup(64, 8, 64, 0);
    set_default_fp(fp_lines(32));
    for (i = 0; i < 8; i++) read_line((uint64_t)i + 1, 30, 0, 0x77, NULL);
    for (i = 0; i < 8; i++) read_line((uint64_t)touch_order[i] + 1, 30, 0, 0x77, NULL);
    drain_events();
    for (i = 0; dump_entry(30, i, &view); i++)
      expect(view.rank == letter_rank[i], "letter %d rank %d", i, view.rank);

    plc_ref_marker(0x008, policy);
    set_default_fp(fp_lines(64));
    read_line(9, 30, 0, 0x78, NULL);
    if (policy == LRU_EXPAND)
      expect_event(SB_MISS, 30, 9, 96, 2, de_tag, de_start, 0);
    else
      expect_event(SB_MISS, 30, 9, 0, 2, ab_tag, ab_start, 0);
    expect(dump_count(30) == 7, "seven residents after the miss");
    expect(plc_ref_counter(0x144) == 63 * 256, "row still full");
  }
  end_case();
}

static void case_score_ties(void) {
  static const int tie_rank[8] = {2, 7, 0, 6, 3, 1, 5, 4};
  static const int mix_start[8] = {0, 40, 64, 80, 112, 144, 176, 208};
  static const int mix_size[8] = {40, 24, 16, 32, 32, 32, 32, 48};
  static const int mix_rank[8] = {5, 7, 4, 0, 1, 2, 6, 3};
  int valid[16] = {0};
  int start[16] = {0};
  int size[16] = {0};
  int rank[16] = {0};
  int place;
  int mask;
  int i;
  begin_case("scores, span and slot tie-breaks");

  // Three pairs sum to 9. The span breaks the first tie and the slot the second.
  for (i = 0; i < 8; i++) {
    valid[i] = 1;
    start[i] = 32 * i;
    size[i] = i == 7 ? 26 : 32;
    rank[i] = tie_rank[i];
  }
  plc_ref_place(8, valid, start, size, rank, MAX_AVG, 64, &place, &mask);
  expect(mask == 0x18 && place == 96, "max-avg tie 0x%x at %d", mask, place);

  // Single run against pairs of equal minimum
  for (i = 0; i < 8; i++) {
    size[i] = 32;
    rank[i] = 0;
  }
  size[3] = 20;
  rank[3] = 7;
  rank[4] = 6;
  rank[0] = 1, rank[1] = 2, rank[2] = 3, rank[5] = 4, rank[6] = 5;
  plc_ref_place(8, valid, start, size, rank, MAX_MIN, 40, &place, &mask);
  expect(mask == 0x10 && place == 116, "max-min smaller span 0x%x at %d", mask, place);

  // Runs of different length under each policy
  for (i = 0; i < 8; i++) {
    start[i] = mix_start[i];
    size[i] = mix_size[i];
    rank[i] = mix_rank[i];
  }
  plc_ref_place(8, valid, start, size, rank, MAX_AVG, 40, &place, &mask);
  expect(mask == 0x06 && place == 40, "max-avg 5.5 over 5, got 0x%x at %d", mask, place);
  plc_ref_place(8, valid, start, size, rank, MAX_MIN, 40, &place, &mask);
  expect(mask == 0x01 && place == 0, "max-min single run, got 0x%x at %d", mask, place);
  plc_ref_place(8, valid, start, size, rank, LRU_EXPAND, 40, &place, &mask);
  expect(mask == 0x03 && place == 0, "lru-expand toward rank 5, got 0x%x at %d", mask, place);

  // Mean of a single run beats a larger sum
  rank[0] = 7;
  rank[1] = 5;
  plc_ref_place(8, valid, start, size, rank, MAX_AVG, 40, &place, &mask);
  expect(mask == 0x01 && place == 0, "max-avg mean 7 over sum 9, got 0x%x at %d", mask, place);

  // One tag and no free one takes the whole row from the resident start
  plc_ref_place(1, valid, start, size, rank, MAX_MIN, 40, &place, &mask);
  expect(mask == 0x01 && place == 0, "one tag, got 0x%x at %d", mask, place);
  start[0] = 10;
  plc_ref_place(1, valid, start, size, rank, LRU_EXPAND, 40, &place, &mask);
  expect(mask == 0x01 && place == 10, "one tag at 10, got 0x%x at %d", mask, place);
  end_case();
}

static void case_early_update(void) {
  const uint64_t x_tag[1] = {1};
  const int x_start[1] = {0};
  dump_view_t view;
  uint64_t tag;
  int line;
  begin_case("early update then eviction");
  setup(64, 8, 64, 0);
  plc_ref_marker(0x00C, 0x00000004);
  set_default_fp(fp_lines(8));

  // Cross T1 on the fourth used line
  read_line(1, 10, 0, 0x55, NULL);
  read_line(1, 10, 1, 0x55, NULL);
  read_line(1, 10, 2, 0x55, NULL);
  dump_tag(10, 1, &view);
  expect(view.level == 0, "level before crossing %d", view.level);
  read_line(1, 10, 3, 0x55, NULL);
  dump_tag(10, 1, &view);
  expect(view.level == 1, "level after crossing %d", view.level);

  // Another set learns the partial footprint
  read_line(1, 11, 0, 0x55, NULL);
  dump_tag(11, 1, &view);
  expect(view.size == 4 && view.state[0] == CLEAN && view.state[3] == FETCHED,
         "early footprint size %d", view.size);
  expect(plc_ref_counter(0x114) == 1, "PRED_HITS %d", plc_ref_counter(0x114));

  // More lines without a new level
  read_line(1, 10, 9, 0x55, NULL);
  read_line(1, 10, 10, 0x55, NULL);
  dump_tag(10, 1, &view);
  expect(view.level == 1 && view.size == 10, "level %d size %d", view.level, view.size);
  drain_events();

  // Evict it with 64-line blocks under another hint
  set_default_fp(fp_lines(64));
  for (tag = 2; tag <= 4; tag++) read_line(tag, 10, 0, 0x66, NULL);
  drain_events();
  read_line(5, 10, 0, 0x66, NULL);
  expect_event(SB_MISS, 10, 5, 202, 1, x_tag, x_start, 0);

  // The eviction update replaced the early one
  read_line(1, 12, 0, 0x55, NULL);
  dump_tag(12, 1, &view);
  expect(view.size == 6, "final footprint size %d", view.size);
  for (line = 0; line < 64; line++) {
    int want = line == 0 ? CLEAN : (line <= 3 || line == 9 || line == 10) ? FETCHED : ABSENT;
    expect(view.state[line] == want, "line %d state %d", line, view.state[line]);
  }

  // Threshold at one updates at allocation
  plc_ref_marker(0x00C, 0x00030201);
  read_line(1, 13, 7, 0x56, NULL);
  dump_tag(13, 1, &view);
  expect(view.level == 1, "level at allocation %d", view.level);
  read_line(1, 13, 0, 0x56, NULL);
  read_line(1, 13, 1, 0x56, NULL);
  dump_tag(13, 1, &view);
  expect(view.level == 3, "level after three lines %d", view.level);
  end_case();
}

// Hints 0, 0x1008, 0x2010, 0x3018 and 0x4020 at line 0 share predictor set 0
static void case_predictor_replacement(void) {
  static const int sequence[9] = {0, 1, 2, 3, 1, 4, 0, 2, 1};
  static const int want_hit[9] = {0, 0, 0, 0, 1, 0, 0, 0, 1};
  int i;
  begin_case("predictor replacement within one set");
  setup(64, 8, 64, 0);
  plc_ref_marker(0x00C, 0x00000001);

  // Every allocation updates its key at once
  for (i = 0; i < 9; i++) {
    int hits = plc_ref_counter(0x114);
    read_line(1, i, 0, sequence[i] * 0x1008, NULL);
    expect(plc_ref_counter(0x114) - hits == want_hit[i], "lookup %d of hint 0x%x hit %d", i,
           sequence[i] * 0x1008, plc_ref_counter(0x114) - hits);
  }
  expect(plc_ref_counter(0x118) == 7, "PRED_MISSES %d", plc_ref_counter(0x118));
  end_case();
}

static void case_maintenance(void) {
  svBitVecVal data[WORDS];
  svBitVecVal part[WORDS];
  svBitVecVal merged[WORDS];
  svBitVecVal back[WORDS];
  const svBitVecVal strb[2] = {0x0000FFFFu, 0x0u};
  const uint64_t p_tag[1] = {5};
  const int p_start[1] = {0};
  const uint64_t q_tag[1] = {6};
  const int q_start[1] = {16};
  int64_t back_addr;
  int word;
  begin_case("maintenance flush and invalidate");
  setup(64, 8, 64, 0);

  // Dirty two lines of P and one of Q
  fill_data(data, 0x31);
  write_line(5, 20, 2, 1, data, full_strb);
  expect(plc_ref_counter(0x11C) == 15, "full-write miss fetches %d", plc_ref_counter(0x11C));
  fill_data(part, 0x32);
  write_line(5, 20, 3, 1, part, strb);
  write_line(6, 20, 1, 1, part, full_strb);
  drain_events();

  // Flush P only
  plc_ref_maint(20, 1, address(5, 20, 0), address(5, 20, 0));
  expect_event(MAINT, 20, 0, 0, 1, p_tag, p_start, 0);
  plc_ref_far_pattern(line_addr(5, 20, 3), merged);
  for (word = 0; word < 4; word++) merged[word] = part[word];
  expect(plc_ref_writeback_pop(&back_addr, back) && back_addr == line_addr(5, 20, 2) &&
             memcmp(back, data, sizeof(data)) == 0,
         "first write-back is line 2");
  expect(plc_ref_writeback_pop(&back_addr, back) && back_addr == line_addr(5, 20, 3) &&
             memcmp(back, merged, sizeof(merged)) == 0,
         "second write-back is merged line 3");
  expect(!plc_ref_writeback_pop(&back_addr, back), "two write-backs only");
  expect(plc_ref_counter(0x128) == 2, "WRITEBACKS %d", plc_ref_counter(0x128));
  expect(plc_ref_counter(0x120) == 2 && plc_ref_counter(0x124) == 14, "used %d unused %d",
         plc_ref_counter(0x120), plc_ref_counter(0x124));
  expect(dump_count(20) == 1, "Q stays");

  // Invalidate Q, dropping its dirty line
  plc_ref_maint(20, 0, 0, 0xFFFFFFFFFFFFll);
  expect_event(MAINT, 20, 0, 0, 1, q_tag, q_start, 0);
  expect(!plc_ref_writeback_pop(&back_addr, back), "invalidate writes nothing back");
  expect(dump_count(20) == 0, "set empty");
  expect(plc_ref_counter(0x144) == 64 * 256, "HOLE_SLOTS %d", plc_ref_counter(0x144));

  // A step with nothing in range still reports
  plc_ref_maint(21, 1, 0, 0xFFFFFFFFFFFFll);
  expect_event(MAINT, 21, 0, 0, 0, NULL, NULL, 0);

  // Flush left the predictor alone
  read_line(1, 22, 2, 1, NULL);
  expect(plc_ref_counter(0x114) == 0, "PRED_HITS %d after flush", plc_ref_counter(0x114));

  // Flushed data comes back, invalidated data does not
  read_line(5, 20, 2, 1, back);
  expect(memcmp(back, data, sizeof(data)) == 0, "flushed line 2 reads back");
  read_line(5, 20, 3, 1, back);
  expect(memcmp(back, merged, sizeof(merged)) == 0, "flushed line 3 reads back");
  read_line(6, 20, 1, 1, back);
  expect_pattern(back, line_addr(6, 20, 1));
  end_case();
}

static void case_far_read_error(void) {
  svBitVecVal data[WORDS];
  svBitVecVal part[WORDS];
  svBitVecVal full[WORDS];
  svBitVecVal merged[WORDS];
  svBitVecVal back[WORDS];
  const svBitVecVal strb[2] = {0x0000FFFFu, 0x0u};
  const uint64_t a_tag[1] = {9};
  const uint64_t b_tag[1] = {11};
  const int at_zero[1] = {0};
  int64_t back_addr;
  int used;
  int unused;
  int misses;
  int resp;
  int word;
  begin_case("far read error and repair");
  setup(64, 8, 64, 0);
  set_default_fp(fp_lines(16));

  // Line 7 of A fails and is never rewritten
  plc_ref_fail_far_read(line_addr(9, 24, 7));
  expect(plc_ref_armed_far_reads() == 1, "one armed far read");
  read_line(9, 24, 0, 0x77, NULL);
  expect(plc_ref_armed_far_reads() == 0 && plc_ref_repairs_pending() == 1,
         "miss takes the armed read, armed %d pending %d", plc_ref_armed_far_reads(),
         plc_ref_repairs_pending());
  fill_data(part, 0x41);
  write_line(9, 24, 10, 1, part, strb);
  fill_data(full, 0x42);
  write_line(9, 24, 12, 1, full, full_strb);
  resp = plc_ref_read(address(9, 24, 7), 1, data);
  expect(resp == 2, "read of the failed line answers %d", resp);
  resp = plc_ref_write(address(9, 24, 7), 1, part, strb);
  expect(resp == 2, "partial write of the failed line answers %d", resp);
  resp = plc_ref_read(address(9, 24, 7), 1, data);
  expect(resp == 2, "failed line stays failed after a partial write, %d", resp);
  read_line(9, 24, 9, 1, data);
  expect_pattern(data, line_addr(9, 24, 9));
  drain_events();
  used = plc_ref_counter(0x120);
  unused = plc_ref_counter(0x124);

  // Repair writes back lines 10 and 12 only and makes no predictor update
  expect(plc_ref_repair(24, 5) == 0, "repair of a tag without an error refused");
  expect(plc_ref_repair(24, 9) == 1, "repair of A accepted");
  expect_event(REPAIR, 24, 9, 0, 1, a_tag, at_zero, 0);
  plc_ref_far_pattern(line_addr(9, 24, 10), merged);
  for (word = 0; word < 4; word++) merged[word] = part[word];
  expect(plc_ref_writeback_pop(&back_addr, back) && back_addr == line_addr(9, 24, 10) &&
             memcmp(back, merged, sizeof(merged)) == 0,
         "repair writes back merged line 10");
  expect(plc_ref_writeback_pop(&back_addr, back) && back_addr == line_addr(9, 24, 12) &&
             memcmp(back, full, sizeof(full)) == 0,
         "repair writes back line 12");
  expect(!plc_ref_writeback_pop(&back_addr, back), "failed line 7 not written back");
  expect(plc_ref_counter(0x120) == used && plc_ref_counter(0x124) == unused,
         "repair adds to LINES_USED or LINES_UNUSED");
  expect(plc_ref_counter(0x144) == 64 * 256, "HOLE_SLOTS %d after the repair",
         plc_ref_counter(0x144));
  expect(plc_ref_repairs_pending() == 0 && plc_ref_repair(24, 9) == 0, "second repair refused");
  misses = plc_ref_counter(0x118);
  read_line(9, 24, 0, 0x77, NULL);
  expect(plc_ref_counter(0x118) == misses + 1, "lookup after the repair misses the table");
  read_line(9, 24, 7, 0x77, data);
  expect_pattern(data, line_addr(9, 24, 7));
  drain_events();

  // A full write replaces the failed data of line 3 of B and the repair writes it back
  plc_ref_fail_far_read(line_addr(11, 25, 3));
  read_line(11, 25, 0, 0x78, NULL);
  resp = plc_ref_read(address(11, 25, 3), 1, data);
  expect(resp == 2, "read before the full write answers %d", resp);
  write_line(11, 25, 3, 1, full, full_strb);
  write_line(11, 25, 3, 1, part, strb);
  read_line(11, 25, 3, 1, back);
  memcpy(merged, full, sizeof(merged));
  for (word = 0; word < 4; word++) merged[word] = part[word];
  expect(memcmp(back, merged, sizeof(merged)) == 0, "read after the full write");
  drain_events();
  expect(plc_ref_repair(25, 11) == 1, "repair of B accepted");
  expect_event(REPAIR, 25, 11, 0, 1, b_tag, at_zero, 0);
  expect(plc_ref_writeback_pop(&back_addr, back) && back_addr == line_addr(11, 25, 3) &&
             memcmp(back, merged, sizeof(merged)) == 0,
         "repair writes back the rewritten line 3");
  expect(!plc_ref_writeback_pop(&back_addr, back), "one write-back for B");

  // A failed block-miss read fails its own request, and a full-write miss reads nothing
  plc_ref_fail_far_read(line_addr(12, 26, 20));
  plc_ref_fail_far_read(line_addr(13, 26, 2));
  write_line(13, 26, 2, 1, full, full_strb);
  expect(plc_ref_armed_far_reads() == 2, "full-write miss took an armed read");
  drain_events();
  read_line(12, 26, 0, 1, NULL);
  drain_events();
  resp = plc_ref_read(address(12, 26, 20), 1, data);
  expect(resp == 2, "block miss on a failing line answers %d", resp);
  expect(plc_ref_repairs_pending() == 1 && plc_ref_armed_far_reads() == 1,
         "pending %d armed %d after the block miss", plc_ref_repairs_pending(),
         plc_ref_armed_far_reads());
  end_case();
}

static void case_failed_refetch(void) {
  svBitVecVal data[WORDS];
  svBitVecVal part[WORDS];
  const svBitVecVal strb[2] = {0x0000FFFFu, 0x0u};
  int64_t back_addr;
  int resp;
  int tag;
  begin_case("failed line kept across an early eviction and fetched again");
  setup(64, 8, 64, 0);
  set_default_fp(fp_lines(16));

  // Fail line 0 of tag 9, then evict it with eight other tags
  plc_ref_fail_far_read(line_addr(9, 40, 0));
  resp = plc_ref_read(address(9, 40, 0), 1, data);
  expect(resp == 2, "miss whose own read fails answers %d", resp);
  for (tag = 10; tag <= 17; tag++) read_line((uint64_t)tag, 40, 0, 2, NULL);
  drain_events();
  while (plc_ref_writeback_pop(&back_addr, data)) {
  }

  // Refetch without line 0, then miss and hit on it before the repair
  set_default_fp(fp_lines(16) & ~1ull);
  read_line(9, 40, 3, 3, NULL);
  read_line(9, 40, 0, 4, data);
  expect_pattern(data, line_addr(9, 40, 0));
  resp = plc_ref_read(address(9, 40, 0), 4, data);
  expect(resp == 2, "hit on the failed line of the new residency answers %d", resp);
  fill_data(part, 0x61);
  resp = plc_ref_write(address(9, 40, 0), 4, part, strb);
  expect(resp == 2, "partial write hit on the failed line answers %d", resp);
  drain_events();

  // Repair evicts the new residency and writes back line 0, fetched again with good data
  expect(plc_ref_repair(40, 9) == 1, "repair of tag 9 accepted");
  expect(plc_ref_writeback_pop(&back_addr, data) && back_addr == line_addr(9, 40, 0),
         "repair writes back the fetched line 0");
  expect_pattern(data, line_addr(9, 40, 0));
  expect(!plc_ref_writeback_pop(&back_addr, data), "repair writes back more than line 0");
  drain_events();
  read_line(9, 40, 0, 5, data);
  expect_pattern(data, line_addr(9, 40, 0));
  read_line(9, 40, 0, 5, NULL);

  // A full write ends the failure of a line in a new residency
  plc_ref_fail_far_read(line_addr(20, 41, 2));
  set_default_fp(fp_lines(16));
  read_line(20, 41, 0, 6, NULL);
  for (tag = 21; tag <= 28; tag++) read_line((uint64_t)tag, 41, 0, 7, NULL);
  read_line(20, 41, 5, 8, NULL);
  resp = plc_ref_read(address(20, 41, 2), 8, data);
  expect(resp == 2, "hit on line 2 before the full write answers %d", resp);
  write_line(20, 41, 2, 8, part, full_strb);
  read_line(20, 41, 2, 8, data);
  expect(memcmp(data, part, sizeof(part)) == 0, "read after the full write");
  drain_events();
  while (plc_ref_writeback_pop(&back_addr, data)) {
  }
  expect(plc_ref_repair(41, 20) == 1, "repair of tag 20 accepted");
  expect(plc_ref_writeback_pop(&back_addr, data) && back_addr == line_addr(20, 41, 2) &&
             memcmp(data, part, sizeof(part)) == 0,
         "repair writes back the full write of line 2");
  expect(plc_ref_repairs_pending() == 0, "repairs pending %d", plc_ref_repairs_pending());
  end_case();
}

static void case_refetched_eviction(void) {
  svBitVecVal data[WORDS];
  svBitVecVal part[WORDS];
  const svBitVecVal strb[2] = {0x0000FFFFu, 0x0u};
  int64_t back_addr;
  int resp;
  int tag;
  int found;
  begin_case("failed line fetched again and evicted before the repair");
  setup(64, 8, 64, 0);
  set_default_fp(fp_lines(16));

  // Fail line 0 of tag 30 and evict it before the repair
  plc_ref_fail_far_read(line_addr(30, 42, 0));
  resp = plc_ref_read(address(30, 42, 0), 1, data);
  expect(resp == 2, "miss whose own read fails answers %d", resp);
  for (tag = 31; tag <= 38; tag++) read_line((uint64_t)tag, 42, 0, 2, NULL);
  drain_events();
  while (plc_ref_writeback_pop(&back_addr, data)) {
  }

  // Fetch line 0 again and make it dirty with a failing partial write
  set_default_fp(fp_lines(16) & ~1ull);
  read_line(30, 42, 3, 3, NULL);
  read_line(30, 42, 0, 4, NULL);
  fill_data(part, 0x62);
  resp = plc_ref_write(address(30, 42, 0), 4, part, strb);
  expect(resp == 2, "partial write hit on the failed line answers %d", resp);
  drain_events();

  // A miss evicts the new residency before the repair and writes line 0 back
  set_default_fp(fp_lines(16));
  found = 0;
  for (tag = 39; tag <= 46 && !found; tag++) {
    read_line((uint64_t)tag, 42, 0, 5, NULL);
    drain_events();
    while (plc_ref_writeback_pop(&back_addr, data)) {
      if (back_addr != line_addr(30, 42, 0)) continue;
      expect_pattern(data, line_addr(30, 42, 0));
      found++;
    }
  }
  expect(found == 1, "line 0 written back %d times by the eviction", found);

  // Repair finds nothing resident and writes nothing back
  expect(plc_ref_repair(42, 30) == 1, "repair of tag 30 accepted");
  expect(!plc_ref_writeback_pop(&back_addr, data), "repair of an absent tag writes back");
  expect(plc_ref_repairs_pending() == 0, "repairs pending %d", plc_ref_repairs_pending());

  // A partial write that misses fetches the failed line again and merges
  plc_ref_fail_far_read(line_addr(50, 43, 0));
  resp = plc_ref_read(address(50, 43, 0), 6, data);
  expect(resp == 2, "miss whose own read fails answers %d", resp);
  for (tag = 51; tag <= 58; tag++) read_line((uint64_t)tag, 43, 0, 7, NULL);
  drain_events();
  while (plc_ref_writeback_pop(&back_addr, data)) {
  }
  resp = plc_ref_write(address(50, 43, 0), 8, part, strb);
  expect(resp == 0, "partial write miss on the failed line answers %d", resp);
  drain_events();

  // Repair evicts the new residency and writes back the merged line
  expect(plc_ref_repair(43, 50) == 1, "repair of tag 50 accepted");
  expect(plc_ref_writeback_pop(&back_addr, data) && back_addr == line_addr(50, 43, 0),
         "repair writes back the merged line 0");
  expect(memcmp(data, part, 8) == 0, "repair writes back line 0 without the partial write");
  read_line(50, 43, 0, 9, data);
  expect(memcmp(data, part, 8) == 0, "line 0 reads without the partial write after the repair");
  end_case();
}

static void case_refetch_in_footprint(void) {
  svBitVecVal data[WORDS];
  svBitVecVal part[WORDS];
  svBitVecVal merged[WORDS];
  const svBitVecVal strb[2] = {0x0F0F0F0Fu, 0x0F0F0F0Fu};
  const svBitVecVal later_strb[2] = {0xF0F0F0F0u, 0xF0F0F0F0u};
  int64_t back_addr;
  int resp;
  int tag;
  int byte;
  begin_case("failed line fetched again in the footprint of a new residency");
  setup(2048, 8, 64, 0);
  plc_ref_marker(0x00C, 0);
  set_default_fp(fp_lines(16));

  // Line 2 of tag 21 fails in a 16-line fill, and nine 32-line misses evict the super-block
  plc_ref_fail_far_read(line_addr(21, 60, 2));
  read_line(21, 60, 0, 1, data);
  expect_pattern(data, line_addr(21, 60, 0));
  set_default_fp(fp_lines(32));
  for (tag = 22; tag <= 30; tag++) read_line((uint64_t)tag, 60, 0, tag, NULL);
  drain_events();
  while (plc_ref_writeback_pop(&back_addr, data)) {
  }

  // A read of line 0 fetches line 2 again, and a hit on it before the repair fails
  set_default_fp(fp_lines(16));
  read_line(21, 60, 0, 40, data);
  expect_pattern(data, line_addr(21, 60, 0));
  resp = plc_ref_read(address(21, 60, 2), 41, data);
  expect(resp == 2, "hit on the fetched failed line answers %d", resp);
  drain_events();
  expect(plc_ref_repair(60, 21) == 1, "repair of tag 21 accepted");
  expect(!plc_ref_writeback_pop(&back_addr, data), "repair of a clean residency writes back");
  read_line(21, 60, 2, 42, data);
  expect_pattern(data, line_addr(21, 60, 2));
  drain_events();

  // A partial write that misses on line 2 merges, and later requests to line 2 fail
  plc_ref_fail_far_read(line_addr(31, 61, 2));
  read_line(31, 61, 0, 50, NULL);
  set_default_fp(fp_lines(32));
  for (tag = 32; tag <= 40; tag++) read_line((uint64_t)tag, 61, 0, 20 + tag, NULL);
  drain_events();
  while (plc_ref_writeback_pop(&back_addr, data)) {
  }
  set_default_fp(fp_lines(16));
  fill_data(part, 0x71);
  resp = plc_ref_write(address(31, 61, 2), 70, part, strb);
  expect(resp == 0, "partial write miss on the failed line answers %d", resp);
  fill_data(data, 0x72);
  resp = plc_ref_write(address(31, 61, 2), 71, data, later_strb);
  expect(resp == 2, "later partial write to the failed line answers %d", resp);
  resp = plc_ref_read(address(31, 61, 2), 72, data);
  expect(resp == 2, "later read of the failed line answers %d", resp);
  drain_events();

  // Repair evicts the new residency and writes back line 2 with the first partial write only
  plc_ref_far_pattern(line_addr(31, 61, 2), merged);
  for (byte = 0; byte < 64; byte++) {
    uint32_t mask = 0xFFu << (8 * (byte % 4));
    if ((strb[byte / 32] >> (byte % 32)) & 1)
      merged[byte / 4] = (merged[byte / 4] & ~mask) | (part[byte / 4] & mask);
  }
  expect(plc_ref_repair(61, 31) == 1, "repair of tag 31 accepted");
  expect(plc_ref_writeback_pop(&back_addr, data) && back_addr == line_addr(31, 61, 2) &&
             memcmp(data, merged, sizeof(merged)) == 0,
         "repair writes back line 2 merged with the partial write miss");
  expect(!plc_ref_writeback_pop(&back_addr, data), "repair writes back more than line 2");
  read_line(31, 61, 2, 73, data);
  expect(memcmp(data, merged, sizeof(merged)) == 0, "line 2 after the repair");
  end_case();
}

static void case_two_failed_misses(void) {
  svBitVecVal data[WORDS];
  int64_t back_addr;
  int resp;
  begin_case("failed reads of a super-block miss and a block miss of one residency");
  setup(64, 8, 64, 0);
  set_default_fp(fp_lines(16));

  // Line 3 fails in the super-block miss and line 20 in a block miss before its repair
  plc_ref_fail_far_read(line_addr(60, 44, 3));
  plc_ref_fail_far_read(line_addr(60, 44, 20));
  read_line(60, 44, 0, 1, NULL);
  resp = plc_ref_read(address(60, 44, 20), 1, data);
  expect(resp == 2, "block miss whose own read fails answers %d", resp);
  expect(plc_ref_repairs_pending() == 2, "repairs pending %d, expected one per miss",
         plc_ref_repairs_pending());
  drain_events();

  // The first repair evicts the super-block and the second finds it gone
  expect(plc_ref_repair(44, 60) == 1, "first repair of tag 60 accepted");
  expect(plc_ref_repair(44, 60) == 1, "second repair of tag 60 accepted");
  expect(plc_ref_repairs_pending() == 0, "repairs pending %d", plc_ref_repairs_pending());
  expect(!plc_ref_writeback_pop(&back_addr, data), "repairs of clean lines write back");
  read_line(60, 44, 3, 2, data);
  expect_pattern(data, line_addr(60, 44, 3));
  read_line(60, 44, 20, 2, data);
  expect_pattern(data, line_addr(60, 44, 20));
  end_case();
}

static void case_strobes(void) {
  svBitVecVal first[WORDS];
  svBitVecVal second[WORDS];
  svBitVecVal want[WORDS];
  svBitVecVal got[WORDS];
  const svBitVecVal low_strb[2] = {0x0000000Fu, 0xF0000000u};
  const svBitVecVal mid_strb[2] = {0x00FF00FCu, 0x0u};
  int fetched;
  int byte;
  begin_case("strobed writes and read after write");
  setup(2048, 16, 32, 3);

  // Partial write over the far pattern
  fill_data(first, 0x51);
  write_line(77, 1500, 9, 4, first, low_strb);
  plc_ref_far_pattern(line_addr(77, 1500, 9), want);
  want[0] = first[0];
  want[15] = first[15];
  read_line(77, 1500, 9, 4, got);
  expect(memcmp(got, want, sizeof(want)) == 0, "first partial write merged");

  // Second partial write overlapping the first
  fill_data(second, 0x52);
  write_line(77, 1500, 9, 4, second, mid_strb);
  for (byte = 0; byte < 64; byte++) {
    if ((mid_strb[byte / 32] >> (byte % 32)) & 1) {
      uint32_t lane = 0xFFu << (8 * (byte % 4));
      want[byte / 4] = (want[byte / 4] & ~lane) | (second[byte / 4] & lane);
    }
  }
  read_line(77, 1500, 9, 4, got);
  expect(memcmp(got, want, sizeof(want)) == 0, "second partial write merged");

  // Full write replaces everything
  write_line(77, 1500, 9, 4, first, full_strb);
  read_line(77, 1500, 9, 4, got);
  expect(memcmp(got, first, sizeof(first)) == 0, "full write read back");

  // Block misses fetch the line only for a partial write
  fetched = plc_ref_counter(0x11C);
  write_line(77, 1500, 20, 4, second, full_strb);
  expect(plc_ref_counter(0x11C) == fetched, "full-write block miss fetched");
  write_line(77, 1500, 21, 4, second, mid_strb);
  expect(plc_ref_counter(0x11C) == fetched + 1, "partial-write block miss fetched");
  expect(plc_ref_counter(0x108) == 2, "BM_GROW %d", plc_ref_counter(0x108));
  read_line(77, 1500, 20, 4, got);
  expect(memcmp(got, second, sizeof(second)) == 0, "full-write block miss read back");

  // Slice bits of the request address are ignored
  expect(plc_ref_read(address(77, 1500, 9) ^ (5ll << (6 + 5)), 4, got) == 0, "aliased read");
  expect(memcmp(got, first, sizeof(first)) == 0, "aliased read returns the line");
  expect(plc_ref_counter(0x100) == 7, "HITS %d", plc_ref_counter(0x100));

  // Neighbouring line of the same block keeps the pattern
  read_line(77, 1500, 10, 4, got);
  expect_pattern(got, line_addr(77, 1500, 10));
  end_case();
}

static void case_trace_layout(void) {
  svBitVecVal trace[32];
  int width;
  int set_pos;
  begin_case("trace bit layout at the default geometry");
  setup(2048, 8, 64, 0);
  width = plc_ref_trace_width();
  expect(width == 300, "width %d", width);

  // Miss in set 0x5A5 of tag 0x2ABCDE at slot 0, then decode at fixed bit positions
  plc_ref_read(address(0x2ABCDE, 0x5A5, 3), 0, (svBitVecVal[WORDS]){0});
  expect(plc_ref_event_pop(trace), "event present");
  expect(get_bits(trace, 297, 3) == SB_MISS, "kind at 299:297");
  set_pos = 297 - 11;
  expect(get_bits(trace, set_pos, 11) == 0x5A5, "set at 296:286");
  expect(get_bits(trace, set_pos - 22, 22) == 0x2ABCDE, "tag at 285:264");
  expect(get_bits(trace, 0, 64) == 0 && get_bits(trace, 64, 64) == 0 &&
             get_bits(trace, 128, 64) == 0 && get_bits(trace, 192, 64) == 0 &&
             get_bits(trace, 256, 8) == 0,
         "lower fields zero");
  expect((trace[9] >> 12) == 0, "bits past the width zero");
  end_case();
}

// Random traffic with invariant checks

typedef struct {
  int sets;
  int tags;
  int lines;
} geometry_t;

static uint64_t rng_state;

static uint32_t rng(void) {
  rng_state ^= rng_state << 13;
  rng_state ^= rng_state >> 7;
  rng_state ^= rng_state << 17;
  return (uint32_t)(rng_state >> 16);
}

#define POOL_SETS 6
#define POOL_TAGS 12

static svBitVecVal shadow[POOL_SETS][POOL_TAGS][MAX_LINES][WORDS];
static int pool_set[POOL_SETS];

static int find_pool(int64_t line, int *s, int *t, int *l) {
  int i;
  int j;
  int k;
  for (i = 0; i < POOL_SETS; i++)
    for (j = 0; j < POOL_TAGS; j++)
      for (k = 0; k < geo_lines; k++)
        if (line_addr((uint64_t)j + 1, pool_set[i], k) == line) {
          *s = i;
          *t = j;
          *l = k;
          return 1;
        }
  return 0;
}

static int check_writebacks(void) {
  svBitVecVal data[WORDS];
  int64_t line;
  int count = 0;
  while (plc_ref_writeback_pop(&line, data)) {
    int s;
    int t;
    int l;
    count++;
    if (!find_pool(line, &s, &t, &l))
      expect(0, "write-back of unknown line 0x%llx", (unsigned long long)line);
    else
      expect(memcmp(data, shadow[s][t][l], sizeof(data)) == 0, "write-back data of 0x%llx",
             (unsigned long long)line);
  }
  return count;
}

static void check_set(int set, int *occupied) {
  dump_view_t view;
  int seen_rank = 0;
  int slot[256];
  int count = 0;
  int i;
  memset(slot, 0, sizeof(slot));
  for (i = 0; dump_entry(set, i, &view); i++) {
    int k;
    count++;
    expect(view.size >= 1 && view.valid, "set %d entry %d empty", set, i);
    expect(view.rank < geo_tags && !((seen_rank >> view.rank) & 1), "set %d duplicate rank", set);
    seen_rank |= 1 << view.rank;
    for (k = 0; k < view.size; k++) {
      int s = (view.start + k) & 255;
      expect(!slot[s], "set %d slot %d overlaps", set, s);
      slot[s] = 1;
    }
    *occupied += view.size;
  }
  expect(count <= geo_tags, "set %d holds %d entries", set, count);
  expect(seen_rank == (1 << count) - 1, "set %d ranks not compact", set);
}

static void run_random(geometry_t geometry, int steps) {
  svBitVecVal data[WORDS];
  svBitVecVal strb[2];
  trace_view_t view;
  int writebacks = 0;
  int step;
  int i;
  int j;
  int k;
  printf("  geometry %d sets, %d tags, %d lines\n", geometry.sets, geometry.tags, geometry.lines);
  setup(geometry.sets, geometry.tags, geometry.lines, 5);
  rng_state = 0x9E3779B97F4A7C15ull ^ (uint64_t)geometry.sets * 131 ^ (uint64_t)geometry.tags;
  for (i = 0; i < POOL_SETS; i++) pool_set[i] = (int)(rng() % (uint32_t)geometry.sets);
  for (i = 0; i < POOL_SETS; i++) {
    int clash = 1;
    while (clash) {
      clash = 0;
      for (j = 0; j < i; j++)
        if (pool_set[j] == pool_set[i]) clash = 1;
      if (clash) pool_set[i] = (pool_set[i] + 1) % geometry.sets;
    }
  }
  for (i = 0; i < POOL_SETS; i++)
    for (j = 0; j < POOL_TAGS; j++)
      for (k = 0; k < geometry.lines; k++)
        plc_ref_far_pattern(line_addr((uint64_t)j + 1, pool_set[i], k), shadow[i][j][k]);

  for (step = 0; step < steps; step++) {
    uint32_t pick = rng() % 1000;
    int s = (int)(rng() % POOL_SETS);
    int t = (int)(rng() % POOL_TAGS);
    int l = (int)(rng() % (uint32_t)(rng() % 4 == 0 ? geometry.lines : 16));
    int hint = (int)(rng() % 4);

    // Change decision registers now and then
    if (pick < 10) {
      uint32_t which = rng() % 3;
      if (which == 0) plc_ref_marker(0x008, (int)(rng() % 3));
      if (which == 1) plc_ref_marker(0x00C, (int)(rng() & 0x1F1F1F));
      if (which == 2) set_default_fp((uint64_t)rng() << 32 | rng());
      continue;
    }

    // Flush a random address range over every set
    if (pick < 12) {
      int64_t low = address(rng() % POOL_TAGS, 0, 0);
      int64_t high = low + (int64_t)(rng() % 4) * (address(1, 0, 0));
      for (i = 0; i < geometry.sets; i++) {
        plc_ref_maint(i, 1, low, high);
        expect(pop_event(&view) && view.kind == MAINT && view.set == i, "maintenance event");
        writebacks += check_writebacks();
      }
      continue;
    }

    // Read or write one line
    if (pick < 700) {
      int resp = plc_ref_read(address((uint64_t)t + 1, pool_set[s], l), hint, data);
      expect(resp == 0 && memcmp(data, shadow[s][t][l], sizeof(data)) == 0,
             "read data of set %d tag %d line %d at step %d", pool_set[s], t + 1, l, step);
    } else {
      int byte;
      fill_data(data, rng());
      strb[0] = rng() % 2 ? 0xFFFFFFFFu : rng();
      strb[1] = rng() % 2 ? 0xFFFFFFFFu : rng();
      plc_ref_write(address((uint64_t)t + 1, pool_set[s], l), hint, data, strb);
      for (byte = 0; byte < 64; byte++) {
        if ((strb[byte / 32] >> (byte % 32)) & 1) {
          uint32_t lane = 0xFFu << (8 * (byte % 4));
          svBitVecVal *word = &shadow[s][t][l][byte / 4];
          *word = (*word & ~lane) | (data[byte / 4] & lane);
        }
      }
    }
    while (pop_event(&view))
      expect(view.set == pool_set[s] && view.tag == (uint64_t)t + 1 && view.kind >= SB_MISS &&
                 view.kind <= BM_EVICT,
             "event of the request");
    writebacks += check_writebacks();

    // Check every pool set now and then
    if (step % 97 == 0) {
      int occupied = 0;
      for (i = 0; i < POOL_SETS; i++) check_set(pool_set[i], &occupied);
      expect(plc_ref_counter(0x144) == geometry.sets * 256 - occupied, "HOLE_SLOTS %d at step %d",
             plc_ref_counter(0x144), step);
    }
  }

  // Flush everything and read it all back from far memory
  for (i = 0; i < geometry.sets; i++) {
    plc_ref_maint(i, 1, 0, 0xFFFFFFFFFFFFll);
    drain_events();
    writebacks += check_writebacks();
  }
  expect(plc_ref_counter(0x128) == writebacks, "WRITEBACKS %d, popped %d", plc_ref_counter(0x128),
         writebacks);
  expect(plc_ref_counter(0x144) == geometry.sets * 256, "empty after flush");
  expect(plc_ref_counter(0x11C) >= plc_ref_counter(0x120), "fetched covers used");
  for (i = 0; i < POOL_SETS; i++)
    for (j = 0; j < POOL_TAGS; j++)
      for (k = 0; k < geometry.lines; k++) {
        plc_ref_read(address((uint64_t)j + 1, pool_set[i], k), 0, data);
        if (memcmp(data, shadow[i][j][k], sizeof(data)) != 0) {
          expect(0, "data after flush, set %d tag %d line %d", pool_set[i], j + 1, k);
          return;
        }
      }
}

static void case_random(void) {
  static const geometry_t geometries[5] = {
      {2048, 8, 64}, {64, 16, 32}, {64, 8, 64}, {256, 16, 64}, {1024, 8, 32}};
  int i;
  for (i = 0; i < 5; i++) {
    begin_case("random traffic, invariants and data");
    run_random(geometries[i], 20000);
    end_case();
  }
}

int main(void) {
  case_reset_and_pattern();
  case_sb_miss_hit_grow();
  case_relocate();
  case_evict_neighbor();
  case_placement_rules();
  case_wrap();
  case_thesis_example();
  case_score_ties();
  case_early_update();
  case_predictor_replacement();
  case_maintenance();
  case_far_read_error();
  case_failed_refetch();
  case_refetched_eviction();
  case_refetch_in_footprint();
  case_two_failed_misses();
  case_strobes();
  case_trace_layout();
  case_random();
  printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
