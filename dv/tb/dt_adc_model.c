/* ============================================================================
 * dt_adc_model.c : synthesizer and ADC model for the testbench
 * ============================================================================ */
#include <math.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "dt_adc_model.h"

#define FIELD_MAGIC    "DTFIELD1"
#define HEADER_BYTES   40
#define LAGRANGE_TAPS  8
#define MAX_LATENCY    64
#define MAX_ARRIVALS   4096
#define NUM_LANES      4
#define MAX_PPM_STEPS  16

/* ---- Model state --------------------------------------------------------- */
typedef struct {
  float *field;
  float *switch_field;
  int switch_cycle;
  int n_blend;
  int blend_cycle[MAX_PPM_STEPS];
  double blend_weight[MAX_PPM_STEPS];
  double weight;
  int64_t n_samples;
  int oversample;
  double noise_var;

  int p;
  double ppm;
  int n_ppm_steps;
  int ppm_step_cycle[MAX_PPM_STEPS];
  double ppm_step_value[MAX_PPM_STEPS];
  int latency;
  double scale;
  double start_time;
  double skew[NUM_LANES];
  double dc[NUM_LANES];
  double gain[NUM_LANES];
  double iq_phase[2];
  int iq_swap[2];
  int xy_swap;
  uint64_t noise_state;

  int32_t synth_line[MAX_LATENCY + 1];
  int synth_head;
  double time;

  int los_mode;
  int los_armed_mode;
  int los_armed_word;
  double los_trigger_time;

  int n_arrivals;
  int next_arrival;
  long arrival_frame[MAX_ARRIVALS];
  double arrival_time[MAX_ARRIVALS];
  FILE *truth;

  char error[1200];
} AdcModel;

static AdcModel model;

/* ---- Helpers -------------------------------------------------------------- */
static int fail(const char *message, const char *detail) {
  snprintf(model.error, sizeof(model.error), "%s%s%s", message, detail ? ": " : "",
           detail ? detail : "");
  return -1;
}

static double gaussian(void) {
  /* xorshift64* uniform pair into Box-Muller */
  double u[2];
  for (int i = 0; i < 2; i++) {
    model.noise_state ^= model.noise_state >> 12;
    model.noise_state ^= model.noise_state << 25;
    model.noise_state ^= model.noise_state >> 27;
    uint64_t value = model.noise_state * 0x2545F4914F6CDD1DULL;
    u[i] = ((double)(value >> 11) + 0.5) / 9007199254740992.0;
  }
  return sqrt(-2.0 * log(u[0])) * cos(2.0 * M_PI * u[1]);
}

/* 8-point Lagrange interpolation of one real lane around time t, on the first
 * field, the switched field or a blend of the two */
static double interpolate(int lane, double t) {
  double base = floor(t);
  double mu = t - base;
  int64_t first = (int64_t)base - LAGRANGE_TAPS / 2 + 1;
  double sum = 0.0;
  for (int j = 0; j < LAGRANGE_TAPS; j++) {
    double node = (double)(j - LAGRANGE_TAPS / 2 + 1);
    double weight = 1.0;
    for (int m = 0; m < LAGRANGE_TAPS; m++) {
      if (m == j) continue;
      double other = (double)(m - LAGRANGE_TAPS / 2 + 1);
      weight *= (mu - other) / (node - other);
    }
    int64_t index = (first + j) * NUM_LANES + lane;
    double value = model.field[index];
    if (model.weight > 0.0 && model.switch_field)
      value += model.weight * (model.switch_field[index] - value);
    sum += weight * value;
  }
  return sum;
}

static int quantize(double value) {
  double rounded = floor(value + 0.5);
  if (rounded > 127.0) return 127;
  if (rounded < -128.0) return -128;
  return (int)rounded;
}

