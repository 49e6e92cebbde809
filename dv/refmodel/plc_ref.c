// Slice reference model

#include "plc_ref.h"

#include <stdlib.h>
#include <string.h>

#define ROW_SLOTS 256
#define MAX_TAGS 16
#define MAX_LINES 64
#define LINE_BYTES 64
#define ADDR_BITS 48
#define OFFSET_BITS 6
#define SLICE_BITS 3
#define SLOT_BITS 8
#define PRED_SETS 512
#define PRED_WAYS 4
#define MAX_ARMED 256

enum { LS_ABSENT = 0, LS_FETCHED = 1, LS_CLEAN = 2, LS_DIRTY = 3 };
enum { POLICY_LRU_EXPAND = 0, POLICY_MAX_AVG = 1, POLICY_MAX_MIN = 2 };
enum { CASE_GROW = 0, CASE_RELOCATE = 1, CASE_EVICT = 2 };
enum { TRACE_SB_MISS = 1, TRACE_BM_GROW = 2, TRACE_BM_RELOCATE = 3, TRACE_BM_EVICT = 4,
       TRACE_MAINT = 5, TRACE_REPAIR = 6 };
enum { EVICT_MISS, EVICT_FLUSH, EVICT_INVALIDATE, EVICT_REPAIR };
enum { RESP_OKAY = 0, RESP_SLVERR = 2 };

typedef struct {
  int valid;
  uint64_t tag;
  int start;
  uint8_t state[MAX_LINES];
  int level;
  uint32_t key;
  int rank;
  uint64_t refetched;
} entry_t;

typedef struct {
  entry_t way[MAX_TAGS];
} set_t;

// Residents of one set in slot order
typedef struct {
  int count;
  int way[MAX_TAGS];
  int start[MAX_TAGS];
  int size[MAX_TAGS];
  int rank[MAX_TAGS];
} layout_t;

typedef struct {
  int valid;
  uint32_t ptag;
  uint64_t footprint;
  int rank;
} pred_way_t;

typedef struct {
  int kind;
  int set;
  uint64_t tag;
  int start;
  int count;
  uint64_t evict_tag[MAX_TAGS];
  int evict_start[MAX_TAGS];
  int reloc_start;
} event_t;

typedef struct {
  int64_t line_addr;
  uint8_t data[LINE_BYTES];
} writeback_t;

typedef struct line_node {
  uint64_t addr;
  struct line_node *next;
  uint8_t data[LINE_BYTES];
} line_node_t;

typedef struct {
  line_node_t **bucket;
  size_t buckets;
  size_t count;
} line_map_t;

typedef struct {
  unsigned char *items;
  size_t item_size;
  size_t head;
  size_t tail;
  size_t capacity;
} queue_t;

typedef struct {
  uint32_t hits;
  uint32_t sb_misses;
  uint32_t bm_grow;
  uint32_t bm_relocate;
  uint32_t bm_evict;
  uint32_t pred_hits;
  uint32_t pred_misses;
  uint32_t lines_fetched;
  uint32_t lines_used;
  uint32_t lines_unused;
  uint32_t writebacks;
  uint32_t hole_slots;
} counters_t;

static struct {
  int sets;
  int tags;
  int sb_lines;
  int slice_id;
  int line_w;
  int set_w;
  int tag_w;
  uint64_t line_mask;

  int policy;
  int thresh[3];
  uint64_t default_fp;

  set_t **set;
  pred_way_t pred[PRED_SETS][PRED_WAYS];
  line_map_t dirty;
  line_map_t far;
  queue_t events;
  queue_t writebacks;
  counters_t count;

  // Far reads armed to fail, by line address, and repairs still to be decided
  uint64_t armed[MAX_ARMED];
  int armed_count;
  int repairs_pending;
  int repair_set[MAX_ARMED];
  uint64_t repair_tag[MAX_ARMED];
  int repair_id[MAX_ARMED];
  int next_repair_id;

  // Failed lines by line address, each held until the repair that owns it. The address
  // outlives the residency, because an early eviction does not end the failure.
  uint64_t failed_addr[MAX_ARMED];
  int failed_repair[MAX_ARMED];
  int failed_count;
} model;

// Small helpers

static int log2_int(int value) {
  int bits = 0;
  while ((1 << bits) < value) bits++;
  return bits;
}

static int popcount64(uint64_t value) {
  int bits = 0;
  while (value) {
    value &= value - 1;
    bits++;
  }
  return bits;
}

static int slot_mod(int value) { return (int)((unsigned)value & (ROW_SLOTS - 1)); }

// Line map keyed by line address

static size_t map_hash(uint64_t addr, size_t buckets) {
  uint64_t mixed = addr * 0x9E3779B97F4A7C15ull;
  return (size_t)(mixed >> 32) & (buckets - 1);
}

static void map_clear(line_map_t *map) {
  size_t i;
  for (i = 0; i < map->buckets; i++) {
    line_node_t *node = map->bucket[i];
    while (node) {
      line_node_t *next = node->next;
      free(node);
      node = next;
    }
  }
  free(map->bucket);
  map->bucket = NULL;
  map->buckets = 0;
  map->count = 0;
}

