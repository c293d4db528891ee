/* Trellis rate-distortion measurement */

#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "scp_internal.h"
#include "scp_model.h"

#define TARGET_EXCESS 0.015
#define TARGET_SHARE 0.90
#define BLOCKS_PER_FRAME 24
#define MAX_CASES 64
#define SHARE_CLASSES 5

enum { RUN_TRELLIS = 0, RUN_REFERENCE = 1, RUN_HIDING = 2, RUNS = 3 };

typedef struct {
  int qp;
  int seed;
} rd_case;

typedef struct {
  long blocks;
  long at_or_below;
  long reference_at_or_below;
  double excess_sum;
  double trellis_sum;
  double reference_sum;
  double worst;
} tally;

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

static const char *const share_label[SHARE_CLASSES] = {"none", "to 10%", "10-30%", "30-90%",
                                                       "over 90%"};

/* Class of a block by its share of nonzero levels */
static int share_class(int nonzero, int stored) {
  if (nonzero == 0) return 0;
  if (10 * nonzero <= stored) return 1;
  if (10 * nonzero <= 3 * stored) return 2;
  if (10 * nonzero <= 9 * stored) return 3;
  return 4;
}

/* Cost J = D + lambda R of every block of tile 0, R from the coder's bit positions */
static int block_costs(const int desc[16], int quant, int exact, double *cost, int *share) {
  scp_frame *frame = calloc(1, sizeof(scp_frame));
  int run_desc[16];
  scp_image image;
  scp_qparams qparams;
  uint64_t before = 0;
  int count;
  int k;

  if (!frame) abort();
  memcpy(run_desc, desc, sizeof(run_desc));
  run_desc[0] = (run_desc[0] & ~(3 << 4)) | (quant << 4);
  scp_frame_from_desc(frame, run_desc, 0);
  scp_image_init(&image);
  scp_opt_exact_trellis = exact;
  scp_encode_frame(frame, &image);
  scp_opt_exact_trellis = 0;

  qparams.bit_depth = frame->bit_depth;
  qparams.quant = quant;
  qparams.scaling = frame->scaling;
  memcpy(qparams.weight, frame->weight, sizeof(qparams.weight));

  count = frame->tile[0].block_count;
  for (k = 0; k < count; k++) {
    scp_block *blk = &frame->tile[0].blocks_data[k];
    double distortion = 0;
    int i;
    int nonzero = 0;
    scp_dequantize(&qparams, blk);
    for (i = 0; i < blk->stored; i++) {
      double diff = (double)blk->coef[i] - (double)blk->out[i];
      distortion += diff * diff;
      nonzero += blk->level[i] != 0;
    }
    if (share) share[k] = share_class(nonzero, blk->stored);
    cost[k] = distortion + block_lambda(frame->bit_depth, blk) * (double)(blk->bitpos - before);
    before = blk->bitpos;
  }
  if (frame->tile[0].status & ~(uint32_t)TS_ESCAPED) count = -1;
  if (frame->tile[0].escaped) count = -1;
  scp_image_free(&image);
  scp_frame_free(frame);
  free(frame);
  return count;
}

static void add(tally *sum, tally *by_share, const double *cost, const int *share, int count) {
  int k;
  for (k = 0; k < count; k++) {
    tally *one = &by_share[share[k]];
    one->blocks++;
    one->at_or_below += cost[RUN_TRELLIS * BLOCKS_PER_FRAME + k] <= cost[RUN_HIDING * BLOCKS_PER_FRAME + k];
    one->reference_at_or_below +=
        cost[RUN_REFERENCE * BLOCKS_PER_FRAME + k] <= cost[RUN_HIDING * BLOCKS_PER_FRAME + k];
    double excess = cost[RUN_TRELLIS * BLOCKS_PER_FRAME + k] / cost[RUN_REFERENCE * BLOCKS_PER_FRAME + k] - 1.0;
    sum->blocks++;
    sum->excess_sum += excess;
    sum->trellis_sum += cost[RUN_TRELLIS * BLOCKS_PER_FRAME + k];
    sum->reference_sum += cost[RUN_REFERENCE * BLOCKS_PER_FRAME + k];
    if (excess > sum->worst) sum->worst = excess;
    if (cost[RUN_TRELLIS * BLOCKS_PER_FRAME + k] <= cost[RUN_HIDING * BLOCKS_PER_FRAME + k]) {
      sum->at_or_below++;
    }
    if (cost[RUN_REFERENCE * BLOCKS_PER_FRAME + k] <= cost[RUN_HIDING * BLOCKS_PER_FRAME + k]) {
      sum->reference_at_or_below++;
    }
  }
}

static void print_row(const char *label, const tally *sum) {
  printf("%-8s %6ld %9.3f%% %9.3f%% %9.3f%% %9.1f%% %9.1f%%\n", label, sum->blocks,
         100.0 * sum->excess_sum / (double)sum->blocks,
         100.0 * (sum->trellis_sum / sum->reference_sum - 1.0), 100.0 * sum->worst,
         100.0 * (double)sum->at_or_below / (double)sum->blocks,
         100.0 * (double)sum->reference_at_or_below / (double)sum->blocks);
}

static int read_cases(const char *path, rd_case *cases) {
  FILE *file = fopen(path, "r");
  char line[256];
  int count = 0;
  if (!file) return -1;
  while (fgets(line, sizeof(line), file) && count < MAX_CASES) {
    char *hash = strchr(line, '#');
    if (hash) *hash = 0;
    if (sscanf(line, "%d %d", &cases[count].qp, &cases[count].seed) == 2) count++;
  }
  fclose(file);
  return count;
}