static int load_field(const char *path, float **target) {
  FILE *file = fopen(path, "rb");
  if (!file) return fail("cannot open field", path);
  unsigned char header[HEADER_BYTES];
  if (fread(header, 1, HEADER_BYTES, file) != HEADER_BYTES ||
      memcmp(header, FIELD_MAGIC, 8) != 0) {
    fclose(file);
    return fail("bad field header", path);
  }
  int32_t oversample;
  int64_t n_samples;
  double noise_var;
  memcpy(&oversample, header + 8, 4);
  memcpy(&n_samples, header + 16, 8);
  memcpy(&noise_var, header + 32, 8);
  /* The switched field replaces the first one in place, so it must match it */
  if (target == &model.switch_field &&
      (!model.field || n_samples != model.n_samples || oversample != model.oversample)) {
    fclose(file);
    return fail("switched field does not match the first field", path);
  }
  *target = malloc((size_t)n_samples * NUM_LANES * sizeof(float));
  if (!*target) {
    fclose(file);
    return fail("out of memory for field", path);
  }
  size_t count = fread(*target, sizeof(float), (size_t)n_samples * NUM_LANES, file);
  fclose(file);
  if (count != (size_t)n_samples * NUM_LANES) return fail("short field file", path);
  model.oversample = oversample;
  model.n_samples = n_samples;
  model.noise_var = noise_var;
  return 0;
}

static int load_arrivals(const char *path) {
  FILE *file = fopen(path, "r");
  if (!file) return fail("cannot open arrivals", path);
  long frame;
  double time;
  model.n_arrivals = 0;
  while (fscanf(file, "%ld %lf", &frame, &time) == 2) {
    if (model.n_arrivals == MAX_ARRIVALS) break;
    model.arrival_frame[model.n_arrivals] = frame;
    model.arrival_time[model.n_arrivals] = time;
    model.n_arrivals++;
  }
  fclose(file);
  return 0;
}

/* ---- Configuration -------------------------------------------------------- */
/* Clock-offset steps as CYCLE:PPM pairs separated by commas, in cycle order */
static int parse_ppm_steps(const char *text) {
  const char *cursor = text;
  model.n_ppm_steps = 0;
  while (*cursor) {
    int cycle;
    double value;
    int used;
    if (sscanf(cursor, "%d:%lf%n", &cycle, &value, &used) != 2)
      return fail("bad ppm_steps entry", cursor);
    if (model.n_ppm_steps == MAX_PPM_STEPS) return fail("too many ppm_steps", text);
    if (model.n_ppm_steps && cycle <= model.ppm_step_cycle[model.n_ppm_steps - 1])
      return fail("ppm_steps out of order", text);
    model.ppm_step_cycle[model.n_ppm_steps] = cycle;
    model.ppm_step_value[model.n_ppm_steps] = value;
    model.n_ppm_steps++;
    cursor += used;
    if (*cursor == ',') cursor++;
    else if (*cursor) return fail("bad ppm_steps separator", cursor);
  }
  return 0;
}

/* Blend weights of the switched field as CYCLE:WEIGHT pairs, linear between */
static int parse_blend(const char *text) {
  const char *cursor = text;
  model.n_blend = 0;
  while (*cursor) {
    int cycle;
    double value;
    int used;
    if (sscanf(cursor, "%d:%lf%n", &cycle, &value, &used) != 2)
      return fail("bad field_blend entry", cursor);
    if (model.n_blend == MAX_PPM_STEPS) return fail("too many field_blend points", text);
    if (model.n_blend && cycle <= model.blend_cycle[model.n_blend - 1])
      return fail("field_blend out of order", text);
    if (value < 0.0 || value > 1.0) return fail("field_blend weight outside 0 to 1", cursor);
    model.blend_cycle[model.n_blend] = cycle;
    model.blend_weight[model.n_blend] = value;
    model.n_blend++;
    cursor += used;
    if (*cursor == ',') cursor++;
    else if (*cursor) return fail("bad field_blend separator", cursor);
  }
  return 0;
}

static double blend_at(int cycle) {
  if (!model.n_blend || cycle <= model.blend_cycle[0]) return model.n_blend ? model.blend_weight[0] : 0.0;
  for (int point = 1; point < model.n_blend; point++) {
    if (cycle <= model.blend_cycle[point]) {
      double span = (double)(model.blend_cycle[point] - model.blend_cycle[point - 1]);
      double part = (double)(cycle - model.blend_cycle[point - 1]) / span;
      return model.blend_weight[point - 1] +
             part * (model.blend_weight[point] - model.blend_weight[point - 1]);
    }
  }
  return model.blend_weight[model.n_blend - 1];
}