static line_node_t *map_find(const line_map_t *map, uint64_t addr) {
  line_node_t *node;
  if (map->buckets == 0) return NULL;
  for (node = map->bucket[map_hash(addr, map->buckets)]; node; node = node->next)
    if (node->addr == addr) return node;
  return NULL;
}

static void map_grow(line_map_t *map) {
  size_t buckets = map->buckets ? map->buckets * 2 : 1024;
  line_node_t **bucket = (line_node_t **)calloc(buckets, sizeof(line_node_t *));
  size_t i;
  for (i = 0; i < map->buckets; i++) {
    line_node_t *node = map->bucket[i];
    while (node) {
      line_node_t *next = node->next;
      size_t index = map_hash(node->addr, buckets);
      node->next = bucket[index];
      bucket[index] = node;
      node = next;
    }
  }
  free(map->bucket);
  map->bucket = bucket;
  map->buckets = buckets;
}

static line_node_t *map_insert(line_map_t *map, uint64_t addr) {
  line_node_t *node = map_find(map, addr);
  size_t index;
  if (node) return node;
  if (map->count >= map->buckets * 2) map_grow(map);
  node = (line_node_t *)calloc(1, sizeof(line_node_t));
  node->addr = addr;
  index = map_hash(addr, map->buckets);
  node->next = map->bucket[index];
  map->bucket[index] = node;
  map->count++;
  return node;
}

static void map_remove(line_map_t *map, uint64_t addr) {
  line_node_t **link;
  if (map->buckets == 0) return;
  for (link = &map->bucket[map_hash(addr, map->buckets)]; *link; link = &(*link)->next) {
    if ((*link)->addr == addr) {
      line_node_t *node = *link;
      *link = node->next;
      free(node);
      map->count--;
      return;
    }
  }
}

// Growable FIFO of fixed-size items

static void queue_init(queue_t *queue, size_t item_size) {
  free(queue->items);
  memset(queue, 0, sizeof(*queue));
  queue->item_size = item_size;
}

static void queue_push(queue_t *queue, const void *item) {
  if (queue->tail == queue->capacity) {
    if (queue->head > 0) {
      memmove(queue->items, queue->items + queue->head * queue->item_size,
              (queue->tail - queue->head) * queue->item_size);
      queue->tail -= queue->head;
      queue->head = 0;
    } else {
      queue->capacity = queue->capacity ? queue->capacity * 2 : 64;
      queue->items = (unsigned char *)realloc(queue->items, queue->capacity * queue->item_size);
    }
  }
  memcpy(queue->items + queue->tail * queue->item_size, item, queue->item_size);
  queue->tail++;
}

static int queue_pop(queue_t *queue, void *item) {
  if (queue->head == queue->tail) return 0;
  memcpy(item, queue->items + queue->head * queue->item_size, queue->item_size);
  queue->head++;
  if (queue->head == queue->tail) queue->head = queue->tail = 0;
  return 1;
}

// Bit vectors as seen through DPI

static void put_bits(svBitVecVal *vector, int position, int width, uint64_t value) {
  int i;
  for (i = 0; i < width; i++) {
    int bit = position + i;
    if ((value >> i) & 1) vector[bit / 32] |= (svBitVecVal)1 << (bit % 32);
  }
}

static void bytes_to_vector(const uint8_t *bytes, svBitVecVal *vector) {
  int word;
  for (word = 0; word < LINE_BYTES / 4; word++)
    vector[word] = (svBitVecVal)bytes[4 * word] | (svBitVecVal)bytes[4 * word + 1] << 8 |
                   (svBitVecVal)bytes[4 * word + 2] << 16 | (svBitVecVal)bytes[4 * word + 3] << 24;
}

static void vector_to_bytes(const svBitVecVal *vector, uint8_t *bytes) {
  int byte;
  for (byte = 0; byte < LINE_BYTES; byte++)
    bytes[byte] = (uint8_t)(vector[byte / 4] >> (8 * (byte % 4)));
}

// Far memory pattern

void plc_ref_far_pattern(int64_t line_addr, svBitVecVal *data) {
  uint32_t low = (uint32_t)line_addr;
  uint32_t high = (uint32_t)((uint64_t)line_addr >> 32);
  uint32_t word;
  for (word = 0; word < LINE_BYTES / 4; word++)
    data[word] = low * 0x9E3779B1u + high * 0x85EBCA77u + (word + 1) * 0x01000193u;
}

static void far_line(uint64_t line_addr, uint8_t *bytes) {
  const line_node_t *node = map_find(&model.far, line_addr);
  svBitVecVal vector[LINE_BYTES / 4];
  if (node) {
    memcpy(bytes, node->data, LINE_BYTES);
    return;
  }
  plc_ref_far_pattern((int64_t)line_addr, vector);
  vector_to_bytes(vector, bytes);
}

// Address fields

static uint64_t line_address(uint64_t tag, int set, int line) {
  uint64_t sb = (tag << model.set_w) | (uint64_t)set;
  return (((sb << SLICE_BITS) | (uint64_t)model.slice_id) << model.line_w) | (uint64_t)line;
}

static uint64_t base_address(uint64_t tag, int set) {
  return line_address(tag, set, 0) << OFFSET_BITS;
}

// Set storage

static set_t *set_get(int set) {
  if (!model.set[set]) model.set[set] = (set_t *)calloc(1, sizeof(set_t));
  return model.set[set];
}

