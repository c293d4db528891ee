/* Trellis rate-distortion measurement */

#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "scp_internal.h"
#include "scp_model.h"

#define TARGET_EXCESS 0.015
#define TARGET_SHARE 0.90
#define MAX_BLOCKS 64
#define MAX_QPS 16
#define MAX_PICTURES 16
#define SHAPES 25
#define SHARE_CLASSES 5

enum { RUN_TRELLIS = 0, RUN_REFERENCE = 1, RUN_HIDING = 2, RUNS = 3 };

typedef struct {
  int bit_depth;
  int luma_width;
  int luma_height;
  int blocks;
  int synthetic_qp[MAX_QPS];
  int synthetic_seed[MAX_QPS];
  int synthetic_count;
  int transform_qp[MAX_QPS];
  int transform_count;
  int picture_kind[MAX_PICTURES];
  uint32_t picture_seed[MAX_PICTURES];
  int picture_count;
} rd_cases;

typedef struct {
  long blocks;
  long at_or_below;
  long reference_at_or_below;
  double excess_sum;
  double trellis_sum;
  double reference_sum;
  double worst;
} tally;

typedef struct {
  const char *name;
  tally total;
  tally by_share[SHARE_CLASSES];
  tally by_picture[MAX_PICTURES];
  int failed;
} rd_set;

static const char *const share_label[SHARE_CLASSES] = {"none", "to 10%", "10-30%", "30-90%",
                                                       "over 90%"};

/* Lambda of the trellis at a block's QP, Delta^2 / 8 a bit */
static double block_lambda(int bit_depth, const scp_block *blk) {
  int beta = (blk->lw + blk->lh + 1) >> 1;
  int gamma = 2 * beta - blk->lw - blk->lh;
  static const int a[2][6] = {{40, 45, 51, 57, 64, 72}, {57, 64, 72, 80, 90, 102}};
  int qp1 = blk->qp + 1;
  int b = bit_depth + beta - 4;
  double a2 = (double)a[gamma][qp1 % 6] * a[gamma][qp1 % 6];
  return ldexp(a2, 2 * (qp1 / 6) + 7 - 2 * b);
}

/* Class of a block by its share of nonzero levels */
static int share_class(int nonzero, int stored) {
  if (nonzero == 0) return 0;
  if (10 * nonzero <= stored) return 1;
  if (10 * nonzero <= 3 * stored) return 2;
  if (10 * nonzero <= 9 * stored) return 3;
  return 4;
}

/* Bits spent so far, with the part of the next bit that the range has used */
static double fractional_position(const scp_encoder *enc) {
  return (double)enc->bitpos + log2(512.0 / (double)enc->range);
}

/* Cost J = D + lambda R of one block coded from the given state */
static double code_block(const scp_qparams *base, const scp_block *input, scp_syntax *syn,
                         scp_encoder *enc, const scp_context *shadow, int run, int *nonzero) {
  scp_qparams qparams = *base;
  scp_block blk = *input;
  double start;
  double rate;
  double distortion = 0;
  int i;

  qparams.quant = run == RUN_HIDING ? QUANT_SDH : QUANT_TCQ;
  syn->quant = qparams.quant;
  if (run == RUN_HIDING) {
    scp_quantize(&qparams, &blk);
  } else {
    scp_trellis_block(&qparams, &blk, shadow, run == RUN_REFERENCE, NULL);
  }

  start = fractional_position(enc);
  scp_encode_block(syn, enc, &blk);
  rate = fractional_position(enc) - start;

  scp_dequantize(&qparams, &blk);
  *nonzero = 0;
  for (i = 0; i < blk.stored; i++) {
    double diff = (double)blk.coef[i] - (double)blk.out[i];
    distortion += diff * diff;
    *nonzero += blk.level[i] != 0;
  }
  return distortion + block_lambda(qparams.bit_depth, &blk) * rate;
}

/*
 * Code a tile with the integer trellis. The floating-point trellis and sign hiding code each
 * block from copies of the state that the trellis's block starts from.
 */