static int parse_config(const char *path) {
  FILE *file = fopen(path, "r");
  if (!file) return fail("cannot open ADC config", path);
  char line[1024];
  char key[64];
  char text[900];
  int status = 0;
  while (status == 0 && fgets(line, sizeof(line), file)) {
    if (line[0] == '#' || sscanf(line, "%63s %899s", key, text) != 2) continue;
    double value = atof(text);
    if (!strcmp(key, "field")) status = load_field(text, &model.field);
    else if (!strcmp(key, "field_switch")) status = load_field(text, &model.switch_field);
    else if (!strcmp(key, "field_switch_cycle")) model.switch_cycle = (int)value;
    else if (!strcmp(key, "field_blend")) status = parse_blend(text);
    else if (!strcmp(key, "ppm_steps")) status = parse_ppm_steps(text);
    else if (!strcmp(key, "arrivals")) status = load_arrivals(text);
    else if (!strcmp(key, "truth")) {
      model.truth = fopen(text, "w");
      if (!model.truth) status = fail("cannot write truth", text);
    }
    else if (!strcmp(key, "ppm")) model.ppm = value;
    else if (!strcmp(key, "latency")) model.latency = (int)value;
    else if (!strcmp(key, "scale")) model.scale = value;
    else if (!strcmp(key, "start_time")) model.start_time = value;
    else if (!strcmp(key, "xy_swap")) model.xy_swap = (int)value;
    else if (!strcmp(key, "iq_swap_x")) model.iq_swap[0] = (int)value;
    else if (!strcmp(key, "iq_swap_y")) model.iq_swap[1] = (int)value;
    else if (!strcmp(key, "iq_phase_x")) model.iq_phase[0] = value;
    else if (!strcmp(key, "iq_phase_y")) model.iq_phase[1] = value;
    else if (!strcmp(key, "seed")) model.noise_state = (uint64_t)strtoull(text, NULL, 0) | 1;
    else if (!strncmp(key, "skew", 4) || !strncmp(key, "dc", 2) || !strncmp(key, "gain", 4)) {
      int lane = key[strlen(key) - 1] - '0';
      if (lane < 0 || lane >= NUM_LANES) status = fail("bad lane key", key);
      else if (key[0] == 's') model.skew[lane] = value;
      else if (key[0] == 'd') model.dc[lane] = value;
      else model.gain[lane] = value;
    }
    else status = fail("unknown ADC config key", key);
  }
  fclose(file);
  return status;
}

int dt_adc_open(const char *config_path, int p) {
  memset(&model, 0, sizeof(model));
  model.p = p;
  model.scale = 40.0;
  model.noise_state = 1;
  for (int lane = 0; lane < NUM_LANES; lane++) model.gain[lane] = 1.0;
  if (parse_config(config_path)) return -1;
  if (!model.field) return fail("ADC config names no field", config_path);
  if (model.latency < 0 || model.latency > MAX_LATENCY) return fail("latency out of range", NULL);
  model.time = model.start_time;
  while (model.next_arrival < model.n_arrivals &&
         model.arrival_time[model.next_arrival] < model.time)
    model.next_arrival++;
  return 0;
}

const char *dt_adc_error(void) { return model.error; }

static void switch_field(void) {
  free(model.field);
  model.field = model.switch_field;
  model.switch_field = NULL;
}

void dt_adc_los(int mode, int superframe_word) {
  if (superframe_word < 0) {
    /* A protection switch: the signal comes back over the other path */
    if (mode == DT_ADC_SIGNAL && model.los_mode != DT_ADC_SIGNAL && model.switch_field &&
        model.switch_cycle <= 0 && !model.n_blend)
      switch_field();
    model.los_mode = mode;
    model.los_armed_mode = 0;
    return;
  }
  model.los_armed_mode = mode;
  model.los_armed_word = superframe_word;
  model.los_trigger_time = -1.0;
  if (model.next_arrival < model.n_arrivals)
    model.los_trigger_time = model.arrival_time[model.next_arrival] +
                             (double)superframe_word * model.p * model.oversample;
}

double dt_adc_time(void) { return model.time; }

int dt_adc_los_mode(void) { return model.los_mode; }

double dt_adc_interpolate(int lane, double t) { return interpolate(lane, t); }

