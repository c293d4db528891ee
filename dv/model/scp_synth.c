/* Synthetic frames and corrupted streams */

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "scp_internal.h"
#include "scp_model.h"

#define DEFAULT_COEF_BASE 0x0100000000ull
#define DEFAULT_STREAM_BASE 0x0200000000ull
#define DEFAULT_SCALING_BASE 0x0300000000ull
#define DEFAULT_RECORD_BASE 0x0300001000ull
#define DEFAULT_CAP_TABLE 0x0300002000ull
#define DENSE_AMPLITUDE 4095
#define BUDGET_MAX 0xFFFFFFE0u

typedef struct {
  int p[SCP_PARAM_SLOTS];
  uint64_t coef_base;
  uint64_t stream_base;
  uint64_t scaling_base;
  uint64_t record_base;
  uint64_t cap_table;
  uint64_t coef_bytes;
  uint64_t largest_coefs;
  int tiles;
} frame_plan;

static uint64_t param_addr(const int *p, int low, uint64_t fallback) {
  uint64_t addr = (uint64_t)(uint32_t)p[low] | ((uint64_t)(p[low + 1] & 0xFF) << 32);
  return addr ? addr : fallback;
}

static void put_addr(int desc[16], int word, uint64_t addr) {
  desc[word] = (int)(uint32_t)addr;
  desc[word + 1] = (int)((addr >> 32) & 0xFF);
}

/* Apply the directed case to the parameters */
static void plan_case(frame_plan *plan) {
  int *p = plan->p;
  switch (p[SCP_P_CASE]) {
    case SCP_CASE_BUDGET:
      p[SCP_P_QP] = 4;
      break;
    case SCP_CASE_CARRY:
      /* Levels equal coefficients at 32x32, bit depth 10, QP 4 and flat weights */
      p[SCP_P_QUANT] = QUANT_UNIFORM;
      p[SCP_P_BIT_DEPTH] = 10;
      p[SCP_P_QP] = 4;
      p[SCP_P_SCALING] = 0;
      p[SCP_P_SHAPE] = SCP_SHAPE_FIXED;
      p[SCP_P_LW] = 5;
      p[SCP_P_LH] = 5;
      p[SCP_P_ROW_EVERY] = 0;
      break;
    case SCP_CASE_SDH_DIST:
    case SCP_CASE_SDH_MOVE:
      p[SCP_P_QUANT] = QUANT_SDH;
      p[SCP_P_BIT_DEPTH] = 10;
      p[SCP_P_QP] = 22;
      p[SCP_P_SCALING] = 0;
      p[SCP_P_SHAPE] = SCP_SHAPE_FIXED;
      p[SCP_P_LW] = 2;
      p[SCP_P_LH] = 2;
      break;
    case SCP_CASE_CLAMP:
      p[SCP_P_BIT_DEPTH] = 16;
      p[SCP_P_QP] = 0;
      p[SCP_P_SCALING] = 1;
      break;
    case SCP_CASE_SDH_LIMIT:
      p[SCP_P_BIT_DEPTH] = 16;
      p[SCP_P_QP] = 0;
      p[SCP_P_SCALING] = 1;
      p[SCP_P_QUANT] = QUANT_SDH;
      break;
    case SCP_CASE_DEQ_CLIP:
      p[SCP_P_BIT_DEPTH] = 16;
      p[SCP_P_QP] = 63;
      p[SCP_P_SCALING] = 1;
      break;
    case SCP_CASE_BAD_HEADER:
    case SCP_CASE_DIR_SHORT:
      if (p[SCP_P_BLOCKS] < 2) p[SCP_P_BLOCKS] = 2;
      break;
    case SCP_CASE_TS_FULL:
      p[SCP_P_TS] = 1;
      p[SCP_P_BIT_DEPTH] = 15;
      p[SCP_P_SHAPE] = SCP_SHAPE_OVERLAY;
      p[SCP_P_TS_SHARE] = 100;
      p[SCP_P_TS_CONTENT] = SCP_TS_CONTENT_EDGE;
      break;
    case SCP_CASE_TITLE_CARD:
      /* Lossless 10-bit overlay, so that a level equals its sample */
      p[SCP_P_TS] = 1;
      p[SCP_P_BIT_DEPTH] = 10;
      p[SCP_P_QP] = 4;
      p[SCP_P_SHAPE] = SCP_SHAPE_OVERLAY;
      break;
    case SCP_CASE_TS_64:
    case SCP_CASE_TS_OFF:
      if (p[SCP_P_BLOCKS] < 2) p[SCP_P_BLOCKS] = 2;
      p[SCP_P_TS] = p[SCP_P_CASE] == SCP_CASE_TS_64;
      if (p[SCP_P_TS] && p[SCP_P_BIT_DEPTH] == 16) p[SCP_P_BIT_DEPTH] = 15;
      break;
    case SCP_CASE_LL_UNFLAGGED:
    case SCP_CASE_LL_64:
    case SCP_CASE_LL_64_UNFLAGGED:
      if (p[SCP_P_BLOCKS] < 2) p[SCP_P_BLOCKS] = 2;
      p[SCP_P_QUANT] = QUANT_LOSSLESS;
      break;
    default:
      break;
  }
  switch (p[SCP_P_CORRUPT]) {
    case SCP_CORRUPT_LL_RICE:
    case SCP_CORRUPT_LL_QP:
    case SCP_CORRUPT_LL_VERSION:
    case SCP_CORRUPT_LL_64:
      if (p[SCP_P_BLOCKS] < 1) p[SCP_P_BLOCKS] = 1;
      p[SCP_P_QUANT] = QUANT_LOSSLESS;
      break;
    default:
      break;
  }
  if (p[SCP_P_SHAPE] == SCP_SHAPE_DENSE && p[SCP_P_QUANT] != QUANT_LOSSLESS) {
    p[SCP_P_BIT_DEPTH] = 10;
    p[SCP_P_QP] = 4;
    p[SCP_P_CHROMA] = 2;
    p[SCP_P_QUANT] = QUANT_UNIFORM;
  }
  if (p[SCP_P_SHAPE] == SCP_SHAPE_TS_DENSE && p[SCP_P_QUANT] != QUANT_LOSSLESS) {
    p[SCP_P_BIT_DEPTH] = 10;
    p[SCP_P_QP] = 4;
    p[SCP_P_CHROMA] = 2;
    p[SCP_P_QUANT] = QUANT_UNIFORM;
    p[SCP_P_TS] = 1;
  }

  /* Lossless frames start at QP 4 and carry k, unless a refused descriptor is asked for */
  if (p[SCP_P_QUANT] == QUANT_LOSSLESS) {
    if (p[SCP_P_QP] == 0) p[SCP_P_QP] = SCP_LL_QP;
    if (p[SCP_P_RICE] == 0) {
      int depth = p[SCP_P_BIT_DEPTH] > 15 ? 15 : p[SCP_P_BIT_DEPTH];
      p[SCP_P_RICE] = scp_model_recommended_rice(depth);
    }
  }
}