static uint64_t entry_vector(const entry_t *entry, int low_state) {
  uint64_t vector = 0;
  int line;
  for (line = 0; line < model.sb_lines; line++)
    if (entry->state[line] >= low_state) vector |= 1ull << line;
  return vector;
}

static uint64_t entry_present(const entry_t *entry) { return entry_vector(entry, LS_FETCHED); }
static uint64_t entry_used(const entry_t *entry) { return entry_vector(entry, LS_CLEAN); }
static int entry_size(const entry_t *entry) { return popcount64(entry_present(entry)); }

// Layout rules

static int layout_end(const layout_t *layout, int i) {
  return slot_mod(layout->start[i] + layout->size[i]);
}

static int layout_gap_after(const layout_t *layout, int i) {
  if (layout->count == 1) return ROW_SLOTS - layout->size[0];
  return slot_mod(layout->start[(i + 1) % layout->count] - layout_end(layout, i));
}

static int layout_span(const layout_t *layout, int first, int length) {
  int prev = (first + layout->count - 1) % layout->count;
  int after = (first + length) % layout->count;
  if (length >= layout->count) return ROW_SLOTS;
  return slot_mod(layout->start[after] - layout_end(layout, prev));
}

static int layout_run_slot(const layout_t *layout, int first, int length) {
  if (length >= layout->count) return layout->start[first];
  return layout_end(layout, (first + layout->count - 1) % layout->count);
}

static int layout_run_mask(const layout_t *layout, int first, int length) {
  int mask = 0;
  int i;
  for (i = 0; i < length; i++) mask |= 1 << ((first + i) % layout->count);
  return mask;
}

static void layout_build(layout_t *layout, int tags, const int *valid, const int *start,
                         const int *size, const int *rank) {
  int way;
  layout->count = 0;
  for (way = 0; way < tags; way++) {
    int i;
    if (!valid[way]) continue;

    // Insert in start order
    i = layout->count++;
    while (i > 0 && layout->start[i - 1] > start[way]) {
      layout->way[i] = layout->way[i - 1];
      layout->start[i] = layout->start[i - 1];
      layout->size[i] = layout->size[i - 1];
      layout->rank[i] = layout->rank[i - 1];
      i--;
    }
    layout->way[i] = way;
    layout->start[i] = start[way];
    layout->size[i] = size[way];
    layout->rank[i] = rank ? rank[way] : 0;
  }
}

// Returns the evicted residents as a mask over layout positions.
static int layout_place(const layout_t *layout, int tag_free, int policy, int need, int *place) {
  int count = layout->count;
  int best = -1;
  int best_gap = 0;
  int best_slot = 0;
  int best_span = 0;
  int best_sum = 0;
  int best_count = 0;
  int best_mask = 0;
  int i;

  // Place in an empty row
  if (count == 0) {
    *place = 0;
    return 0;
  }

  // Place in the smallest fitting gap
  if (tag_free) {
    for (i = 0; i < count; i++) {
      int gap = layout_gap_after(layout, i);
      int slot = layout_end(layout, i);
      if (gap < need) continue;
      if (best < 0 || gap < best_gap || (gap == best_gap && slot < best_slot)) {
        best = i;
        best_gap = gap;
        best_slot = slot;
      }
    }
    if (best >= 0) {
      *place = best_slot;
      return 0;
    }
  }

  // Grow the run of the least recent resident
  if (policy != POLICY_MAX_AVG && policy != POLICY_MAX_MIN) {
    int first = 0;
    int length = 1;
    for (i = 1; i < count; i++)
      if (layout->rank[i] > layout->rank[first]) first = i;
    while (layout_span(layout, first, length) < need) {
      int before = (first + count - 1) % count;
      int after = (first + length) % count;
      if (before != after && layout->rank[before] > layout->rank[after]) first = before;
      length++;
    }
    *place = layout_run_slot(layout, first, length);
    return layout_run_mask(layout, first, length);
  }

  // Score the shortest covering run from every resident
  for (i = 0; i < count; i++) {
    int length = 1;
    int sum = 0;
    int low = 0;
    int span;
    int slot;
    int score_wins;
    int j;
    while (layout_span(layout, i, length) < need) length++;
    span = layout_span(layout, i, length);
    slot = layout_run_slot(layout, i, length);
    for (j = 0; j < length; j++) {
      int rank = layout->rank[(i + j) % count];
      sum += rank;
      if (j == 0 || rank < low) low = rank;
    }
    if (best < 0) {
      score_wins = 1;
    } else {
      int cmp;
      if (policy == POLICY_MAX_MIN)
        cmp = low - best_sum;
      else
        cmp = sum * best_count - best_sum * length;
      score_wins = cmp > 0 ||
                   (cmp == 0 && (span < best_span || (span == best_span && slot < best_slot)));
    }
    if (score_wins) {
      best = i;
      best_sum = policy == POLICY_MAX_MIN ? low : sum;
      best_count = length;
      best_span = span;
      best_slot = slot;
      best_mask = layout_run_mask(layout, i, length);
    }
  }
  *place = best_slot;
  return best_mask;
}