static int measure_tile(int bit_depth, const scp_block *blocks, int count, double cost[][RUNS],
                        int *share) {
  scp_context(*shadow)[SCP_TABLE_ENTRIES] = calloc(SCP_LAG_MAX, sizeof(*shadow));
  scp_qparams qparams;
  scp_encoder enc;
  scp_syntax syn;
  int fault;
  int lag = SCP_LAG_MIN;
  int k;

  if (!shadow) abort();
  memset(&qparams, 0, sizeof(qparams));
  qparams.bit_depth = bit_depth;

  memset(&enc, 0, sizeof(enc));
  scp_enc_start(&enc);
  memset(&syn, 0, sizeof(syn));
  scp_ctx_init(syn.ctx, scp_tables[0]);
  syn.chroma = 2;
  syn.prev_qp = blocks[0].qp;
  for (k = 0; k < SCP_LAG_MAX; k++) memcpy(shadow[k], syn.ctx, sizeof(syn.ctx));

  for (k = 0; k < count; k++) {
    const scp_context *lagged;
    int nonzero;
    int run;

    /* Read the shadow after block k - d(k), as the encoder does */
    lag = scp_retire_lag(blocks, k, lag);
    lagged = shadow[(k - lag) & (SCP_LAG_MAX - 1)];

    for (run = RUN_REFERENCE; run <= RUN_HIDING; run++) {
      scp_syntax side_syn = syn;
      scp_encoder side_enc = enc;
      scp_bitbuf_init(&side_enc.out);
      cost[k][run] = code_block(&qparams, &blocks[k], &side_syn, &side_enc, lagged, run, &nonzero);
      if (run == RUN_HIDING) share[k] = share_class(nonzero, blocks[k].stored);
      scp_bitbuf_free(&side_enc.out);
    }
    cost[k][RUN_TRELLIS] = code_block(&qparams, &blocks[k], &syn, &enc, lagged, RUN_TRELLIS, &nonzero);
    memcpy(shadow[k & (SCP_LAG_MAX - 1)], syn.ctx, sizeof(syn.ctx));
  }

  scp_enc_term(&enc, 1);
  scp_enc_flush(&enc);
  fault = enc.range_fault;
  scp_bitbuf_free(&enc.out);
  free(shadow);
  return fault ? -1 : 0;
}

static void add_block(tally *sum, const double cost[RUNS]) {
  double excess = cost[RUN_TRELLIS] / cost[RUN_REFERENCE] - 1.0;
  sum->blocks++;
  sum->at_or_below += cost[RUN_TRELLIS] <= cost[RUN_HIDING];
  sum->reference_at_or_below += cost[RUN_REFERENCE] <= cost[RUN_HIDING];
  sum->excess_sum += excess;
  sum->trellis_sum += cost[RUN_TRELLIS];
  sum->reference_sum += cost[RUN_REFERENCE];
  if (excess > sum->worst) sum->worst = excess;
}

static void add_tally(tally *sum, const tally *part) {
  sum->blocks += part->blocks;
  sum->at_or_below += part->at_or_below;
  sum->reference_at_or_below += part->reference_at_or_below;
  sum->excess_sum += part->excess_sum;
  sum->trellis_sum += part->trellis_sum;
  sum->reference_sum += part->reference_sum;
  if (part->worst > sum->worst) sum->worst = part->worst;
}

static double ratio(long part, long whole) {
  return whole ? (double)part / (double)whole : 0.0;
}

static void print_header(const char *first) {
  printf("%-9s %6s %10s %10s %10s %10s %10s\n", first, "blocks", "excess", "sum excess", "worst",
         "<= SDH", "ref <= SDH");
}

static void print_row(const char *label, const tally *sum) {
  double blocks = sum->blocks ? (double)sum->blocks : 1.0;
  double reference = sum->reference_sum > 0 ? sum->reference_sum : 1.0;
  printf("%-9s %6ld %9.3f%% %9.3f%% %9.3f%% %9.1f%% %9.1f%%\n", label, sum->blocks,
         100.0 * sum->excess_sum / blocks, 100.0 * (sum->trellis_sum / reference - 1.0),
         100.0 * sum->worst, 100.0 * ratio(sum->at_or_below, sum->blocks),
         100.0 * ratio(sum->reference_at_or_below, sum->blocks));
}

/* Add a measured tile to its QP row, its picture and the share classes */
static void add_tile(rd_set *set, tally *row, int picture, double cost[][RUNS], const int *share,
                     int count) {
  int k;
  for (k = 0; k < count; k++) {
    add_block(row, cost[k]);
    add_block(&set->by_share[share[k]], cost[k]);
    if (picture >= 0) add_block(&set->by_picture[picture], cost[k]);
  }
}

