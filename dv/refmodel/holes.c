// Hole-slot study on the reference model

#include <stdio.h>
#include <string.h>

#include "plc_ref.h"

#define SETS 64
#define TAGS 8
#define SB_LINES 64
#define BLOCKS_PER_CLASS 8
#define WARMUP_VISITS 1000
#define MEASURE_VISITS 1000
#define SAMPLE_EVERY 100
#define TARGET_PERCENT 10.0

typedef struct {
  int hint;
  int lines;
  int weight;
} class_t;

typedef struct {
  const char *name;
  int policy;
  int classes;
  class_t class_list[3];
  int below_target;
} workload_t;

static const char *policy_name[3] = {"LRU-expand", "MaxAvg", "MaxMin"};

// Target mix first, then a mix that is known to miss the bound
static const workload_t workloads[4] = {
    {"16/32/64", 2, 3, {{0x0101, 16, 34}, {0x0102, 32, 33}, {0x0103, 64, 33}}, 1},
    {"16/32/64", 0, 3, {{0x0101, 16, 34}, {0x0102, 32, 33}, {0x0103, 64, 33}}, -1},
    {"20/40/60", 2, 3, {{0x0101, 20, 34}, {0x0102, 40, 33}, {0x0103, 60, 33}}, 0},
    {"20/40/60", 0, 3, {{0x0101, 20, 34}, {0x0102, 40, 33}, {0x0103, 60, 33}}, -1},
};

static uint32_t lcg_state;

static uint32_t lcg_next(void) {
  lcg_state = lcg_state * 1664525u + 1013904223u;
  return lcg_state >> 8;
}

static int64_t block_address(int tag, int set, int line) {
  int64_t value = ((int64_t)tag << 6) | set;
  return ((value << 3) << 6 | line) << 6;
}

static double run(const workload_t *workload) {
  svBitVecVal data[16];
  svBitVecVal trace[32];
  int64_t line_addr;
  double sum = 0.0;
  int samples = 0;
  int visit;

  plc_ref_init(SETS, TAGS, SB_LINES, 0);
  plc_ref_marker(0x008, workload->policy);
  lcg_state = 1;

  for (visit = 1; visit <= WARMUP_VISITS + MEASURE_VISITS; visit++) {
    uint32_t pick = lcg_next() % 100;
    int set = (int)(lcg_next() % SETS);
    int block = (int)(lcg_next() % BLOCKS_PER_CLASS);
    int index = 0;
    int limit = workload->class_list[0].weight;
    const class_t *chosen;
    int line;

    // Pick the class by its weight
    while ((int)pick >= limit && index + 1 < workload->classes)
      limit += workload->class_list[++index].weight;
    chosen = &workload->class_list[index];

    // Read the whole footprint from line 0 up
    for (line = 0; line < chosen->lines; line++)
      plc_ref_read(block_address(index * BLOCKS_PER_CLASS + block + 1, set, line), chosen->hint,
                   data);
    while (plc_ref_event_pop(trace)) {
    }
    while (plc_ref_writeback_pop(&line_addr, data)) {
    }

    // Sample the gauge after warm-up
    if (visit > WARMUP_VISITS && visit % SAMPLE_EVERY == 0) {
      double fraction = 100.0 * plc_ref_counter(0x144) / (SETS * 256.0);
      printf("  visit %4d: holes %5.2f%%\n", visit, fraction);
      sum += fraction;
      samples++;
    }
  }
  return sum / samples;
}

int main(void) {
  int passed = 0;
  int failed = 0;
  int i;

  for (i = 0; i < 4; i++) {
    const workload_t *workload = &workloads[i];
    double holes;
    printf("workload %s under %s\n", workload->name, policy_name[workload->policy]);
    holes = run(workload);
    printf("  mean %.2f%%, HITS %d, SB_MISSES %d, BM_GROW %d, BM_RELOCATE %d, BM_EVICT %d\n",
           holes, plc_ref_counter(0x100), plc_ref_counter(0x104), plc_ref_counter(0x108),
           plc_ref_counter(0x10C), plc_ref_counter(0x110));

    // Check the rows whose side of the bound is stated
    if (workload->below_target < 0) continue;
    if ((holes < TARGET_PERCENT) == workload->below_target) {
      passed++;
    } else {
      failed++;
      printf("  FAIL: expected %s %.0f%%\n", workload->below_target ? "below" : "at or above",
             TARGET_PERCENT);
    }
  }
  printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