// Returns the block-miss case for resident index and fills its neighbour and new start.
static int layout_bm_case(const layout_t *layout, int index, int *neighbor, int *new_start) {
  int count = layout->count;
  int next = (index + 1) % count;
  int best = -1;
  int best_gap = 0;
  int best_slot = 0;
  int i;

  *neighbor = next;
  *new_start = 0;
  if (layout_gap_after(layout, index) >= 1) return CASE_GROW;

  // Find the smallest other gap that takes the whole neighbour
  for (i = 0; i < count; i++) {
    int gap = layout_gap_after(layout, i);
    int slot = layout_end(layout, i);
    if (i == index || gap < layout->size[next]) continue;
    if (best < 0 || gap < best_gap || (gap == best_gap && slot < best_slot)) {
      best = i;
      best_gap = gap;
      best_slot = slot;
    }
  }
  if (best < 0) return CASE_EVICT;
  *new_start = best_slot;
  return CASE_RELOCATE;
}

static void set_layout(const set_t *set, layout_t *layout) {
  int valid[MAX_TAGS];
  int start[MAX_TAGS];
  int size[MAX_TAGS];
  int rank[MAX_TAGS];
  int way;
  for (way = 0; way < model.tags; way++) {
    const entry_t *entry = &set->way[way];
    valid[way] = entry->valid;
    start[way] = entry->start;
    size[way] = entry->valid ? entry_size(entry) : 0;
    rank[way] = entry->rank;
  }
  layout_build(layout, model.tags, valid, start, size, rank);
}

// Recency ranks

static void rank_touch(set_t *set, int way) {
  int old = set->way[way].rank;
  int other;
  for (other = 0; other < model.tags; other++)
    if (set->way[other].valid && set->way[other].rank < old) set->way[other].rank++;
  set->way[way].rank = 0;
}

static void rank_insert(set_t *set, int way) {
  int other;
  for (other = 0; other < model.tags; other++)
    if (other != way && set->way[other].valid) set->way[other].rank++;
  set->way[way].rank = 0;
}

static void rank_compact(set_t *set) {
  int new_rank[MAX_TAGS];
  int way;
  int other;
  for (way = 0; way < model.tags; way++) {
    new_rank[way] = 0;
    if (!set->way[way].valid) continue;
    for (other = 0; other < model.tags; other++)
      if (set->way[other].valid && set->way[other].rank < set->way[way].rank) new_rank[way]++;
  }
  for (way = 0; way < model.tags; way++) set->way[way].rank = set->way[way].valid ? new_rank[way] : 0;
}

// Footprint predictor

static int pred_index(uint32_t key) {
  return (int)((key & 0x1FF) ^ ((key >> 9) & 0x1FF) ^ ((key >> 18) & 0xF));
}

static uint32_t pred_ptag(uint32_t key) { return (key >> 9) & 0x1FFF; }

static void pred_reset(void) {
  int index;
  int way;
  for (index = 0; index < PRED_SETS; index++) {
    for (way = 0; way < PRED_WAYS; way++) {
      model.pred[index][way].valid = 0;
      model.pred[index][way].ptag = 0;
      model.pred[index][way].footprint = 0;
      model.pred[index][way].rank = way;
    }
  }
}

static int pred_lookup(uint32_t key, uint64_t *footprint) {
  pred_way_t *row = model.pred[pred_index(key)];
  int way;
  for (way = 0; way < PRED_WAYS; way++) {
    if (row[way].valid && row[way].ptag == pred_ptag(key)) {
      *footprint = row[way].footprint;
      return 1;
    }
  }
  return 0;
}

static void pred_update(uint32_t key, uint64_t vector) {
  pred_way_t *row = model.pred[pred_index(key)];
  int target = -1;
  int way;

  // Pick the matching, then the first invalid, then the least recent way
  for (way = 0; way < PRED_WAYS && target < 0; way++)
    if (row[way].valid && row[way].ptag == pred_ptag(key)) target = way;
  for (way = 0; way < PRED_WAYS && target < 0; way++)
    if (!row[way].valid) target = way;
  for (way = 0; way < PRED_WAYS && target < 0; way++)
    if (row[way].rank == PRED_WAYS - 1) target = way;

  row[target].valid = 1;
  row[target].ptag = pred_ptag(key);
  row[target].footprint = vector & model.line_mask;
  for (way = 0; way < PRED_WAYS; way++)
    if (row[way].rank < row[target].rank) row[way].rank++;
  row[target].rank = 0;
}

static void early_update(entry_t *entry) {
  int used = popcount64(entry_used(entry));
  int level = 0;
  int k;
  for (k = 1; k <= 3; k++)
    if (model.thresh[k - 1] != 0 && used >= model.thresh[k - 1]) level = k;
  if (level > entry->level) {
    pred_update(entry->key, entry_used(entry));
    entry->level = level;
  }
}

// Failed lines

static int line_failed(uint64_t line_addr) {
  int i;
  int count = 0;
  for (i = 0; i < model.failed_count; i++)
    if (model.failed_addr[i] == line_addr) count++;
  return count;
}

static void drop_failed(int index) {
  model.failed_count--;
  model.failed_addr[index] = model.failed_addr[model.failed_count];
  model.failed_repair[index] = model.failed_repair[model.failed_count];
}

static void clear_failed_line(uint64_t line_addr) {
  int i = 0;
  while (i < model.failed_count) {
    if (model.failed_addr[i] == line_addr)
      drop_failed(i);
    else
      i++;
  }
}

