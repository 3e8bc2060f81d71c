#include <stdio.h>
#include <stdlib.h>
#include <string.h>

/* the simulator compiles this file as C++ */
#ifdef __cplusplus
extern "C" {
#endif

#define CHANNELS 16
#define LEVELS 5
#define W_MAX 2048
#define DRAIN_FRAMES 80

struct level_state {
  int input[W_MAX];
  int inputs;
  int pairs;
  int detail[W_MAX / 2];
  int outputs;
};

struct coefficient {
  int channel;
  int band;
  int value;
};

/* two events can be in flight in the testbench, so every per-event array has two buffers */
#define BUFFERS 2

static int window_length;
static int lengths[BUFFERS];
static int windows[BUFFERS][CHANNELS][W_MAX];
static struct level_state levels[CHANNELS][LEVELS];
static struct coefficient expected_lists[BUFFERS][CHANNELS * W_MAX];
static int expected_counts[BUFFERS];
static struct coefficient *expected;
static int expected_count;
static int range_errors;

static struct coefficient seen_lists[BUFFERS][CHANNELS * W_MAX];
static int seen_counts[BUFFERS];

static int floor_shift(int value, int shift) {
  if (value >= 0) return value >> shift;
  return -((-value + (1 << shift) - 1) >> shift);
}

static int fits16(int value) { return value >= -32768 && value <= 32767; }

static void emit(int channel, int band, int value) {
  if (!fits16(value)) range_errors++;
  expected[expected_count].channel = channel;
  expected[expected_count].band = band;
  expected[expected_count].value = value;
  expected_count++;
}

static int slot_level(int frame) {
  int half, zeros = 0;
  if (frame & 1) return 1;
  if (frame == 0) return 0;
  half = frame / 2;
  while ((half & 1) == 0) {
    half >>= 1;
    zeros++;
  }
  return zeros <= 3 ? 2 + zeros : 0;
}

static void push(int channel, int level, int value) {
  struct level_state *state = &levels[channel][level - 1];
  state->input[state->inputs++] = value;
}

/* output pair n of a level from its inputs, edge rules x[N] = x[N-2] and d[-1] = d[0] */
static void output_pair(int channel, int level, int n) {
  struct level_state *state = &levels[channel][level - 1];
  int length = window_length >> (level - 1);
  int *x = state->input;
  int right = (2 * n + 2 < length) ? x[2 * n + 2] : x[length - 2];
  int d = x[2 * n + 1] - floor_shift(x[2 * n] + right, 1);
  int d_left, s;
  if (!fits16(d)) range_errors++;
  state->detail[n] = d;
  d_left = (n == 0) ? d : state->detail[n - 1];
  s = x[2 * n] + floor_shift(d_left + d + 2, 2);
  state->outputs++;
  emit(channel, level - 1, d);
  if (level < LEVELS) {
    if (!fits16(s)) range_errors++;
    push(channel, level + 1, s);
  } else {
    emit(channel, LEVELS, s);
  }
}

static void step(int channel, int level) {
  struct level_state *state = &levels[channel][level - 1];
  int length = window_length >> (level - 1);
  if (state->inputs - 2 * state->pairs >= 2) {
    int m = state->pairs++;
    if (m >= 1) output_pair(channel, level, m - 1);
  } else if (state->pairs == length / 2 && state->outputs == length / 2 - 1) {
    output_pair(channel, level, length / 2 - 1);
  }
}

static int buffer_ok(int buffer) { return buffer >= 0 && buffer < BUFFERS; }

void ref53_begin(int buffer, int w) {
  if (!buffer_ok(buffer)) return;
  lengths[buffer] = w;
  memset(windows[buffer], 0, sizeof(windows[buffer]));
  expected_counts[buffer] = 0;
  seen_counts[buffer] = 0;
}

void ref53_sample(int buffer, int channel, int frame, int value) {
  if (buffer_ok(buffer) && channel >= 0 && channel < CHANNELS && frame >= 0 && frame < W_MAX)
    windows[buffer][channel][frame] = value;
}

int ref53_run(int buffer) {
  int frame, channel, level;
  int (*window)[W_MAX];
  if (!buffer_ok(buffer)) return 0;
  window = windows[buffer];
  window_length = lengths[buffer];
  if (window_length < 64 || window_length > W_MAX || window_length % 32) return 0;
  memset(levels, 0, sizeof(levels));
  expected = expected_lists[buffer];
  expected_count = 0;
  range_errors = 0;
  for (frame = 0; frame <= window_length + DRAIN_FRAMES; frame++) {
    level = slot_level(frame);
    for (channel = 0; channel < CHANNELS; channel++) {
      if (frame < window_length) push(channel, 1, window[channel][frame]);
      if (level) step(channel, level);
    }
  }
  expected_counts[buffer] = expected_count;
  return expected_count;
}

int ref53_range_errors(void) { return range_errors; }

int ref53_get(int buffer, int index, int *channel, int *band) {
  if (!buffer_ok(buffer) || index < 0 || index >= expected_counts[buffer]) {
    *channel = -1;
    *band = -1;
    return 0;
  }
  *channel = expected_lists[buffer][index].channel;
  *band = expected_lists[buffer][index].band;
  return expected_lists[buffer][index].value;
}

void ref53_seen(int buffer, int channel, int band, int value) {
  if (buffer_ok(buffer) && seen_counts[buffer] < CHANNELS * W_MAX) {
    struct coefficient *entry = &seen_lists[buffer][seen_counts[buffer]++];
    entry->channel = channel;
    entry->band = band;
    entry->value = (short)value;
  }
}

/* coefficients rebuilt from the payload, tagged by the schedule rather than by the design */
static struct coefficient payload_lists[BUFFERS][CHANNELS * W_MAX];

void ref53_payload_value(int buffer, int index, int value) {
  if (buffer_ok(buffer) && index >= 0 && index < expected_counts[buffer]) {
    payload_lists[buffer][index].channel = expected_lists[buffer][index].channel;
    payload_lists[buffer][index].band = expected_lists[buffer][index].band;
    payload_lists[buffer][index].value = value;
  }
}

static int inverse_errors(int buffer, const struct coefficient *seen, int seen_count);

/* inverse 5/3 of the coefficients as seen, sorted by their own channel and band tags */
int ref53_inverse_errors(int buffer) {
  if (!buffer_ok(buffer)) return -1;
  return inverse_errors(buffer, seen_lists[buffer], seen_counts[buffer]);
}

/* inverse 5/3 of the decoded payload */
int ref53_payload_inverse_errors(int buffer) {
  if (!buffer_ok(buffer)) return -1;
  return inverse_errors(buffer, payload_lists[buffer], expected_counts[buffer]);
}

static int inverse_errors(int buffer, const struct coefficient *seen, int seen_count) {
  static int bands[CHANNELS][LEVELS + 1][W_MAX];
  int counts[CHANNELS][LEVELS + 1];
  int errors = 0;
  int channel, level, i;
  int (*window)[W_MAX];
  window = windows[buffer];
  window_length = lengths[buffer];
  memset(counts, 0, sizeof(counts));
  for (i = 0; i < seen_count; i++) {
    int c = seen[i].channel, b = seen[i].band;
    if (c < 0 || c >= CHANNELS || b < 0 || b > LEVELS || counts[c][b] >= W_MAX) return -1;
    bands[c][b][counts[c][b]++] = seen[i].value;
  }
  for (channel = 0; channel < CHANNELS; channel++) {
    int low[W_MAX];
    int length = window_length >> LEVELS;
    if (counts[channel][LEVELS] != length) return -1;
    memcpy(low, bands[channel][LEVELS], sizeof(int) * length);
    for (level = LEVELS; level >= 1; level--) {
      int *d = bands[channel][level - 1];
      int half = length;
      int x[W_MAX];
      int n;
      if (counts[channel][level - 1] != half) return -1;
      for (n = 0; n < half; n++) {
        int d_left = (n == 0) ? d[0] : d[n - 1];
        x[2 * n] = low[n] - floor_shift(d_left + d[n] + 2, 2);
      }
      for (n = 0; n < half; n++) {
        int right = (n + 1 < half) ? x[2 * n + 2] : x[2 * n];
        x[2 * n + 1] = d[n] + floor_shift(x[2 * n] + right, 1);
      }
      length = 2 * half;
      memcpy(low, x, sizeof(int) * length);
    }
    for (i = 0; i < window_length; i++)
      if (low[i] != window[channel][i]) errors++;
  }
  return errors;
}

#ifdef __cplusplus
}
#endif
