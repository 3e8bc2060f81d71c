#include <math.h>
#include <stdlib.h>
#include <string.h>

#include "crs_model.h"

/* gcc shifts signed values arithmetically, which every formula here relies on */
static int64_t sat(int64_t v, int bits)
{
    int64_t hi = ((int64_t)1 << (bits - 1)) - 1;
    int64_t lo = -((int64_t)1 << (bits - 1));
    return v > hi ? hi : (v < lo ? lo : v);
}

int crs_condition(int x, int *x_prev, int32_t *acc, int hp_shift, int gain)
{
    int64_t a = *acc;
    int64_t y;
    int64_t z;

    a = sat(a - (a >> hp_shift) + (int64_t)(x - *x_prev) * 256, 24);
    *acc = (int32_t)a;
    *x_prev = x;
    y = a >> 8;
    z = sat((y * gain + 512) >> 10, 14);
    if (x == -8192 || x == 8191)
        z = x;
    return (int)z;
}

uint32_t crs_ms_update(uint32_t ms, int z, int ms_shift, uint32_t ms_min)
{
    int64_t diff = ((int64_t)z * z << 4) - (int64_t)ms;
    int64_t next = (int64_t)ms + (diff >> ms_shift);

    if (next < (int64_t)ms_min)
        next = ms_min;
    return (uint32_t)next;
}

int crs_band_length(int w, int band)
{
    return band == CRS_BAND_A5 ? w >> CRS_LEVELS : w >> (band + 1);
}

/* 5/3 */

static void lift53(const int *x, int n, int *s, int *d)
{
    int half = n / 2;

    for (int i = 0; i < half; i++) {
        int right = 2 * i + 2 < n ? x[2 * i + 2] : x[n - 2];
        d[i] = x[2 * i + 1] - ((x[2 * i] + right) >> 1);
    }
    for (int i = 0; i < half; i++) {
        int left = i > 0 ? d[i - 1] : d[0];
        s[i] = x[2 * i] + ((left + d[i] + 2) >> 2);
    }
}

static void unlift53(const int *s, const int *d, int n, int *x)
{
    int half = n / 2;

    for (int i = 0; i < half; i++) {
        int left = i > 0 ? d[i - 1] : d[0];
        x[2 * i] = s[i] - ((left + d[i] + 2) >> 2);
    }
    for (int i = 0; i < half; i++) {
        int right = 2 * i + 2 < n ? x[2 * i + 2] : x[n - 2];
        x[2 * i + 1] = d[i] + ((x[2 * i] + right) >> 1);
    }
}

void crs_dwt53_forward(const int *x, int w, int *coef[CRS_BANDS])
{
    int work[CRS_W_MAX];
    int low[CRS_W_MAX / 2];
    int n = w;

    memcpy(work, x, sizeof(int) * w);
    for (int level = 0; level < CRS_LEVELS; level++) {
        lift53(work, n, low, coef[level]);
        n /= 2;
        memcpy(work, low, sizeof(int) * n);
    }
    memcpy(coef[CRS_BAND_A5], work, sizeof(int) * n);
}

void crs_dwt53_inverse(int *const coef[CRS_BANDS], int w, int *x)
{
    int low[CRS_W_MAX];
    int n = w >> CRS_LEVELS;

    memcpy(low, coef[CRS_BAND_A5], sizeof(int) * n);
    for (int level = CRS_LEVELS - 1; level >= 0; level--) {
        unlift53(low, coef[level], 2 * n, x);
        n *= 2;
        memcpy(low, x, sizeof(int) * n);
    }
}

/* slot schedule */

static int slot_level(int frame)
{
    int t = 0;
    int half;

    if (frame & 1)
        return 1;
    if (frame == 0)
        return 0;
    half = frame / 2;
    while (!(half & 1)) {
        half >>= 1;
        t++;
    }
    return t <= 3 ? 2 + t : 0;
}