static void clear_failed_repair(int repair) {
  int i = 0;
  while (i < model.failed_count) {
    if (model.failed_repair[i] == repair)
      drop_failed(i);
    else
      i++;
  }
}

// Evictions

static void evict_entry(int set_index, int way, int mode) {
  entry_t *entry = &set_get(set_index)->way[way];
  uint64_t present = entry_present(entry);
  uint64_t used = entry_used(entry);
  int line;

  if (mode == EVICT_MISS) pred_update(entry->key, used);
  if (mode != EVICT_REPAIR) {
    model.count.lines_used += (uint32_t)popcount64(used);
    model.count.lines_unused += (uint32_t)popcount64(present & ~used);
  }
  model.count.hole_slots += (uint32_t)popcount64(present);

  // Write back or drop dirty lines, never the failed data of a far read error. A failed line
  // that this residency fetched again holds good data and is written back.
  for (line = 0; line < model.sb_lines; line++) {
    uint64_t addr;
    line_node_t *node;
    int defined;
    if (entry->state[line] != LS_DIRTY) continue;
    addr = line_address(entry->tag, set_index, line);
    node = map_find(&model.dirty, addr);
    defined = !line_failed(addr) || ((entry->refetched >> line) & 1);
    if (mode != EVICT_INVALIDATE && defined) {
      writeback_t record;
      record.line_addr = (int64_t)addr;
      if (node)
        memcpy(record.data, node->data, LINE_BYTES);
      else
        far_line(addr, record.data);
      memcpy(map_insert(&model.far, addr)->data, record.data, LINE_BYTES);
      queue_push(&model.writebacks, &record);
      model.count.writebacks++;
    }
    map_remove(&model.dirty, addr);
  }

  memset(entry, 0, sizeof(*entry));
}

static void event_add_victim(event_t *event, const entry_t *entry) {
  event->evict_tag[event->count] = entry->tag;
  event->evict_start[event->count] = entry->start;
  event->count++;
}

// Far read errors

static int take_armed(uint64_t line_addr) {
  int i;
  for (i = 0; i < model.armed_count; i++) {
    if (model.armed[i] != line_addr) continue;
    model.armed[i] = model.armed[--model.armed_count];
    return 1;
  }
  return 0;
}

// Mark the lines of a far read decision whose read is armed to fail, and the failed lines
// that it reads again with good data. Each miss with a failed read owes its own repair step,
// also when an older miss of the same residency still owes one, because each MSHR keeps its
// own repair record.
static void fetch_lines(entry_t *entry, int set_index, uint64_t lines) {
  int repair = 0;
  int line;
  for (line = 0; line < model.sb_lines; line++) {
    uint64_t addr = line_address(entry->tag, set_index, line);
    if (!((lines >> line) & 1)) continue;
    if (!take_armed(addr)) {
      if (line_failed(addr)) entry->refetched |= 1ull << line;
      continue;
    }
    if (!repair && model.repairs_pending < MAX_ARMED) {
      repair = ++model.next_repair_id;
      model.repair_set[model.repairs_pending] = set_index;
      model.repair_tag[model.repairs_pending] = entry->tag;
      model.repair_id[model.repairs_pending] = repair;
      model.repairs_pending++;
    }
    if (model.failed_count < MAX_ARMED) {
      model.failed_addr[model.failed_count] = addr;
      model.failed_repair[model.failed_count] = repair;
      model.failed_count++;
    }
  }
}

// Request handling

static int request_line(int64_t addr) {
  return (int)(((uint64_t)addr >> OFFSET_BITS) & (uint64_t)(model.sb_lines - 1));
}

static int request_set(int64_t addr) {
  return (int)(((uint64_t)addr >> (OFFSET_BITS + model.line_w + SLICE_BITS)) &
               (uint64_t)(model.sets - 1));
}

static uint64_t request_tag(int64_t addr) {
  uint64_t tag = (uint64_t)addr >> (OFFSET_BITS + model.line_w + SLICE_BITS + model.set_w);
  return tag & ((1ull << model.tag_w) - 1);
}

static void hit(entry_t *entry, set_t *set, int way, int line, int write) {
  model.count.hits++;
  if (write)
    entry->state[line] = LS_DIRTY;
  else if (entry->state[line] == LS_FETCHED)
    entry->state[line] = LS_CLEAN;
  rank_touch(set, way);
  early_update(entry);
}

static void block_miss(int set_index, int way, int line, int write, int full) {
  set_t *set = set_get(set_index);
  entry_t *entry = &set->way[way];
  layout_t layout;
  event_t event;
  int index = 0;
  int neighbor;
  int new_start;
  int bm_case;
  int i;

  set_layout(set, &layout);
  for (i = 0; i < layout.count; i++)
    if (layout.way[i] == way) index = i;
  bm_case = layout_bm_case(&layout, index, &neighbor, &new_start);

  memset(&event, 0, sizeof(event));
  event.set = set_index;
  event.tag = entry->tag;
  event.start = entry->start;

  // Make room after the resident
  if (bm_case == CASE_GROW) {
    event.kind = TRACE_BM_GROW;
    model.count.bm_grow++;
  } else if (bm_case == CASE_RELOCATE) {
    event.kind = TRACE_BM_RELOCATE;
    event.reloc_start = new_start;
    set->way[layout.way[neighbor]].start = new_start;
    model.count.bm_relocate++;
  } else {
    event.kind = TRACE_BM_EVICT;
    event_add_victim(&event, &set->way[layout.way[neighbor]]);
    evict_entry(set_index, layout.way[neighbor], EVICT_MISS);
    rank_compact(set);
    model.count.bm_evict++;
  }
  queue_push(&model.events, &event);

  // Grow by the missing line
  entry->state[line] = write ? LS_DIRTY : LS_CLEAN;
  model.count.hole_slots--;
  if (!full) {
    model.count.lines_fetched++;
    fetch_lines(entry, set_index, 1ull << line);
  }
  rank_touch(set, way);
  early_update(entry);
}