static int params_valid(const int *p) {
  if (p[SCP_P_CHROMA] < 0 || p[SCP_P_CHROMA] > 3) return 0;
  if (p[SCP_P_BIT_DEPTH] < 8 || p[SCP_P_BIT_DEPTH] > 16) return 0;
  if (p[SCP_P_QUANT] < 0 || p[SCP_P_QUANT] > 3) return 0;
  if (p[SCP_P_RICE] < -1 || p[SCP_P_RICE] > 15) return 0;
  if (p[SCP_P_CAP_MODE] < SCP_CAP_NONE || p[SCP_P_CAP_MODE] > SCP_CAP_EQUAL) return 0;
  if (p[SCP_P_LL_CONTENT] < SCP_LL_RESIDUAL || p[SCP_P_LL_CONTENT] > SCP_LL_MIXED) return 0;
  if (p[SCP_P_BUDGET_SHARE] < 0) return 0;
  if (p[SCP_P_QP] < 0 || p[SCP_P_QP] > 63) return 0;
  if (p[SCP_P_TILE_COLS] < 1 || p[SCP_P_TILE_ROWS] < 1) return 0;
  if (p[SCP_P_TILE_COLS] * p[SCP_P_TILE_ROWS] > SCP_MAX_TILES) return 0;
  if (p[SCP_P_BLOCKS] < 0 || p[SCP_P_BLOCKS] > 100000) return 0;
  if (p[SCP_P_SHAPE] < 0 || p[SCP_P_SHAPE] > SCP_SHAPE_SMALL) return 0;
  if (p[SCP_P_QUANT] == QUANT_LOSSLESS && p[SCP_P_CASE] == SCP_CASE_TITLE_CARD) return 0;
  if (p[SCP_P_TS] < 0 || p[SCP_P_TS] > 1) return 0;
  if (p[SCP_P_TS_SHARE] < 0 || p[SCP_P_TS_SHARE] > 100) return 0;
  if (p[SCP_P_TS_LW] && (p[SCP_P_TS_LW] < 2 || p[SCP_P_TS_LW] > SCP_TS_MAX_LOG2)) return 0;
  if (p[SCP_P_TS_LH] && (p[SCP_P_TS_LH] < 2 || p[SCP_P_TS_LH] > SCP_TS_MAX_LOG2)) return 0;
  if (p[SCP_P_TS_CONTENT] < 0 || p[SCP_P_TS_CONTENT] > SCP_TS_CONTENT_GLYPH) return 0;
  if (p[SCP_P_WEIGHT] < 0 || p[SCP_P_WEIGHT] > 255) return 0;
  if (p[SCP_P_SHAPE] == SCP_SHAPE_FIXED &&
      (p[SCP_P_LW] < 2 || p[SCP_P_LW] > 6 || p[SCP_P_LH] < 2 || p[SCP_P_LH] > 6)) {
    return 0;
  }
  return 1;
}

static void draw_shape(const int *p, scp_rng *rng, int *lw, int *lh) {
  /* Dense mix */
  static const int share_end[9] = {10, 30, 55, 75, 80, 85, 90, 95, 100};
  static const int share_lw[9] = {2, 3, 4, 5, 6, 3, 2, 4, 3};
  static const int share_lh[9] = {2, 3, 4, 5, 6, 2, 3, 3, 4};
  if (p[SCP_P_SHAPE] == SCP_SHAPE_DENSE) {
    int r = (int)(scp_rng_next(rng) % 100);
    int i = 0;
    while (r >= share_end[i]) i++;
    *lw = share_lw[i];
    *lh = share_lh[i];
  } else if (p[SCP_P_SHAPE] == SCP_SHAPE_FIXED) {
    *lw = p[SCP_P_LW];
    *lh = p[SCP_P_LH];
  } else if (p[SCP_P_SHAPE] == SCP_SHAPE_SMALL) {
    *lw = 2 + (int)(scp_rng_next(rng) % 2);
    *lh = 2 + (int)(scp_rng_next(rng) % 2);
  } else {
    *lw = 2 + (int)(scp_rng_next(rng) % 5);
    *lh = 2 + (int)(scp_rng_next(rng) % 5);
  }
}

/* Alternate runs of large and small blocks. A large block stores 64 groups, and one block in
   eight of a small run is drawn from every shape. */
static void draw_run_shape(scp_rng *rng, int *run_left, int *run_large, int *lw, int *lh) {
  static const int large_lw[4] = {6, 6, 5, 5};
  static const int large_lh[4] = {6, 5, 6, 5};
  static const int small_lw[3] = {2, 3, 2};
  static const int small_lh[3] = {2, 2, 3};
  int pick;

  if (*run_left == 0) {
    *run_large = !*run_large;
    *run_left = 1 + (int)(scp_rng_next(rng) % (*run_large ? 5u : 24u));
  }
  (*run_left)--;
  if (*run_large) {
    pick = (int)(scp_rng_next(rng) % 4);
    *lw = large_lw[pick];
    *lh = large_lh[pick];
  } else if (scp_rng_next(rng) % 8 == 0) {
    *lw = 2 + (int)(scp_rng_next(rng) % 5);
    *lh = 2 + (int)(scp_rng_next(rng) % 5);
  } else {
    pick = (int)(scp_rng_next(rng) % 3);
    *lw = small_lw[pick];
    *lh = small_lh[pick];
  }
}

/*
 * Cycle of runs that takes the retirement lag through 4 to 8: 4x4 blocks (16 coefficients) up to a
 * lag of 8, then 4x8, 8x8 and 32x32 blocks, whose short runs let the lag fall one block at a time.
 */
static void draw_lag_shape(scp_rng *rng, int *run_left, int *run_kind, int *lw, int *lh) {
  static const int kind_lw[4] = {2, 2, 3, 5};
  static const int kind_lh[4] = {2, 3, 3, 5};
  static const unsigned kind_runs[4] = {17, 4, 3, 2};
  static const int kind_least[4] = {8, 1, 1, 1};

  if (*run_left == 0) {
    *run_kind = (*run_kind + 1) & 3;
    *run_left = kind_least[*run_kind] + (int)(scp_rng_next(rng) % kind_runs[*run_kind]);
  }
  (*run_left)--;
  *lw = kind_lw[*run_kind];
  *lh = kind_lh[*run_kind];
}

/* Fill the stored coefficients of one block */
static void draw_coefs(const int *p, scp_rng *rng, scp_rng *aux, int k, scp_block *blk) {
  int amplitude = p[SCP_P_AMPLITUDE] ? p[SCP_P_AMPLITUDE] : DENSE_AMPLITUDE;
  int ws = 1 << blk->lws;
  int sparse = 0;
  int i;

  if (p[SCP_P_SHAPE] != SCP_SHAPE_DENSE && p[SCP_P_CASE] == SCP_CASE_NONE) {
    uint32_t kind = scp_rng_next(aux) % 16;
    sparse = kind == 0 ? 1000 : kind < 5 ? 8 : 0;
  }

  for (i = 0; i < blk->stored; i++) {
    int x = i & (ws - 1);
    int y = i >> blk->lws;
    int shift = (x + y) >> 3;
    int32_t limit = amplitude >> (shift > 8 ? 8 : shift);
    int32_t c = (int32_t)(scp_rng_next(rng) % (uint32_t)(limit + 1));

    /* Take the sign from bit 0 of the next draw, 1 for negative */
    if (scp_rng_next(rng) & 1) c = -c;

    switch (p[SCP_P_CASE]) {
      case SCP_CASE_BUDGET:
        c = (int32_t)(scp_rng_next(aux) % 4096) * ((c < 0) ? -1 : 1);
        break;
      case SCP_CASE_CARRY:
        c = (int32_t)(4 + scp_rng_next(aux) % 37) * ((c < 0) ? -1 : 1);
        break;
      case SCP_CASE_CLAMP:
      case SCP_CASE_DEQ_CLIP:
        c = (scp_rng_next(aux) & 1) ? 32767 - (int32_t)(scp_rng_next(aux) % 64)
                                    : -32768 + (int32_t)(scp_rng_next(aux) % 64);
        break;
      case SCP_CASE_SDH_LIMIT:
        c = (scp_rng_next(aux) % 3) == 0 ? 0 : (scp_rng_next(aux) & 1) ? 32767 : -32768;
        break;
      default:
        break;
    }
    if (sparse && scp_rng_next(aux) % (uint32_t)sparse) c = 0;
    blk->coef[i] = (int16_t)c;
  }

  if (p[SCP_P_CASE] == SCP_CASE_SDH_DIST || p[SCP_P_CASE] == SCP_CASE_SDH_MOVE) {
    int first = (int)(scp_rng_next(aux) % 12);
    int distance = 3 + (k & 1);
    int n;
    memset(blk->coef, 0, sizeof(blk->coef));
    if (p[SCP_P_CASE] == SCP_CASE_SDH_MOVE && !(k & 1)) {
      /* +1 at scan 0 with a large negative residual, -1 at scan 1, +1 at scan 6 */
      blk->coef[0] = 43;
      blk->coef[4] = -64;
      blk->coef[12] = 64;
      return;
    }
    for (n = first; n <= first + distance; n++) {
      scp_pos pos = scp_scan_pos(2, 2, n);
      int32_t c = (n == first || n == first + distance || (scp_rng_next(aux) & 1))
                      ? 40 + (int32_t)(scp_rng_next(aux) % 400)
                      : 0;
      if (scp_rng_next(aux) & 1) c = -c;
      blk->coef[4 * pos.y + pos.x] = (int16_t)c;
    }
  }
}