int crs_schedule(int w, int16_t *channel, int8_t *band, int16_t *index, int *last_frame, int *last_channel)
{
    /* every channel follows the same steps, so one set of counters serves all */
    int received[CRS_LEVELS + 2];
    int consumed[CRS_LEVELS + 2];
    int emitted[CRS_LEVELS + 2];
    int count = 0;

    *last_frame = -1;
    *last_channel = -1;
    memset(received, 0, sizeof received);
    memset(consumed, 0, sizeof consumed);
    memset(emitted, 0, sizeof emitted);

    for (int frame = 0; frame <= w + CRS_SCHED_EXTRA; frame++) {
        int level = slot_level(frame);
        int pairs = level ? (w >> (level - 1)) / 2 : 0;
        int out = -1;

        if (frame < w)
            received[1]++;
        if (level) {
            if (received[level] - 2 * consumed[level] >= 2) {
                consumed[level]++;
                if (consumed[level] >= 2)
                    out = consumed[level] - 2;
            } else if (consumed[level] == pairs && emitted[level] < pairs) {
                out = pairs - 1;
            }
        }
        if (out >= 0) {
            emitted[level]++;
            if (level < CRS_LEVELS)
                received[level + 1]++;
        }

        for (int c = 0; c < CRS_CHANNELS && out >= 0; c++) {
            channel[count] = (int16_t)c;
            band[count] = (int8_t)(level - 1);
            index[count] = (int16_t)out;
            count++;
            if (level == CRS_LEVELS) {
                channel[count] = (int16_t)c;
                band[count] = CRS_BAND_A5;
                index[count] = (int16_t)out;
                count++;
            }
            *last_frame = frame;
            *last_channel = c;
        }
    }
    return count;
}

/* rice code */

int crs_rice_k_next(uint32_t sum)
{
    int top = 0;

    if (sum < 32)
        return 0;
    while (sum >> (top + 1))
        top++;
    return top - 5 < 15 ? top - 5 : 15;
}

static void put_bits(uint64_t *stream, int64_t *bits, uint64_t value, int count)
{
    for (int i = 0; i < count; i++) {
        int64_t at = *bits + i;
        if ((value >> i) & 1)
            stream[at >> 6] |= (uint64_t)1 << (at & 63);
    }
    *bits += count;
}

static int get_bit(const uint64_t *stream, int64_t at)
{
    return (int)((stream[at >> 6] >> (at & 63)) & 1);
}

typedef struct {
    int k;
    uint32_t sum;
    int count;
} rice_context_t;

static void context_reset(rice_context_t *contexts)
{
    for (int i = 0; i < CRS_CONTEXTS; i++) {
        contexts[i].k = CRS_RICE_K_INIT;
        contexts[i].sum = 0;
        contexts[i].count = 0;
    }
}

static void context_add(rice_context_t *context, uint32_t u)
{
    context->sum += u;
    if (++context->count == CRS_RICE_BLOCK) {
        context->k = crs_rice_k_next(context->sum);
        context->sum = 0;
        context->count = 0;
    }
}

typedef struct {
    int w;
    int count;
    int16_t channel[CRS_CHANNELS * CRS_W_MAX];
    int8_t band[CRS_CHANNELS * CRS_W_MAX];
    int16_t index[CRS_CHANNELS * CRS_W_MAX];
} order_t;

static const order_t *order_for(int w)
{
    static order_t *cache[CRS_W_MAX / 32 + 1];
    int slot = w / 32;
    int last_frame;
    int last_channel;

    /* the order depends on W alone, so it is shared read-only by all instances */
    if (!cache[slot]) {
        order_t *order = (order_t *)calloc(1, sizeof *order);
        order->w = w;
        order->count = crs_schedule(w, order->channel, order->band, order->index, &last_frame, &last_channel);
        cache[slot] = order;
    }
    return cache[slot];
}

