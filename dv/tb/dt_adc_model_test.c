/* ============================================================================
 * dt_adc_model_test.c : self-test of the synthesizer and ADC model
 * ============================================================================ */
#include <math.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "dt_adc_model.h"

#define OVERSAMPLE 8
#define N_SAMPLES  200000
#define P          4
#define TONE       0.0875

static int failures;

static void check(int condition, const char *what) {
  if (!condition) {
    printf("FAIL %s\n", what);
    failures++;
  }
}

static double tone(int lane, double t) {
  double angle = 2.0 * M_PI * TONE * t;
  return (lane & 1) ? 0.9 * sin(angle + 0.3 * lane) : 0.9 * cos(angle + 0.2 * lane);
}

static void write_files(const char *dir) {
  char path[512];
  snprintf(path, sizeof(path), "%s/field.bin", dir);
  FILE *file = fopen(path, "wb");
  unsigned char header[40] = {0};
  int32_t oversample = OVERSAMPLE;
  int64_t n_samples = N_SAMPLES;
  double rate = 204.8e9;
  double noise_var = 0.01;
  memcpy(header, "DTFIELD1", 8);
  memcpy(header + 8, &oversample, 4);
  memcpy(header + 16, &n_samples, 8);
  memcpy(header + 24, &rate, 8);
  memcpy(header + 32, &noise_var, 8);
  fwrite(header, 1, 40, file);
  for (int n = 0; n < N_SAMPLES; n++)
    for (int lane = 0; lane < 4; lane++) {
      float value = (float)tone(lane, n);
      fwrite(&value, sizeof(float), 1, file);
    }
  fclose(file);
  snprintf(path, sizeof(path), "%s/arrivals.txt", dir);
  file = fopen(path, "w");
  fprintf(file, "7 1000.0\n8 1234.5\n");
  fclose(file);
}

static int open_model(const char *dir, const char *extra) {
  char path[512];
  snprintf(path, sizeof(path), "%s/adc.cfg", dir);
  FILE *file = fopen(path, "w");
  fprintf(file, "field %s/field.bin\narrivals %s/arrivals.txt\ntruth %s/truth.txt\n%s", dir, dir,
          dir, extra);
  fclose(file);
  int status = dt_adc_open(path, P);
  if (status) printf("open: %s\n", dt_adc_error());
  return status;
}

static int lane_sample(const uint32_t *data, int lane, int k) {
  int bit = (lane * 2 * P + k) * 8;
  return (int8_t)((data[bit / 32] >> (bit % 32)) & 0xFF);
}

int main(int argc, char **argv) {
  const char *dir = argc > 1 ? argv[1] : ".";
  uint32_t data[P * 2];
  write_files(dir);

  /* Interpolator accuracy against the exact tone */
  check(open_model(dir, "scale 40\nstart_time 100\n") == 0, "open");
  double worst = 0.0;
  for (int i = 0; i < 10000; i++) {
    double t = 50.0 + 0.0137 * i;
    for (int lane = 0; lane < 4; lane++)
      worst = fmax(worst, fabs(dt_adc_interpolate(lane, t) - tone(lane, t)));
  }
  printf("interpolation error %.3g (%.1f dB of full tone)\n", worst, 20 * log10(worst / 0.9));
  check(worst < 1e-4, "interpolation error below -80 dB");

  /* Nominal grid, scale, rounding and packing */
  check(dt_adc_word(0, 0, data) == 1, "valid word");
  int exact = 1;
  for (int lane = 0; lane < 4; lane++)
    for (int k = 0; k < 2 * P; k++) {
      double value = floor(40.0 * tone(lane, 100.0 + 4.0 * k) + 0.5);
      exact &= lane_sample(data, lane, k) == (int)value;
    }
  check(exact, "samples on the nominal grid");
  check(fabs(dt_adc_time() - (100.0 + 8 * P * 1.0)) < 1e-9, "word advance");
  dt_adc_close();

  /* Clock offset, synthesizer word and its latency */
  check(open_model(dir, "ppm 50\nlatency 3\nstart_time 100\n") == 0, "open ppm");
  double before = 0.0;
  for (int cycle = 0; cycle < 8; cycle++) {
    before = dt_adc_time();
    dt_adc_word(cycle, cycle >= 2 ? 429497 : 0, data);
    double step = (dt_adc_time() - before) / (2 * P);
    double rate = 1.0 + 50e-6 + (cycle >= 5 ? 429497 * pow(2, -32) : 0.0);
    if (fabs(step - 4.0 / rate) > 1e-12) {
      printf("cycle %d step %.12f expected %.12f\n", cycle, step, 4.0 / rate);
      check(0, "synthesizer latency");
    }
  }
  dt_adc_close();

  /* Truth positions and loss of signal */
  check(open_model(dir, "start_time 900\n") == 0, "open truth");
  int valid = 1;
  for (int cycle = 0; cycle < 20; cycle++) {
    if (cycle == 10) dt_adc_los(DT_ADC_VALID_LOW, -1);
    valid = dt_adc_word(cycle, 0, data);
  }
  check(valid == 0, "valid low after loss");
  dt_adc_close();
  char path[512];
  snprintf(path, sizeof(path), "%s/truth.txt", dir);
  FILE *file = fopen(path, "r");
  long frame[2];
  double position[2];
  int rows = 0;
  while (rows < 2 && fscanf(file, "%ld %lf", &frame[rows], &position[rows]) == 2) rows++;
  fclose(file);
  check(rows == 2 && frame[0] == 7 && fabs(position[0] - 25.0) < 1e-9, "truth of arrival 7");
  check(rows == 2 && frame[1] == 8 && fabs(position[1] - 83.625) < 1e-9, "truth of arrival 8");

  /* Record end is an error */
  check(open_model(dir, "start_time 199990\n") == 0, "open end");
  check(dt_adc_word(0, 0, data) < 0, "past the record fails");
  dt_adc_close();

  printf(failures ? "FAIL\n" : "PASS\n");
  return failures ? 1 : 0;
}
