#include <stdint.h>
#include <string.h>

#ifdef __cplusplus
extern "C" {
#endif

#define CHANNELS 16
#define FRAMES 2048

static int16_t sample[FRAMES][CHANNELS];
static uint64_t threshold[CHANNELS];
static int16_t vector[64];
static uint32_t rng = 1;

static uint32_t next_random(void) {
  rng ^= rng << 13;
  rng ^= rng >> 17;
  rng ^= rng << 5;
  return rng;
}

static int pick(int low, int high) { return low + (int)(next_random() % (uint32_t)(high - low + 1)); }

static int clamp14(int v) { return v < -8192 ? -8192 : (v > 8191 ? 8191 : v); }

int fm_random(int low, int high) { return pick(low, high); }

void fm_seed(int seed) {
  rng = (uint32_t)seed * 2654435761u + 99u;
  if (rng == 0) rng = 1;
}

static uint64_t square_shifted(int z) { return ((uint64_t)((int64_t)z * z)) << 12; }

/* modes: 0 bursts, 1 arrivals at the window edges, 2 ties, 3 no arrival, 4 all clipping,
   5 thresholds equal to a present square */
void fm_generate(int w, int mode) {
  int shared_arrival = pick(0, w - 1);
  int shared_peak = pick(100, 8000);
  for (int c = 0; c < CHANNELS; c++) {
    int noise = pick(0, 40);
    int arrival = pick(-w / 4, w - 1);
    int amplitude = pick(50, 9000);
    if (mode == 1) arrival = (c % 3 == 0) ? 0 : (c % 3 == 1) ? w - 1 : -1;
    if (mode == 2 && c % 2 == 0) arrival = shared_arrival;
    for (int k = 0; k < w; k++) {
      int v = pick(-noise, noise);
      if (arrival >= 0 && k >= arrival) {
        int age = k - arrival;
        int envelope = amplitude - age * 8;
        if (envelope > 0) v += pick(-envelope, envelope);
      }
      if (mode == 4) v = (next_random() % 4 == 0) ? v : ((next_random() & 1) ? 8191 : -8192);
      sample[k][c] = (int16_t)clamp14(v);
    }
    if (mode == 2) {
      /* equal peaks across channels and within a channel */
      sample[pick(0, w - 1)][c] = (int16_t)((c & 1) ? shared_peak : -shared_peak);
      sample[pick(0, w - 1)][c] = (int16_t)shared_peak;
    }
    if (mode == 1 && arrival >= 0) sample[arrival][c] = (int16_t)((c & 4) ? -8000 : 8000);
    uint64_t floor = (uint64_t)(noise + 1) * (noise + 1) * 16;
    int multiple = pick(16, 120);
    threshold[c] = (uint64_t)multiple * multiple * floor;
    if (mode == 1) threshold[c] = square_shifted(7000);
    if (mode == 1 && arrival >= 0) {
      /* nothing else reaches the marker sample */
      for (int k = 0; k < w; k++)
        if (k != arrival && (sample[k][c] > 6999 || sample[k][c] < -6999)) sample[k][c] = 0;
    }
    if (mode == 3) threshold[c] = (1ull << 48) - 1;
    if (mode == 5) threshold[c] = square_shifted(sample[pick(0, w - 1)][c]);
    if (next_random() % 16 == 0) threshold[c] = 0;
  }
}

int fm_sample(int k, int c) { return sample[k][c]; }
long long fm_threshold(int c) { return (long long)threshold[c]; }

void fm_run(int w) {
  int peak[CHANNELS], peak_frame[CHANNELS], first[CHANNELS], last[CHANNELS];
  int clips = 0;
  for (int c = 0; c < CHANNELS; c++) {
    peak[c] = -1;
    peak_frame[c] = 0;
    first[c] = -1;
    last[c] = -1;
    for (int k = 0; k < w; k++) {
      int z = sample[k][c];
      int magnitude = z < 0 ? -z : z;
      if (magnitude > peak[c]) {
        peak[c] = magnitude;
        peak_frame[c] = k;
      }
      if (square_shifted(z) > threshold[c]) {
        if (first[c] < 0) first[c] = k;
        last[c] = k;
      }
      if (z == -8192 || z == 8191) clips++;
    }
  }
  memset(vector, 0, sizeof vector);
  int hits = 0, earliest = 0, latest = 0;
  int order[CHANNELS];
  for (int c = 0; c < CHANNELS; c++) {
    vector[c] = (int16_t)peak[c];
    vector[16 + c] = (int16_t)first[c];
    vector[40 + c] = (int16_t)(first[c] < 0 ? 0 : last[c] - first[c] + 1);
    if (first[c] >= 0) {
      if (hits == 0 || first[c] < earliest) earliest = first[c];
      if (hits == 0 || first[c] > latest) latest = first[c];
      order[hits++] = c;
    }
  }
  /* stable sort by arrival keeps the lower channel first on ties */
  for (int i = 1; i < hits; i++) {
    int c = order[i], j = i;
    while (j > 0 && first[order[j - 1]] > first[c]) {
      order[j] = order[j - 1];
      j--;
    }
    order[j] = c;
  }
  for (int i = 0; i < 4; i++) vector[32 + i] = (int16_t)(i < hits ? order[i] : -1);
  vector[36] = (int16_t)(hits ? latest - earliest : 0);
  vector[37] = (int16_t)hits;
  vector[38] = (int16_t)(clips > 32767 ? 32767 : clips);
  int best = 0;
  for (int c = 1; c < CHANNELS; c++)
    if (peak[c] > peak[best]) best = c;
  vector[39] = (int16_t)(first[best] < 0 ? -1 : peak_frame[best] - first[best]);
  vector[63] = (int16_t)best;
}

int fm_feature(int index) { return vector[index]; }

#ifdef __cplusplus
}
#endif