int64_t crs_rice_encode(int w, int *const coef[CRS_CHANNELS][CRS_BANDS], uint64_t *stream)
{
    const order_t *order = order_for(w);
    rice_context_t contexts[CRS_CONTEXTS];
    int64_t bits = 0;

    memset(stream, 0, sizeof(uint64_t) * (size_t)((int64_t)order->count * 32 / 64 + 1));
    context_reset(contexts);

    for (int i = 0; i < order->count; i++) {
        int c = order->channel[i];
        int b = order->band[i];
        int v = coef[c][b][order->index[i]];
        uint32_t u = v >= 0 ? 2u * (uint32_t)v : (uint32_t)(-2 * v - 1);
        rice_context_t *context = &contexts[c * CRS_BANDS + b];
        uint32_t q = u >> context->k;

        if (q < CRS_RICE_ESC_Q) {
            put_bits(stream, &bits, ((uint64_t)1 << q) - 1, (int)q);
            put_bits(stream, &bits, 0, 1);
            put_bits(stream, &bits, u, context->k);
        } else {
            put_bits(stream, &bits, 0xFFFF, CRS_RICE_ESC_Q);
            put_bits(stream, &bits, u, 16);
        }
        context_add(context, u);
    }
    return bits;
}

int crs_rice_decode(int w, const uint64_t *stream, int64_t bits, int *coef[CRS_CHANNELS][CRS_BANDS],
                    uint8_t *valid[CRS_CHANNELS][CRS_BANDS])
{
    const order_t *order = order_for(w);
    rice_context_t contexts[CRS_CONTEXTS];
    int64_t at = 0;
    int decoded = 0;

    context_reset(contexts);
    for (int c = 0; c < CRS_CHANNELS; c++)
        for (int b = 0; b < CRS_BANDS; b++)
            memset(valid[c][b], 0, (size_t)crs_band_length(w, b));

    for (int i = 0; i < order->count; i++) {
        int c = order->channel[i];
        int b = order->band[i];
        rice_context_t *context = &contexts[c * CRS_BANDS + b];
        int64_t start = at;
        uint32_t q = 0;
        uint32_t u = 0;
        int width;

        while (q < CRS_RICE_ESC_Q && at < bits && get_bit(stream, at)) {
            q++;
            at++;
        }
        if (q < CRS_RICE_ESC_Q) {
            if (at >= bits)
                break;
            at++;
            width = context->k;
        } else {
            width = 16;
        }
        if (at + width > bits) {
            at = start;
            break;
        }
        for (int j = 0; j < width; j++)
            u |= (uint32_t)get_bit(stream, at + j) << j;
        at += width;
        if (q < CRS_RICE_ESC_Q)
            u |= q << context->k;
        else if (context->k < 16 && (u >> context->k) < CRS_RICE_ESC_Q)
            return -1; /* an escape for a value with a short code never comes from the encoder */

        coef[c][b][order->index[i]] = (u & 1) ? -(int)((u + 1) >> 1) : (int)(u >> 1);
        valid[c][b][order->index[i]] = 1;
        context_add(context, u);
        decoded++;
    }
    return decoded;
}

/* 9/7 fixed point */

enum { Q_ALPHA = -25987, Q_BETA = -27777, Q_GAMMA = 28931, Q_DELTA = 29066, Q_K = 20155, Q_INV_K = 26637 };
enum { S_ALPHA = 14, S_BETA = 19, S_GAMMA = 15, S_DELTA = 16, S_K = 14, S_INV_K = 15 };
#define FRACTION 9

static int64_t product(int64_t v, int mantissa, int shift)
{
    return (v * mantissa + ((int64_t)1 << (shift - 1))) >> shift;
}