/* Overlay tiles and the dense transform-skip frame */

static int amplitude_of(const int *p) {
  return p[SCP_P_AMPLITUDE] ? p[SCP_P_AMPLITUDE] : DENSE_AMPLITUDE;
}

static void draw_overlay_shape(const int *p, scp_rng *rng, int *lw, int *lh, int *ts) {
  int share = p[SCP_P_TS_SHARE] ? p[SCP_P_TS_SHARE] : 50;
  *ts = (int)(scp_rng_next(rng) % 100) < share;
  if (*ts) {
    *lw = p[SCP_P_TS_LW] ? p[SCP_P_TS_LW] : 2 + (int)(scp_rng_next(rng) % 4);
    *lh = p[SCP_P_TS_LH] ? p[SCP_P_TS_LH] : 2 + (int)(scp_rng_next(rng) % 4);
  } else {
    *lw = 2 + (int)(scp_rng_next(rng) % 5);
    *lh = 2 + (int)(scp_rng_next(rng) % 5);
  }
}

static void draw_ts_dense_shape(scp_rng *rng, int *lw, int *lh) {
  static const int share_end[8] = {10, 30, 55, 80, 85, 90, 95, 100};
  static const int share_lw[8] = {2, 3, 4, 5, 3, 2, 4, 3};
  static const int share_lh[8] = {2, 3, 4, 5, 2, 3, 3, 4};
  int r = (int)(scp_rng_next(rng) % 100);
  int i = 0;
  while (r >= share_end[i]) i++;
  *lw = share_lw[i];
  *lh = share_lh[i];
}

/* Palette level: zero for draws 12 to 15, else a magnitude below the amplitude shifted by the draw */
static int32_t draw_level(scp_rng *rng, int amplitude) {
  uint32_t range = scp_rng_next(rng) % 16;
  int32_t level;
  if (range >= 12) return 0;
  level = (int32_t)(scp_rng_next(rng) % (uint32_t)((amplitude >> range) + 1));
  return (scp_rng_next(rng) & 1) ? -level : level;
}

static void draw_overlay_samples(const int *p, int amplitude, scp_rng *rng, scp_block *blk) {
  int ws = 1 << blk->lws;
  int hs = 1 << blk->lhs;
  int kind = p[SCP_P_TS_CONTENT] ? p[SCP_P_TS_CONTENT] : 1 + (int)(scp_rng_next(rng) % 4);
  int colors = kind == SCP_TS_CONTENT_FLAT    ? 1
               : kind == SCP_TS_CONTENT_GLYPH ? 2 + (int)(scp_rng_next(rng) % 3)
                                              : 2;
  int32_t palette[4];
  int i;

  for (i = 0; i < colors; i++) palette[i] = draw_level(rng, amplitude);
  if (p[SCP_P_CASE] == SCP_CASE_TS_FULL) {
    palette[0] = SCP_LEVEL_MAX;
    palette[1] = -SCP_LEVEL_MIN_NEG;
  }

  if (kind == SCP_TS_CONTENT_FLAT) {
    for (i = 0; i < blk->stored; i++) blk->coef[i] = (int16_t)palette[0];
  } else if (kind == SCP_TS_CONTENT_EDGE) {
    int vertical = !(scp_rng_next(rng) & 1);
    int span = vertical ? ws : hs;
    int edge = 1 + (int)(scp_rng_next(rng) % (uint32_t)(span - 1));
    for (i = 0; i < blk->stored; i++) {
      int along = vertical ? (i & (ws - 1)) : (i >> blk->lws);
      blk->coef[i] = (int16_t)palette[along >= edge];
    }
  } else if (kind == SCP_TS_CONTENT_BOX) {
    int x0 = (int)(scp_rng_next(rng) % (uint32_t)ws);
    int x1 = x0 + (int)(scp_rng_next(rng) % (uint32_t)(ws - x0));
    int y0 = (int)(scp_rng_next(rng) % (uint32_t)hs);
    int y1 = y0 + (int)(scp_rng_next(rng) % (uint32_t)(hs - y0));
    for (i = 0; i < blk->stored; i++) {
      int x = i & (ws - 1);
      int y = i >> blk->lws;
      blk->coef[i] = (int16_t)palette[x >= x0 && x <= x1 && y >= y0 && y <= y1];
    }
  } else {
    int cell;
    for (cell = 0; cell < blk->stored / 4; cell++) {
      int cx = 2 * (cell % (ws / 2));
      int cy = 2 * (cell / (ws / 2));
      int32_t level = palette[scp_rng_next(rng) % (uint32_t)colors];
      blk->coef[cy * ws + cx] = (int16_t)level;
      blk->coef[cy * ws + cx + 1] = (int16_t)level;
      blk->coef[(cy + 1) * ws + cx] = (int16_t)level;
      blk->coef[(cy + 1) * ws + cx + 1] = (int16_t)level;
    }
  }
}

static void draw_ts_dense_samples(const int *p, scp_rng *rng, scp_block *blk) {
  int amplitude = amplitude_of(p) >> (scp_rng_next(rng) % 12);
  int i;
  for (i = 0; i < blk->stored; i++) {
    int32_t level = (int32_t)(scp_rng_next(rng) % (uint32_t)(amplitude + 1));
    blk->coef[i] = (int16_t)((scp_rng_next(rng) & 1) ? -level : level);
  }
}

/* Transform coefficients of an overlay tile, the dense frame's rule without its sparse blocks */
static void draw_overlay_coefs(const int *p, scp_rng *rng, scp_block *blk) {
  int amplitude = amplitude_of(p);
  int ws = 1 << blk->lws;
  int i;
  for (i = 0; i < blk->stored; i++) {
    int shift = ((i & (ws - 1)) + (i >> blk->lws)) >> 3;
    int32_t c = (int32_t)(scp_rng_next(rng) % (uint32_t)((amplitude >> (shift > 8 ? 8 : shift)) + 1));
    blk->coef[i] = (int16_t)((scp_rng_next(rng) & 1) ? -c : c);
  }
}

/*
 * Title card: 32x32 blocks of flat background, most with a zero residual, some with a stray
 * sample or two and some crossed by a rule one sample wide, and a line of text in every
 * eight blocks, a run of three or four 16x16 and 8x8 blocks. A glyph row is a band of stems
 * one or two samples wide, with a softened edge and bars at its top or bottom.
 */
static void draw_title_shape(scp_rng *rng, int k, int *text_left, int *lw, int *lh, int *text) {
  if (k % 8 == 2) *text_left = 3 + (int)(scp_rng_next(rng) % 2);
  *text = *text_left > 0;
  if (*text) {
    (*text_left)--;
    *lw = *lh = scp_rng_next(rng) % 100 < 55 ? 4 : 3;
  } else {
    *lw = *lh = 5;
  }
}

