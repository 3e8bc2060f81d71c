#include <math.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include <unistd.h>

#include "../../model/crs_model.h"

/* the simulator compiles this file as C++ */
#ifdef __cplusplus
extern "C" {
#endif

#define CHANNELS 16
#define BANDS 6
#define LEVELS 5
#define W_MIN 256
#define W_MAX 2048
#define BUFFERS 2
#define LIMIT_LSB 2.0

#define FILE_MAGIC "CRS97EV1"
#define END_MAGIC "CRS97END"

/* mismatch flags returned by dwt97_check */
#define CHECK_INDEX 1
#define CHECK_DATA 2
#define CHECK_FINE 4
#define CHECK_FLOAT 8

struct event {
  int w;
  int pattern;
  int end_at;
  int full_w;
  int16_t *window;   /* [CHANNELS][w] */
  double *reference; /* [CHANNELS][w], per channel D1..D5 then A5 */
};

struct expectation {
  int event;
  int coef[CHANNELS][BANDS][W_MAX / 2];
  int32_t fine[CHANNELS][BANDS][W_MAX / 2];
  int seen[CHANNELS][BANDS];
  double worst[BANDS][2];
  int over_limit;
};

static struct event *events;
static int event_count;
static struct expectation buffers[BUFFERS];
static double run_worst[BANDS][2];
static double model_worst[BANDS];
static int run_over_limit;
static int largest[BANDS];

static int band_length(int w, int band) { return band < LEVELS ? w >> (band + 1) : w >> LEVELS; }

static int band_offset(int w, int band) {
  int offset = 0;
  for (int b = 0; b < band; b++) offset += band_length(w, b);
  return offset;
}

static int read_all(FILE *file, void *data, size_t size) { return fread(data, 1, size, file) == size; }

static void release(void) {
  for (int e = 0; e < event_count; e++) {
    free(events[e].window);
    free(events[e].reference);
  }
  free(events);
  events = NULL;
  event_count = 0;
}

/* returns the number of events, or -1 after printing why the file cannot be used */
int dwt97_load(const char *path) {
  FILE *file = fopen(path, "rb");
  char magic[8];
  int32_t count;
  int32_t header[4];

  release();
  if (!file) {
    printf("dwt97_load: cannot open %s\n", path);
    return -1;
  }
  if (!read_all(file, magic, 8) || memcmp(magic, FILE_MAGIC, 8) != 0 || !read_all(file, &count, 4) ||
      count <= 0 || count > 1000) {
    printf("dwt97_load: %s has no valid header\n", path);
    fclose(file);
    return -1;
  }
  events = (struct event *)calloc((size_t)count, sizeof(struct event));
  for (int e = 0; e < count; e++) {
    struct event *event = &events[e];
    size_t samples;
    if (!read_all(file, header, sizeof(header)) || header[0] < W_MIN || header[0] > W_MAX ||
        header[0] % 32 != 0) {
      printf("dwt97_load: %s: event %d has no valid header\n", path, e);
      fclose(file);
      event_count = e;
      release();
      return -1;
    }
    event->w = header[0];
    event->pattern = header[1];
    event->end_at = header[2] - 1;
    event->full_w = header[3] ? header[3] : header[0];
    samples = (size_t)CHANNELS * (size_t)event->w;
    event->window = (int16_t *)malloc(samples * sizeof(int16_t));
    event->reference = (double *)malloc(samples * sizeof(double));
    event_count = e + 1;
    if (!read_all(file, event->window, samples * sizeof(int16_t)) ||
        !read_all(file, event->reference, samples * sizeof(double))) {
      printf("dwt97_load: %s is short in event %d of %d\n", path, e, count);
      fclose(file);
      release();
      return -1;
    }
  }
  if (!read_all(file, magic, 8) || memcmp(magic, END_MAGIC, 8) != 0 || fgetc(file) != EOF) {
    printf("dwt97_load: %s does not end after its %d events\n", path, count);
    fclose(file);
    release();
    return -1;
  }
  fclose(file);
  return event_count;
}

int dwt97_event_w(int e) { return e >= 0 && e < event_count ? events[e].w : 0; }

int dwt97_event_end(int e) { return e >= 0 && e < event_count ? events[e].end_at : -1; }

int dwt97_event_full_w(int e) { return e >= 0 && e < event_count ? events[e].full_w : 0; }

int dwt97_event_pattern(int e) { return e >= 0 && e < event_count ? events[e].pattern : -1; }

int dwt97_sample(int e, int channel, int frame) {
  return events[e].window[channel * events[e].w + frame];
}

static double reference(int e, int channel, int band, int index) {
  const struct event *event = &events[e];
  return event->reference[channel * event->w + band_offset(event->w, band) + index];
}

/* expected values of one event from the reference model's fixed-point transform */
void dwt97_begin(int buffer, int e) {
  struct expectation *expect = &buffers[buffer];
  int x[W_MAX];
  int *coef[BANDS];
  int32_t *fine[BANDS];
  int w = events[e].w;

  memset(expect, 0, sizeof(*expect));
  expect->event = e;
  for (int c = 0; c < CHANNELS; c++) {
    for (int k = 0; k < w; k++) x[k] = events[e].window[c * w + k];
    for (int b = 0; b < BANDS; b++) {
      coef[b] = expect->coef[c][b];
      fine[b] = expect->fine[c][b];
    }
    crs_dwt97_forward(x, w, coef, fine);
    for (int b = 0; b < BANDS; b++)
      for (int i = 0; i < band_length(w, b); i++) {
        double error = fabs(expect->coef[c][b][i] - reference(e, c, b, i));
        if (error > model_worst[b]) model_worst[b] = error;
      }
  }
}

/* one coefficient seen at the engine's output, checked in index order per (channel, band) */
int dwt97_check(int buffer, int channel, int band, int data, int fine) {
  struct expectation *expect = &buffers[buffer];
  int e = expect->event;
  int index = expect->seen[channel][band]++;
  int flags = 0;
  double error;

  if (index >= band_length(events[e].w, band)) return CHECK_INDEX;
  if (abs(data) > largest[band]) largest[band] = abs(data);
  if (data != expect->coef[channel][band][index]) flags |= CHECK_DATA;
  if (fine != expect->fine[channel][band][index]) flags |= CHECK_FINE;
  error = fabs(data - reference(e, channel, band, index));
  if (error > expect->worst[band][0]) expect->worst[band][0] = error;
  if (error > LIMIT_LSB) {
    flags |= CHECK_FLOAT;
    expect->over_limit++;
  }
  error = fabs(fine / (double)(1 << crs_fine_fraction(band)) - reference(e, channel, band, index));
  if (error > expect->worst[band][1]) expect->worst[band][1] = error;
  return flags;
}

/* index the next coefficient of (channel, band) will take */
int dwt97_seen(int buffer, int channel, int band) { return buffers[buffer].seen[channel][band]; }

void dwt97_expected(int buffer, int channel, int band, int index, int *data, int *fine, double *real) {
  struct expectation *expect = &buffers[buffer];
  int e = expect->event;
  if (index < 0 || index >= band_length(events[e].w, band)) {
    *data = *fine = 0;
    *real = 0.0;
    return;
  }
  *data = expect->coef[channel][band][index];
  *fine = expect->fine[channel][band][index];
  *real = reference(e, channel, band, index);
}

/* coefficients of the event not yet seen */
int dwt97_missing(int buffer) {
  struct expectation *expect = &buffers[buffer];
  int missing = 0;
  for (int c = 0; c < CHANNELS; c++)
    for (int b = 0; b < BANDS; b++) {
      int left = band_length(events[expect->event].w, b) - expect->seen[c][b];
      if (left > 0) missing += left;
    }
  return missing;
}

/* first (channel, band) with coefficients missing, as channel * 8 + band, or -1 */
int dwt97_first_missing(int buffer) {
  struct expectation *expect = &buffers[buffer];
  for (int c = 0; c < CHANNELS; c++)
    for (int b = 0; b < BANDS; b++)
      if (expect->seen[c][b] < band_length(events[expect->event].w, b)) return c * 8 + b;
  return -1;
}

/* an event's float errors join the run's figures unless its output was flagged bad */
void dwt97_finish(int buffer, int accept) {
  struct expectation *expect = &buffers[buffer];
  if (!accept) return;
  for (int b = 0; b < BANDS; b++)
    for (int kind = 0; kind < 2; kind++)
      if (expect->worst[b][kind] > run_worst[b][kind]) run_worst[b][kind] = expect->worst[b][kind];
  run_over_limit += expect->over_limit;
}

double dwt97_worst(int band, int kind) { return kind < 2 ? run_worst[band][kind] : model_worst[band]; }

int dwt97_over_limit(void) { return run_over_limit; }

/* largest magnitude seen at the output per band */
int dwt97_largest(int band) { return largest[band]; }

/* runs of one test in two build folders must not share a stimulus folder */
int dwt97_process_id(void) { return (int)getpid(); }

#ifdef __cplusplus
}
#endif