static void lift97(const int64_t *x, int n, int64_t *low, int64_t *high)
{
    int half = n / 2;
    int64_t d[CRS_W_MAX / 2];
    int64_t s[CRS_W_MAX / 2];

    for (int i = 0; i < half; i++) {
        int64_t right = 2 * i + 2 < n ? x[2 * i + 2] : x[n - 2];
        d[i] = x[2 * i + 1] + product(x[2 * i] + right, Q_ALPHA, S_ALPHA);
    }
    for (int i = 0; i < half; i++)
        s[i] = x[2 * i] + product((i > 0 ? d[i - 1] : d[0]) + d[i], Q_BETA, S_BETA);
    for (int i = 0; i < half; i++)
        d[i] = d[i] + product(s[i] + (i + 1 < half ? s[i + 1] : s[half - 1]), Q_GAMMA, S_GAMMA);
    for (int i = 0; i < half; i++)
        s[i] = s[i] + product((i > 0 ? d[i - 1] : d[0]) + d[i], Q_DELTA, S_DELTA);
    memcpy(low, s, sizeof(int64_t) * half);
    memcpy(high, d, sizeof(int64_t) * half);
}

void crs_dwt97_forward(const int *x, int w, int *coef[CRS_BANDS], int32_t *fine[CRS_BANDS])
{
    int64_t work[CRS_W_MAX];
    int64_t low[CRS_W_MAX / 2];
    int64_t high[CRS_W_MAX / 2];
    int n = w;

    for (int i = 0; i < w; i++)
        work[i] = (int64_t)x[i] * ((int64_t)1 << FRACTION);
    for (int level = 0; level < CRS_LEVELS; level++) {
        lift97(work, n, low, high);
        n /= 2;
        for (int i = 0; i < n; i++) {
            if (coef[level])
                coef[level][i] = (int)product(high[i], Q_K, FRACTION + S_K);
            if (fine[level])
                fine[level][i] = (int32_t)product(high[i], Q_K, FRACTION - CRS_FINE_FRACTION + S_K);
        }
        if (level < CRS_LEVELS - 1) {
            for (int i = 0; i < n; i++)
                work[i] = product(low[i], Q_INV_K, S_INV_K);
        } else {
            for (int i = 0; i < n; i++) {
                if (coef[CRS_BAND_A5])
                    coef[CRS_BAND_A5][i] = (int)product(low[i], Q_INV_K, FRACTION + S_INV_K);
                if (fine[CRS_BAND_A5])
                    fine[CRS_BAND_A5][i] =
                        (int32_t)product(low[i], Q_INV_K, FRACTION - CRS_FINE_FRACTION_A5 + S_INV_K);
            }
        }
    }
}

int crs_fine_fraction(int band) { return band == CRS_BAND_A5 ? CRS_FINE_FRACTION_A5 : CRS_FINE_FRACTION; }

/* energy squares; fraction bits per band keep a channel's band sum exact in 48 bits at W = 2048 */

int crs_energy_fraction(int band)
{
    static const int fraction[CRS_BANDS] = {4, 5, 5, 6, 6, 7};
    return fraction[band];
}

int64_t crs_energy_square(int band, int32_t fine)
{
    int drop = 2 * (crs_fine_fraction(band) - crs_energy_fraction(band));
    return ((int64_t)fine * fine + ((int64_t)1 << (drop - 1))) >> drop;
}

int crs_energy_shift(int band) { return 2 * (CRS_ENERGY_FRACTION - crs_energy_fraction(band)); }

/* log2 */

int crs_log2_table(int i)
{
    return (int)lround(256.0 * log2(1.0 + (i + 0.5) / 256.0));
}

int crs_log2_q8(uint64_t e)
{
    int n = 63;
    int i;

    if (e == 0)
        return 0;
    while (!((e >> n) & 1))
        n--;
    i = n >= 8 ? (int)((e >> (n - 8)) & 0xFF) : (int)((e << (8 - n)) & 0xFF);
    return 256 * n + crs_log2_table(i);
}

/* trees */

static int sign16(uint64_t v)
{
    return (int)(int16_t)(uint16_t)(v & 0xFFFF);
}