static void draw_title_samples(scp_rng *rng, int text, scp_block *blk) {
  int ws = 1 << blk->lws;
  int hs = 1 << blk->lhs;
  int32_t ink = 64 + (int32_t)(scp_rng_next(rng) % 300);
  uint32_t kind = scp_rng_next(rng) % 100;
  int i;

  memset(blk->coef, 0, sizeof(blk->coef));
  if (!text && kind < 15) {
    int stray = 1 + (int)(scp_rng_next(rng) % 2);
    for (i = 0; i < stray; i++) {
      int32_t level = 1 + (int32_t)(scp_rng_next(rng) % 8);
      blk->coef[scp_rng_next(rng) % (uint32_t)blk->stored] = (int16_t)(scp_rng_next(rng) & 1 ? -level : level);
    }
  } else if (!text && kind < 30) {
    int vertical = (int)(scp_rng_next(rng) & 1);
    int at = (int)(scp_rng_next(rng) % 32);
    int from = (int)(scp_rng_next(rng) % 24);
    int to = from + 8 + (int)(scp_rng_next(rng) % (uint32_t)(25 - from));
    for (i = from; i < to && i < 32; i++) blk->coef[vertical ? i * ws + at : at * ws + i] = (int16_t)ink;
  } else if (text) {
    int top = (int)(scp_rng_next(rng) % (uint32_t)(hs / 2));
    int bottom = top + hs / 4 + (int)(scp_rng_next(rng) % (uint32_t)(hs / 4 + 1));
    int x = (int)(scp_rng_next(rng) % 3);
    if (bottom > hs) bottom = hs;

    /* Stems, then a bar at the top or bottom of the glyph row */
    while (x < ws) {
      int width = 1 + (int)(scp_rng_next(rng) % 2);
      int y;
      for (y = top; y < bottom; y++) {
        int dx;
        for (dx = 0; dx < width && x + dx < ws; dx++) blk->coef[y * ws + x + dx] = (int16_t)ink;
        if (x + width < ws) blk->coef[y * ws + x + width] = (int16_t)(ink / 2);
      }
      if (scp_rng_next(rng) & 1) {
        int row = scp_rng_next(rng) & 1 ? top : bottom - 1;
        int end = x + 3 + (int)(scp_rng_next(rng) % 4);
        for (i = x; i < end && i < ws; i++) blk->coef[row * ws + i] = (int16_t)ink;
      }
      x += width + 3 + (int)(scp_rng_next(rng) % 5);
    }
  }
}

/* Lossless tiles */

/* Spread of residual-like samples: about 3 and 9 bits a sample for the two halves of uneven tiles */
#define LL_UNEVEN_LOW 2
#define LL_UNEVEN_HIGH 160
#define LL_BURST_BLOCKS 6
#define LL_BURST_GAIN 10
#define LL_NEAR512_LOW 448
#define LL_NEAR512_SPAN 129

static int ll_limit(int bit_depth) {
  return (1 << (bit_depth > 15 ? 15 : bit_depth)) - 1;
}

static void ll_shape(const int *p, scp_rng *rng, int *run_left, int *run_kind, int *lw, int *lh) {
  int large = 0;
  if (p[SCP_P_SHAPE] == SCP_SHAPE_RANDOM || p[SCP_P_SHAPE] == SCP_SHAPE_OVERLAY) {
    *lw = 2 + (int)(scp_rng_next(rng) % 4);
    *lh = 2 + (int)(scp_rng_next(rng) % 4);
  } else if (p[SCP_P_SHAPE] == SCP_SHAPE_TS_DENSE || p[SCP_P_SHAPE] == SCP_SHAPE_DENSE) {
    draw_ts_dense_shape(rng, lw, lh);
  } else if (p[SCP_P_SHAPE] == SCP_SHAPE_RUNS) {
    draw_run_shape(rng, run_left, &large, lw, lh);
  } else if (p[SCP_P_SHAPE] == SCP_SHAPE_LAG) {
    draw_lag_shape(rng, run_left, run_kind, lw, lh);
  } else {
    draw_shape(p, rng, lw, lh);
  }
  if (*lw > SCP_TS_MAX_LOG2) *lw = SCP_TS_MAX_LOG2;
  if (*lh > SCP_TS_MAX_LOG2) *lh = SCP_TS_MAX_LOG2;
}

/* Residual-like samples, the smaller of two draws over 0 to 2 spread, which peaks at zero */
static void ll_residual(scp_rng *rng, int spread, int limit, scp_block *blk) {
  uint32_t span;
  int i;
  if (2 * spread > limit) spread = limit / 2;
  span = 2 * (uint32_t)spread + 1;
  for (i = 0; i < blk->stored; i++) {
    uint32_t u = scp_rng_next(rng) % span;
    uint32_t v = scp_rng_next(rng) % span;
    int32_t magnitude = (int32_t)(u < v ? u : v);
    blk->coef[i] = (int16_t)((scp_rng_next(rng) & 1) ? -magnitude : magnitude);
  }
}

static void ll_samples(const int *p, int kind, int t, int k, int tiles, scp_rng *rng, scp_block *blk) {
  int depth = p[SCP_P_BIT_DEPTH] > 15 ? 15 : p[SCP_P_BIT_DEPTH];
  int limit = ll_limit(depth);
  int spread = 1 << (depth - 5);
  int ws = 1 << blk->lws;
  int i;

  switch (kind) {
    case SCP_LL_OVERLAY:
      draw_overlay_samples(p, p[SCP_P_AMPLITUDE] ? p[SCP_P_AMPLITUDE] : limit, rng, blk);
      break;
    case SCP_LL_FULL:
      for (i = 0; i < blk->stored; i++) {
        int odd = ((i & (ws - 1)) + (i >> blk->lws)) & 1;
        blk->coef[i] = (int16_t)(odd ? -limit : limit);
      }
      break;
    case SCP_LL_UNEVEN:
      ll_residual(rng, t < tiles / 2 ? LL_UNEVEN_LOW : LL_UNEVEN_HIGH, limit, blk);
      break;
    case SCP_LL_BURST:
      ll_residual(rng, k < LL_BURST_BLOCKS ? LL_BURST_GAIN * spread : spread, limit, blk);
      break;
    case SCP_LL_NEAR512:
      for (i = 0; i < blk->stored; i++) {
        int32_t magnitude = LL_NEAR512_LOW + (int32_t)(scp_rng_next(rng) % LL_NEAR512_SPAN);
        if (magnitude > limit) magnitude = limit;
        blk->coef[i] = (int16_t)((scp_rng_next(rng) & 1) ? -magnitude : magnitude);
      }
      break;
    default:
      ll_residual(rng, spread, limit, blk);
      break;
  }
}

static uint32_t worst_bits(const scp_block *blk) {
  int rem0 = (7 * blk->stored) >> 2;
  int groups = blk->stored >> 4;
  int context_bins = 4 * blk->stored < rem0 ? 4 * blk->stored : rem0;
  return (uint32_t)(7 * (32 + groups + context_bins) + 40 + 44 * blk->stored);
}

typedef struct {
  scp_syntax syn;
  scp_encoder enc;
  scp_qparams qparams;
} steering;