static void sb_miss(int set_index, uint64_t tag, int line, int hint, int write, int full) {
  set_t *set = set_get(set_index);
  uint32_t key = ((uint32_t)hint & 0xFFFF) << 6 | (uint32_t)line;
  uint64_t footprint;
  layout_t layout;
  event_t event;
  entry_t *entry;
  int tag_free = 0;
  int need;
  int place;
  int mask;
  int way;
  int i;

  model.count.sb_misses++;

  // Predict the footprint
  if (pred_lookup(key, &footprint)) {
    model.count.pred_hits++;
  } else {
    model.count.pred_misses++;
    footprint = model.default_fp;
  }
  footprint = (footprint & model.line_mask) | 1ull << line;
  need = popcount64(footprint);

  // Choose the placement
  for (way = 0; way < model.tags; way++)
    if (!set->way[way].valid) tag_free = 1;
  set_layout(set, &layout);
  mask = layout_place(&layout, tag_free, model.policy, need, &place);

  memset(&event, 0, sizeof(event));
  event.kind = TRACE_SB_MISS;
  event.set = set_index;
  event.tag = tag;
  event.start = place;

  // Evict the chosen run in start order
  for (i = 0; i < layout.count; i++) {
    if (!((mask >> i) & 1)) continue;
    event_add_victim(&event, &set->way[layout.way[i]]);
    evict_entry(set_index, layout.way[i], EVICT_MISS);
  }
  rank_compact(set);
  queue_push(&model.events, &event);

  // Allocate the new entry in the lowest free way
  for (way = 0; way < model.tags; way++)
    if (!set->way[way].valid) break;
  entry = &set->way[way];
  memset(entry, 0, sizeof(*entry));
  entry->valid = 1;
  entry->tag = tag;
  entry->start = place;
  entry->key = key;
  for (i = 0; i < model.sb_lines; i++)
    if ((footprint >> i) & 1) entry->state[i] = LS_FETCHED;
  entry->state[line] = write ? LS_DIRTY : LS_CLEAN;
  rank_insert(set, way);
  model.count.hole_slots -= (uint32_t)need;
  model.count.lines_fetched += (uint32_t)(full ? need - 1 : need);
  fetch_lines(entry, set_index, full ? footprint & ~(1ull << line) : footprint);
  early_update(entry);
}

static uint64_t request_line_address(int64_t addr) {
  return line_address(request_tag(addr), request_set(addr), request_line(addr));
}

// Decide one request and say whether a far read failure answers it. A hit on a failed line
// fails, and so does a miss whose own fetch of the line failed, while a miss on a line that
// an older decision failed is served normally.
static int request(int64_t addr, int hint, int write, int full) {
  uint64_t line_addr = request_line_address(addr);
  int line = request_line(addr);
  int set_index = request_set(addr);
  uint64_t tag = request_tag(addr);
  set_t *set = set_get(set_index);
  int failed_before = line_failed(line_addr);
  int way;

  for (way = 0; way < model.tags; way++) {
    entry_t *entry = &set->way[way];
    if (!entry->valid || entry->tag != tag) continue;
    if (entry->state[line] != LS_ABSENT) {
      hit(entry, set, way, line, write);
      return failed_before != 0;
    }
    block_miss(set_index, way, line, write, full);
    return line_failed(line_addr) > failed_before;
  }
  sb_miss(set_index, tag, line, hint, write, full);
  return line_failed(line_addr) > failed_before;
}

// Interface

void plc_ref_reset(void) {
  int set;
  if (model.set) {
    for (set = 0; set < model.sets; set++) free(model.set[set]);
    free(model.set);
  }
  model.set = (set_t **)calloc((size_t)model.sets, sizeof(set_t *));

  model.policy = POLICY_LRU_EXPAND;
  model.thresh[0] = 0x10;
  model.thresh[1] = 0x20;
  model.thresh[2] = 0x30;
  model.default_fp = 0xFFFF;

  pred_reset();
  map_clear(&model.dirty);
  map_clear(&model.far);
  queue_init(&model.events, sizeof(event_t));
  queue_init(&model.writebacks, sizeof(writeback_t));
  memset(&model.count, 0, sizeof(model.count));
  model.count.hole_slots = (uint32_t)model.sets * ROW_SLOTS;
  model.armed_count = 0;
  model.repairs_pending = 0;
  model.next_repair_id = 0;
  model.failed_count = 0;
}

