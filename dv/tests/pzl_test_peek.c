#include <stdint.h>

#include "svdpi.h"

#ifdef __cplusplus
extern "C" {
#endif

#define PEEK_STAGES 32
#define PEEK_UNITS 4
#define PEEK_ROWS 8192
#define PEEK_WORDS 8

static uint32_t peek_rows[PEEK_STAGES][PEEK_UNITS][PEEK_ROWS][PEEK_WORDS];
static int peek_depth[PEEK_STAGES][PEEK_UNITS];

static int peek_in_range(int stage, int unit, int row) {
  return stage >= 0 && stage < PEEK_STAGES && unit >= 0 && unit < PEEK_UNITS && row >= 0 &&
         row < peek_depth[stage][unit];
}

/* a unit is known once, with its row count */
int pzl_peek_unit(int stage, int unit, int rows) {
  if (stage < 0 || stage >= PEEK_STAGES || unit < 0 || unit >= PEEK_UNITS) return 0;
  if (rows <= 0 || rows > PEEK_ROWS || peek_depth[stage][unit] != 0) return 0;
  peek_depth[stage][unit] = rows;
  return 1;
}

int pzl_peek_put(int stage, int unit, int row, const svBitVecVal* value) {
  if (!peek_in_range(stage, unit, row)) return 0;
  for (int w = 0; w < PEEK_WORDS; w++) peek_rows[stage][unit][row][w] = value[w];
  return 1;
}

/* units of one stage that are copied */
int pzl_peek_units(int stage) {
  int total = 0;
  if (stage < 0 || stage >= PEEK_STAGES) return 0;
  for (int u = 0; u < PEEK_UNITS; u++) total += peek_depth[stage][u] != 0;
  return total;
}

int pzl_peek_row(int stage, int unit, int row, svBitVecVal* value) {
  if (!peek_in_range(stage, unit, row)) return 0;
  for (int w = 0; w < PEEK_WORDS; w++) value[w] = peek_rows[stage][unit][row][w];
  return 1;
}

#ifdef __cplusplus
}
#endif