/* Write directory, blocks and scaling matrices, and return a generous cap */
static uint64_t write_frame(frame_plan *plan) {
  int *p = plan->p;
  scp_rng rng;
  scp_rng aux;
  uint8_t weights[192];
  uint64_t data;
  uint64_t generous = 64;
  scp_block *blk = malloc(sizeof(scp_block));
  steering *steer = NULL;
  int t;
  int i;

  if (!blk) abort();
  if (p[SCP_P_CASE] == SCP_CASE_CARRY) {
    steer = calloc(1, sizeof(steering));
    if (!steer) abort();
  }
  scp_rng_seed(&rng, (uint32_t)p[SCP_P_SEED]);
  scp_rng_seed(&aux, (uint32_t)p[SCP_P_SEED] ^ 0x9E3779B9u);

  /* Write the scaling matrices */
  for (i = 0; i < 192; i++) {
    if (p[SCP_P_CASE] == SCP_CASE_CLAMP || p[SCP_P_CASE] == SCP_CASE_SDH_LIMIT) {
      weights[i] = 1;
    } else if (p[SCP_P_CASE] == SCP_CASE_DEQ_CLIP) {
      weights[i] = 255;
    } else if (p[SCP_P_WEIGHT]) {
      weights[i] = (uint8_t)p[SCP_P_WEIGHT];
    } else {
      weights[i] = (uint8_t)(1 + scp_rng_next(&aux) % 255);
    }
  }
  scp_mem_put(plan->scaling_base, weights, sizeof(weights));

  /* Write every tile */
  data = 16 * (uint64_t)plan->tiles;
  for (t = 0; t < plan->tiles; t++) {
    uint64_t start;
    uint64_t coefs = 0;
    uint64_t bits = 64;
    uint64_t reserve = 0;
    uint8_t entry[16];
    int k;
    int run_left;
    int run_large;
    int text_left = 0;
    int run_kind;
    int lossless = p[SCP_P_QUANT] == QUANT_LOSSLESS;
    int ll_kind = p[SCP_P_LL_CONTENT];

    if (steer) {
      scp_bitbuf_free(&steer->enc.out);
      memset(steer, 0, sizeof(*steer));
      scp_ctx_init(steer->syn.ctx, scp_tables[p[SCP_P_BANK] & 1]);
      steer->syn.chroma = p[SCP_P_CHROMA];
      steer->syn.prev_qp = p[SCP_P_QP];
      steer->syn.steer = 1;
      steer->enc.steer = 1;
      steer->qparams.bit_depth = 10;
      scp_enc_start(&steer->enc);
    }
    data += 8 * (scp_rng_next(&aux) % 4);
    start = data;
    run_left = 0;
    run_large = t & 1;
    run_kind = 3;

    /* Draw the tile's content kind of a mixed lossless frame */
    if (lossless && ll_kind == SCP_LL_MIXED) {
      static const int mixed_kind[3] = {SCP_LL_RESIDUAL, SCP_LL_OVERLAY, SCP_LL_BURST};
      ll_kind = mixed_kind[scp_rng_next(&rng) % 3];
    }
    for (k = 0; k < p[SCP_P_BLOCKS]; k++) {
      uint8_t header[8];
      uint8_t values[2 * SCP_MAX_STORED];
      int lw;
      int lh;
      int ts = 0;
      int text = 0;
      int flagged = (p[SCP_P_CASE] == SCP_CASE_TS_64 || p[SCP_P_CASE] == SCP_CASE_TS_OFF) && t == 0 &&
                    k == p[SCP_P_BLOCKS] / 2;

      int ll_flagged = lossless && t == 0 && k == p[SCP_P_BLOCKS] / 2 &&
                       (p[SCP_P_CASE] == SCP_CASE_LL_UNFLAGGED || p[SCP_P_CASE] == SCP_CASE_LL_64 ||
                        p[SCP_P_CASE] == SCP_CASE_LL_64_UNFLAGGED);

      memset(blk, 0, sizeof(*blk));
      if (lossless) {
        ll_shape(p, &rng, &run_left, &run_kind, &lw, &lh);
        ts = 1;
      } else if (p[SCP_P_CASE] == SCP_CASE_TITLE_CARD) {
        draw_title_shape(&rng, k, &text_left, &lw, &lh, &text);
        ts = 1;
      } else if (p[SCP_P_SHAPE] == SCP_SHAPE_RUNS) {
        draw_run_shape(&rng, &run_left, &run_large, &lw, &lh);
      } else if (p[SCP_P_SHAPE] == SCP_SHAPE_LAG) {
        draw_lag_shape(&rng, &run_left, &run_kind, &lw, &lh);
      } else if (p[SCP_P_SHAPE] == SCP_SHAPE_OVERLAY) {
        draw_overlay_shape(p, &rng, &lw, &lh, &ts);
      } else if (p[SCP_P_SHAPE] == SCP_SHAPE_TS_DENSE) {
        draw_ts_dense_shape(&rng, &lw, &lh);
        ts = 1;
      } else {
        draw_shape(p, &rng, &lw, &lh);
      }

      /* Flag one block of tile 0 against the header rules, by a 64 dimension or by a frame without the enable */
      if (flagged && p[SCP_P_CASE] == SCP_CASE_TS_64) lw = 6;
      if (ll_flagged && p[SCP_P_CASE] != SCP_CASE_LL_UNFLAGGED) lw = 6;
      if (flagged && p[SCP_P_CASE] == SCP_CASE_TS_OFF) {
        if (lw > SCP_TS_MAX_LOG2) lw = SCP_TS_MAX_LOG2;
        if (lh > SCP_TS_MAX_LOG2) lh = SCP_TS_MAX_LOG2;
      }
      scp_block_shape(blk, lw, lh);
      blk->comp = p[SCP_P_CHROMA] == 0 ? 0 : (int[]){0, 0, 1, 2}[k & 3];
      blk->row_start = k == 0 || (p[SCP_P_ROW_EVERY] > 0 && k % p[SCP_P_ROW_EVERY] == 0);
      if (lossless) {
        ll_samples(p, ll_kind, t, k, plan->tiles, &rng, blk);
      } else if (p[SCP_P_CASE] == SCP_CASE_TITLE_CARD) {
        draw_title_samples(&rng, text, blk);
      } else if (p[SCP_P_SHAPE] == SCP_SHAPE_TS_DENSE) {
        draw_ts_dense_samples(p, &rng, blk);
      } else if (p[SCP_P_SHAPE] == SCP_SHAPE_OVERLAY) {
        if (ts) {
          draw_overlay_samples(p, amplitude_of(p), &rng, blk);
        } else {
          draw_overlay_coefs(p, &rng, blk);
        }
      } else {
        draw_coefs(p, &rng, &aux, k, blk);
      }
      blk->ts = (ts && (p[SCP_P_TS] || lossless)) || flagged;
      if (ll_flagged) blk->ts = p[SCP_P_CASE] == SCP_CASE_LL_64;
      if (steer) {
        /* Let the coder pick signs and pass-3 levels, then store them as coefficients */
        blk->qp = p[SCP_P_QP];
        scp_quantize(&steer->qparams, blk);
        scp_encode_block(&steer->syn, &steer->enc, blk);
        for (i = 0; i < blk->stored; i++) blk->coef[i] = (int16_t)blk->level[i];
      }

      memset(header, 0, sizeof(header));
      header[0] = (uint8_t)lw;
      header[1] = (uint8_t)lh;
      header[2] = (uint8_t)blk->comp;
      header[3] = (uint8_t)(blk->row_start | blk->ts << 1);
      scp_put_le(header + 4, (uint64_t)blk->stored, 2);
      if (p[SCP_P_CASE] == SCP_CASE_BAD_HEADER && t == 0 && k == p[SCP_P_BLOCKS] / 2) header[0] = 7;
      scp_mem_put(plan->coef_base + data, header, 8);
      for (i = 0; i < blk->stored; i++) scp_put_le(values + 2 * i, (uint16_t)blk->coef[i], 2);
      scp_mem_put(plan->coef_base + data + 8, values, 2 * (size_t)blk->stored);
      data += 8 + 2 * (uint64_t)blk->stored;
      coefs += (uint64_t)blk->stored;
      bits += worst_bits(blk);
      if (lossless && 4 * (uint64_t)worst_bits(blk) > reserve) reserve = 4 * (uint64_t)worst_bits(blk);
    }
    /* Keep a lossless tile clear of the rate control's reserve, so that it stays at QP 4 */
    bits += reserve;

    scp_put_le(entry + 0, start, 4);
    scp_put_le(entry + 4, data - start - (p[SCP_P_CASE] == SCP_CASE_DIR_SHORT && t == 0 ? 8 : 0), 4);
    scp_put_le(entry + 8, (uint64_t)p[SCP_P_BLOCKS], 4);
    scp_put_le(entry + 12, coefs, 4);
    scp_mem_put(plan->coef_base + 16 * (uint64_t)t, entry, 16);
    if ((bits + 7) / 8 + 8 > generous) generous = (bits + 7) / 8 + 8;
    if (coefs > plan->largest_coefs) plan->largest_coefs = coefs;
  }
  plan->coef_bytes = data;
  if (steer) scp_bitbuf_free(&steer->enc.out);
  free(steer);
  free(blk);
  return (generous + 31) & ~31ull;
}

static void fill_desc(const frame_plan *plan, uint32_t budget, int desc[16]) {
  const int *p = plan->p;
  int width = p[SCP_P_WIDTH] ? p[SCP_P_WIDTH] : 64 * p[SCP_P_TILE_COLS];
  int height = p[SCP_P_HEIGHT] ? p[SCP_P_HEIGHT] : 64 * p[SCP_P_TILE_ROWS];

  memset(desc, 0, 16 * sizeof(int));
  desc[0] = (p[SCP_P_BANK] & 1) << 1 | (p[SCP_P_CHROMA] & 3) << 2 | (p[SCP_P_QUANT] & 3) << 4 |
            (p[SCP_P_SCALING] ? 1 : 0) << 6 | (p[SCP_P_TS] & 1) << 7 | (p[SCP_P_BIT_DEPTH] & 31) << 8 |
            (p[SCP_P_QP] & 63) << 16 | (p[SCP_P_RICE] > 0 ? p[SCP_P_RICE] & 15 : 0) << 24;
  desc[1] = (width & 0xFFFF) | (height & 0xFFFF) << 16;
  desc[2] = (p[SCP_P_TILE_COLS] & 0xFF) | (p[SCP_P_TILE_ROWS] & 0xFF) << 8;
  desc[3] = (int)budget;
  put_addr(desc, 4, plan->coef_base);
  put_addr(desc, 6, plan->stream_base);
  put_addr(desc, 8, plan->scaling_base);
  put_addr(desc, 10, plan->record_base);
  put_addr(desc, 14, plan->cap_table);
}

