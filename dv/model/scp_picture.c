/* Camera-like pictures and forward transform */

#include <math.h>
#include <stdlib.h>
#include <string.h>

#include "scp_internal.h"

#define EDGES 6
#define GRATINGS 8
#define OCTAVES 7
#define PI 3.14159265358979323846

static const char *const kind_name[SCP_PICTURE_KINDS] = {"gradient", "edges", "texture", "falloff",
                                                         "sensor"};

typedef struct {
  double slope_x;
  double slope_y;
  double amplitude;
  double period;
  double angle;
  double phase;
} gradient_params;

typedef struct {
  int kind;
  int luma_width;
  int luma_height;
  double level;
  gradient_params gradient;
  double edge_x[EDGES];
  double edge_y[EDGES];
  double edge_normal_x[EDGES];
  double edge_normal_y[EDGES];
  double edge_height[EDGES];
  double grating_period[GRATINGS];
  double grating_amplitude[GRATINGS];
  double grating_angle[GRATINGS];
  double grating_phase[GRATINGS];
  double envelope_angle;
  double envelope_phase;
  double *lattice[OCTAVES];
  int lattice_width[OCTAVES];
} field;

int scp_picture_kind(const char *name) {
  int kind;
  for (kind = 0; kind < SCP_PICTURE_KINDS; kind++) {
    if (!strcmp(name, kind_name[kind])) return kind;
  }
  return -1;
}

const char *scp_picture_name(int kind) {
  return kind >= 0 && kind < SCP_PICTURE_KINDS ? kind_name[kind] : "?";
}

static double uniform(scp_rng *rng) {
  return (double)scp_rng_next(rng) / 4294967296.0;
}

static double between(scp_rng *rng, double low, double high) {
  return low + (high - low) * uniform(rng);
}

static double gaussian(scp_rng *rng) {
  double sum = 0;
  int i;
  for (i = 0; i < 12; i++) sum += uniform(rng);
  return sum - 6.0;
}

static void draw_gradient(scp_rng *rng, gradient_params *g) {
  g->slope_x = between(rng, -80, 80);
  g->slope_y = between(rng, -80, 80);
  g->amplitude = between(rng, 20, 60);
  g->period = between(rng, 300, 600);
  g->angle = between(rng, 0, PI);
  g->phase = between(rng, 0, 2 * PI);
}

static double gradient_at(const field *f, const gradient_params *g, double x, double y) {
  double along = x * cos(g->angle) + y * sin(g->angle);
  return 128 + g->slope_x * (x / f->luma_width - 0.5) + g->slope_y * (y / f->luma_height - 0.5) +
         g->amplitude * cos(2 * PI * along / g->period + g->phase);
}

/* Draw the parameters of one plane */
static void draw_field(scp_rng *rng, field *f) {
  static const double edge_degrees[EDGES] = {0, 30, 45, 60, 90, 135};
  int i;
  int o;

  switch (f->kind) {
    case SCP_PICTURE_GRADIENT:
    case SCP_PICTURE_SENSOR:
      draw_gradient(rng, &f->gradient);
      break;

    case SCP_PICTURE_EDGES:
      f->level = between(rng, 60, 200);
      for (i = 0; i < EDGES; i++) {
        double normal = (edge_degrees[i] + 90) * PI / 180;
        f->edge_x[i] = between(rng, 0, f->luma_width);
        f->edge_y[i] = between(rng, 0, f->luma_height);
        f->edge_normal_x[i] = cos(normal);
        f->edge_normal_y[i] = sin(normal);
        f->edge_height[i] = between(rng, 20, 80) * ((scp_rng_next(rng) & 1) ? -1 : 1);
      }
      break;

    case SCP_PICTURE_TEXTURE:
      f->level = between(rng, 80, 180);
      for (i = 0; i < GRATINGS; i++) {
        f->grating_period[i] = between(rng, 2.5, 8);
        f->grating_amplitude[i] = between(rng, 4, 12);
        f->grating_angle[i] = between(rng, 0, PI);
        f->grating_phase[i] = between(rng, 0, 2 * PI);
      }
      f->envelope_angle = between(rng, 0, PI);
      f->envelope_phase = between(rng, 0, 2 * PI);
      break;

    case SCP_PICTURE_FALLOFF:
      for (o = 0; o < OCTAVES; o++) {
        int cell = 64 >> o;
        int width = f->luma_width / cell + 4;
        int height = f->luma_height / cell + 4;
        double deviation = ldexp(40, -o);
        f->lattice_width[o] = width;
        f->lattice[o] = malloc(sizeof(double) * (size_t)width * (size_t)height);
        if (!f->lattice[o]) abort();
        for (i = 0; i < width * height; i++) f->lattice[o][i] = deviation * gaussian(rng);
      }
      break;
  }
}

static double cubic_weight(double t) {
  return t * t * (3 - 2 * t);
}

static double lattice_at(const field *f, int octave, double x, double y) {
  int cell = 64 >> octave;
  const double *grid = f->lattice[octave];
  int width = f->lattice_width[octave];
  int i = (int)floor(x / cell);
  int j = (int)floor(y / cell);
  double tx = cubic_weight(x / cell - i);
  double ty = cubic_weight(y / cell - j);
  double top = grid[j * width + i] * (1 - tx) + grid[j * width + i + 1] * tx;
  double bottom = grid[(j + 1) * width + i] * (1 - tx) + grid[(j + 1) * width + i + 1] * tx;
  return top * (1 - ty) + bottom * ty;
}