/* ---- One ADC word ---------------------------------------------------------- */
int dt_adc_word(int cycle, int synth_freq, uint32_t *data) {
  int p2 = 2 * model.p;

  /* Synthesizer latency line */
  model.synth_line[model.synth_head] = synth_freq;
  int applied = model.synth_line[(model.synth_head + MAX_LATENCY + 1 - model.latency) %
                                 (MAX_LATENCY + 1)];
  model.synth_head = (model.synth_head + 1) % (MAX_LATENCY + 1);
  /* A switch at a fixed cycle changes the channel without a loss of signal */
  if (model.switch_field && model.switch_cycle > 0 && cycle >= model.switch_cycle) switch_field();
  model.weight = model.n_blend ? blend_at(cycle) : 0.0;

  double ppm = model.ppm;
  for (int step = 0; step < model.n_ppm_steps && cycle >= model.ppm_step_cycle[step]; step++)
    ppm = model.ppm_step_value[step];
  double rate = 1.0 + ppm * 1e-6 + (double)applied * 2.3283064365386963e-10;
  double step = 0.5 * model.oversample / rate;

  if (model.los_armed_mode && model.los_trigger_time >= 0.0 &&
      model.time >= model.los_trigger_time) {
    model.los_mode = model.los_armed_mode;
    model.los_armed_mode = 0;
  }

  double reach = 0.0;
  for (int lane = 0; lane < NUM_LANES; lane++) reach = fmax(reach, fabs(model.skew[lane]));
  double first = model.time - (reach + 1.0) * step - LAGRANGE_TAPS;
  double last = model.time + (p2 + reach + 1.0) * step + LAGRANGE_TAPS;
  if (first < 0.0 || last >= (double)model.n_samples) {
    snprintf(model.error, sizeof(model.error),
             "cycle %d needs field time %.1f to %.1f outside the record of %lld samples", cycle,
             first, last, (long long)model.n_samples);
    return -1;
  }

  memset(data, 0, (size_t)NUM_LANES * p2);
  for (int k = 0; k < p2; k++) {
    double t = model.time + k * step;

    /* Arrival truth on the receive grid */
    while (model.next_arrival < model.n_arrivals &&
           model.arrival_time[model.next_arrival] < t + step) {
      double position = (double)cycle * p2 + k + (model.arrival_time[model.next_arrival] - t) / step;
      if (model.truth)
        fprintf(model.truth, "%ld %.6f\n", model.arrival_frame[model.next_arrival], position);
      model.next_arrival++;
    }

    double lane_value[NUM_LANES];
    for (int lane = 0; lane < NUM_LANES; lane++) {
      if (model.los_mode == DT_ADC_LIGHT_LOST)
        lane_value[lane] = gaussian() * sqrt(0.5 * model.noise_var);
      else
        lane_value[lane] = interpolate(lane, t + model.skew[lane] * step);
    }

    /* Receiver front-end impairments */
    for (int pol = 0; pol < 2; pol++) {
      double in_phase = lane_value[2 * pol];
      double quadrature = lane_value[2 * pol + 1];
      lane_value[2 * pol + 1] = quadrature * cos(model.iq_phase[pol]) -
                                in_phase * sin(model.iq_phase[pol]);
    }
    double sample[NUM_LANES];
    for (int lane = 0; lane < NUM_LANES; lane++)
      sample[lane] = model.gain[lane] * lane_value[lane] * model.scale + model.dc[lane];
    for (int pol = 0; pol < 2; pol++) {
      if (model.iq_swap[pol]) {
        double swap = sample[2 * pol];
        sample[2 * pol] = sample[2 * pol + 1];
        sample[2 * pol + 1] = swap;
      }
    }
    if (model.xy_swap) {
      for (int lane = 0; lane < 2; lane++) {
        double swap = sample[lane];
        sample[lane] = sample[lane + 2];
        sample[lane + 2] = swap;
      }
    }

    for (int lane = 0; lane < NUM_LANES; lane++) {
      int bit = (lane * p2 + k) * 8;
      uint32_t byte = (uint32_t)(quantize(sample[lane]) & 0xFF);
      data[bit / 32] |= byte << (bit % 32);
    }
  }

  model.time += p2 * step;
  return model.los_mode == DT_ADC_VALID_LOW ? 0 : 1;
}

void dt_adc_close(void) {
  if (model.truth) fclose(model.truth);
  free(model.field);
  free(model.switch_field);
  memset(&model, 0, sizeof(model));
}