void plc_ref_init(int sets, int tags, int sb_lines, int slice_id) {
  if (model.set) {
    int set;
    for (set = 0; set < model.sets; set++) free(model.set[set]);
    free(model.set);
    model.set = NULL;
  }
  model.sets = sets;
  model.tags = tags;
  model.sb_lines = sb_lines;
  model.slice_id = slice_id & 7;
  model.line_w = log2_int(sb_lines);
  model.set_w = log2_int(sets);
  model.tag_w = ADDR_BITS - OFFSET_BITS - model.line_w - SLICE_BITS - model.set_w;
  model.line_mask = sb_lines >= 64 ? ~0ull : (1ull << sb_lines) - 1;
  plc_ref_reset();
}

int plc_ref_read(int64_t addr, int hint, svBitVecVal *data) {
  uint64_t line_addr = request_line_address(addr);
  const line_node_t *node;
  uint8_t bytes[LINE_BYTES];

  // Fail the reads of a line whose far read failed, until a full write or the repair
  if (request(addr, hint, 0, 0)) {
    memset(data, 0, LINE_BYTES);
    return RESP_SLVERR;
  }
  node = map_find(&model.dirty, line_addr);
  if (node)
    memcpy(bytes, node->data, LINE_BYTES);
  else
    far_line(line_addr, bytes);
  bytes_to_vector(bytes, data);
  return RESP_OKAY;
}

int plc_ref_write(int64_t addr, int hint, const svBitVecVal *data, const svBitVecVal *strb) {
  uint64_t line_addr = request_line_address(addr);
  uint8_t bytes[LINE_BYTES];
  line_node_t *node;
  int full = strb[0] == 0xFFFFFFFFu && strb[1] == 0xFFFFFFFFu;
  int failed;
  int byte;

  failed = request(addr, hint, 1, full);

  // A full write replaces failed fill data, and a partial write to it fails unmerged
  if (full)
    clear_failed_line(line_addr);
  else if (failed)
    return RESP_SLVERR;

  // Merge the strobed bytes over the current line
  node = map_find(&model.dirty, line_addr);
  if (!node) {
    node = map_insert(&model.dirty, line_addr);
    far_line(line_addr, node->data);
  }
  vector_to_bytes(data, bytes);
  for (byte = 0; byte < LINE_BYTES; byte++)
    if ((strb[byte / 32] >> (byte % 32)) & 1) node->data[byte] = bytes[byte];
  return RESP_OKAY;
}

void plc_ref_fail_far_read(int64_t line_addr) {
  if (model.armed_count < MAX_ARMED) model.armed[model.armed_count++] = (uint64_t)line_addr;
}

int plc_ref_repair(int set_index, int64_t tag) {
  set_t *set = set_get(set_index);
  event_t event;
  int pending;
  int repair;
  int way;

  // Take the oldest repair still owed to this super-block
  for (pending = 0; pending < model.repairs_pending; pending++)
    if (model.repair_set[pending] == set_index && model.repair_tag[pending] == (uint64_t)tag)
      break;
  if (pending == model.repairs_pending) return 0;
  repair = model.repair_id[pending];
  model.repairs_pending--;
  for (; pending < model.repairs_pending; pending++) {
    model.repair_set[pending] = model.repair_set[pending + 1];
    model.repair_tag[pending] = model.repair_tag[pending + 1];
    model.repair_id[pending] = model.repair_id[pending + 1];
  }

  memset(&event, 0, sizeof(event));
  event.kind = TRACE_REPAIR;
  event.set = set_index;
  event.tag = (uint64_t)tag;

  // Evict the resident with the tag as the only victim, or nothing once it has left
  for (way = 0; way < model.tags; way++)
    if (set->way[way].valid && set->way[way].tag == (uint64_t)tag) break;
  if (way < model.tags) {
    event.start = set->way[way].start;
    event_add_victim(&event, &set->way[way]);
    evict_entry(set_index, way, EVICT_REPAIR);
    rank_compact(set);
  }

  // Drop the failures this repair owns once the eviction has skipped them
  clear_failed_repair(repair);
  queue_push(&model.events, &event);
  return 1;
}

int plc_ref_repairs_pending(void) { return model.repairs_pending; }

int plc_ref_armed_far_reads(void) { return model.armed_count; }

void plc_ref_marker(int offset, int value) {
  uint32_t bits = (uint32_t)value;
  switch (offset) {
    case 0x008:
      // Keep the old policy on the reserved code, which the register refuses
      if ((bits & 3) != 3) model.policy = (int)(bits & 3);
      break;
    case 0x00C:
      model.thresh[0] = (int)(bits & 0xFF);
      model.thresh[1] = (int)((bits >> 8) & 0xFF);
      model.thresh[2] = (int)((bits >> 16) & 0xFF);
      break;
    case 0x010:
      model.default_fp = (model.default_fp & 0xFFFFFFFF00000000ull) | bits;
      break;
    case 0x014:
      model.default_fp = (model.default_fp & 0xFFFFFFFFull) | (uint64_t)bits << 32;
      break;
    default:
      break;
  }
}