static uint32_t budget_for_cap(uint64_t cap, int tiles) {
  uint64_t budget = 8 * (SCP_HEADER_BYTES + (uint64_t)tiles * cap);
  return budget > BUDGET_MAX ? BUDGET_MAX : (uint32_t)budget;
}

/* Tile bytes and block counts of a frame coded with a budget, without a cap table; returns the largest */
static uint64_t tile_bytes(const frame_plan *plan, uint32_t budget, uint64_t bytes[SCP_MAX_TILES],
                           uint64_t blocks[SCP_MAX_TILES]) {
  int desc[16];
  scp_image image;
  scp_frame *frame = calloc(1, sizeof(scp_frame));
  frame_plan equal = *plan;
  uint64_t largest = 0;
  int t;

  if (!frame) abort();
  equal.cap_table = 0;
  fill_desc(&equal, budget, desc);
  scp_frame_from_desc(frame, desc, 0);
  scp_image_init(&image);
  scp_encode_frame(frame, &image);
  for (t = 0; t < plan->tiles; t++) {
    if (bytes) bytes[t] = frame->tile[t].bytes;
    if (blocks) blocks[t] = scp_mem_get32(plan->coef_base + 16 * (uint64_t)t + 8);
    if (frame->tile[t].bytes > largest) largest = frame->tile[t].bytes;
  }
  scp_image_free(&image);
  scp_frame_free(frame);
  free(frame);
  return largest;
}

static uint64_t largest_tile(const frame_plan *plan, uint64_t generous) {
  return tile_bytes(plan, budget_for_cap(generous, plan->tiles), NULL, NULL);
}

/* Smallest cap that passes the per-tile check, 8 (cap - 4) >= 32 + 8 blocks */
static uint64_t least_cap(uint64_t blocks) {
  uint64_t cap = 8 + blocks;
  if (cap < 64) cap = 64;
  return (cap + 31) & ~31ull;
}

/* Write the cap table of the plan's cap mode for a budget, or return -1 when no table fits it */
static int write_cap_table(frame_plan *plan, uint32_t budget, uint64_t generous_budget, uint64_t fallback) {
  int mode = plan->p[SCP_P_CAP_MODE];
  uint64_t avail = budget / 8 > SCP_HEADER_BYTES ? budget / 8 - SCP_HEADER_BYTES : 0;
  uint64_t equal = (avail / (uint64_t)plan->tiles) & ~31ull;
  uint64_t cap[SCP_MAX_TILES];
  uint64_t bytes[SCP_MAX_TILES];
  uint64_t blocks[SCP_MAX_TILES];
  uint64_t sum = 0;
  uint8_t table[4 * SCP_MAX_TILES];
  int tiles = plan->tiles;
  int t;

  plan->cap_table = 0;
  if (mode == SCP_CAP_NONE) return 0;
  for (t = 0; t < tiles; t++) cap[t] = equal;

  if (mode == SCP_CAP_SIZED) {
    /* Scale 4 + b(t) to the budget, keeping every cap at or above its least value */
    uint64_t total = 0;
    tile_bytes(plan, (uint32_t)generous_budget, bytes, blocks);
    for (t = 0; t < tiles; t++) total += 4 + bytes[t];
    sum = 0;
    for (t = 0; t < tiles; t++) {
      cap[t] = (uint64_t)(((scp_wide)avail * (4 + bytes[t]) / total)) & ~31ull;
      if (cap[t] < least_cap(blocks[t])) cap[t] = least_cap(blocks[t]);
      sum += cap[t];
    }

    /* Take 32 bytes at a time from the largest caps while the sum exceeds the budget */
    while (sum > avail) {
      int largest = -1;
      for (t = 0; t < tiles; t++) {
        if (cap[t] > least_cap(blocks[t]) && (largest < 0 || cap[t] > cap[largest])) largest = t;
      }
      if (largest < 0) return -1;
      cap[largest] -= 32;
      sum -= 32;
    }
  } else if (mode == SCP_CAP_RANDOM) {
    scp_rng rng;
    uint64_t weight[SCP_MAX_TILES];
    uint64_t weights = 0;
    uint64_t spare;
    scp_rng_seed(&rng, (uint32_t)plan->p[SCP_P_SEED] ^ 0x5CA1AB1Eu);
    for (t = 0; t < tiles; t++) {
      blocks[t] = scp_mem_get32(plan->coef_base + 16 * (uint64_t)t + 8);
      cap[t] = least_cap(blocks[t]);
      sum += cap[t];
      weight[t] = 1 + scp_rng_next(&rng) % 100;
      weights += weight[t];
    }
    if (sum > avail) return -1;
    spare = (avail - sum) / 32;
    for (t = 0; t < tiles; t++) cap[t] += 32 * (spare * weight[t] / weights);
  } else if (mode == SCP_CAP_BAD_ALIGN) {
    cap[tiles / 2] += 4;
  } else if (mode == SCP_CAP_BAD_SUM) {
    for (t = 0; t < tiles; t++) sum += cap[t];
    cap[tiles - 1] += ((avail + 31) & ~31ull) - sum + 32;
  } else if (mode == SCP_CAP_BAD_SMALL) {
    cap[tiles / 2] = 32;
  }

  plan->cap_table = param_addr(plan->p, SCP_P_CAP_LO, fallback);
  for (t = 0; t < tiles; t++) scp_put_le(table + 4 * t, cap[t] > 0xFFFFFFFFull ? 0xFFFFFFFFull : cap[t], 4);
  scp_mem_put(plan->cap_table, table, 4 * (size_t)tiles);
  return 0;
}

/* Bits of the frame coded with a generous budget: header, and every slot's prefix and substream */
static uint64_t frame_bits(const frame_plan *plan, uint64_t generous) {
  uint64_t bytes[SCP_MAX_TILES];
  uint64_t total = SCP_HEADER_BYTES;
  int t;
  tile_bytes(plan, budget_for_cap(generous, plan->tiles), bytes, NULL);
  for (t = 0; t < plan->tiles; t++) total += 4 + bytes[t];
  return 8 * total;
}

/* Build the input frame and return its budget */
static int build_input(const int params[SCP_PARAM_SLOTS], frame_plan *plan, uint32_t *budget) {
  uint64_t generous;

  scp_tables_ensure();
  memset(plan, 0, sizeof(*plan));
  memcpy(plan->p, params, sizeof(plan->p));
  if (!plan->p[SCP_P_SEED]) plan->p[SCP_P_SEED] = 1;
  plan_case(plan);
  if (!params_valid(plan->p)) return -1;
  plan->tiles = plan->p[SCP_P_TILE_COLS] * plan->p[SCP_P_TILE_ROWS];
  plan->coef_base = param_addr(plan->p, SCP_P_COEF_LO, DEFAULT_COEF_BASE);
  plan->stream_base = param_addr(plan->p, SCP_P_STREAM_LO, DEFAULT_STREAM_BASE);
  plan->scaling_base = param_addr(plan->p, SCP_P_SCALING_LO, DEFAULT_SCALING_BASE);
  plan->record_base = param_addr(plan->p, SCP_P_RECORD_LO, DEFAULT_RECORD_BASE);

  generous = write_frame(plan);
  if (plan->p[SCP_P_BUDGET]) {
    *budget = (uint32_t)plan->p[SCP_P_BUDGET];
  } else if (plan->p[SCP_P_BUDGET_SHARE]) {
    uint64_t share = frame_bits(plan, generous) * (uint64_t)plan->p[SCP_P_BUDGET_SHARE] / 100;
    *budget = share > BUDGET_MAX ? BUDGET_MAX : (uint32_t)(share & ~7ull);
  } else if (plan->p[SCP_P_CASE] == SCP_CASE_TITLE_CARD) {
    /* One bit a sample of the largest tile */
    *budget = budget_for_cap((plan->largest_coefs / 8 + 31) & ~31ull, plan->tiles);
  } else if (plan->p[SCP_P_CASE] == SCP_CASE_ESCAPE) {
    uint64_t largest = largest_tile(plan, generous);
    uint64_t floor = (uint64_t)plan->p[SCP_P_BLOCKS] + 8;
    uint64_t cap = largest / 2;
    if (cap < floor) cap = floor;
    if (cap < 64) cap = 64;
    *budget = budget_for_cap((cap + 31) & ~31ull, plan->tiles);
  } else {
    *budget = budget_for_cap(generous, plan->tiles);
  }
  return write_cap_table(plan, *budget, budget_for_cap(generous, plan->tiles), DEFAULT_CAP_TABLE);
}