/* Noiseless value at a luma position, in 8-bit units */
static double field_at(const field *f, double x, double y) {
  double value = f->level;
  double envelope;
  int i;

  switch (f->kind) {
    case SCP_PICTURE_GRADIENT:
    case SCP_PICTURE_SENSOR:
      return gradient_at(f, &f->gradient, x, y);

    case SCP_PICTURE_EDGES:
      for (i = 0; i < EDGES; i++) {
        double distance = (x - f->edge_x[i]) * f->edge_normal_x[i] + (y - f->edge_y[i]) * f->edge_normal_y[i];
        double ramp = 0.5 + distance / 2;
        value += f->edge_height[i] * (ramp < 0 ? 0 : ramp > 1 ? 1 : ramp);
      }
      return value;

    case SCP_PICTURE_TEXTURE:
      envelope = 0.8 + 0.2 * cos(2 * PI * (x * cos(f->envelope_angle) + y * sin(f->envelope_angle)) / 200 +
                                 f->envelope_phase);
      for (i = 0; i < GRATINGS; i++) {
        double along = x * cos(f->grating_angle[i]) + y * sin(f->grating_angle[i]);
        value += envelope * f->grating_amplitude[i] *
                 cos(2 * PI * along / f->grating_period[i] + f->grating_phase[i]);
      }
      return value;

    case SCP_PICTURE_FALLOFF:
      value = 128;
      for (i = 0; i < OCTAVES; i++) value += lattice_at(f, i, x, y);
      return value;
  }
  return 128;
}

/* Fill one plane, chroma at half the luma width */
static void make_plane(scp_rng *rng, int kind, int chroma, int bit_depth, int luma_width, int luma_height,
                       scp_plane *plane) {
  field f;
  double top = ldexp(1, bit_depth) - 1;
  int x;
  int y;
  int o;

  memset(&f, 0, sizeof(f));
  f.kind = kind;
  f.luma_width = luma_width;
  f.luma_height = luma_height;
  draw_field(rng, &f);

  plane->width = chroma ? luma_width / 2 : luma_width;
  plane->height = luma_height;
  plane->sample = malloc(sizeof(uint16_t) * (size_t)plane->width * (size_t)plane->height);
  if (!plane->sample) abort();

  for (y = 0; y < plane->height; y++) {
    for (x = 0; x < plane->width; x++) {
      double value = chroma ? field_at(&f, 2 * x + 0.5, y) : field_at(&f, x, y);
      double sample;

      /* Add read and shot noise from the noiseless value */
      if (kind == SCP_PICTURE_SENSOR) value += sqrt(0.25 + 0.02 * (value > 0 ? value : 0)) * gaussian(rng);

      if (chroma) value = 128 + 0.5 * (value - 128);
      sample = floor(ldexp(value, bit_depth - 8) + 0.5);
      plane->sample[y * plane->width + x] = (uint16_t)(sample < 0 ? 0 : sample > top ? top : sample);
    }
  }

  for (o = 0; o < OCTAVES; o++) free(f.lattice[o]);
}

void scp_picture_make(int kind, uint32_t seed, int bit_depth, int luma_width, int luma_height,
                      scp_plane plane[3]) {
  scp_rng rng;
  int c;
  scp_rng_seed(&rng, seed);
  for (c = 0; c < 3; c++) make_plane(&rng, kind, c != 0, bit_depth, luma_width, luma_height, &plane[c]);
}

void scp_picture_free(scp_plane plane[3]) {
  int c;
  for (c = 0; c < 3; c++) {
    free(plane[c].sample);
    plane[c].sample = NULL;
  }
}

/* Forward transform */

static double dct_basis[5][64][64];
static int dct_ready;

static void build_basis(void) {
  int l;
  for (l = 0; l < 5; l++) {
    int n = 4 << l;
    int k;
    int i;
    for (k = 0; k < n; k++) {
      double norm = sqrt((k ? 2.0 : 1.0) / n);
      for (i = 0; i < n; i++) dct_basis[l][k][i] = norm * cos(PI * (2 * i + 1) * k / (2.0 * n));
    }
  }
  dct_ready = 1;
}

void scp_forward_dct(const scp_plane *plane, int x0, int y0, int bit_depth, scp_block *blk) {
  double rows[64][32];
  int width = 1 << blk->lw;
  int height = 1 << blk->lh;
  int stored_width = 1 << blk->lws;
  int stored_height = 1 << blk->lhs;
  double mid = ldexp(1, bit_depth - 1);
  double scale = ldexp(1, 15 - bit_depth) / sqrt(ldexp(1, blk->lw + blk->lh));
  int x;
  int y;
  int u;
  int v;

  if (!dct_ready) build_basis();

  /* Transform each row, keeping the stored columns */
  for (y = 0; y < height; y++) {
    const uint16_t *line = plane->sample + (y0 + y) * plane->width + x0;
    for (u = 0; u < stored_width; u++) {
      double sum = 0;
      for (x = 0; x < width; x++) sum += dct_basis[blk->lw - 2][u][x] * ((double)line[x] - mid);
      rows[y][u] = sum;
    }
  }

  /* Transform each stored column, then scale and round */
  for (v = 0; v < stored_height; v++) {
    for (u = 0; u < stored_width; u++) {
      double sum = 0;
      double c;
      for (y = 0; y < height; y++) sum += dct_basis[blk->lh - 2][v][y] * rows[y][u];
      c = round(sum * scale);
      blk->coef[v * stored_width + u] = (int16_t)(c < -32768 ? -32768 : c > 32767 ? 32767 : c);
    }
  }
}