void plc_ref_maint(int set_index, int flush, int64_t lo, int64_t hi) {
  set_t *set = model.set[set_index];
  uint64_t mask = (1ull << ADDR_BITS) - 1;
  uint64_t low = (uint64_t)lo & mask;
  uint64_t high = (uint64_t)hi & mask;
  layout_t layout;
  event_t event;
  int i;

  memset(&event, 0, sizeof(event));
  event.kind = TRACE_MAINT;
  event.set = set_index;
  if (!set) {
    queue_push(&model.events, &event);
    return;
  }

  set_layout(set, &layout);
  for (i = 0; i < layout.count; i++) {
    entry_t *entry = &set->way[layout.way[i]];
    uint64_t base = base_address(entry->tag, set_index);
    if (base < low || base > high) continue;
    event_add_victim(&event, entry);
    evict_entry(set_index, layout.way[i], flush ? EVICT_FLUSH : EVICT_INVALIDATE);
  }
  rank_compact(set);
  queue_push(&model.events, &event);
}

int plc_ref_trace_width(void) {
  return 3 + model.set_w + model.tag_w + SLOT_BITS + model.tags + model.tags * model.tag_w +
         model.tags * SLOT_BITS + SLOT_BITS;
}

int plc_ref_event_pop(svBitVecVal *trace) {
  event_t event;
  int width = plc_ref_trace_width();
  int position = 0;
  int i;

  if (!queue_pop(&model.events, &event)) return 0;
  memset(trace, 0, (size_t)((width + 31) / 32) * sizeof(svBitVecVal));

  // Pack from the least significant field up
  put_bits(trace, position, SLOT_BITS, (uint64_t)event.reloc_start);
  position += SLOT_BITS;
  for (i = 0; i < event.count; i++)
    put_bits(trace, position + i * SLOT_BITS, SLOT_BITS, (uint64_t)event.evict_start[i]);
  position += model.tags * SLOT_BITS;
  for (i = 0; i < event.count; i++)
    put_bits(trace, position + i * model.tag_w, model.tag_w, event.evict_tag[i]);
  position += model.tags * model.tag_w;
  put_bits(trace, position, model.tags, (1ull << event.count) - 1);
  position += model.tags;
  put_bits(trace, position, SLOT_BITS, (uint64_t)event.start);
  position += SLOT_BITS;
  put_bits(trace, position, model.tag_w, event.tag);
  position += model.tag_w;
  put_bits(trace, position, model.set_w, (uint64_t)event.set);
  position += model.set_w;
  put_bits(trace, position, 3, (uint64_t)event.kind);
  return 1;
}

int plc_ref_writeback_pop(int64_t *line_addr, svBitVecVal *data) {
  writeback_t record;
  if (!queue_pop(&model.writebacks, &record)) return 0;
  *line_addr = record.line_addr;
  bytes_to_vector(record.data, data);
  return 1;
}

int plc_ref_dump(int set_index, int i, int *data0, int *tag, int *start, int *key,
                 svBitVecVal *state) {
  layout_t layout;
  const entry_t *entry;
  int line;

  if (set_index < 0 || set_index >= model.sets || !model.set[set_index]) return 0;
  set_layout(model.set[set_index], &layout);
  if (i < 0 || i >= layout.count) return 0;
  entry = &model.set[set_index]->way[layout.way[i]];

  *data0 = entry->rank << 4 | entry->level << 2 | 1;
  *tag = (int)entry->tag;
  *start = entry->start;
  *key = (int)entry->key;
  memset(state, 0, 4 * sizeof(svBitVecVal));
  for (line = 0; line < model.sb_lines; line++) put_bits(state, 2 * line, 2, entry->state[line]);
  return 1;
}

void plc_ref_place(int tags, const int *valid, const int *start, const int *size,
                   const int *rank, int policy, int need, int *place, int *evict_mask) {
  layout_t layout;
  int tag_free = 0;
  int mask;
  int way;
  int i;

  for (way = 0; way < tags; way++)
    if (!valid[way]) tag_free = 1;
  layout_build(&layout, tags, valid, start, size, rank);
  mask = layout_place(&layout, tag_free, policy, need, place);
  *evict_mask = 0;
  for (i = 0; i < layout.count; i++)
    if ((mask >> i) & 1) *evict_mask |= 1 << layout.way[i];
}

void plc_ref_bm_case(int tags, const int *valid, const int *start, const int *size, int way,
                     int *bm_case, int *neighbor, int *new_start) {
  layout_t layout;
  int index = 0;
  int next;
  int i;

  layout_build(&layout, tags, valid, start, size, NULL);
  for (i = 0; i < layout.count; i++)
    if (layout.way[i] == way) index = i;
  *bm_case = layout_bm_case(&layout, index, &next, new_start);
  *neighbor = layout.way[next];
}

int plc_ref_counter(int offset) {
  switch (offset) {
    case 0x100: return (int)model.count.hits;
    case 0x104: return (int)model.count.sb_misses;
    case 0x108: return (int)model.count.bm_grow;
    case 0x10C: return (int)model.count.bm_relocate;
    case 0x110: return (int)model.count.bm_evict;
    case 0x114: return (int)model.count.pred_hits;
    case 0x118: return (int)model.count.pred_misses;
    case 0x11C: return (int)model.count.lines_fetched;
    case 0x120: return (int)model.count.lines_used;
    case 0x124: return (int)model.count.lines_unused;
    case 0x128: return (int)model.count.writebacks;
    case 0x144: return (int)model.count.hole_slots;
    default: return -1;
  }
}