static void clear_frame_marks(const frame_plan *plan, uint64_t stream_bytes) {
  scp_mem_clear_marks(plan->coef_base, plan->coef_bytes + 4096);
  scp_mem_clear_marks(plan->stream_base, stream_bytes);
  scp_mem_clear_marks(plan->record_base, SCP_RECORD_BYTES);
}

int scp_model_make_encode(const int params[SCP_PARAM_SLOTS], int desc[16]) {
  frame_plan plan;
  uint32_t budget;

  if (build_input(params, &plan, &budget)) return -1;
  fill_desc(&plan, budget, desc);
  clear_frame_marks(&plan, budget / 8 > SCP_HEADER_BYTES ? budget / 8 : SCP_HEADER_BYTES);
  return 0;
}

/* Corruption of an encoded stream */

static int pick_tile(const scp_frame *frame, scp_rng *rng) {
  int t = (int)(scp_rng_next(rng) % (uint32_t)frame->tiles);
  int i;
  for (i = 0; i < frame->tiles; i++) {
    int candidate = (t + i) % frame->tiles;
    if (frame->tile[candidate].bytes) return candidate;
  }
  return t;
}

static void corrupt(const frame_plan *plan, const scp_frame *frame, int desc[16]) {
  scp_rng rng;
  uint64_t stream = plan->stream_base;
  int kind = plan->p[SCP_P_CORRUPT];
  int t;
  int i;

  scp_rng_seed(&rng, (uint32_t)plan->p[SCP_P_CORRUPT_SEED]);
  t = pick_tile(frame, &rng);

  switch (kind) {
    case SCP_CORRUPT_FLIP: {
      uint64_t data = stream + frame->tile[t].slot_offset + 4;
      int flips = 1 + (int)(scp_rng_next(&rng) % 4);
      if (!frame->tile[t].bytes) break;
      for (i = 0; i < flips; i++) {
        uint64_t addr = data + scp_rng_next(&rng) % frame->tile[t].bytes;
        scp_mem_put8(addr, scp_mem_get8(addr) ^ (uint8_t)(1 + scp_rng_next(&rng) % 255));
      }
      break;
    }
    case SCP_CORRUPT_TRUNCATE: {
      uint32_t bytes = frame->tile[t].bytes;
      uint32_t cut = 1 + scp_rng_next(&rng) % (bytes < 8 ? (bytes ? bytes : 1) : 8);
      uint8_t value[4];
      scp_put_le(value, bytes > cut ? bytes - cut : 0, 4);
      scp_mem_put(stream + 256 + 32 * (uint64_t)t + 4, value, 4);
      break;
    }
    case SCP_CORRUPT_HEADER: {
      static const int field[7] = {12, 13, 13, 14, 16, 19, 256 + 16};
      static const uint8_t value[7] = {4, 7, 17, 3, 64, 65, 64};
      int which = (int)(scp_rng_next(&rng) % 7);
      scp_mem_put8(stream + (uint64_t)field[which], value[which]);
      break;
    }
    case SCP_CORRUPT_INDEX: {
      uint64_t entry = stream + 256 + 32 * (uint64_t)t;
      uint8_t value[4];
      if (scp_rng_next(&rng) & 1) {
        uint32_t blocks = scp_mem_get32(entry + 8);
        scp_put_le(value, (scp_rng_next(&rng) & 1) || !blocks ? blocks + 1 : blocks - 1, 4);
        scp_mem_put(entry + 8, value, 4);
      } else {
        uint32_t bytes = scp_mem_get32(entry + 12);
        scp_put_le(value, (scp_rng_next(&rng) & 1) || bytes < 8 ? bytes + 8 : bytes - 8, 4);
        scp_mem_put(entry + 12, value, 4);
      }
      break;
    }
    case SCP_CORRUPT_TABLE_ID:
      scp_mem_put8(stream + 20, scp_mem_get8(stream + 20) ^ 1);
      break;
    case SCP_CORRUPT_SLOT: {
      uint8_t value[4];
      scp_put_le(value, (scp_rng_next(&rng) & 1) ? 16 : (uint32_t)desc[12], 4);
      scp_mem_put(stream + 256 + 32 * (uint64_t)t, value, 4);
      break;
    }
    case SCP_CORRUPT_COEF_SIZE:
      desc[13] -= 1;
      break;
    case SCP_CORRUPT_MAGIC: {
      static const int field[3] = {0, 4, 6};
      scp_mem_put8(stream + (uint64_t)field[scp_rng_next(&rng) % 3], 0x5A);
      break;
    }
    case SCP_CORRUPT_WEIGHT:
      scp_mem_put8(stream + 15, 1);
      scp_mem_put8(stream + 64 + scp_rng_next(&rng) % 192, 0);
      break;
    case SCP_CORRUPT_TS_BYTE:
      scp_mem_put8(stream + 36, scp_mem_get8(stream + 36) ^ 1);
      break;
    case SCP_CORRUPT_TS_VERSION:
      scp_mem_put8(stream + 4, 4);
      break;
    case SCP_CORRUPT_TS_DEPTH:
      scp_mem_put8(stream + 13, 16);
      break;
    case SCP_CORRUPT_TS_TABLE: {
      /* Keep the identifiers equal, so that only the content version fails */
      uint32_t id = scp_table_ids[plan->p[SCP_P_BANK] & 1] & ~0xF00u;
      uint8_t value[4];
      scp_put_le(value, id, 4);
      scp_mem_put(stream + 20, value, 4);
      scp_table_ids[plan->p[SCP_P_BANK] & 1] = id;
      break;
    }
    case SCP_CORRUPT_LL_RICE:
      scp_mem_put8(stream + 37, (scp_rng_next(&rng) & 1) ? 9 : 0);
      break;
    case SCP_CORRUPT_LL_QP:
      scp_mem_put8(stream + 16, 5);
      break;
    case SCP_CORRUPT_LL_VERSION:
      scp_mem_put8(stream + 4, 2);
      break;
    default:
      break;
  }
}

int scp_model_make_decode(const int params[SCP_PARAM_SLOTS], int desc[16]) {
  frame_plan plan;
  scp_frame *frame;
  scp_image image;
  uint32_t budget;
  uint64_t coef_size;
  uint8_t *zero;
  int t;

  if (build_input(params, &plan, &budget)) return -1;
  frame = calloc(1, sizeof(scp_frame));
  if (!frame) abort();

  /* Encode with the model and store the stream */
  fill_desc(&plan, budget, desc);
  scp_frame_from_desc(frame, desc, 0);
  if (plan.p[SCP_P_QP_MODE] == 1) frame->qp_seed = (uint32_t)plan.p[SCP_P_SEED] | 1u;
  if (plan.p[SCP_P_CORRUPT] == SCP_CORRUPT_LL_64) frame->force_64_block = plan.p[SCP_P_BLOCKS] / 2 + 1;
  scp_image_init(&image);
  scp_encode_frame(frame, &image);
  if (!image.count || (frame->frame_status & 0xFF)) {
    scp_image_free(&image);
    scp_frame_free(frame);
    free(frame);
    return -1;
  }
  image.count--;
  scp_image_store(&image);
  image.count++;

  /* Clear the input so the decoder's output lands on zeros */
  zero = calloc(1, (size_t)plan.coef_bytes + 64);
  if (!zero) abort();
  scp_mem_put(plan.coef_base, zero, (size_t)plan.coef_bytes + 64);
  free(zero);

  /* Build the decode descriptor */
  coef_size = 16 * (uint64_t)plan.tiles;
  for (t = 0; t < plan.tiles; t++) coef_size += frame->tile[t].decoded_bytes;
  memset(desc, 0, 16 * sizeof(int));
  desc[0] = 1 | (plan.p[SCP_P_BANK] & 1) << 1;
  put_addr(desc, 4, plan.coef_base);
  put_addr(desc, 6, plan.stream_base);
  put_addr(desc, 10, plan.record_base);
  desc[12] = (int)scp_frame_stream_bytes(frame);
  desc[13] = plan.p[SCP_P_COEF_SIZE] ? plan.p[SCP_P_COEF_SIZE] : (int)coef_size;

  corrupt(&plan, frame, desc);
  clear_frame_marks(&plan, (uint32_t)desc[12]);
  scp_mem_clear_marks(plan.coef_base, (uint32_t)desc[13] + 4096ull);

  scp_image_free(&image);
  scp_frame_free(frame);
  free(frame);
  return 0;
}