int main(int argc, char **argv) {
  rd_case cases[MAX_CASES];
  tally total;
  tally by_share[SHARE_CLASSES];
  int count;
  int c;
  int failed = 0;

  setvbuf(stdout, NULL, _IOLBF, 0);
  if (argc < 2) {
    fprintf(stderr, "usage: rd_measure CASES\n");
    return 2;
  }
  count = read_cases(argv[1], cases);
  if (count <= 0) {
    fprintf(stderr, "rd_measure: no cases in %s\n", argv[1]);
    return 2;
  }

  scp_model_reset_tables();
  scp_model_set_option(SCP_OPT_RATE_CONTROL, 0);
  scp_model_set_option(SCP_OPT_CAP_CHECK, 0);
  memset(&total, 0, sizeof(total));
  memset(by_share, 0, sizeof(by_share));
  printf("trellis against the floating-point trellis and sign hiding, %d blocks a shape and QP\n",
         BLOCKS_PER_FRAME);
  printf("%-8s %6s %10s %10s %10s %10s %10s\n", "QP", "blocks", "excess", "sum excess", "worst",
         "<= SDH", "ref <= SDH");

  for (c = 0; c < count; c++) {
    tally sum;
    char label[16];
    int shape;
    memset(&sum, 0, sizeof(sum));
    for (shape = 0; shape < 25; shape++) {
      int p[32];
      int desc[16];
      double cost[RUNS * BLOCKS_PER_FRAME];
      int share[BLOCKS_PER_FRAME];
      int blocks[RUNS];
      int run;

      memset(p, 0, sizeof(p));
      p[SCP_P_SEED] = cases[c].seed * 1000 + 40 * cases[c].qp + shape + 1;
      p[SCP_P_CHROMA] = 2;
      p[SCP_P_BIT_DEPTH] = 10;
      p[SCP_P_QUANT] = QUANT_TCQ;
      p[SCP_P_QP] = cases[c].qp;
      p[SCP_P_TILE_COLS] = 1;
      p[SCP_P_TILE_ROWS] = 1;
      p[SCP_P_BLOCKS] = BLOCKS_PER_FRAME;
      p[SCP_P_SHAPE] = SCP_SHAPE_FIXED;
      p[SCP_P_LW] = 2 + shape / 5;
      p[SCP_P_LH] = 2 + shape % 5;
      if (scp_model_make_encode(p, desc)) {
        printf("QP %d shape %dx%d: frame refused\n", cases[c].qp, 1 << p[SCP_P_LW], 1 << p[SCP_P_LH]);
        failed = 1;
        continue;
      }
      blocks[RUN_TRELLIS] =
          block_costs(desc, QUANT_TCQ, 0, cost + RUN_TRELLIS * BLOCKS_PER_FRAME, NULL);
      blocks[RUN_REFERENCE] =
          block_costs(desc, QUANT_TCQ, 1, cost + RUN_REFERENCE * BLOCKS_PER_FRAME, NULL);
      blocks[RUN_HIDING] =
          block_costs(desc, QUANT_SDH, 0, cost + RUN_HIDING * BLOCKS_PER_FRAME, share);
      for (run = 0; run < RUNS; run++) {
        if (blocks[run] != BLOCKS_PER_FRAME) {
          printf("QP %d shape %dx%d: run %d coded %d blocks\n", cases[c].qp, 1 << p[SCP_P_LW],
                 1 << p[SCP_P_LH], run, blocks[run]);
          failed = 1;
        }
      }
      if (!failed) add(&sum, by_share, cost, share, BLOCKS_PER_FRAME);
    }
    snprintf(label, sizeof(label), "%d", cases[c].qp);
    print_row(label, &sum);
    total.blocks += sum.blocks;
    total.at_or_below += sum.at_or_below;
    total.reference_at_or_below += sum.reference_at_or_below;
    total.excess_sum += sum.excess_sum;
    total.trellis_sum += sum.trellis_sum;
    total.reference_sum += sum.reference_sum;
    if (sum.worst > total.worst) total.worst = sum.worst;
  }
  print_row("all", &total);

  /* Break the share down by the sign-hiding block's nonzero levels */
  printf("by share of nonzero levels in the sign-hiding block\n");
  printf("%-8s %6s %10s %10s\n", "nonzero", "blocks", "<= SDH", "ref <= SDH");
  for (c = 0; c < SHARE_CLASSES; c++) {
    const tally *one = &by_share[c];
    double blocks = one->blocks ? (double)one->blocks : 1.0;
    printf("%-8s %6ld %9.1f%% %9.1f%%\n", share_label[c], one->blocks,
           100.0 * (double)one->at_or_below / blocks,
           100.0 * (double)one->reference_at_or_below / blocks);
  }

  /* Report against the targets */
  {
    double excess = total.excess_sum / (double)total.blocks;
    double share = (double)total.at_or_below / (double)total.blocks;
    int excess_met = excess <= TARGET_EXCESS;
    int share_met = share >= TARGET_SHARE;
    printf("average excess over the floating-point trellis: %.3f%% (target at most %.1f%%): %s\n",
           100.0 * excess, 100.0 * TARGET_EXCESS, excess_met ? "met" : "MISSED");
    printf("blocks at or below sign hiding: %.1f%% (target at least %.0f%%): %s\n", 100.0 * share,
           100.0 * TARGET_SHARE, share_met ? "met" : "MISSED");
    if (failed) printf("some frames could not be measured\n");
    return failed || !excess_met || !share_met;
  }
}