/* Synthetic set: one frame of the synthetic generator for every shape and QP */
static void run_synthetic(const rd_cases *cases, rd_set *set) {
  scp_frame *frame = calloc(1, sizeof(scp_frame));
  scp_block *blocks = calloc(MAX_BLOCKS, sizeof(scp_block));
  int c;

  if (!frame || !blocks) abort();
  printf("synthetic set: %d blocks a shape and QP\n", cases->blocks);
  print_header("QP");
  for (c = 0; c < cases->synthetic_count; c++) {
    int qp = cases->synthetic_qp[c];
    tally row;
    char label[16];
    int shape;

    memset(&row, 0, sizeof(row));
    for (shape = 0; shape < SHAPES; shape++) {
      double cost[MAX_BLOCKS][RUNS];
      int share[MAX_BLOCKS];
      int p[SCP_PARAM_SLOTS];
      int desc[16];
      scp_image image;
      int count;
      int k;

      memset(p, 0, sizeof(p));
      p[SCP_P_SEED] = cases->synthetic_seed[c] * 1000 + 40 * qp + shape + 1;
      p[SCP_P_CHROMA] = 2;
      p[SCP_P_BIT_DEPTH] = cases->bit_depth;
      p[SCP_P_QUANT] = QUANT_TCQ;
      p[SCP_P_QP] = qp;
      p[SCP_P_TILE_COLS] = 1;
      p[SCP_P_TILE_ROWS] = 1;
      p[SCP_P_BLOCKS] = cases->blocks;
      p[SCP_P_SHAPE] = SCP_SHAPE_FIXED;
      p[SCP_P_LW] = 2 + shape / 5;
      p[SCP_P_LH] = 2 + shape % 5;
      if (scp_model_make_encode(p, desc)) {
        printf("QP %d shape %dx%d: frame refused\n", qp, 1 << p[SCP_P_LW], 1 << p[SCP_P_LH]);
        set->failed = 1;
        continue;
      }

      /* Take the blocks as the frame's tile reads them, quantized with sign hiding for speed */
      desc[0] = (desc[0] & ~(3 << 4)) | (QUANT_SDH << 4);
      scp_frame_from_desc(frame, desc, 0);
      scp_image_init(&image);
      scp_encode_frame(frame, &image);
      scp_image_free(&image);
      count = frame->tile[0].block_count;
      if (frame->tile[0].status || count != cases->blocks) {
        printf("QP %d shape %dx%d: tile status 0x%x with %d blocks\n", qp, 1 << p[SCP_P_LW],
               1 << p[SCP_P_LH], frame->tile[0].status, count);
        set->failed = 1;
        continue;
      }
      for (k = 0; k < count; k++) blocks[k] = frame->tile[0].blocks_data[k];

      if (measure_tile(cases->bit_depth, blocks, count, cost, share)) {
        printf("QP %d shape %dx%d: coder range fault\n", qp, 1 << p[SCP_P_LW], 1 << p[SCP_P_LH]);
        set->failed = 1;
        continue;
      }
      add_tile(set, &row, -1, cost, share, count);
    }
    snprintf(label, sizeof(label), "%d", qp);
    print_row(label, &row);
    add_tally(&set->total, &row);
  }
  scp_frame_free(frame);
  free(frame);
  free(blocks);
}

/* Draw distinct block positions of a grid, as cell indices */
static int draw_cells(scp_rng *rng, int cells, int needed, int *order, int *picked) {
  int i;
  if (needed > cells) return -1;
  for (i = 0; i < cells; i++) order[i] = i;
  for (i = 0; i < needed; i++) {
    int j = i + (int)(scp_rng_next(rng) % (uint32_t)(cells - i));
    int keep = order[i];
    order[i] = order[j];
    order[j] = keep;
    picked[i] = order[i];
  }
  return 0;
}

/* Blocks of one shape from a picture, in the order Y, Y, Cb, Cr */
static int transform_blocks(const rd_cases *cases, const scp_plane plane[3], uint32_t seed, int shape,
                            int qp, scp_block *blocks) {
  static int order[256 * 256 / 16];
  int picked[3][MAX_BLOCKS];
  int needed[3];
  int taken[3] = {0, 0, 0};
  int lw = 2 + shape / 5;
  int lh = 2 + shape % 5;
  scp_rng rng;
  int c;
  int k;

  needed[0] = cases->blocks / 2;
  needed[1] = cases->blocks / 4;
  needed[2] = cases->blocks / 4;
  scp_rng_seed(&rng, 1000 * seed + (uint32_t)shape + 1);
  for (c = 0; c < 3; c++) {
    int columns = plane[c].width >> lw;
    int rows = plane[c].height >> lh;
    if (columns * rows > (int)(sizeof(order) / sizeof(order[0]))) return -1;
    if (draw_cells(&rng, columns * rows, needed[c], order, picked[c])) return -1;
  }

  for (k = 0; k < cases->blocks; k++) {
    static const int component_of[4] = {0, 0, 1, 2};
    scp_block *blk = &blocks[k];
    int comp = component_of[k & 3];
    int columns = plane[comp].width >> lw;
    int cell = picked[comp][taken[comp]++];

    memset(blk, 0, sizeof(*blk));
    scp_block_shape(blk, lw, lh);
    blk->comp = comp;
    blk->row_start = k == 0;
    blk->qp = qp;
    scp_forward_dct(&plane[comp], (cell % columns) << lw, (cell / columns) << lh, cases->bit_depth, blk);
  }
  return 0;
}