void crs_tree_eval(const crs_bank_t *bank, int trees, int classes, const int16_t features[CRS_FEATURES],
                   crs_tree_result_t *result)
{
    int best = 0;
    int second = -1;

    /* sizes outside the ranges software may write are walked at the nearest limit */
    trees = trees > CRS_TREES ? CRS_TREES : trees;
    classes = classes < 2 ? 2 : (classes > CRS_CLASSES ? CRS_CLASSES : classes);
    memset(result, 0, sizeof *result);
    result->no_bank = trees == 0 || bank->bad;
    for (int t = 0; t < trees && !bank->bad; t++) {
        int node = bank->roots[t] & (CRS_NODES - 1);
        int reached = 0;

        /* an uncorrectable root entry or node word ends the tree with no score */
        if (bank->root_ue[t]) {
            result->bank_ue = 1;
            continue;
        }
        for (int depth = 0; depth < CRS_DEPTH; depth++) {
            uint64_t word = bank->nodes[node];
            if (bank->node_ue[node]) {
                result->bank_ue = 1;
                reached = 1;
                break;
            }
            if ((word >> 55) & 1) {
                result->scores[(word >> 52) & 7] += sign16(word);
                reached = 1;
                break;
            }
            if (features[(word >> 49) & 63] < sign16(word >> 33))
                node = (int)((word >> 13) & 0x1FFF);
            else
                node = (int)(word & 0x1FFF);
        }
        if (!reached)
            result->malformed = 1;
    }

    for (int c = 1; c < classes; c++)
        if (result->scores[c] > result->scores[best])
            best = c;
    for (int c = 0; c < classes; c++)
        if (c != best && (second < 0 || result->scores[c] > result->scores[second]))
            second = c;
    result->margin = result->scores[best] - result->scores[second];
    result->cls = result->no_bank || result->malformed || result->bank_ue ? CRS_CLASS_NONE : best;
}

/* time-domain features */

void crs_features_time(const int16_t *x, int w, const uint64_t thr[CRS_CHANNELS], int16_t features[CRS_FEATURES])
{
    int peak[CRS_CHANNELS];
    int peak_frame[CRS_CHANNELS];
    int first[CRS_CHANNELS];
    int last[CRS_CHANNELS];
    int clips = 0;
    int order[CRS_CHANNELS];
    int arrived = 0;
    int top = 0;

    memset(features, 0, sizeof(int16_t) * CRS_FEATURES);
    for (int c = 0; c < CRS_CHANNELS; c++) {
        peak[c] = 0;
        peak_frame[c] = 0;
        first[c] = -1;
        last[c] = -1;
    }

    for (int k = 0; k < w; k++) {
        for (int c = 0; c < CRS_CHANNELS; c++) {
            int z = x[k * CRS_CHANNELS + c];
            int magnitude = z < 0 ? -z : z;
            uint64_t energy = (uint64_t)((int64_t)z * z) << 12;

            if (magnitude > peak[c]) {
                peak[c] = magnitude;
                peak_frame[c] = k;
            }
            if (energy > thr[c]) {
                if (first[c] < 0)
                    first[c] = k;
                last[c] = k;
            }
            if (z == -8192 || z == 8191)
                clips++;
        }
    }

    for (int c = 0; c < CRS_CHANNELS; c++) {
        features[c] = (int16_t)peak[c];
        features[16 + c] = (int16_t)first[c];
        features[40 + c] = (int16_t)(first[c] < 0 ? 0 : last[c] - first[c] + 1);
        if (peak[c] > peak[top])
            top = c;
    }

    /* arrival order, stable on channel number */
    for (int c = 0; c < CRS_CHANNELS; c++) {
        if (first[c] < 0)
            continue;
        int at = arrived++;
        while (at > 0 && first[order[at - 1]] > first[c]) {
            order[at] = order[at - 1];
            at--;
        }
        order[at] = c;
    }
    for (int i = 0; i < 4; i++)
        features[32 + i] = (int16_t)(i < arrived ? order[i] : -1);
    features[36] = (int16_t)(arrived ? first[order[arrived - 1]] - first[order[0]] : 0);
    features[37] = (int16_t)arrived;
    features[38] = (int16_t)(clips > 32767 ? 32767 : clips);
    features[39] = (int16_t)(first[top] < 0 ? -1 : peak_frame[top] - first[top]);
    features[63] = (int16_t)top;
}
