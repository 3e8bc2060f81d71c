#include <stdint.h>
#include <string.h>

#ifdef __cplusplus
extern "C" {
#endif

#define NODES 8192
#define TREES 64
#define CLASSES 8

static uint64_t image[2][NODES];
static int roots[2][TREES];
static uint8_t used[2][NODES];
static uint8_t node_ue[2][NODES];
static uint8_t root_ue[2][TREES];
static int16_t features[64];
static uint32_t rng;

static int result_class, result_margin, result_flags;
static int32_t result_score[CLASSES];

static uint32_t next_random(void) {
  rng ^= rng << 13;
  rng ^= rng >> 17;
  rng ^= rng << 5;
  return rng;
}

static int pick(int low, int high) { return low + (int)(next_random() % (uint32_t)(high - low + 1)); }

static int alloc_node(int bank) {
  int n;
  do {
    n = pick(0, NODES - 1);
  } while (used[bank][n]);
  used[bank][n] = 1;
  return n;
}

static int used_total(int bank) {
  int count = 0;
  for (int n = 0; n < NODES; n++) count += used[bank][n];
  return count;
}

static uint64_t leaf_word(int cls, int score) {
  return (1ull << 55) | ((uint64_t)(cls & 7) << 52) | (uint64_t)(uint16_t)score;
}

static uint64_t internal_word(int index, int threshold, int left, int right) {
  return ((uint64_t)(index & 63) << 49) | ((uint64_t)(uint16_t)threshold << 33) |
         ((uint64_t)(left & 0x1FFF) << 13) | (uint64_t)(right & 0x1FFF);
}

static int g_classes, g_mode;

static int random_score(void) {
  if (g_mode == 1) return pick(-1, 1);
  if (next_random() % 4 == 0) return (int)(int16_t)next_random();
  return pick(-2000, 2000);
}

static int random_class(void) {
  if (next_random() % 16 == 0) return pick(0, 7);
  return pick(0, g_classes - 1);
}

static int random_threshold(void) {
  if (next_random() % 8 == 0) return (int)(int16_t)next_random();
  return pick(-40, 40);
}

/* a subtree whose walks read at most levels nodes */
static int build(int bank, int levels) {
  int n = alloc_node(bank);
  int leaf = (levels <= 1) || (next_random() % 100 < 25) || (used_total(bank) > NODES - 600);
  if (leaf) {
    image[bank][n] = leaf_word(random_class(), random_score());
  } else {
    int left = build(bank, levels - 1);
    int right = build(bank, levels - 1);
    image[bank][n] = internal_word(pick(0, 63), random_threshold(), left, right);
  }
  return n;
}

/* a chain that reads exactly levels nodes, the last one a leaf unless levels exceeds 8 */
static int chain(int bank, int levels) {
  int n = alloc_node(bank);
  if (levels == 1) {
    image[bank][n] = leaf_word(random_class(), random_score());
  } else {
    int next = chain(bank, levels - 1);
    image[bank][n] = internal_word(pick(0, 63), random_threshold(), next, next);
  }
  return n;
}

void tm_clear_bank(int bank) {
  memset(image[bank], 0, sizeof image[bank]);
  memset(roots[bank], 0, sizeof roots[bank]);
  memset(used[bank], 0, sizeof used[bank]);
  memset(node_ue[bank], 0, sizeof node_ue[bank]);
  memset(root_ue[bank], 0, sizeof root_ue[bank]);
}

/* mode 0 random trees, 1 small scores for ties, 2 random with one malformed tree,
   3 every walk reads exactly max_depth nodes */
void tm_build(int bank, int seed, int trees, int max_depth, int classes, int mode) {
  /* words of earlier ensembles stay in the bank until they are overwritten */
  memset(used[bank], 0, sizeof used[bank]);
  memset(node_ue[bank], 0, sizeof node_ue[bank]);
  memset(root_ue[bank], 0, sizeof root_ue[bank]);
  rng = (uint32_t)seed * 2654435761u + 12345u;
  if (rng == 0) rng = 1;
  g_classes = classes;
  g_mode = mode;
  int bad_tree = (mode == 2 && trees > 0) ? pick(0, trees - 1) : -1;
  for (int t = 0; t < trees; t++) {
    if (t == bad_tree)
      roots[bank][t] = chain(bank, 9);
    else if (mode == 3)
      roots[bank][t] = chain(bank, max_depth);
    else
      roots[bank][t] = build(bank, pick(1, max_depth));
  }
}

int tm_random(int low, int high) { return pick(low, high); }

long long tm_node(int bank, int n) { return (long long)image[bank][n]; }
int tm_used(int bank, int n) { return used[bank][n]; }
int tm_root(int bank, int t) { return roots[bank][t]; }
void tm_set_root(int bank, int t, int n) { roots[bank][t] = n; }
void tm_set_feature(int index, int value) { features[index] = (int16_t)value; }
void tm_set_node_ue(int bank, int n) { node_ue[bank][n] = 1; }
void tm_set_root_ue(int bank, int t) { root_ue[bank][t] = 1; }

/* node index of the step-th read of tree t, or -1 when the walk is shorter */
int tm_path_node(int bank, int t, int step) {
  int n = roots[bank][t];
  for (int d = 0; d < 8; d++) {
    uint64_t w = image[bank][n];
    if (d == step) return n;
    if (w >> 55) return -1;
    int16_t threshold = (int16_t)((w >> 33) & 0xFFFF);
    int16_t f = features[(w >> 49) & 63];
    n = (f < threshold) ? (int)((w >> 13) & 0x1FFF) : (int)(w & 0x1FFF);
  }
  return -1;
}

void tm_run(int bank, int trees, int classes, int lowconf, int fv_ue, int fe_ue, int bad) {
  int malformed = 0, bank_ue = 0;
  int no_bank = bad || trees == 0;
  for (int c = 0; c < CLASSES; c++) result_score[c] = 0;
  if (!no_bank) {
    for (int t = 0; t < trees; t++) {
      if (root_ue[bank][t]) {
        bank_ue = 1;
        continue;
      }
      int n = roots[bank][t];
      for (int reads = 1;; reads++) {
        if (node_ue[bank][n]) {
          bank_ue = 1;
          break;
        }
        uint64_t w = image[bank][n];
        if (w >> 55) {
          result_score[(w >> 52) & 7] += (int16_t)(w & 0xFFFF);
          break;
        }
        if (reads == 8) {
          malformed = 1;
          break;
        }
        int16_t threshold = (int16_t)((w >> 33) & 0xFFFF);
        int16_t f = features[(w >> 49) & 63];
        n = (f < threshold) ? (int)((w >> 13) & 0x1FFF) : (int)(w & 0x1FFF);
      }
    }
  }
  int best = 0;
  for (int c = 1; c < classes; c++)
    if (result_score[c] > result_score[best]) best = c;
  int second = -1;
  for (int c = 0; c < classes; c++) {
    if (c == best) continue;
    if (second < 0 || result_score[c] > result_score[second]) second = c;
  }
  result_margin = result_score[best] - result_score[second];
  int unclassified = no_bank || malformed || bank_ue || fv_ue || fe_ue;
  result_class = unclassified ? 15 : best;
  result_flags = (fv_ue << 2) | (unclassified << 3) | (malformed << 4) | (no_bank << 5) |
                 (bank_ue << 6) | ((result_margin < lowconf) << 7);
}

int tm_class(void) { return result_class; }
int tm_margin(void) { return result_margin; }
int tm_flags(void) { return result_flags; }
int tm_score(int c) { return result_score[c]; }

#ifdef __cplusplus
}
#endif