/* Transform set: every picture, shape and QP */
static void run_transform(const rd_cases *cases, rd_set *set) {
  scp_plane (*planes)[3] = calloc(MAX_PICTURES, sizeof(*planes));
  scp_block *blocks = calloc(MAX_BLOCKS, sizeof(scp_block));
  int c;
  int i;

  if (!planes || !blocks) abort();
  for (i = 0; i < cases->picture_count; i++) {
    scp_picture_make(cases->picture_kind[i], cases->picture_seed[i], cases->bit_depth, cases->luma_width,
                     cases->luma_height, planes[i]);
  }

  printf("transform set: %d pictures of %dx%d, %d blocks a picture, shape and QP\n", cases->picture_count,
         cases->luma_width, cases->luma_height, cases->blocks);
  print_header("QP");
  for (c = 0; c < cases->transform_count; c++) {
    int qp = cases->transform_qp[c];
    tally row;
    char label[16];

    memset(&row, 0, sizeof(row));
    for (i = 0; i < cases->picture_count; i++) {
      int shape;
      for (shape = 0; shape < SHAPES; shape++) {
        double cost[MAX_BLOCKS][RUNS];
        int share[MAX_BLOCKS];
        if (transform_blocks(cases, planes[i], cases->picture_seed[i], shape, qp, blocks)) {
          printf("picture %s shape %dx%d: too few blocks in the picture\n",
                 scp_picture_name(cases->picture_kind[i]), 4 << (shape / 5), 4 << (shape % 5));
          set->failed = 1;
          continue;
        }
        if (measure_tile(cases->bit_depth, blocks, cases->blocks, cost, share)) {
          printf("QP %d picture %s shape %dx%d: coder range fault\n", qp,
                 scp_picture_name(cases->picture_kind[i]), 4 << (shape / 5), 4 << (shape % 5));
          set->failed = 1;
          continue;
        }
        add_tile(set, &row, i, cost, share, cases->blocks);
      }
    }
    snprintf(label, sizeof(label), "%d", qp);
    print_row(label, &row);
    add_tally(&set->total, &row);
  }

  printf("by picture\n");
  print_header("picture");
  for (i = 0; i < cases->picture_count; i++) {
    print_row(scp_picture_name(cases->picture_kind[i]), &set->by_picture[i]);
    scp_picture_free(planes[i]);
  }
  free(planes);
  free(blocks);
}

/* Print the totals, share classes and targets of one set, and tell whether a target is missed */
static int report(rd_set *set) {
  double excess = set->total.excess_sum / (set->total.blocks ? (double)set->total.blocks : 1.0);
  double share = ratio(set->total.at_or_below, set->total.blocks);
  int excess_met = set->total.blocks > 0 && excess <= TARGET_EXCESS;
  int share_met = set->total.blocks > 0 && share >= TARGET_SHARE;
  int c;

  print_row("all", &set->total);
  printf("by share of nonzero levels in the sign-hiding block\n");
  printf("%-9s %6s %10s %10s\n", "nonzero", "blocks", "<= SDH", "ref <= SDH");
  for (c = 0; c < SHARE_CLASSES; c++) {
    const tally *one = &set->by_share[c];
    printf("%-9s %6ld %9.1f%% %9.1f%%\n", share_label[c], one->blocks,
           100.0 * ratio(one->at_or_below, one->blocks),
           100.0 * ratio(one->reference_at_or_below, one->blocks));
  }
  printf("%s set, average excess over the floating-point trellis: %.3f%% (target at most %.1f%%): %s\n",
         set->name, 100.0 * excess, 100.0 * TARGET_EXCESS, excess_met ? "met" : "MISSED");
  printf("%s set, blocks at or below sign hiding: %.1f%% (target at least %.0f%%): %s\n", set->name,
         100.0 * share, 100.0 * TARGET_SHARE, share_met ? "met" : "MISSED");
  if (set->failed) printf("%s set: some tiles could not be measured\n", set->name);
  printf("\n");
  return !excess_met || !share_met;
}

