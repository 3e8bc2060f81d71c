#include <stdint.h>
#include <stdlib.h>
#include <string.h>

/* the simulator compiles this file as C++ */
#ifdef __cplusplus
extern "C" {
#endif

#define CONTEXTS 96
#define BUFFERS 2
#define MAX_COEFS 65536
#define MAX_WORDS (MAX_COEFS / 2 + 2)
#define K_INIT 4
#define ESCAPE_Q 16
#define BLOCK 32

struct context {
  int k;
  long sum;
  int count;
};

struct coefficient {
  int channel;
  int band;
  int value;
};

struct stream {
  struct context contexts[CONTEXTS];
  struct coefficient coefs[MAX_COEFS];
  int coef_count;
  uint64_t words[MAX_WORDS];
  int word_count;
  int bit_count;
  uint64_t seen[MAX_WORDS];
  int seen_count;
};

static struct stream streams[BUFFERS];
static int decoded[BUFFERS][MAX_COEFS];

static int buffer_ok(int buffer) { return buffer >= 0 && buffer < BUFFERS; }

static int context_index(int channel, int band) { return band * 16 + channel; }

static void contexts_reset(struct context *contexts) {
  int i;
  for (i = 0; i < CONTEXTS; i++) {
    contexts[i].k = K_INIT;
    contexts[i].sum = 0;
    contexts[i].count = 0;
  }
}

/* k from the sum of a block: 0 below 32, else min(15, floor(log2(S)) - 5) */
static int block_k(long sum) {
  int log2 = 0;
  if (sum < 32) return 0;
  while ((sum >> (log2 + 1)) != 0) log2++;
  return (log2 - 5) < 15 ? log2 - 5 : 15;
}

static void context_update(struct context *ctx, unsigned u) {
  ctx->sum += u;
  ctx->count++;
  if (ctx->count == BLOCK) {
    ctx->k = block_k(ctx->sum);
    ctx->sum = 0;
    ctx->count = 0;
  }
}

static unsigned zigzag(int value) { return value >= 0 ? 2u * value : (unsigned)(-2 * value - 1); }

static void put_bit(struct stream *s, int bit) {
  int word = s->bit_count / 64;
  int position = s->bit_count % 64;
  if (word >= MAX_WORDS) return;
  if (position == 0) s->words[word] = 0;
  if (bit) s->words[word] |= (uint64_t)1 << position;
  s->bit_count++;
}

void rice_ref_begin(int buffer) {
  struct stream *s;
  if (!buffer_ok(buffer)) return;
  s = &streams[buffer];
  contexts_reset(s->contexts);
  s->coef_count = 0;
  s->word_count = 0;
  s->bit_count = 0;
  s->seen_count = 0;
}

int rice_ref_k(int buffer, int channel, int band) {
  if (!buffer_ok(buffer)) return -1;
  return streams[buffer].contexts[context_index(channel, band)].k;
}

/* one code: q one bits, a zero bit, k low bits of u from bit 0; or 16 ones and 16 bits of u */
void rice_ref_code(int buffer, int channel, int band, int value) {
  struct stream *s;
  struct context *ctx;
  unsigned u, q;
  int i;
  if (!buffer_ok(buffer)) return;
  s = &streams[buffer];
  if (s->coef_count >= MAX_COEFS) return;
  s->coefs[s->coef_count].channel = channel;
  s->coefs[s->coef_count].band = band;
  s->coefs[s->coef_count].value = value;
  s->coef_count++;
  ctx = &s->contexts[context_index(channel, band)];
  u = zigzag(value);
  q = u >> ctx->k;
  if (q < ESCAPE_Q) {
    for (i = 0; i < (int)q; i++) put_bit(s, 1);
    put_bit(s, 0);
    for (i = 0; i < ctx->k; i++) put_bit(s, (u >> i) & 1);
  } else {
    for (i = 0; i < ESCAPE_Q; i++) put_bit(s, 1);
    for (i = 0; i < 16; i++) put_bit(s, (u >> i) & 1);
  }
  context_update(ctx, u);
}

int rice_ref_end(int buffer) {
  if (!buffer_ok(buffer)) return 0;
  streams[buffer].word_count = (streams[buffer].bit_count + 63) / 64;
  return streams[buffer].word_count;
}

int rice_ref_bits(int buffer) { return buffer_ok(buffer) ? streams[buffer].bit_count : 0; }

long long rice_ref_word(int buffer, int index) {
  if (!buffer_ok(buffer) || index < 0 || index >= streams[buffer].word_count) return 0;
  return (long long)streams[buffer].words[index];
}

void rice_seen_word(int buffer, long long word) {
  struct stream *s;
  if (!buffer_ok(buffer)) return;
  s = &streams[buffer];
  if (s->seen_count < MAX_WORDS) s->seen[s->seen_count++] = (uint64_t)word;
}

/* decoder over the words as seen, knowing the context of every coefficient */
static int get_bit(const struct stream *s, long *position) {
  long word = *position / 64;
  int bit;
  if (word >= s->seen_count) return -1;
  bit = (int)((s->seen[word] >> (*position % 64)) & 1);
  (*position)++;
  return bit;
}

int rice_decode_errors(int buffer) {
  struct context contexts[CONTEXTS];
  const struct stream *s;
  long position = 0;
  int errors = 0;
  int i, j;
  if (!buffer_ok(buffer)) return -1;
  s = &streams[buffer];
  contexts_reset(contexts);
  memset(decoded[buffer], 0, sizeof(decoded[buffer]));
  for (i = 0; i < s->coef_count; i++) {
    struct context *ctx = &contexts[context_index(s->coefs[i].channel, s->coefs[i].band)];
    unsigned q = 0, u = 0;
    int bit, value;
    while (q < ESCAPE_Q) {
      bit = get_bit(s, &position);
      if (bit < 0) return errors + (s->coef_count - i);
      if (bit == 0) break;
      q++;
    }
    if (q < ESCAPE_Q) {
      for (j = 0; j < ctx->k; j++) {
        bit = get_bit(s, &position);
        if (bit < 0) return errors + (s->coef_count - i);
        u |= (unsigned)bit << j;
      }
      u |= q << ctx->k;
    } else {
      for (j = 0; j < 16; j++) {
        bit = get_bit(s, &position);
        if (bit < 0) return errors + (s->coef_count - i);
        u |= (unsigned)bit << j;
      }
    }
    value = (u & 1) ? -(int)((u + 1) / 2) : (int)(u / 2);
    decoded[buffer][i] = value;
    if (value != s->coefs[i].value) errors++;
    context_update(ctx, u);
  }
  /* the rest of the last word is zero and no whole word is left over */
  if (s->seen_count != (position + 63) / 64) errors++;
  while (position < (long)s->seen_count * 64) {
    if (get_bit(s, &position) != 0) {
      errors++;
      break;
    }
  }
  return errors;
}

/* a coefficient as rebuilt by the last rice_decode_errors call of the buffer */
int rice_decoded(int buffer, int index) {
  if (!buffer_ok(buffer) || index < 0 || index >= MAX_COEFS) return 0;
  return decoded[buffer][index];
}

#ifdef __cplusplus
}
#endif