/* Lossless frames over buffers that an earlier frame wrote */

#define FRESH_SLOTS 32
#define FRESH_COEF_BASE 0x8000000000ull
#define FRESH_STREAM_BASE 0xA000000000ull
#define FRESH_OTHER_BASE 0xC000000000ull
#define FRESH_SPAN 0x100000000ull

static unsigned fresh_count;

/* Coefficient buffer, stream, and a page for record, scaling matrices and cap table, apart from the defaults */
static void fresh_addresses(uint64_t *coef, uint64_t *stream, uint64_t *other) {
  unsigned slot = fresh_count++ % FRESH_SLOTS;
  *coef = FRESH_COEF_BASE + slot * FRESH_SPAN;
  *stream = FRESH_STREAM_BASE + slot * FRESH_SPAN;
  *other = FRESH_OTHER_BASE + slot * 0x10000ull;
}

static uint64_t desc_address(const int desc[16], int word) {
  return (uint64_t)(uint32_t)desc[word] | ((uint64_t)(desc[word + 1] & 0xFF) << 32);
}

static void clear_bytes(uint64_t addr, uint64_t bytes) {
  uint8_t zero[4096];
  memset(zero, 0, sizeof(zero));
  while (bytes) {
    size_t step = bytes > sizeof(zero) ? sizeof(zero) : (size_t)bytes;
    scp_mem_put(addr, zero, step);
    addr += step;
    bytes -= step;
  }
}

int scp_model_make_decode_of(const int enc_desc[16], const int params[SCP_PARAM_SLOTS], int desc[16]) {
  uint64_t stream = desc_address(enc_desc, 6);
  uint64_t input = desc_address(enc_desc, 4);
  uint32_t stream_size = (uint32_t)enc_desc[3] / 8;
  int tiles = (enc_desc[2] & 0xFF) * ((enc_desc[2] >> 8) & 0xFF);
  int header_tiles = scp_mem_get8(stream + 19);
  uint64_t coef_size = 0;
  uint64_t coef;
  uint64_t unused;
  uint64_t other;
  int t;

  if (enc_desc[0] & 1) return -1;
  scp_tables_ensure();
  fresh_addresses(&coef, &unused, &other);
  coef = param_addr(params, SCP_P_COEF_LO, coef);

  /* Size the output from the stream's index, or from the input when the index is unusable */
  if (header_tiles >= 1 && header_tiles <= SCP_MAX_TILES) {
    coef_size = 16 * (uint64_t)header_tiles;
    for (t = 0; t < header_tiles; t++) coef_size += scp_mem_get32(stream + 256 + 32 * (uint64_t)t + 12);
  } else if (tiles >= 1 && tiles <= SCP_MAX_TILES) {
    coef_size = 16 * (uint64_t)tiles;
    for (t = 0; t < tiles; t++) coef_size += scp_mem_get32(input + 16 * (uint64_t)t + 4);
  }
  if (params[SCP_P_COEF_SIZE]) coef_size = (uint32_t)params[SCP_P_COEF_SIZE];
  if (coef_size > 0xFFFFFFFFull) return -1;

  memset(desc, 0, 16 * sizeof(int));
  desc[0] = 1 | (enc_desc[0] & 2);
  put_addr(desc, 4, coef);
  put_addr(desc, 6, stream);
  put_addr(desc, 10, other);
  desc[12] = (int)stream_size;
  desc[13] = (int)coef_size;

  clear_bytes(coef, coef_size);
  scp_mem_clear_marks(coef, coef_size + 4096);
  scp_mem_clear_marks(other, SCP_RECORD_BYTES);
  return 0;
}

int scp_model_make_reencode(const int dec_desc[16], const int params[SCP_PARAM_SLOTS], int desc[16]) {
  uint64_t stream = desc_address(dec_desc, 6);
  uint8_t header[SCP_HEADER_BYTES];
  frame_plan plan;
  uint64_t unused;
  uint64_t other;
  uint32_t budget;
  int *p = plan.p;
  int t;

  if (!(dec_desc[0] & 1)) return -1;
  scp_tables_ensure();
  scp_mem_get(stream, header, sizeof(header));
  if (scp_get_le(header, 4) != 0x43504353u || header[19] < 1 || header[19] > SCP_MAX_TILES) return -1;

  /* Take the frame's settings from its header */
  memset(&plan, 0, sizeof(plan));
  memcpy(p, params, sizeof(plan.p));
  p[SCP_P_BANK] = (dec_desc[0] >> 1) & 1;
  p[SCP_P_CHROMA] = header[12];
  p[SCP_P_BIT_DEPTH] = header[13];
  p[SCP_P_QUANT] = header[14];
  p[SCP_P_SCALING] = header[15] != 0;
  p[SCP_P_QP] = header[16];
  p[SCP_P_TILE_COLS] = header[17];
  p[SCP_P_TILE_ROWS] = header[18];
  p[SCP_P_WIDTH] = (int)scp_get_le(header + 8, 2);
  p[SCP_P_HEIGHT] = (int)scp_get_le(header + 10, 2);
  p[SCP_P_TS] = scp_get_le(header + 4, 2) == 2;
  p[SCP_P_RICE] = header[37];
  plan.tiles = header[19];
  budget = params[SCP_P_BUDGET] ? (uint32_t)params[SCP_P_BUDGET] : (uint32_t)scp_get_le(header + 24, 4);

  fresh_addresses(&unused, &plan.stream_base, &other);
  plan.coef_base = desc_address(dec_desc, 4);
  plan.stream_base = param_addr(p, SCP_P_STREAM_LO, plan.stream_base);
  plan.record_base = param_addr(p, SCP_P_RECORD_LO, other);
  plan.scaling_base = param_addr(p, SCP_P_SCALING_LO, other + 0x1000);
  scp_mem_put(plan.scaling_base, header + 64, 192);

  if (p[SCP_P_CAP_MODE] != SCP_CAP_NONE) {
    if (write_cap_table(&plan, budget, BUDGET_MAX, other + 0x2000)) return -1;
  } else if (!scp_get_le(header + 28, 4)) {
    /* Keep the slots of a frame that had a cap table, the last one taking the rest of the budget */
    uint8_t table[4 * SCP_MAX_TILES];
    for (t = 0; t < plan.tiles; t++) {
      uint64_t slot = scp_get_le(header + 256 + 32 * t, 4);
      uint64_t next = t + 1 < plan.tiles ? scp_get_le(header + 256 + 32 * (t + 1), 4)
                                         : ((uint64_t)budget / 8 - slot) / 32 * 32 + slot;
      scp_put_le(table + 4 * t, next - slot, 4);
    }
    plan.cap_table = param_addr(p, SCP_P_CAP_LO, other + 0x2000);
    scp_mem_put(plan.cap_table, table, 4 * (size_t)plan.tiles);
  }

  fill_desc(&plan, budget, desc);
  scp_mem_clear_marks(plan.stream_base, budget / 8 > SCP_HEADER_BYTES ? budget / 8 : SCP_HEADER_BYTES);
  scp_mem_clear_marks(plan.record_base, SCP_RECORD_BYTES);
  return 0;
}