/* Read the sets, refusing any line that is unknown or malformed */
static int read_cases(const char *path, rd_cases *cases) {
  FILE *file = fopen(path, "r");
  char line[256];
  int number = 0;

  memset(cases, 0, sizeof(*cases));
  if (!file) {
    fprintf(stderr, "rd_measure: cannot read %s\n", path);
    return -1;
  }
  while (fgets(line, sizeof(line), file)) {
    char word[32];
    char name[32];
    int first;
    int second;
    int fields;
    char *hash = strchr(line, '#');

    number++;
    if (hash) *hash = 0;
    fields = sscanf(line, "%31s", word);
    if (fields != 1) continue;

    if (!strcmp(word, "bit-depth") && sscanf(line, "%*s %d", &first) == 1 && first >= 8 && first <= 16) {
      cases->bit_depth = first;
    } else if (!strcmp(word, "luma") && sscanf(line, "%*s %d %d", &first, &second) == 2 && first >= 128 &&
               second >= 64 && first <= 256 && second <= 256 && !(first & 127) && !(second & 63)) {
      cases->luma_width = first;
      cases->luma_height = second;
    } else if (!strcmp(word, "blocks") && sscanf(line, "%*s %d", &first) == 1 && first >= 4 &&
               first <= MAX_BLOCKS && !(first & 3)) {
      cases->blocks = first;
    } else if (!strcmp(word, "synthetic") && sscanf(line, "%*s %d %d", &first, &second) == 2 &&
               cases->synthetic_count < MAX_QPS && first >= 0 && first <= 62) {
      cases->synthetic_qp[cases->synthetic_count] = first;
      cases->synthetic_seed[cases->synthetic_count++] = second;
    } else if (!strcmp(word, "transform") && sscanf(line, "%*s %d", &first) == 1 &&
               cases->transform_count < MAX_QPS && first >= 0 && first <= 62) {
      cases->transform_qp[cases->transform_count++] = first;
    } else if (!strcmp(word, "picture") && sscanf(line, "%*s %31s %d", name, &first) == 2 &&
               cases->picture_count < MAX_PICTURES && scp_picture_kind(name) >= 0 && first > 0) {
      cases->picture_kind[cases->picture_count] = scp_picture_kind(name);
      cases->picture_seed[cases->picture_count++] = (uint32_t)first;
    } else {
      fprintf(stderr, "rd_measure: %s line %d not understood: %s", path, number, line);
      fclose(file);
      return -1;
    }
  }
  fclose(file);

  if (!cases->bit_depth || !cases->luma_width || !cases->blocks || !cases->synthetic_count ||
      !cases->transform_count || !cases->picture_count) {
    fprintf(stderr, "rd_measure: %s lacks a parameter, a synthetic case, a transform QP or a picture\n",
            path);
    return -1;
  }
  return 0;
}

int main(int argc, char **argv) {
  static rd_cases cases;
  rd_set synthetic;
  rd_set transform;
  int missed;

  setvbuf(stdout, NULL, _IOLBF, 0);
  while (argc > 2 && !strcmp(argv[1], "--lambda") && atoi(argv[2]) > 0) {
    scp_opt_trellis_lambda = atoi(argv[2]);
    argc -= 2;
    argv += 2;
  }
  if (argc != 2) {
    fprintf(stderr, "usage: rd_measure [--lambda SCALE] CASES\n");
    return 2;
  }
  if (read_cases(argv[1], &cases)) return 2;
  if (scp_opt_trellis_lambda != 256) {
    printf("design attempt: both trellises' lambda at %d/256 of the specification's\n",
           scp_opt_trellis_lambda);
  }

  scp_model_reset_tables();
  scp_model_set_option(SCP_OPT_RATE_CONTROL, 0);
  scp_model_set_option(SCP_OPT_CAP_CHECK, 0);
  memset(&synthetic, 0, sizeof(synthetic));
  memset(&transform, 0, sizeof(transform));
  synthetic.name = "synthetic";
  transform.name = "transform";

  /* Measure both sets */
  run_synthetic(&cases, &synthetic);
  missed = report(&synthetic);
  run_transform(&cases, &transform);
  missed |= report(&transform);

  if (synthetic.failed || transform.failed) {
    printf("rd: some tiles could not be measured\n");
    return 2;
  }
  printf("rd: %s\n", missed ? "a target is missed" : "every target is met");
  return missed;
}
