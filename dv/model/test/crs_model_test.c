#include <math.h>
#include <stdarg.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "../crs_model.h"

static int failures;
static long checks;

static void expect(int condition, const char *format, ...)
{
    va_list args;

    checks++;
    if (condition)
        return;
    if (failures < 20) {
        va_start(args, format);
        printf("  mismatch: ");
        vprintf(format, args);
        printf("\n");
        va_end(args);
    }
    failures++;
}

static uint64_t rng_state = 0x9E3779B97F4A7C15ull;

static uint64_t next_random(void)
{
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state;
}

static int random_range(int low, int high)
{
    return low + (int)(next_random() % (uint64_t)(high - low + 1));
}

/* window shapes that reach the coefficient bounds and every Rice branch */
static void fill_window(int *x, int w, int shape)
{
    for (int k = 0; k < w; k++) {
        switch (shape) {
        case 0:
            x[k] = random_range(-8192, 8191);
            break;
        case 1:
            x[k] = (k & 1) ? 8191 : -8192;
            break;
        case 2:
            x[k] = ((k >> 1) & 1) ? 8191 : -8192;
            break;
        case 3:
            x[k] = random_range(-3, 3);
            break;
        case 4:
            x[k] = k < w / 2 ? 8191 : -8192;
            break;
        default:
            x[k] = (int)(3000.0 * sin(k * 0.3) * exp(-k / 300.0)) + random_range(-20, 20);
            break;
        }
    }
}

/* 5/3 round trip */

static void test_dwt53_round_trip(void)
{
    int x[CRS_W_MAX];
    int y[CRS_W_MAX];
    int storage[CRS_W_MAX];
    int *coef[CRS_BANDS];
    int largest = 0;

    for (int w = CRS_W_MIN; w <= CRS_W_MAX; w += 32) {
        int offset = 0;
        for (int b = 0; b < CRS_BANDS; b++) {
            coef[b] = storage + offset;
            offset += crs_band_length(w, b);
        }
        expect(offset == w, "W %d band lengths sum to %d", w, offset);
        for (int shape = 0; shape < 6; shape++) {
            fill_window(x, w, shape);
            crs_dwt53_forward(x, w, coef);
            for (int i = 0; i < w; i++)
                largest = abs(storage[i]) > largest ? abs(storage[i]) : largest;
            crs_dwt53_inverse(coef, w, y);
            expect(memcmp(x, y, sizeof(int) * w) == 0, "W %d shape %d inverse differs", w, shape);
        }
    }
    expect(largest < 23100, "5/3 coefficient %d outside the stated bound", largest);
}

/* schedule */

static void test_schedule(void)
{
    static int16_t channel[CRS_CHANNELS * CRS_W_MAX];
    static int8_t band[CRS_CHANNELS * CRS_W_MAX];
    static int16_t index[CRS_CHANNELS * CRS_W_MAX];

    for (int w = CRS_W_MIN; w <= CRS_W_MAX; w += 32) {
        int last_frame;
        int last_channel;
        int count = crs_schedule(w, channel, band, index, &last_frame, &last_channel);
        int seen[CRS_CHANNELS][CRS_BANDS];
        int ordered = 1;

        memset(seen, 0, sizeof seen);
        for (int i = 0; i < count; i++) {
            if (index[i] != seen[channel[i]][band[i]])
                ordered = 0;
            seen[channel[i]][band[i]]++;
        }
        expect(count == CRS_CHANNELS * w, "W %d stream holds %d coefficients", w, count);
        expect(ordered, "W %d coefficients of a band are out of index order", w);
        for (int c = 0; c < CRS_CHANNELS; c++)
            for (int b = 0; b < CRS_BANDS; b++)
                expect(seen[c][b] == crs_band_length(w, b), "W %d channel %d band %d has %d coefficients", w, c,
                       b, seen[c][b]);
        expect(last_frame == w + CRS_SCHED_EXTRA && last_channel == 15, "W %d last output in slot (%d, %d)", w,
               last_frame, last_channel);
        expect(band[count - 1] == CRS_BAND_A5 && band[count - 2] == CRS_BAND_D5 && channel[count - 1] == 15,
               "W %d stream does not end with channel 15 D5 then A5", w);
    }
}

/* rice */

static void test_rice_k_rule(void)
{
    expect(crs_rice_k_next(0) == 0 && crs_rice_k_next(31) == 0, "k for sums below 32");
    for (int top = 5; top < 22; top++) {
        int expected = top - 5 < 15 ? top - 5 : 15;
        uint32_t low = 1u << top;
        uint32_t high = (2u << top) - 1;
        expect(crs_rice_k_next(low) == expected && crs_rice_k_next(high) == expected, "k for sums 2^%d", top);
    }
}

static void test_rice_round_trip(void)
{
    static int storage[CRS_CHANNELS][CRS_W_MAX];
    static int decoded_storage[CRS_CHANNELS][CRS_W_MAX];
    static uint8_t valid_storage[CRS_CHANNELS][CRS_W_MAX];
    static uint64_t stream[CRS_CHANNELS * CRS_W_MAX / 2 + 1];
    int *coef[CRS_CHANNELS][CRS_BANDS];
    int *decoded[CRS_CHANNELS][CRS_BANDS];
    uint8_t *valid[CRS_CHANNELS][CRS_BANDS];
    int k_seen[16] = {0};
    int escapes = 0;

    for (int round = 0; round < 40; round++) {
        int w = round < 17 ? CRS_W_MIN + 32 * 7 * (round % 9) : CRS_W_MIN + 32 * random_range(0, 56);
        int64_t bits;
        int count;

        for (int c = 0; c < CRS_CHANNELS; c++) {
            int offset = 0;
            for (int b = 0; b < CRS_BANDS; b++) {
                coef[c][b] = storage[c] + offset;
                decoded[c][b] = decoded_storage[c] + offset;
                valid[c][b] = valid_storage[c] + offset;
                offset += crs_band_length(w, b);
            }
            /* each channel gets its own magnitude so that contexts settle on every k */
            for (int i = 0; i < w; i++) {
                int scale = (c + round) % 17;
                int magnitude = scale >= 16 ? 32767 : (1 << scale) - 1;
                int v = random_range(-magnitude, magnitude);
                if (random_range(0, 200) == 0)
                    v = random_range(0, 1) ? 32767 : -32768;
                storage[c][i] = v;
            }
        }

        bits = crs_rice_encode(w, coef, stream);
        count = crs_rice_decode(w, stream, bits, decoded, valid);
        expect(count == CRS_CHANNELS * w, "round %d decoded %d of %d", round, count, CRS_CHANNELS * w);
        for (int c = 0; c < CRS_CHANNELS; c++)
            expect(memcmp(storage[c], decoded_storage[c], sizeof(int) * w) == 0, "round %d channel %d differs",
                   round, c);

        /* tally the k values and escapes the encoder used, by replaying the rule */
        for (int c = 0; c < CRS_CHANNELS; c++) {
            for (int b = 0; b < CRS_BANDS; b++) {
                int k = CRS_RICE_K_INIT;
                uint32_t sum = 0;
                for (int i = 0; i < crs_band_length(w, b); i++) {
                    int v = coef[c][b][i];
                    uint32_t u = v >= 0 ? 2u * (uint32_t)v : (uint32_t)(-2 * v - 1);
                    k_seen[k]++;
                    escapes += (u >> k) >= CRS_RICE_ESC_Q;
                    sum += u;
                    if (i % CRS_RICE_BLOCK == CRS_RICE_BLOCK - 1) {
                        k = crs_rice_k_next(sum);
                        sum = 0;
                    }
                }
            }
        }

        /* a prefix in whole words decodes to a prefix of the stream */
        if (round % 4 == 0) {
            int words = (int)((bits + 63) / 64);
            int cut = words / 3;
            int prefix = crs_rice_decode(w, stream, (int64_t)cut * 64, decoded, valid);
            int64_t used = 0;
            expect(prefix > 0 && prefix < CRS_CHANNELS * w, "round %d prefix decoded %d", round, prefix);
            for (int c = 0; c < CRS_CHANNELS; c++)
                for (int b = 0; b < CRS_BANDS; b++)
                    for (int i = 0; i < crs_band_length(w, b); i++)
                        if (valid[c][b][i]) {
                            used++;
                            expect(decoded[c][b][i] == coef[c][b][i], "prefix value differs");
                        }
            expect(used == prefix, "prefix marks %lld values, decoded %d", (long long)used, prefix);
        }
    }
    for (int k = 0; k < 16; k++)
        expect(k_seen[k] > 0, "no block coded with k = %d", k);
    expect(escapes > 0, "no escape code exercised");
}

/* log2 */

static void test_log2(void)
{
    double worst = 0.0;
    double worst_ratio = 0.0;

    expect(crs_log2_q8(0) == 0, "L(0) is %d", crs_log2_q8(0));
    for (int n = 0; n < 56; n++) {
        for (int i = 0; i < 256; i++) {
            for (int tail = 0; tail < 3; tail++) {
                uint64_t e = ((uint64_t)1 << n) | (n >= 8 ? (uint64_t)i << (n - 8) : ((uint64_t)i >> (8 - n)));
                if (n > 8 && tail == 1)
                    e |= ((uint64_t)1 << (n - 8)) - 1;
                if (n > 8 && tail == 2)
                    e |= next_random() & (((uint64_t)1 << (n - 8)) - 1);
                double error = fabs(crs_log2_q8(e) / 256.0 - log2((double)e));
                worst = error > worst ? error : worst;
            }
        }
    }
    expect(worst < 1.0 / 128, "log2 error %.6f reaches 1/128", worst);
    for (int i = 0; i < 200000; i++) {
        uint64_t a = (next_random() >> random_range(12, 63)) + 1;
        uint64_t b = (next_random() >> random_range(12, 63)) + 1;
        double ratio = (crs_log2_q8(a) - crs_log2_q8(b)) / 256.0 - (log2((double)a) - log2((double)b));
        worst_ratio = fabs(ratio) > worst_ratio ? fabs(ratio) : worst_ratio;
    }
    expect(worst_ratio < 1.0 / 64, "log2 ratio error %.6f reaches 1/64", worst_ratio);
    {
        double pair = (crs_log2_q8(1912838) - crs_log2_q8(1081343)) / 256.0 - log2(1912838.0 / 1081343.0);
        expect(fabs(pair) < 1.0 / 64, "ratio of the energies 1,912,838 and 1,081,343 is off by %.5f", pair);
    }
    printf("  log2 worst error %.5f, ratio %.5f\n", worst, worst_ratio);
}

/* 9/7 against float lifting */

static const double ALPHA = -1.586134342059924, BETA = -0.052980118572961, GAMMA = 0.882911075530934,
                    DELTA = 0.443506852043971, KAPPA = 1.230174104914001;

static void float97(const double *input, int n, double *low, double *high)
{
    int half = n / 2;
    double x[CRS_W_MAX];

    memcpy(x, input, sizeof(double) * n);
    for (int i = 0; i < half; i++)
        x[2 * i + 1] += ALPHA * (x[2 * i] + (2 * i + 2 < n ? x[2 * i + 2] : x[n - 2]));
    for (int i = 0; i < half; i++)
        x[2 * i] += BETA * ((i > 0 ? x[2 * i - 1] : x[1]) + x[2 * i + 1]);
    for (int i = 0; i < half; i++)
        x[2 * i + 1] += GAMMA * (x[2 * i] + (2 * i + 2 < n ? x[2 * i + 2] : x[n - 2]));
    for (int i = 0; i < half; i++)
        x[2 * i] += DELTA * ((i > 0 ? x[2 * i - 1] : x[1]) + x[2 * i + 1]);
    for (int i = 0; i < half; i++) {
        low[i] = x[2 * i] / KAPPA;
        high[i] = x[2 * i + 1] * KAPPA;
    }
}

static void test_dwt97_against_float(void)
{
    int x[CRS_W_MAX];
    int storage[CRS_W_MAX];
    int32_t fine_storage[CRS_W_MAX];
    int *coef[CRS_BANDS];
    int32_t *fine[CRS_BANDS];
    double worst[CRS_BANDS] = {0};
    double worst_fine = 0.0;
    int largest = 0;
    int32_t largest_fine = 0;
    uint64_t largest_sum = 0;

    for (int w = CRS_W_MIN; w <= CRS_W_MAX; w += 32) {
        int offset = 0;
        for (int b = 0; b < CRS_BANDS; b++) {
            coef[b] = storage + offset;
            fine[b] = fine_storage + offset;
            offset += crs_band_length(w, b);
        }
        for (int shape = 0; shape < 6; shape++) {
            double level[CRS_W_MAX];
            double low[CRS_W_MAX / 2];
            double high[CRS_W_MAX / 2];
            int n = w;

            fill_window(x, w, shape);
            crs_dwt97_forward(x, w, coef, fine);
            for (int b = 0; b < CRS_BANDS; b++) {
                uint64_t sum = 0;
                for (int i = 0; i < crs_band_length(w, b); i++) {
                    largest_fine = abs(fine[b][i]) > largest_fine ? abs(fine[b][i]) : largest_fine;
                    sum += (uint64_t)crs_energy_square(b, fine[b][i]);
                }
                largest_sum = sum > largest_sum ? sum : largest_sum;
            }
            for (int k = 0; k < w; k++)
                level[k] = x[k];
            for (int j = 0; j < CRS_LEVELS; j++) {
                float97(level, n, low, high);
                n /= 2;
                for (int i = 0; i < n; i++) {
                    double error = fabs(coef[j][i] - high[i]);
                    worst[j] = error > worst[j] ? error : worst[j];
                    error = fabs(fine[j][i] / (double)(1 << CRS_FINE_FRACTION) - high[i]);
                    worst_fine = error > worst_fine ? error : worst_fine;
                    largest = abs(coef[j][i]) > largest ? abs(coef[j][i]) : largest;
                }
                memcpy(level, low, sizeof(double) * n);
            }
            for (int i = 0; i < n; i++) {
                double error = fabs(coef[CRS_BAND_A5][i] - low[i]);
                worst[CRS_BAND_A5] = error > worst[CRS_BAND_A5] ? error : worst[CRS_BAND_A5];
                error = fabs(fine[CRS_BAND_A5][i] / (double)(1 << CRS_FINE_FRACTION_A5) - low[i]);
                worst_fine = error > worst_fine ? error : worst_fine;
                largest = abs(coef[CRS_BAND_A5][i]) > largest ? abs(coef[CRS_BAND_A5][i]) : largest;
            }
        }
    }
    for (int b = 0; b < CRS_BANDS; b++)
        expect(worst[b] <= 2.0, "9/7 band %d error %.3f LSB", b, worst[b]);
    expect(worst_fine <= 2.0, "9/7 fine copy error %.3f LSB", worst_fine);
    expect(largest < 32768, "9/7 coefficient %d outside 16 bits", largest);
    expect(largest_fine < 2760000, "fine value %d past its bound", (int)largest_fine);
    expect(largest_sum < ((uint64_t)1 << 48), "band energy of one channel past 48 bits");
    printf("  fine values: largest %d, largest band sum of one channel 2^%.2f\n", (int)largest_fine,
           log2((double)largest_sum));
    printf("  9/7 worst error D1..A5: %.3f %.3f %.3f %.3f %.3f %.3f LSB, largest %d\n", worst[0], worst[1], worst[2],
           worst[3], worst[4], worst[5], largest);
}

/* conditioning against the formulas written out in wide arithmetic */

static void test_conditioning(void)
{
    int x_prev = 0;
    int32_t acc = 0;
    int64_t acc_wide = 0;
    int previous = 0;

    for (int i = 0; i < 200000; i++) {
        int hp = 2 + i / 20000 % 14;
        int gain = (i % 7 == 0) ? 4095 : random_range(0, 4095);
        int x = i % 50 == 0 ? (random_range(0, 1) ? 8191 : -8192) : random_range(-8192, 8191);
        int z = crs_condition(x, &x_prev, &acc, hp, gain);
        int64_t next = acc_wide - (int64_t)floor((double)acc_wide / (1 << hp)) + (int64_t)(x - previous) * 256;
        int64_t y;
        int64_t expected;

        next = next > 8388607 ? 8388607 : (next < -8388608 ? -8388608 : next);
        acc_wide = next;
        y = (int64_t)floor(next / 256.0);
        expected = (int64_t)floor((y * gain + 512) / 1024.0);
        expected = expected > 8191 ? 8191 : (expected < -8192 ? -8192 : expected);
        if (x == 8191 || x == -8192)
            expected = x;
        previous = x;
        expect(z == expected && acc == acc_wide, "sample %d: z %d expected %lld", i, z, (long long)expected);
    }
    expect(crs_ms_update(256, 0, 12, 256) == 256, "mean square floor");
    expect(crs_ms_update(0, 100, 4, 0) == 10000, "mean square step with shift 4");
    expect(crs_ms_update(1u << 30, 0, 4, 256) == (1u << 30) - (1u << 26), "mean square decay");
}

/* frame rules, hand-worked from the frame rules and their example */

typedef struct {
    crs_model_t *m;
    int64_t cycle;
    int x_prev[CRS_CHANNELS];
    int32_t acc[CRS_CHANNELS];
    int value[CRS_CHANNELS];
} frame_bench_t;

static int word_value(int channel, int number)
{
    return 100 * channel + 7 * number;
}

static void send(frame_bench_t *bench, int channel, int number, int accepted)
{
    crs_model_adc_word(bench->m, bench->cycle++, channel, word_value(channel, number));
    if (accepted)
        bench->value[channel] = crs_condition(word_value(channel, number), &bench->x_prev[channel],
                                              &bench->acc[channel], 10, 1024);
}

static void send_frame(frame_bench_t *bench, int number)
{
    for (int c = 0; c < CRS_CHANNELS; c++)
        send(bench, c, number, 1);
}

static void expect_frame(frame_bench_t *bench, int64_t seq, const int *values, int error, const char *name)
{
    for (int c = 0; c < CRS_CHANNELS; c++) {
        int frame_error;
        int seen = crs_model_frame_sample(bench->m, seq, c, &frame_error);
        expect(seen == values[c], "%s: frame %lld channel %d holds %d, expected %d", name, (long long)seq, c, seen,
               values[c]);
        if (c == 0)
            expect(frame_error == error, "%s: frame %lld error flag %d", name, (long long)seq, frame_error);
    }
}

static void test_frame_rules(void)
{
    frame_bench_t bench;
    int snapshot[CRS_CHANNELS];
    uint32_t errors;

    memset(&bench, 0, sizeof bench);
    bench.m = crs_model_create(0);
    crs_model_reset_end(bench.m, 0);
    bench.cycle = 10;

    /* frames 0 and 1 complete */
    send_frame(&bench, 0);
    send_frame(&bench, 1);
    memcpy(snapshot, bench.value, sizeof snapshot);

    /* lost channel-0 word: tags 14, 15, 1, 2, ... start frame 3 at tag 1 */
    send_frame(&bench, 2);
    expect_frame(&bench, 1, snapshot, 0, "complete frame");
    memcpy(snapshot, bench.value, sizeof snapshot);
    for (int c = 1; c < CRS_CHANNELS; c++)
        send(&bench, c, 3, 1);
    send(&bench, 0, 4, 1);
    {
        int expected[CRS_CHANNELS];
        memcpy(expected, bench.value, sizeof expected);
        expected[0] = snapshot[0];
        expect_frame(&bench, 3, expected, 1, "lost channel-0 word");
        expect(crs_model_time(bench.m) == 5, "time after five frame starts is %llu",
               (unsigned long long)crs_model_time(bench.m));
    }
    for (int c = 1; c < CRS_CHANNELS; c++)
        send(&bench, c, 4, 1);

    /* lost channel-15 word: frame 5 has tags 0 to 14 */
    memcpy(snapshot, bench.value, sizeof snapshot);
    for (int c = 0; c < 15; c++)
        send(&bench, c, 5, 1);
    send(&bench, 0, 6, 1);
    {
        int expected[CRS_CHANNELS];
        memcpy(expected, bench.value, sizeof expected);
        for (int c = 0; c < 15; c++)
            expected[c] = crs_model_frame_sample(bench.m, 5, c, &(int){0});
        expected[15] = snapshot[15];
        expect_frame(&bench, 5, expected, 1, "lost channel-15 word");
    }
    for (int c = 1; c < CRS_CHANNELS; c++)
        send(&bench, c, 6, 1);

    /* duplicate tag: 0, 1, 2, 2, 3, ..., 15. The second 2 is discarded but
     * counts, so the tag-15 word is the 17th and starts frame 8 alone */
    for (int c = 0; c < 3; c++)
        send(&bench, c, 7, 1);
    send(&bench, 2, 70, 0);
    for (int c = 3; c < 15; c++)
        send(&bench, c, 7, 1);
    memcpy(snapshot, bench.value, sizeof snapshot);
    send(&bench, 15, 7, 1);
    expect_frame(&bench, 7, snapshot, 1, "duplicate tag, short frame");
    memcpy(snapshot, bench.value, sizeof snapshot);
    send(&bench, 0, 8, 1);
    expect_frame(&bench, 8, snapshot, 1, "duplicate tag, frame of the 17th word");
    expect(crs_model_time(bench.m) == 10, "duplicate tag: time %llu after ten frame starts",
           (unsigned long long)crs_model_time(bench.m));
    for (int c = 1; c < CRS_CHANNELS; c++)
        send(&bench, c, 8, 1);

    /* lost channel-15 and channel-0 words of consecutive frames (tags 13, 14,
     * 1, 2, ..., 15, 0): the tag-1 word is discarded as the 16th word of frame
     * 10 and the tag-2 word starts frame 11 */
    for (int c = 0; c < 15; c++)
        send(&bench, c, 9, 1);
    memcpy(snapshot, bench.value, sizeof snapshot);
    send(&bench, 1, 10, 0);
    for (int c = 2; c < CRS_CHANNELS; c++)
        send(&bench, c, 10, 1);
    expect_frame(&bench, 10, snapshot, 1, "double loss, first frame");
    {
        int expected[CRS_CHANNELS];
        memcpy(expected, bench.value, sizeof expected);
        send_frame(&bench, 11);
        expect_frame(&bench, 11, expected, 1, "double loss, second frame");
    }
    expect(crs_model_frames(bench.m) == 12, "double loss: %lld closed frames", (long long)crs_model_frames(bench.m));
    expect(crs_model_time(bench.m) == 13, "double loss: time %llu after 13 frame starts",
           (unsigned long long)crs_model_time(bench.m));

    crs_model_counter(bench.m, CRS_CNT_FRAME_ERRORS, &errors);
    expect(errors == 6, "FRAME_ERRORS is %u", errors);
    crs_model_destroy(bench.m);
}

/* trees */

static uint64_t internal_node(int feature, int threshold, int left, int right)
{
    return ((uint64_t)feature << 49) | ((uint64_t)(uint16_t)threshold << 33) | ((uint64_t)left << 13) |
           (uint64_t)right;
}

static uint64_t leaf_node(int cls, int score)
{
    return ((uint64_t)1 << 55) | ((uint64_t)cls << 52) | (uint16_t)score;
}

static void test_trees(void)
{
    static crs_bank_t bank;
    int16_t features[CRS_FEATURES] = {0};
    crs_tree_result_t result;

    memset(&bank, 0, sizeof bank);
    bank.nodes[0] = internal_node(5, -3, 1, 2);
    bank.nodes[1] = leaf_node(1, 100);
    bank.nodes[2] = leaf_node(2, -7);
    bank.nodes[3] = leaf_node(0, 100);
    bank.roots[0] = 0;
    bank.roots[1] = 3;

    features[5] = -4;
    crs_tree_eval(&bank, 2, 3, features, &result);
    expect(result.cls == 0 && result.margin == 0 && result.scores[1] == 100, "tie goes to the lower class");
    features[5] = -3;
    crs_tree_eval(&bank, 2, 3, features, &result);
    expect(result.cls == 0 && result.margin == 100 && result.scores[2] == -7, "equal feature goes right");
    crs_tree_eval(&bank, 1, 3, features, &result);
    expect(result.cls == 0 && result.margin == 0 && result.scores[2] == -7, "negative score, margin %d",
           result.margin);
    features[5] = -4;
    crs_tree_eval(&bank, 1, 3, features, &result);
    expect(result.cls == 1 && result.margin == 100, "one tree to class 1, margin %d", result.margin);
    features[5] = -3;

    /* a chain of eight internal nodes is malformed, seven and a leaf is not */
    for (int i = 0; i < 8; i++)
        bank.nodes[100 + i] = internal_node(0, 0, 101 + i, 101 + i);
    bank.nodes[108] = leaf_node(1, 5);
    bank.roots[2] = 100;
    bank.roots[3] = 101;
    crs_tree_eval(&bank, 3, 3, features, &result);
    expect(result.malformed && result.cls == CRS_CLASS_NONE, "eight internal nodes not malformed");
    bank.roots[2] = 101;
    crs_tree_eval(&bank, 3, 3, features, &result);
    expect(!result.malformed && result.scores[1] == 5, "seven internal nodes and a leaf");
    crs_tree_eval(&bank, 0, 3, features, &result);
    expect(result.no_bank && result.cls == CRS_CLASS_NONE, "empty bank classified");
}

/* features */

static void test_features(void)
{
    static int16_t x[256 * CRS_CHANNELS];
    uint64_t thr[CRS_CHANNELS];
    int16_t f[CRS_FEATURES];

    memset(x, 0, sizeof x);
    for (int c = 0; c < CRS_CHANNELS; c++)
        thr[c] = (uint64_t)100 * 100 << 12;
    x[10 * 16 + 3] = 101;
    x[20 * 16 + 3] = -500;
    x[30 * 16 + 3] = 500;
    x[12 * 16 + 7] = 200;
    x[10 * 16 + 1] = 8191;
    x[11 * 16 + 1] = -8192;
    x[5 * 16 + 9] = 100;
    crs_features_time(x, 256, thr, f);
    expect(f[3] == 500 && f[1] == 8192 && f[7] == 200 && f[9] == 100, "peaks");
    expect(f[16 + 3] == 10 && f[16 + 7] == 12 && f[16 + 1] == 10 && f[16 + 9] == -1, "arrivals");
    expect(f[32] == 1 && f[33] == 3 && f[34] == 7 && f[35] == -1, "order %d %d %d %d", f[32], f[33], f[34], f[35]);
    expect(f[36] == 2 && f[37] == 3 && f[38] == 2, "spread, hits, clips");
    expect(f[39] == 1 && f[63] == 1, "rise time %d and peak channel %d", f[39], f[63]);
    expect(f[40 + 3] == 21 && f[40 + 1] == 2 && f[40 + 9] == 0, "durations");
}

/* events: one trigger through the transaction interface */

static void test_event_flow(void)
{
    crs_model_t *m = crs_model_create(1);
    int64_t cycle = 0;
    uint64_t desc[32];
    uint64_t care[32];
    int outcome;
    int compared;

    crs_model_reset_end(m, 0);
    crs_model_write_register(m, 5, 0x040, (256u << 16) | 512, 0xF, -1);
    crs_model_write_register(m, 6, 0x044, 300, 0xF, -1);
    crs_model_write_register(m, 7, 0x00C, 1, 0xF, -1);
    crs_model_write_register(m, 8, 0x008, 3, 0xF, -1);
    cycle = 20;
    for (int f = 0; f < 3000; f++) {
        for (int c = 0; c < CRS_CHANNELS; c++) {
            int x = (int)(next_random() % 7) - 3;
            if ((f == 1500 || f == 1600) && c < 3)
                x = 3000;
            crs_model_adc_word(m, cycle++, c, x);
        }
    }
    expect(crs_model_trigger_count(m) == 1, "%d triggers, expected 1 (the second impact is in hold-off)",
           crs_model_trigger_count(m));
    expect(crs_model_generation(m) == 1, "generation %d after one commit", crs_model_generation(m));
    expect(crs_model_expected_descriptor(m, 0, desc, care, &outcome) == 1, "event not complete");
    expect(outcome == CRS_OUTCOME_SLOT, "outcome %d", outcome);
    expect((desc[1] & 0xFFFFFFFFFFFFull) == 1501 && ((desc[1] >> 48) & 255) == 1, "timestamp and generation");
    expect((desc[2] & 0xFFF) == 512 && ((desc[2] >> 16) & 0x7FF) == 256, "window and pretrigger");
    expect(((desc[0] >> 16) & (1u << CRS_DFLAG_RETRIGGER)) != 0, "hold-off retrigger flag");
    expect((desc[3] & 0xFFFF) == 3, "hit mask %llx", (unsigned long long)(desc[3] & 0xFFFF));
    expect(crs_model_window_sample(m, 0, 256, 0) > 2900 && crs_model_window_sample(m, 0, 255, 0) < 100,
           "first hit at the pretrigger frame");

    /* the model's own stream decodes back to its window */
    {
        int words = 0;
        int64_t bits = 0;
        uint64_t word;
        crs_model_payload_size(m, 0, &words, &bits);
        desc[4] = (uint64_t)words * 8 << 32;
        for (int i = 0; i < words; i++) {
            crs_model_stream_word(m, 0, i, &word);
            expect(crs_model_check_payload_word(m, 0, i, word) == 0, "payload word %d", i);
        }
        expect(crs_model_decode_check(m, 0, &compared) == 0 && compared == 512 * 16, "decode of own payload");
        expect(crs_model_check_descriptor(m, 0, desc, 0) == 0, "descriptor check of own descriptor");
    }
    crs_model_destroy(m);
}

/* an ABORTED record: each field the model's or 0, the flags and class fixed, a shorter payload TRUNCATED */
static void test_aborted(void)
{
    crs_model_t *m = crs_model_create(1);
    int64_t cycle = 20;
    uint64_t desc[32];
    uint64_t care[32];
    uint64_t aborted[32];
    uint64_t bad[32];
    uint32_t needed = (1u << CRS_DFLAG_ABORTED) | (1u << CRS_DFLAG_WINDOW_UE) | (1u << CRS_DFLAG_UNCLASSIFIED);
    int outcome;
    int words = 0;
    int64_t bits = 0;

    crs_model_reset_end(m, 0);
    crs_model_write_register(m, 5, 0x040, (256u << 16) | 512, 0xF, -1);
    crs_model_write_register(m, 6, 0x044, 300, 0xF, -1);
    crs_model_write_register(m, 7, 0x00C, 1, 0xF, -1);
    crs_model_write_register(m, 8, 0x008, 3, 0xF, -1);
    for (int f = 0; f < 3000; f++)
        for (int c = 0; c < CRS_CHANNELS; c++)
            crs_model_adc_word(m, cycle++, c, f == 1500 && c < 3 ? 3000 : (int)(next_random() % 7) - 3);
    expect(crs_model_expected_descriptor(m, 0, desc, care, &outcome) == 1, "event not complete");
    crs_model_payload_size(m, 0, &words, &bits);

    /* ended before its result: no class fields, the second half of the features and payload not arrived */
    memcpy(aborted, desc, sizeof aborted);
    aborted[0] = (aborted[0] & ~(0xFFFFull << 16)) |
                 ((uint64_t)(((uint32_t)(desc[0] >> 16) & ~0xF0u) | needed |
                             (1u << CRS_DFLAG_TRUNCATED))
                  << 16);
    aborted[3] = (desc[3] & 0xFFFF) | (15ull << 16);
    for (int i = 6; i < 10; i++)
        aborted[i] = 0;
    for (int i = 18; i < 26; i++)
        aborted[i] = 0;
    aborted[4] = (uint64_t)(words / 2) * 8 << 32;
    expect(crs_model_check_descriptor(m, 0, aborted, CRS_ABORTED_FLAG) == 0, "ABORTED record refused");
    expect(crs_model_check_descriptor(m, 0, aborted, 0) != 0, "ABORTED record taken where no event may end");

    memcpy(bad, aborted, sizeof bad);
    bad[0] &= ~((uint64_t)(1u << CRS_DFLAG_WINDOW_UE) << 16);
    expect(crs_model_check_descriptor(m, 0, bad, CRS_ABORTED_FLAG) != 0, "ABORTED record without WINDOW_UE taken");
    memcpy(bad, aborted, sizeof bad);
    bad[0] &= ~((uint64_t)(1u << CRS_DFLAG_TRUNCATED) << 16);
    expect(crs_model_check_descriptor(m, 0, bad, CRS_ABORTED_FLAG) != 0, "short ABORTED payload without TRUNCATED");
    memcpy(bad, aborted, sizeof bad);
    bad[12] ^= 1ull << 20;
    expect(crs_model_check_descriptor(m, 0, bad, CRS_ABORTED_FLAG) != 0, "ABORTED record with a wrong feature");
    memcpy(bad, aborted, sizeof bad);
    bad[4] += 8;
    expect(crs_model_check_descriptor(m, 0, bad, CRS_ABORTED_FLAG) != 0, "ABORTED record with a moved start");
    memcpy(bad, aborted, sizeof bad);
    bad[3] = (bad[3] & ~(15ull << 16)) | (2ull << 16);
    expect(crs_model_check_descriptor(m, 0, bad, CRS_ABORTED_FLAG) != 0, "ABORTED record with a class");
    memcpy(bad, aborted, sizeof bad);
    bad[28] = 1;
    expect(crs_model_check_descriptor(m, 0, bad, CRS_ABORTED_FLAG) != 0, "ABORTED record with a reserved word");

    /* every field arrived and the whole payload written: not TRUNCATED */
    memcpy(aborted, desc, sizeof aborted);
    aborted[0] |= (uint64_t)needed << 16;
    aborted[3] = (desc[3] & ~(15ull << 16)) | (15ull << 16);
    aborted[4] = (uint64_t)words * 8 << 32;
    expect(crs_model_check_descriptor(m, 0, aborted, CRS_ABORTED_FLAG) == 0, "complete ABORTED record refused");
    crs_model_destroy(m);
}

/* directed event cases through the transaction interface */

#define CLASS_FLAGS_TEST                                                                                            \
    ((1u << CRS_DFLAG_UNCLASSIFIED) | (1u << CRS_DFLAG_MALFORMED) | (1u << CRS_DFLAG_NO_BANK) |                     \
     (1u << CRS_DFLAG_BANK_UE) | (1u << CRS_DFLAG_LOW_CONF))

typedef struct {
    crs_model_t *m;
    int64_t cycle;
    int64_t frame;
} event_bench_t;

static void bench_start(event_bench_t *bench)
{
    bench->m = crs_model_create(3);
    crs_model_reset_end(bench->m, 0);
    bench->cycle = 10;
    bench->frame = 0;
}

static int bench_write(event_bench_t *bench, uint32_t addr, uint32_t data)
{
    return crs_model_write_register(bench->m, bench->cycle++, addr, data, 0xF, -1);
}

/* frames of silence, or one frame with an impulse on the channels in mask */
static void bench_frames(event_bench_t *bench, int count, uint16_t mask, int value)
{
    for (int f = 0; f < count; f++) {
        for (int c = 0; c < CRS_CHANNELS; c++)
            crs_model_adc_word(bench->m, bench->cycle++, c, (mask >> c) & 1 ? value : 0);
        bench->frame++;
    }
}

static uint32_t bench_flags(event_bench_t *bench, int index)
{
    uint64_t desc[32];
    uint64_t care[32];
    int outcome;

    if (crs_model_expected_descriptor(bench->m, index, desc, care, &outcome) != 1)
        return 0xFFFFFFFF;
    return (uint32_t)(desc[0] >> 16) & 0xFFFF;
}

/* a record as a DUT would write it: the model's descriptor with the full payload */
static void own_record(event_bench_t *bench, int index, uint64_t desc[32])
{
    uint64_t care[32];
    int outcome;
    int words = 0;
    int64_t bits = 0;

    crs_model_expected_descriptor(bench->m, index, desc, care, &outcome);
    crs_model_payload_size(bench->m, index, &words, &bits);
    desc[4] = (desc[4] & 0xFFFFFFFF) | ((uint64_t)words * 8 << 32);
}

static void test_pretrigger_short(void)
{
    event_bench_t bench;
    uint64_t desc[32];
    uint64_t care[32];
    int outcome;

    bench_start(&bench);
    bench_write(&bench, 0x008, 3);
    bench.cycle = 10;
    bench_frames(&bench, 300, 0, 0);
    bench_frames(&bench, 1, 0x0003, 3000);
    bench_frames(&bench, 1100, 0, 0);
    expect(crs_model_trigger_count(bench.m) == 1, "%d triggers", crs_model_trigger_count(bench.m));
    expect(crs_model_expected_descriptor(bench.m, 0, desc, care, &outcome) == 1, "window not complete");
    /* frame 128 (first word at cycle 2,058) is the first 2,048 cycles after reset, and frame 127 came 16
     * cycles before it, so either may be the first written frame until a record says which */
    expect(((desc[2] >> 16) & 0x7FF) == 300 - 128 && !(care[2] & (0x7FFull << 16)),
           "pretrigger %d compared", (int)((desc[2] >> 16) & 0x7FF));
    expect((desc[0] >> 16) & (1u << CRS_DFLAG_PRETRIG_SHORT), "PRETRIG_SHORT missing");
    expect(crs_model_window_sample(bench.m, 0, 300 - 128, 1) > 2900, "impulse not at the pretrigger frame");
    desc[2] = (desc[2] & ~(0x7FFull << 16)) | ((uint64_t)(300 - 127) << 16);
    desc[4] = 0;
    crs_model_check_descriptor(bench.m, 0, desc, 0);
    own_record(&bench, 0, desc);
    expect(((desc[2] >> 16) & 0x7FF) == 300 - 127 && crs_model_window_sample(bench.m, 0, 300 - 127, 1) > 2900,
           "record with frame 127 first did not move the window start");
    expect(crs_model_check_descriptor(bench.m, 0, desc, 0) == 0, "settled record refused");
    expect((desc[1] & 0xFFFFFFFFFFFFull) == 301, "timestamp %llu", (unsigned long long)(desc[1] & 0xFFFFFF));
    crs_model_destroy(bench.m);
}

static void test_holdoff_before_p(void)
{
    event_bench_t bench;

    /* the reset configuration holds triggering off for P = 256 frames */
    bench_start(&bench);
    bench_write(&bench, 0x008, 3);
    bench.cycle = 2100;
    bench_frames(&bench, 200, 0, 0);
    bench_frames(&bench, 1, 0x00FF, 3000);
    bench_frames(&bench, 40, 0, 0);
    expect(crs_model_trigger_count(bench.m) == 0, "trigger inside the P frames after reset");
    crs_model_destroy(bench.m);
}

static void test_slots_and_drops(void)
{
    event_bench_t bench;
    uint32_t count;

    bench_start(&bench);
    bench_write(&bench, 0x040, (128u << 16) | 256);
    bench_write(&bench, 0x044, 16);
    bench_write(&bench, 0x048, (4u << 16) | 2);
    bench_write(&bench, 0x00C, 1);
    bench_write(&bench, 0x008, 3);
    bench_frames(&bench, 1000, 0, 0);
    /* each trigger has a second coincidence 5 frames later, inside its hold-off */
    for (int i = 0; i < 3; i++) {
        bench_frames(&bench, 1, 0x0003, 3000);
        bench_frames(&bench, 4, 0, 0);
        bench_frames(&bench, 1, 0x0003, 3000);
        bench_frames(&bench, 94, 0, 0);
    }
    expect(crs_model_trigger_count(bench.m) == 3, "%d triggers", crs_model_trigger_count(bench.m));
    {
        uint64_t desc[32], care[32];
        int outcome[3];
        for (int i = 0; i < 3; i++)
            crs_model_expected_descriptor(bench.m, i, desc, care, &outcome[i]);
        expect(outcome[0] == CRS_OUTCOME_SLOT && outcome[1] == CRS_OUTCOME_SLOT &&
                   outcome[2] == CRS_OUTCOME_DROP_SLOT,
               "outcomes %d %d %d", outcome[0], outcome[1], outcome[2]);
    }
    crs_model_counter(bench.m, CRS_CNT_DROP_SLOT, &count);
    expect(count == 1, "DROP_SLOT %u", count);
    crs_model_counter(bench.m, CRS_CNT_RETRIGGERS, &count);
    expect(count == 3, "RETRIGGERS %u", count);
    expect((bench_flags(&bench, 0) >> CRS_DFLAG_RETRIGGER) & 1, "RETRIGGER flag missing");

    /* a slot bank in use refuses writes until the record is written */
    expect(bench_write(&bench, 0x1C4, 7) == 2, "bank 0 ID write while in use");
    expect(bench_write(&bench, 0x1C4 + 16, 7) == 0, "bank 1 ID write while free");

    /* release, then a trigger well after it takes the slot */
    crs_model_slot_release(bench.m, bench.cycle, 0);
    bench_frames(&bench, 50, 0, 0);
    bench_frames(&bench, 1, 0x0003, 3000);
    bench_frames(&bench, 300, 0, 0);
    {
        uint64_t desc[32], care[32];
        int outcome;
        crs_model_expected_descriptor(bench.m, 3, desc, care, &outcome);
        expect(outcome == CRS_OUTCOME_SLOT, "trigger after a release has outcome %d", outcome);
    }

    /* a release a few cycles after a drop leaves the drop undecided */
    bench_frames(&bench, 1, 0x0003, 3000);
    crs_model_slot_release(bench.m, bench.cycle + 5, 1);
    {
        uint64_t desc[32], care[32];
        int outcome;
        crs_model_expected_descriptor(bench.m, 4, desc, care, &outcome);
        expect(outcome == CRS_OUTCOME_EITHER, "drop next to a release has outcome %d", outcome);
        expect(crs_model_slot_outcome(bench.m, 4, 1) == 0, "an undecided outcome counted as a conflict");
    }
    expect(crs_model_check_counters(bench.m, 5, 4, 1, 1) == 0, "counter invariant");
    crs_model_destroy(bench.m);
}

static void test_watchdog_padding(void)
{
    event_bench_t bench;
    uint32_t count;
    int closed[CRS_CHANNELS];
    int before[CRS_CHANNELS];
    int error;
    int64_t frames;

    bench_start(&bench);
    bench_write(&bench, 0x054, 1000);
    bench_write(&bench, 0x048, (64u << 16) | 6);
    bench_write(&bench, 0x00C, 1);
    bench_write(&bench, 0x008, 3);
    bench_frames(&bench, 600, 0, 0);
    bench_frames(&bench, 1, 0x003F, 2000);
    bench_frames(&bench, 200, 0x0001, 5);

    /* a partial frame opens a candidate of five channels, then silence */
    for (int c = 0; c < 5; c++)
        crs_model_adc_word(bench.m, bench.cycle++, c, 1234);
    for (int c = 0; c < CRS_CHANNELS; c++)
        before[c] = crs_model_frame_sample(bench.m, 800, c, &error);
    crs_model_adc_idle(bench.m, bench.cycle + 998);
    expect(!crs_model_event_ready(bench.m, 0), "watchdog fired a cycle early");
    crs_model_adc_idle(bench.m, bench.cycle + 999);
    expect(crs_model_event_ready(bench.m, 0), "watchdog did not fire after 1,000 idle cycles");
    expect((bench_flags(&bench, 0) >> CRS_DFLAG_WATCHDOG) & 1, "WATCHDOG flag missing");

    /* the frame in progress is closed with its missing channels filled */
    expect(crs_model_frames(bench.m) == 802, "%lld closed frames", (long long)crs_model_frames(bench.m));
    for (int c = 0; c < CRS_CHANNELS; c++)
        closed[c] = crs_model_frame_sample(bench.m, 801, c, &error);
    expect(error == 1, "closed partial frame not flagged");
    for (int c = 0; c < CRS_CHANNELS; c++)
        expect(c < 5 ? closed[c] > 1000 : closed[c] == before[c], "closed frame channel %d holds %d", c, closed[c]);
    crs_model_counter(bench.m, CRS_CNT_FRAME_ERRORS, &count);
    expect(count == 1, "FRAME_ERRORS %u after the watchdog closed a partial frame", count);

    /* window starts 256 frames before frame 600; frame 801 is window frame 457, later frames are padding */
    for (int c = 0; c < CRS_CHANNELS; c++) {
        expect(crs_model_window_sample(bench.m, 0, 456, c) == before[c], "frame 800 channel %d", c);
        expect(crs_model_window_sample(bench.m, 0, 457, c) == closed[c], "frame 801 channel %d", c);
        expect(crs_model_window_sample(bench.m, 0, 1023, c) == closed[c], "padded frame channel %d", c);
    }
    crs_model_counter(bench.m, CRS_CNT_WATCHDOG, &count);
    expect(count == 1, "WATCHDOG counted %u", count);
    crs_model_adc_idle(bench.m, bench.cycle + 5000);
    crs_model_counter(bench.m, CRS_CNT_WATCHDOG, &count);
    expect(count == 1, "watchdog fired again without a valid word");

    /* the first word after the firing starts a frame whatever its tag */
    bench.cycle += 5001;
    frames = crs_model_frames(bench.m);
    for (int c = 7; c < CRS_CHANNELS; c++)
        crs_model_adc_word(bench.m, bench.cycle++, c, 0);
    expect(crs_model_time(bench.m) == 803, "time %llu after the restart", (unsigned long long)crs_model_time(bench.m));
    bench_frames(&bench, 100, 0, 0);
    expect(crs_model_frames(bench.m) == frames + 100, "restart frame not counted");
    crs_model_counter(bench.m, CRS_CNT_FRAME_ERRORS, &count);
    expect(count == 2, "FRAME_ERRORS %u after a restart at tag 7", count);
    crs_model_counter(bench.m, CRS_CNT_CAND_EXPIRED, &count);
    expect(count == 0, "a candidate cancelled by the watchdog counted as expired");
    expect(crs_model_trigger_count(bench.m) == 1, "%d triggers", crs_model_trigger_count(bench.m));
    crs_model_destroy(bench.m);
}

static void test_watchdog_from_reset(void)
{
    crs_model_t *m = crs_model_create(0);
    uint32_t count;
    int error;

    crs_model_reset_end(m, 0);
    crs_model_adc_idle(m, 16382);
    crs_model_counter(m, CRS_CNT_WATCHDOG, &count);
    expect(count == 0, "watchdog fired after 16,383 idle cycles from reset");
    crs_model_adc_idle(m, 16383);
    crs_model_counter(m, CRS_CNT_WATCHDOG, &count);
    expect(count == 1, "watchdog did not count from reset (%u)", count);

    /* first word after reset and firing has tag 9; channels without a word take 0 */
    for (int c = 9; c < CRS_CHANNELS; c++)
        crs_model_adc_word(m, 16400 + c, c, 40 * c);
    crs_model_adc_word(m, 16420, 0, 7);
    expect(crs_model_frames(m) == 1 && crs_model_time(m) == 2, "frames %lld time %llu",
           (long long)crs_model_frames(m), (unsigned long long)crs_model_time(m));
    expect(crs_model_frame_sample(m, 0, 3, &error) == 0 && error == 1, "channel 3 of the first frame");
    expect(crs_model_frame_sample(m, 0, 9, &error) == 360, "channel 9 of the first frame");
    crs_model_counter(m, CRS_CNT_FRAME_ERRORS, &count);
    expect(count == 1, "FRAME_ERRORS %u", count);
    crs_model_destroy(m);

    /* the first word after a reset alone also starts a frame */
    m = crs_model_create(0);
    crs_model_reset_end(m, 0);
    crs_model_adc_word(m, 3, 5, 50);
    crs_model_adc_word(m, 4, 0, 0);
    expect(crs_model_frames(m) == 1 && crs_model_frame_sample(m, 0, 5, &error) == 50 && error == 1,
           "tag-5 word after reset did not start frame 0");
    crs_model_destroy(m);
}

static void test_commit_rules(void)
{
    event_bench_t bench;
    uint32_t value;

    bench_start(&bench);
    bench_write(&bench, 0x040, (128u << 16) | 100);
    bench_write(&bench, 0x00C, 1);
    bench_frames(&bench, 2, 0, 0);
    crs_model_read_register(bench.m, 0x00C, &value);
    expect(value == 2 && crs_model_generation(bench.m) == 0, "invalid W committed (COMMIT %x)", value);
    crs_model_read_register(bench.m, 0x140, &value);
    expect(value == 0x01000400, "active WINDOW %08x after a refused commit", value);

    bench_write(&bench, 0x040, (128u << 16) | 288);
    bench_write(&bench, 0x00C, 1);
    bench_frames(&bench, 2, 0, 0);
    crs_model_read_register(bench.m, 0x140, &value);
    expect(value == ((128u << 16) | 288) && crs_model_generation(bench.m) == 1, "valid commit not applied");
    expect(bench_write(&bench, 0x05C, 1) == 2 && bench_write(&bench, 0x000, 1) == 2, "SLVERR for bad addresses");

    /* generations wrap from 255 to 1, 0 names only the reset configuration */
    while (crs_model_generation(bench.m) != 255) {
        bench_write(&bench, 0x00C, 1);
        bench_write(&bench, 0x018, 0x100);
    }
    bench_write(&bench, 0x00C, 1);
    bench_write(&bench, 0x018, 0x100);
    expect(crs_model_generation(bench.m) == 1, "generation %d after 255", crs_model_generation(bench.m));
    crs_model_destroy(bench.m);
}

static uint64_t event_time(event_bench_t *bench, int index)
{
    uint64_t desc[32];

    own_record(bench, index, desc);
    return desc[1] & 0xFFFFFFFFFFFFull;
}

static void test_time_load(void)
{
    event_bench_t bench;
    uint64_t desc[32];
    uint64_t low;
    uint64_t high;
    int64_t edge;
    int known;

    bench_start(&bench);
    bench_write(&bench, 0x040, (128u << 16) | 256);
    bench_write(&bench, 0x044, 16);
    bench_write(&bench, 0x038, 100000);
    bench_write(&bench, 0x00C, 1);
    bench_write(&bench, 0x008, 3);
    bench_frames(&bench, 400, 0, 0);
    expect(crs_model_time(bench.m) == 400, "time %llu after 400 frames", (unsigned long long)crs_model_time(bench.m));

    /* ADC gap: the edge is 76 cycles after the last first word and 40 before the next, so the next frame loads */
    bench.cycle += 60;
    edge = bench.cycle;
    crs_model_time_sync_edge(bench.m, edge);
    bench.cycle += 40;
    expect(crs_model_time(bench.m) == 400, "time %llu before the load", (unsigned long long)crs_model_time(bench.m));
    bench_frames(&bench, 1, 0, 0);
    expect(crs_model_time(bench.m) == 100000, "time %llu after the load", (unsigned long long)crs_model_time(bench.m));
    bench_frames(&bench, 300, 0, 0);
    bench_frames(&bench, 1, 0x0003, 3000);
    bench_frames(&bench, 300, 0, 0);
    known = crs_model_timestamp_range(bench.m, 0, &low, &high);
    expect(known == 1 && low == high && high == 100301, "sure load gives timestamps %llu to %llu",
           (unsigned long long)low, (unsigned long long)high);

    /* edge 5 cycles after a first word of a continuous stream: that frame, the one before and the one after
     * may take the load */
    bench_write(&bench, 0x038, 200000);
    bench.cycle -= 1;
    bench_frames(&bench, 20, 0, 0);
    crs_model_time_sync_edge(bench.m, bench.cycle - 16 + 5);
    expect(crs_model_time(bench.m) == 200001, "time %llu right after an order-free edge",
           (unsigned long long)crs_model_time(bench.m));
    bench_frames(&bench, 200, 0, 0);
    bench_frames(&bench, 1, 0x000C, 3000);
    bench_frames(&bench, 300, 0, 0);
    known = crs_model_timestamp_range(bench.m, 1, &low, &high);
    expect(known == 1 && high - low == 2 && high == 200202, "order-free load gives timestamps %llu to %llu",
           (unsigned long long)low, (unsigned long long)high);
    bench_frames(&bench, 1, 0x0030, 3000);
    bench_frames(&bench, 300, 0, 0);

    /* the first record settles which frame took it, and later records follow */
    own_record(&bench, 1, desc);
    desc[1] = (desc[1] & ~0xFFFFFFFFFFFFull) | (high - 1);
    expect(crs_model_check_descriptor(bench.m, 1, desc, 0) == 0, "timestamp inside the range refused");
    known = crs_model_timestamp_range(bench.m, 2, &low, &high);
    expect(known == 1 && low == high && high == 200502, "settled load gives timestamps %llu to %llu",
           (unsigned long long)low, (unsigned long long)high);
    expect(crs_model_time(bench.m) == 200802, "time %llu after the load was settled",
           (unsigned long long)crs_model_time(bench.m));
    crs_model_slot_release(bench.m, bench.cycle, 0);
    crs_model_slot_release(bench.m, bench.cycle, 1);
    crs_model_slot_release(bench.m, bench.cycle, 2);

    /* outside the range is a mismatch */
    bench_write(&bench, 0x038, 300000);
    bench.cycle -= 1;
    crs_model_time_sync_edge(bench.m, bench.cycle - 16 + 5);
    bench_frames(&bench, 100, 0, 0);
    bench_frames(&bench, 1, 0x00C0, 3000);
    bench_frames(&bench, 300, 0, 0);
    own_record(&bench, 3, desc);
    crs_model_timestamp_range(bench.m, 3, &low, &high);
    desc[1] = (desc[1] & ~0xFFFFFFFFFFFFull) | (low - 1);
    expect(crs_model_check_descriptor(bench.m, 3, desc, 0) > 0, "timestamp below the range accepted");
    crs_model_slot_release(bench.m, bench.cycle, 3);

    /* a sure load backwards flags the next trigger */
    bench_write(&bench, 0x038, 50);
    bench.cycle += 60;
    crs_model_time_sync_edge(bench.m, bench.cycle);
    bench.cycle += 40;
    bench_frames(&bench, 10, 0, 0);
    bench_frames(&bench, 1, 0x0300, 3000);
    bench_frames(&bench, 300, 0, 0);
    {
        uint64_t care[32];
        int outcome;
        crs_model_expected_descriptor(bench.m, 4, desc, care, &outcome);
        expect((desc[0] >> 16) & (1u << CRS_DFLAG_TIME_LATE), "TIME_LATE missing");
        expect((care[0] >> 16) & (1u << CRS_DFLAG_TIME_LATE), "TIME_LATE of a sure load not compared");
        expect((desc[1] & 0xFFFFFFFFFFFFull) == 60, "timestamp %llu", (unsigned long long)(desc[1] & 0xFFFFFFFF));
    }
    crs_model_destroy(bench.m);
}

static void test_double_loss(void)
{
    event_bench_t bench;
    uint32_t before;
    uint32_t after;
    int error;
    int value;

    bench_start(&bench);
    bench_frames(&bench, 10, 0, 0);
    crs_model_counter(bench.m, CRS_CNT_FRAME_ERRORS, &before);

    /* tags 13, 14, 1, 2, ..., 15, 0: the tag-1 word is the 16th of frame 10
     * and is discarded, the tag-2 word starts frame 11 */
    for (int c = 0; c < 15; c++)
        crs_model_adc_word(bench.m, bench.cycle++, c, 10 * c);
    for (int c = 1; c < 15; c++)
        crs_model_adc_word(bench.m, bench.cycle++, c, 2000);
    crs_model_adc_word(bench.m, bench.cycle++, 15, 150);
    bench_frames(&bench, 1, 0, 0);
    crs_model_counter(bench.m, CRS_CNT_FRAME_ERRORS, &after);
    expect(after == before + 2, "FRAME_ERRORS went from %u to %u, expected two more", before, after);
    expect(crs_model_time(bench.m) == 13, "time %llu after 13 frame starts", (unsigned long long)crs_model_time(bench.m));
    expect(crs_model_frames(bench.m) == 12, "%lld closed frames", (long long)crs_model_frames(bench.m));

    value = crs_model_frame_sample(bench.m, 10, 3, &error);
    expect(value == 30 && error == 1, "frame 10 channel 3 holds %d, error %d", value, error);
    value = crs_model_frame_sample(bench.m, 10, 15, &error);
    expect(value == 0, "frame 10 channel 15 holds %d, expected its previous sample", value);
    value = crs_model_frame_sample(bench.m, 11, 1, &error);
    expect(value == 10 && error == 1, "frame 11 channel 1 holds %d, error %d, expected frame 10's", value, error);
    value = crs_model_frame_sample(bench.m, 11, 0, &error);
    expect(value == 0, "frame 11 channel 0 holds %d, expected frame 10's", value);
    value = crs_model_frame_sample(bench.m, 11, 15, &error);
    expect(value == 150, "frame 11 channel 15 holds %d", value);
    value = crs_model_frame_sample(bench.m, 11, 3, &error);
    expect(value > 1000, "frame 11 channel 3 holds %d, expected the tag-3 word of the second frame", value);
    crs_model_destroy(bench.m);
}

static void test_freeze_per_sample(void)
{
    event_bench_t bench;
    int x_prev[CRS_CHANNELS] = {0};
    int32_t acc[CRS_CHANNELS] = {0};
    uint32_t ms[CRS_CHANNELS];
    int z;

    bench_start(&bench);
    bench_write(&bench, 0x008, 3);
    bench_frames(&bench, 400, 0, 0);
    for (int c = 0; c < CRS_CHANNELS; c++)
        ms[c] = crs_model_mean_square(bench.m, c);

    /* the first hit of a candidate still updates its own channel */
    bench_frames(&bench, 1, 0x0008, 3000);
    z = crs_condition(3000, &x_prev[3], &acc[3], 10, 1024);
    crs_condition(0, &x_prev[3], &acc[3], 10, 1024);
    ms[3] = crs_ms_update(ms[3], z, 12, 256);
    expect(crs_model_mean_square(bench.m, 3) == ms[3], "first-hit channel ms %u, expected %u",
           crs_model_mean_square(bench.m, 3), ms[3]);

    /* next frame: channel 3 holds, channel 2 updates, channel 5 triggers and updates, channel 9 after it holds */
    for (int c = 0; c < CRS_CHANNELS; c++)
        crs_model_adc_word(bench.m, bench.cycle++, c, c == 5 ? 3000 : (c == 2 || c == 9 ? 18 : 0));
    expect(crs_model_trigger_count(bench.m) == 1, "no trigger");
    expect(crs_model_mean_square(bench.m, 3) == ms[3], "channel 3 updated while in the candidate");
    z = crs_condition(18, &x_prev[2], &acc[2], 10, 1024);
    ms[2] = crs_ms_update(ms[2], z, 12, 256);
    expect(ms[2] != 256 && crs_model_mean_square(bench.m, 2) == ms[2], "channel 2 ms %u, expected %u",
           crs_model_mean_square(bench.m, 2), ms[2]);
    z = crs_condition(3000, &x_prev[5], &acc[5], 10, 1024);
    ms[5] = crs_ms_update(ms[5], z, 12, 256);
    expect(crs_model_mean_square(bench.m, 5) == ms[5], "channel 5 frozen by its own trigger");
    expect(crs_ms_update(ms[9], 18, 12, 256) != ms[9] && crs_model_mean_square(bench.m, 9) == ms[9],
           "channel 9 updated after the trigger in the same frame");

    /* a slot is capturing, so every channel holds */
    for (int c = 0; c < CRS_CHANNELS; c++)
        crs_model_adc_word(bench.m, bench.cycle++, c, c == 9 || c == 2 ? 18 : 0);
    for (int c = 0; c < CRS_CHANNELS; c++)
        expect(crs_model_mean_square(bench.m, c) == ms[c], "channel %d updated while a slot captures", c);
    crs_model_destroy(bench.m);
}

static void test_recurring_channel(void)
{
    event_bench_t bench;
    uint64_t desc[32];
    uint64_t care[32];
    int outcome;

    bench_start(&bench);
    bench_write(&bench, 0x008, 3);
    bench_frames(&bench, 400, 0, 0);

    /* channel 0 five words apart: no doubt */
    for (int c = 0; c < 5; c++)
        crs_model_adc_word(bench.m, bench.cycle++, c, c == 0 ? 300 : 0);
    crs_model_adc_word(bench.m, bench.cycle++, 0, 27);
    for (int c = 1; c < CRS_CHANNELS; c++)
        crs_model_adc_word(bench.m, bench.cycle++, c, 0);
    bench_frames(&bench, 300, 0, 0);
    expect(crs_model_undecided_hit_count(bench.m) == 0, "recurrence after five words left a doubt");

    /* tags 0, 1, 0: the second channel-0 word may read the mean square from before the first one's update,
     * and its hit test falls between the two values */
    crs_model_adc_word(bench.m, bench.cycle++, 0, 300);
    crs_model_adc_word(bench.m, bench.cycle++, 1, 0);
    crs_model_adc_word(bench.m, bench.cycle++, 0, 27);
    expect(crs_model_undecided_hit_count(bench.m) == 1, "%u undecided hits",
           crs_model_undecided_hit_count(bench.m));
    for (int c = 1; c < CRS_CHANNELS; c++)
        crs_model_adc_word(bench.m, bench.cycle++, c, c == 2 || c == 3 ? 3000 : 0);
    bench_frames(&bench, 1200, 0, 0);
    expect(crs_model_trigger_count(bench.m) == 1, "%d triggers", crs_model_trigger_count(bench.m));
    crs_model_expected_descriptor(bench.m, 0, desc, care, &outcome);
    expect(care[10] == ~0ull && care[14] == 0 && care[19] == 0xFFFF00000000ull && care[3] == 0xFFFF && care[6] == 0,
           "threshold-dependent fields compared with a mean square in doubt");
    crs_model_destroy(bench.m);
}

static void test_trigger_allowed(void)
{
    event_bench_t bench;
    uint64_t desc[32];

    /* after reset: from frame P - 1 = 255 */
    bench_start(&bench);
    bench_write(&bench, 0x008, 3);
    bench_frames(&bench, 254, 0, 0);
    bench_frames(&bench, 1, 0x0003, 3000);
    expect(crs_model_trigger_count(bench.m) == 0, "trigger in frame 254");
    bench_frames(&bench, 1, 0x000C, 3000);
    expect(crs_model_trigger_count(bench.m) == 1, "no trigger in frame 255");
    bench_frames(&bench, 1200, 0, 0);
    expect(event_time(&bench, 0) == 256, "timestamp %llu", (unsigned long long)event_time(&bench, 0));
    crs_model_destroy(bench.m);

    /* not before the first frame written to the rings: frame 301 is the first to start after the sweep */
    bench_start(&bench);
    crs_model_init_end(bench.m, 10 + 16 * 301);
    bench_write(&bench, 0x008, 3);
    bench.cycle = 10;
    bench_frames(&bench, 300, 0, 0);
    bench_frames(&bench, 1, 0x0003, 3000);
    expect(crs_model_trigger_count(bench.m) == 0, "trigger before the first written frame");
    bench.cycle += 40;
    bench_frames(&bench, 1, 0x000C, 3000);
    expect(crs_model_trigger_count(bench.m) == 1, "no trigger in the first written frame");
    bench_frames(&bench, 1200, 0, 0);
    own_record(&bench, 0, desc);
    expect(((desc[2] >> 16) & 0x7FF) == 0 && ((desc[0] >> 16) & (1u << CRS_DFLAG_PRETRIG_SHORT)),
           "pretrigger %d", (int)((desc[2] >> 16) & 0x7FF));
    crs_model_destroy(bench.m);

    /* after an apply: not in the rest of that frame, and only from the 128th frame that starts after it */
    bench_start(&bench);
    bench_write(&bench, 0x040, (128u << 16) | 256);
    bench_write(&bench, 0x00C, 1);
    bench_write(&bench, 0x008, 3);
    bench_frames(&bench, 500, 0, 0);
    for (int c = 0; c < 5; c++)
        crs_model_adc_word(bench.m, bench.cycle++, c, 0);
    bench_write(&bench, 0x044, 16);
    bench_write(&bench, 0x00C, 1);
    for (int c = 5; c < CRS_CHANNELS; c++)
        crs_model_adc_word(bench.m, bench.cycle++, c, c == 8 || c == 9 ? 3000 : 0);
    expect(crs_model_generation(bench.m) == 2, "generation %d", crs_model_generation(bench.m));
    expect(crs_model_trigger_count(bench.m) == 0, "trigger in the frame of the apply");
    bench_frames(&bench, 126, 0, 0);
    bench_frames(&bench, 1, 0x0003, 3000);
    expect(crs_model_trigger_count(bench.m) == 0, "trigger in the 127th frame after the apply");
    bench_frames(&bench, 1, 0x000C, 3000);
    expect(crs_model_trigger_count(bench.m) == 1, "no trigger in the 128th frame after the apply");
    bench_frames(&bench, 300, 0, 0);
    expect(event_time(&bench, 0) == 629, "timestamp %llu", (unsigned long long)event_time(&bench, 0));
    crs_model_destroy(bench.m);
}

static void test_front_end_apply(void)
{
    event_bench_t bench;
    int x_prev = 0;
    int32_t acc = 0;
    int old_gain = 0;
    int new_gain = 0;
    int error;

    bench_start(&bench);
    for (int f = 0; f < 30; f++)
        for (int c = 0; c < CRS_CHANNELS; c++)
            crs_model_adc_word(bench.m, bench.cycle++, c, c == 6 ? 100 * f : 0);
    for (int f = 0; f < 30; f++)
        crs_condition(100 * f, &x_prev, &acc, 10, 1024);

    /* gain 2.0 on channel 6, applied after the frame's channel-4 word */
    for (int c = 0; c < 5; c++)
        crs_model_adc_word(bench.m, bench.cycle++, c, 0);
    bench_write(&bench, 0x06C, 0x04000800);
    bench_write(&bench, 0x00C, 1);
    for (int c = 5; c < CRS_CHANNELS; c++)
        crs_model_adc_word(bench.m, bench.cycle++, c, c == 6 ? 3000 : 0);
    old_gain = crs_condition(3000, &x_prev, &acc, 10, 1024);
    expect(crs_model_generation(bench.m) == 1, "commit not applied in the frame");
    bench_frames(&bench, 1, 0x0040, 3100);
    new_gain = crs_condition(3100, &x_prev, &acc, 10, 2048);
    bench_frames(&bench, 1, 0, 0);
    expect(crs_model_frame_sample(bench.m, 30, 6, &error) == old_gain, "frame of the apply: %d, expected %d",
           crs_model_frame_sample(bench.m, 30, 6, &error), old_gain);
    expect(crs_model_frame_sample(bench.m, 31, 6, &error) == new_gain && new_gain != old_gain,
           "frame after the apply: %d, expected %d", crs_model_frame_sample(bench.m, 31, 6, &error), new_gain);
    crs_model_destroy(bench.m);
}

/* A watchdog boundary applies GAIN 2.0 on channel 6, and the next frame starts a cycle after it. A write
 * of GAIN6_7 with the committed value, write_at cycles after the boundary, leaves both frames after it at
 * the new gain. */
static int after_watchdog(int write_at, int64_t *seq, int *second)
{
    event_bench_t bench;
    int64_t boundary;
    int error;
    int value;

    bench_start(&bench);
    bench_write(&bench, 0x040, (128u << 16) | 256);
    bench_write(&bench, 0x054, 100);
    bench_write(&bench, 0x00C, 1);
    bench_write(&bench, 0x008, 3);
    bench_frames(&bench, 300, 0, 0);
    bench_frames(&bench, 1, 0x0008, 3000);
    bench_write(&bench, 0x06C, 0x04000800);
    bench_write(&bench, 0x00C, 1);
    for (int k = 0; k < 100; k++)
        crs_model_adc_idle(bench.m, bench.cycle++);
    boundary = bench.cycle - 1;
    for (int k = 0; k < 2 * CRS_CHANNELS; k++) {
        int c = k % CRS_CHANNELS;

        if (write_at > 0 && bench.cycle == boundary + write_at)
            crs_model_write_register(bench.m, bench.cycle, 0x06C, 0x04000800, 0xF, -1);
        crs_model_adc_word(bench.m, bench.cycle++, c, c == 6 ? 3000 : 0);
    }
    *seq = crs_model_frames(bench.m) - 1;
    bench_frames(&bench, 2, 0, 0);
    value = crs_model_frame_sample(bench.m, *seq, 6, &error);
    *second = crs_model_frame_sample(bench.m, *seq + 1, 6, &error);
    crs_model_destroy(bench.m);
    return value;
}

static void test_front_end_shadow_write(void)
{
    int x_prev = 0;
    int32_t acc = 0;
    int first_gain;
    int second_gain;
    int64_t seq;
    int value;
    int second;

    first_gain = crs_condition(3000, &x_prev, &acc, 10, 2048);
    second_gain = crs_condition(3000, &x_prev, &acc, 10, 2048);
    for (int write_at = 0; write_at <= 30; write_at++) {
        value = after_watchdog(write_at, &seq, &second);
        expect(value == first_gain && second == second_gain,
               "write %d cycles after the boundary: frames %lld and %lld at %d and %d, expected %d and %d", write_at,
               (long long)seq, (long long)seq + 1, value, second, first_gain, second_gain);
    }
}

/* A retrigger candidate opened on channel open_channel, with GAIN 2.0 on channels 6 and 7 committed under
 * it, qualifies at channel q of a frame cut to words words. The next frame, whose first word comes right
 * after, carries 3000 on channel 6 (7 when q is 6) and is conditioned at the new gain. */
static int after_qualification(int open_channel, int q, int words)
{
    event_bench_t bench;
    int channel = q == 6 ? 7 : 6;
    int64_t seq;
    int error;
    int value;

    bench_start(&bench);
    bench_write(&bench, 0x040, (128u << 16) | 256);
    bench_write(&bench, 0x044, 300);
    bench_write(&bench, 0x048, (100u << 16) | 2);
    bench_write(&bench, 0x00C, 1);
    bench_write(&bench, 0x008, 3);
    bench_frames(&bench, 300, 0, 0);
    bench_frames(&bench, 1, 0x0003, 3000);
    bench_frames(&bench, 199, 0, 0);
    bench_frames(&bench, 1, (uint16_t)(1u << open_channel), 3000);
    bench_write(&bench, 0x06C, 0x08000800);
    bench_write(&bench, 0x00C, 1);
    bench_frames(&bench, 20, 0, 0);
    expect(crs_model_generation(bench.m) == 1, "q %d, %d words: commit applied under the open candidate", q, words);
    for (int c = 0; c < words; c++)
        crs_model_adc_word(bench.m, bench.cycle++, c, c == q ? 3000 : 0);
    seq = crs_model_frames(bench.m) + 1;
    bench_frames(&bench, 1, (uint16_t)(1u << channel), 3000);
    expect(crs_model_generation(bench.m) == 2, "q %d, %d words: commit not applied at the qualifying word", q,
           words);
    bench_frames(&bench, 2, 0, 0);
    value = crs_model_frame_sample(bench.m, seq, channel, &error);
    crs_model_destroy(bench.m);
    return value;
}

static void test_front_end_qualification(void)
{
    int x_prev = 0;
    int32_t acc = 0;
    int new_gain = crs_condition(3000, &x_prev, &acc, 10, 2048);
    int value;

    for (int q = 0; q < CRS_CHANNELS; q++) {
        value = after_qualification(q == 0 ? 15 : 0, q, CRS_CHANNELS);
        expect(value == new_gain, "q %d: frame after the boundary at %d, expected %d", q, value, new_gain);
    }
    for (int words = 1; words < CRS_CHANNELS; words++) {
        int q = words < 2 ? 0 : words - 2;

        value = after_qualification(15, q, words);
        expect(value == new_gain, "frame of %d words, q %d: frame after the boundary at %d, expected %d", words, q,
               value, new_gain);
    }
}

/* GAIN6_7 2.0 committed under an open retrigger candidate, then 3.0 and a HOLDOFF change written while the
 * commit is pending. The apply at the qualifying word takes 2.0 and the new HOLDOFF, and 3.0 waits for the
 * next COMMIT. */
static void test_front_end_pending_write(void)
{
    event_bench_t bench;
    int x_prev = 0;
    int32_t acc = 0;
    int committed_gain;
    int later_gain;
    int64_t seq;
    int error;
    uint32_t value;

    bench_start(&bench);
    bench_write(&bench, 0x040, (128u << 16) | 256);
    bench_write(&bench, 0x044, 300);
    bench_write(&bench, 0x048, (100u << 16) | 2);
    bench_write(&bench, 0x00C, 1);
    bench_write(&bench, 0x008, 3);
    bench_frames(&bench, 300, 0, 0);
    bench_frames(&bench, 1, 0x0003, 3000);
    bench_frames(&bench, 199, 0, 0);
    bench_frames(&bench, 1, 0x0001, 3000);
    bench_write(&bench, 0x06C, 0x08000800);
    bench_write(&bench, 0x00C, 1);
    bench_frames(&bench, 10, 0, 0);

    /* writes while the commit waits, and a second request that adds nothing */
    expect(bench_write(&bench, 0x06C, 0x0C000C00) == 0, "GAIN6_7 write refused while a commit is pending");
    bench_write(&bench, 0x044, 320);
    bench_write(&bench, 0x00C, 1);
    crs_model_read_register(bench.m, 0x06C, &value);
    expect(value == 0x0C000C00, "GAIN6_7 reads %08x while the commit is pending", value);
    bench_frames(&bench, 10, 0, 0);
    expect(crs_model_generation(bench.m) == 1, "commit applied under the open candidate");

    /* qualification at channel 8 applies the set held at the COMMIT */
    for (int c = 0; c < CRS_CHANNELS; c++)
        crs_model_adc_word(bench.m, bench.cycle++, c, c == 8 ? 3000 : 0);
    expect(crs_model_generation(bench.m) == 2, "commit not applied at the qualifying word");
    seq = crs_model_frames(bench.m) + 1;
    bench_frames(&bench, 1, 0x0040, 3000);
    bench_frames(&bench, 2, 0, 0);
    committed_gain = crs_condition(3000, &x_prev, &acc, 10, 2048);
    expect(crs_model_frame_sample(bench.m, seq, 6, &error) == committed_gain,
           "frame after the apply at %d, expected %d at the committed gain", crs_model_frame_sample(bench.m, seq, 6,
           &error), committed_gain);
    crs_model_read_register(bench.m, 0x16C, &value);
    expect(value == 0x08000800, "active GAIN6_7 %08x after the apply, expected 08000800", value);
    crs_model_read_register(bench.m, 0x06C, &value);
    expect(value == 0x0C000C00, "shadow GAIN6_7 %08x after the apply, expected 0C000C00", value);
    crs_model_read_register(bench.m, 0x144, &value);
    expect(value == 320, "active HOLDOFF %u after the apply, expected the value written while pending", value);

    /* the next commit applies the later write */
    bench_write(&bench, 0x00C, 1);
    bench_frames(&bench, 1, 0, 0);
    expect(crs_model_generation(bench.m) == 3, "second commit not applied");
    seq = crs_model_frames(bench.m) + 1;
    bench_frames(&bench, 1, 0x0040, 3000);
    bench_frames(&bench, 1, 0, 0);
    for (int f = 0; f < 3; f++)
        crs_condition(0, &x_prev, &acc, 10, 2048);
    later_gain = crs_condition(3000, &x_prev, &acc, 10, 3072);
    expect(crs_model_frame_sample(bench.m, seq, 6, &error) == later_gain,
           "frame after the second apply at %d, expected %d", crs_model_frame_sample(bench.m, seq, 6, &error),
           later_gain);
    crs_model_read_register(bench.m, 0x16C, &value);
    expect(value == 0x0C000C00, "active GAIN6_7 %08x after the second apply, expected 0C000C00", value);
    crs_model_destroy(bench.m);
}

static void test_bank_generation0(void)
{
    event_bench_t bench;
    uint64_t desc[32];
    uint64_t care[32];
    int outcome;

    /* generation 0 holds no bank */
    bench_start(&bench);
    expect(bench_write(&bench, 0x1C4, 0x1234) == 0 && bench_write(&bench, 0x1D4, 0x5678) == 0,
           "bank ID writes refused before the first commit");
    expect(bench_write(&bench, 0x1C8, 0x301) == 0, "bank 0 SIZE write");
    bench_write(&bench, 0x20000, 37);
    expect(bench_write(&bench, 0x20004, 0x00A00000) == 0, "bank 0 node write");

    /* an event of generation 0 walks bank 0 */
    bench_write(&bench, 0x008, 3);
    bench_frames(&bench, 500, 0, 0);
    bench_frames(&bench, 1, 0x0003, 3000);
    bench_frames(&bench, 1000, 0, 0);
    expect(crs_model_expected_descriptor(bench.m, 0, desc, care, &outcome) == 1, "first window open");
    expect(((desc[3] >> 16) & 15) == 2 && ((desc[2] >> 32) & 1) == 0 && (desc[2] >> 48) == 0x1234,
           "generation-0 event class %d", (int)((desc[3] >> 16) & 15));
    expect((care[3] >> 16) != 0 && care[6] != 0, "classification of an untouched bank not compared");

    /* a bank write while a generation-0 event is in flight is accepted and frees its class */
    bench_frames(&bench, 100, 0, 0);
    bench_frames(&bench, 1, 0x000C, 3000);
    bench_frames(&bench, 100, 0, 0);
    bench_write(&bench, 0x20000, 50);
    expect(bench_write(&bench, 0x20004, 0x00900000) == 0, "bank 0 write refused under generation 0");
    bench_frames(&bench, 1000, 0, 0);
    crs_model_expected_descriptor(bench.m, 1, desc, care, &outcome);
    expect(crs_model_trigger_count(bench.m) == 2 && ((care[3] >> 16) & 0xFFFFFFFF) == 0 && care[6] == 0,
           "class of a generation-0 event compared after its bank changed");

    /* after a commit selecting bank 0 it is in use */
    bench_write(&bench, 0x00C, 1);
    bench_frames(&bench, 1, 0, 0);
    expect(crs_model_generation(bench.m) == 1, "commit not applied");
    expect(bench_write(&bench, 0x1C4, 1) == 2, "bank 0 write accepted while selected");
    expect(bench_write(&bench, 0x1D4, 1) == 0, "bank 1 write refused while free");
    crs_model_destroy(bench.m);
}

static void test_bank_write_checks(void)
{
    event_bench_t bench;
    uint32_t value;

    bench_start(&bench);
    expect(bench_write(&bench, 0x1C8, 65 | (3u << 8)) == 2, "tree count 65 accepted");
    expect(bench_write(&bench, 0x1C8, 4 | (1u << 8)) == 2, "class count 1 accepted");
    expect(bench_write(&bench, 0x1C8, 4 | (9u << 8)) == 2, "class count 9 accepted");
    crs_model_read_register(bench.m, 0x1C8, &value);
    expect(value == 0x200, "refused SIZE writes changed it to %x", value);
    expect(bench_write(&bench, 0x1C8, 64 | (8u << 8)) == 0, "64 trees of 8 classes refused");
    expect(crs_model_write_register(bench.m, bench.cycle++, 0x1C8, 5, 0x1, -1) == 0, "tree count byte write");
    crs_model_read_register(bench.m, 0x1C8, &value);
    expect(value == 0x805, "SIZE %x after a byte write", value);
    expect(crs_model_write_register(bench.m, bench.cycle++, 0x1C8, 1u << 8, 0x2, -1) == 2,
           "class count byte write of 1 accepted");

    expect(bench_write(&bench, 0x1004, 77) == 0, "root write");
    expect(crs_model_write_register(bench.m, bench.cycle++, 0x1004, 99, 0x3, -1) == 2, "root write without strobes");
    crs_model_read_register(bench.m, 0x1004, &value);
    expect(value == 77, "root %u after a refused write", value);
    expect(crs_model_write_register(bench.m, bench.cycle++, 0x30008, 5, 0x7, -1) == 2, "node low without strobes");
    expect(crs_model_write_register(bench.m, bench.cycle++, 0x3000C, 5, 0xE, -1) == 2, "node high without strobes");
    crs_model_read_register(bench.m, 0x3000C, &value);
    expect(value == 0, "node high %x after refused writes", value);

    /* BANK_CLEAR empties the bank and resets its size but keeps its ID */
    bench_write(&bench, 0x1C4, 0x4321);
    expect(bench_write(&bench, 0x010, 1) == 0, "BANK0_CLEAR refused");
    crs_model_read_register(bench.m, 0x1C8, &value);
    expect(value == 0x200, "SIZE %x after BANK_CLEAR", value);
    crs_model_read_register(bench.m, 0x1C4, &value);
    expect(value == 0x4321, "ID %x after BANK_CLEAR", value);
    crs_model_read_register(bench.m, 0x1004, &value);
    expect(value == 0, "root %u after BANK_CLEAR", value);

    /* ring sizes of 0 are refused */
    expect(bench_write(&bench, 0x0A4, 0) == 2 && bench_write(&bench, 0x0B4, 0) == 2, "ring size 0 accepted");
    expect(bench_write(&bench, 0x0A4, 5) == 0 && bench_write(&bench, 0x0B4, 2) == 0, "ring sizes refused");
    crs_model_destroy(bench.m);
}

static void test_drop_desc_stops_capture(void)
{
    event_bench_t bench;
    uint32_t ms;

    bench_start(&bench);
    bench_write(&bench, 0x040, (128u << 16) | 1024);
    bench_write(&bench, 0x00C, 1);
    bench_write(&bench, 0x008, 3);
    bench_frames(&bench, 400, 0, 0);
    bench_frames(&bench, 1, 0x0003, 3000);
    bench_write(&bench, 0x044, 500);
    bench_write(&bench, 0x00C, 1);
    for (int f = 0; f < 10; f++)
        for (int c = 0; c < CRS_CHANNELS; c++)
            crs_model_adc_word(bench.m, bench.cycle++, c, c == 9 ? (f & 1 ? 18 : -18) : 0);
    ms = crs_model_mean_square(bench.m, 9);
    expect(ms == 256 && crs_model_generation(bench.m) == 1, "ms %u or generation %d while capturing", ms,
           crs_model_generation(bench.m));

    /* DROP_DESC at readout start frees the slot while the window is still being captured */
    crs_model_slot_release(bench.m, bench.cycle, 0);
    crs_model_payload_bytes(bench.m, 0, 0);
    expect(crs_model_generation(bench.m) == 2, "commit waits for the dropped slot's window");
    for (int f = 0; f < 2; f++)
        for (int c = 0; c < CRS_CHANNELS; c++)
            crs_model_adc_word(bench.m, bench.cycle++, c, c == 9 ? (f & 1 ? 18 : -18) : 0);
    expect(crs_model_mean_square(bench.m, 9) > ms, "mean square still frozen after the drop");
    expect(crs_model_undecided_hit_count(bench.m) == 0, "undecided hits after a drop on a quiet input");
    crs_model_destroy(bench.m);

    /* words that reached the port in the last 32 cycles before the drop may have passed the DUT's front end
     * unfrozen, so a hit test that depends on it is counted as undecided */
    bench_start(&bench);
    bench_write(&bench, 0x040, (128u << 16) | 1024);
    bench_write(&bench, 0x00C, 1);
    bench_write(&bench, 0x008, 3);
    bench_frames(&bench, 400, 0, 0);
    bench_frames(&bench, 1, 0x0003, 3000);
    bench_frames(&bench, 10, 0, 0);
    bench_frames(&bench, 1, 0x0400, 300);
    crs_model_slot_release(bench.m, bench.cycle, 0);
    bench_frames(&bench, 1, 0x0400, 27);
    {
        uint32_t value;
        expect(crs_model_undecided_hit_count(bench.m) == 1, "%u undecided hits after a drop next to a rise",
               crs_model_undecided_hit_count(bench.m));
        expect(crs_model_counter(bench.m, CRS_CNT_RETRIGGERS, &value) == 0, "RETRIGGERS known after an undecided hit");
    }
    crs_model_destroy(bench.m);
}

static void test_payload_start(void)
{
    event_bench_t bench;
    uint64_t desc[32];
    uint64_t care[32];
    uint64_t first;
    int outcome;

    bench_start(&bench);
    bench_write(&bench, 0x040, (128u << 16) | 256);
    bench_write(&bench, 0x044, 16);
    bench_write(&bench, 0x00C, 1);
    bench_write(&bench, 0x008, 3);
    bench_frames(&bench, 400, 0, 0);
    for (int i = 0; i < 6; i++) {
        bench_frames(&bench, 1, (uint16_t)(3u << (2 * i)), 3000);
        bench_frames(&bench, 299, 0, 0);
        if (i < 5)
            crs_model_slot_release(bench.m, bench.cycle, i);
    }
    expect(crs_model_trigger_count(bench.m) == 6, "%d triggers", crs_model_trigger_count(bench.m));

    own_record(&bench, 0, desc);
    first = desc[4] >> 32;
    expect((desc[4] & 0xFFFFFFFF) == 0 && crs_model_check_descriptor(bench.m, 0, desc, 0) == 0,
           "first record after reset starts at %llu", (unsigned long long)(desc[4] & 0xFFFFFFFF));

    /* payload discarded whole: the start is PAY_PROD at that point */
    own_record(&bench, 1, desc);
    desc[0] |= 1ull << (16 + CRS_DFLAG_TRUNCATED);
    desc[4] = first + 8;
    expect(crs_model_check_descriptor(bench.m, 1, desc, 0) > 0, "wrong payload start accepted");
    desc[4] = first;
    expect(crs_model_check_descriptor(bench.m, 1, desc, 0) == 0, "empty payload at PAY_PROD refused");

    /* a DROP_DESC and a DROP_DESC_ERR of 96 bytes come before the next record */
    crs_model_payload_bytes(bench.m, 2, 0);
    crs_model_payload_bytes(bench.m, 3, 96);
    crs_model_expected_descriptor(bench.m, 4, desc, care, &outcome);
    expect(care[4] == 0xFFFFFFFF && (desc[4] & 0xFFFFFFFF) == first + 96, "start %llu after the drops",
           (unsigned long long)(desc[4] & 0xFFFFFFFF));

    /* unknown bytes of a released event leave the next start uncompared */
    crs_model_expected_descriptor(bench.m, 5, desc, care, &outcome);
    expect(care[4] == 0, "start compared after an event of unknown payload");
    crs_model_destroy(bench.m);
}

static void test_decode_truncated(void)
{
    event_bench_t bench;
    uint64_t desc[32];
    uint64_t word;
    int words = 0;
    int64_t bits = 0;
    int compared;
    int worst = 0;

    bench_start(&bench);
    bench_write(&bench, 0x040, (128u << 16) | 512);
    bench_write(&bench, 0x00C, 1);
    bench_write(&bench, 0x008, 3);
    bench_frames(&bench, 400, 0, 0);
    bench_frames(&bench, 1, 0x00FF, 2500);
    bench_frames(&bench, 6, 0x0F0F, -1800);
    bench_frames(&bench, 600, 0, 0);
    crs_model_payload_size(bench.m, 0, &words, &bits);

    /* every prefix in whole words, the empty one included, decodes to the model's coefficients */
    expect(crs_model_decode_check(bench.m, 0, &compared) == 0 && compared == 0, "empty payload decode");
    for (int cut = 0; cut < words; cut++) {
        int errors;
        crs_model_stream_word(bench.m, 0, cut, &word);
        crs_model_check_payload_word(bench.m, 0, cut, word);
        errors = crs_model_decode_check(bench.m, 0, &compared);
        worst = errors > worst ? errors : worst;
    }
    expect(worst == 0 && compared == 512 * 16, "prefix decode: %d errors, %d samples", worst, compared);

    /* a flipped bit shows */
    crs_model_stream_word(bench.m, 0, words / 2, &word);
    crs_model_check_payload_word(bench.m, 0, words / 2, word ^ 0x10);
    expect(crs_model_decode_check(bench.m, 0, &compared) != 0, "flipped payload bit decoded clean");

    /* with an accepted WINDOW_UE the length is the DUT's */
    own_record(&bench, 0, desc);
    desc[0] |= (1ull << (16 + CRS_DFLAG_WINDOW_UE)) | (1ull << (16 + CRS_DFLAG_UNCLASSIFIED));
    desc[3] = (desc[3] & ~(0xFull << 16)) | (15ull << 16);
    desc[4] = (desc[4] & 0xFFFFFFFF) | ((uint64_t)(words + 3) * 8 << 32);
    expect(crs_model_check_descriptor(bench.m, 0, desc, 1u << CRS_DFLAG_WINDOW_UE) == 0,
           "payload length of a WINDOW_UE record compared");
    expect(crs_model_check_descriptor(bench.m, 0, desc, 0) > 0, "WINDOW_UE record accepted without the flag observed");
    crs_model_destroy(bench.m);
}

static void test_bank_bad(void)
{
    event_bench_t bench;
    uint64_t desc[32];
    uint64_t care[32];
    int outcome;
    uint32_t value;

    bench_start(&bench);
    bench_write(&bench, 0x1D8, 0x301);
    bench_write(&bench, 0x30000, 37);
    bench_write(&bench, 0x30004, 0x00A00000);
    bench_write(&bench, 0x040, (128u << 16) | 256);
    bench_write(&bench, 0x044, 16);
    bench_write(&bench, 0x058, 1);
    bench_write(&bench, 0x00C, 1);
    bench_write(&bench, 0x008, 3);
    bench_frames(&bench, 400, 0, 0);
    bench_frames(&bench, 1, 0x0003, 3000);
    bench_frames(&bench, 300, 0, 0);
    crs_model_expected_descriptor(bench.m, 0, desc, care, &outcome);
    expect(((desc[3] >> 16) & 15) == 2 && (care[3] >> 16) != 0, "class %d before the bank went bad",
           (int)((desc[3] >> 16) & 15));

    /* the bank goes bad while the event waits for its record */
    crs_model_bank_bad_at(bench.m, bench.cycle, 1);
    crs_model_expected_descriptor(bench.m, 0, desc, care, &outcome);
    expect(((care[3] >> 16) & 0xFFFFFFFF) == 0 && care[6] == 0, "class of an event in flight still compared");
    crs_model_slot_release(bench.m, bench.cycle, 0);
    bench_frames(&bench, 1, 0x000C, 3000);
    bench_frames(&bench, 300, 0, 0);
    crs_model_expected_descriptor(bench.m, 1, desc, care, &outcome);
    expect(((desc[3] >> 16) & 15) == 15 && ((desc[0] >> 16) & (1u << CRS_DFLAG_NO_BANK)) && (care[3] >> 16) != 0,
           "event after the bank went bad not NO_BANK");

    /* a commit that selects it is refused */
    crs_model_slot_release(bench.m, bench.cycle, 1);
    bench_write(&bench, 0x044, 20);
    bench_write(&bench, 0x00C, 1);
    bench_frames(&bench, 2, 0, 0);
    crs_model_read_register(bench.m, 0x00C, &value);
    expect(value == 2 && crs_model_generation(bench.m) == 1, "commit of a BAD bank: COMMIT %x, generation %d", value,
           crs_model_generation(bench.m));
    crs_model_destroy(bench.m);
}

/* bank 1 with one leaf of class 2 at node 0, selected, triggering on */
static void bank_upset_start(event_bench_t *bench)
{
    bench_start(bench);
    bench_write(bench, 0x1D8, 0x301);
    bench_write(bench, 0x30000, 37);
    bench_write(bench, 0x30004, 0x00A00000);
    bench_write(bench, 0x040, (128u << 16) | 256);
    bench_write(bench, 0x044, 16);
    bench_write(bench, 0x058, 1);
    bench_write(bench, 0x00C, 1);
    bench_write(bench, 0x008, 7);
    bench_frames(bench, 400, 0, 0);
}

static void test_bank_upset(void)
{
    event_bench_t bench;
    uint64_t desc[32];
    uint32_t value;
    uint32_t flags;

    /* a walk meets the double-flipped node: BANK_UE, then BAD */
    bank_upset_start(&bench);
    crs_model_bank_upset(bench.m, bench.cycle, 1, 0, 5, 1);
    expect(crs_model_bank_state(bench.m, 1) == 0, "single flip changed the bank state");
    crs_model_bank_upset(bench.m, bench.cycle, 1, 0, 0, 2);
    expect(crs_model_bank_state(bench.m, 1) == -1, "bank state %d right after a double flip, expected unknown",
           crs_model_bank_state(bench.m, 1));
    bench_frames(&bench, 1, 0x0003, 3000);
    bench_frames(&bench, 300, 0, 0);
    flags = bench_flags(&bench, 0);
    expect((flags & (1u << CRS_DFLAG_BANK_UE)) && (flags & (1u << CRS_DFLAG_UNCLASSIFIED)),
           "event walked over the flipped node has flags %04x", flags);
    expect(crs_model_write_register(bench.m, bench.cycle++, 0x30008, 1, 0xF, -1) == 2,
           "write to a bank in use accepted");
    own_record(&bench, 0, desc);
    crs_model_slot_release(bench.m, bench.cycle, 0);
    expect(crs_model_check_descriptor(bench.m, 0, desc, 0) == 0, "BANK_UE record refused");
    expect(crs_model_bank_state(bench.m, 1) == 1, "bank state %d after the walk, expected BAD",
           crs_model_bank_state(bench.m, 1));

    /* the next event finds the bank BAD, and a commit selecting it is refused */
    bench_frames(&bench, 1, 0x000C, 3000);
    bench_frames(&bench, 300, 0, 0);
    flags = bench_flags(&bench, 1);
    expect((flags & (1u << CRS_DFLAG_NO_BANK)) && !(flags & (1u << CRS_DFLAG_BANK_UE)),
           "event after the walk has flags %04x, expected NO_BANK", flags);
    crs_model_slot_release(bench.m, bench.cycle, 1);
    bench_write(&bench, 0x044, 20);
    bench_write(&bench, 0x00C, 1);
    bench_frames(&bench, 2, 0, 0);
    crs_model_read_register(bench.m, 0x00C, &value);
    expect(value == 2 && crs_model_generation(bench.m) == 1, "commit of a BAD bank: COMMIT %x, generation %d", value,
           crs_model_generation(bench.m));

    /* BANK_CLEAR on the bank, no longer in use, clears BAD and the flipped word */
    bench_write(&bench, 0x058, 0);
    bench_write(&bench, 0x00C, 1);
    bench_frames(&bench, 2, 0, 0);
    expect(bench_write(&bench, 0x010, 2) == 0, "BANK_CLEAR of a bank not in use refused");
    expect(crs_model_bank_state(bench.m, 1) == 0, "bank state %d after BANK_CLEAR", crs_model_bank_state(bench.m, 1));
    crs_model_destroy(bench.m);

    /* the scrubber may find the word first: a record with NO_BANK is accepted too */
    bank_upset_start(&bench);
    crs_model_bank_upset(bench.m, bench.cycle, 1, 1, 0, 2);
    bench_frames(&bench, 1, 0x0003, 3000);
    bench_frames(&bench, 300, 0, 0);
    own_record(&bench, 0, desc);
    desc[0] = (desc[0] & ~((uint64_t)CLASS_FLAGS_TEST << 16)) |
              ((uint64_t)((1u << CRS_DFLAG_NO_BANK) | (1u << CRS_DFLAG_UNCLASSIFIED)) << 16);
    desc[3] &= 0xFFFF;
    desc[3] |= 15ull << 16;
    for (int i = 6; i < 10; i++)
        desc[i] = 0;
    crs_model_slot_release(bench.m, bench.cycle, 0);
    expect(crs_model_check_descriptor(bench.m, 0, desc, 0) == 0, "NO_BANK record after a flipped root refused");
    expect(crs_model_bank_state(bench.m, 1) == 1, "bank not BAD after a NO_BANK record");

    /* a classified record is not */
    bench_frames(&bench, 1, 0x0030, 3000);
    bench_frames(&bench, 300, 0, 0);
    own_record(&bench, 1, desc);
    desc[0] &= ~((uint64_t)CLASS_FLAGS_TEST << 16);
    desc[3] = (desc[3] & 0xFFFF) | (2ull << 16) | (37ull << 24);
    desc[6] = 0;
    desc[7] = 37;
    expect(crs_model_check_descriptor(bench.m, 1, desc, 0) > 0, "classified record on a BAD bank accepted");
    crs_model_destroy(bench.m);

    /* without a walk, the scrubber marks the bank BAD within one sweep */
    bank_upset_start(&bench);
    crs_model_bank_upset(bench.m, bench.cycle, 1, 0, 4000, 2);
    bench_frames(&bench, 2048 * 256 / 16, 0, 0);
    expect(crs_model_bank_state(bench.m, 1) == -1, "bank state %d inside the sweep", crs_model_bank_state(bench.m, 1));
    bench_frames(&bench, 2048 / 16 + 2, 0, 0);
    expect(crs_model_bank_state(bench.m, 1) == 1, "bank state %d after one sweep", crs_model_bank_state(bench.m, 1));
    crs_model_destroy(bench.m);
}

static void test_fe_upset(void)
{
    event_bench_t bench;
    int64_t error_frame;
    int error;
    uint32_t flags;

    bench_start(&bench);
    bench_write(&bench, 0x040, (128u << 16) | 256);
    bench_write(&bench, 0x044, 16);
    bench_write(&bench, 0x04C, 0x0C04);
    bench_write(&bench, 0x00C, 1);
    bench_write(&bench, 0x008, 3);
    bench_frames(&bench, 400, 0x0001, 100);

    /* a single flip changes nothing, a double flip restarts channel 0 at its next word */
    crs_model_fe_upset(bench.m, bench.cycle, 0, 1);
    bench_frames(&bench, 1, 0x0001, 100);
    expect(crs_model_frame_sample(bench.m, 400, 0, &error) == 0, "channel 0 after a single flip holds %d",
           crs_model_frame_sample(bench.m, 400, 0, &error));
    crs_model_fe_upset(bench.m, bench.cycle, 0, 2);
    bench_frames(&bench, 1, 0x0001, 600);
    error_frame = 401;
    bench_frames(&bench, 1, 0x0001, 600);
    expect(crs_model_frame_sample(bench.m, error_frame, 0, &error) == 0, "restarted channel 0 holds %d",
           crs_model_frame_sample(bench.m, error_frame, 0, &error));
    expect(crs_model_mean_square(bench.m, 0) == 256, "restarted channel 0 mean square %u",
           crs_model_mean_square(bench.m, 0));

    /* a window over the error and one that starts inside the 2^(4+3) frames are flagged, a later one is not */
    bench_frames(&bench, 40, 0, 0);
    bench_frames(&bench, 1, 0x0006, 3000);
    bench_frames(&bench, 150, 0, 0);
    bench_frames(&bench, 1, 0x0030, 3000);
    bench_frames(&bench, 700, 0, 0);
    bench_frames(&bench, 1, 0x00C0, 3000);
    bench_frames(&bench, 300, 0, 0);
    expect(crs_model_trigger_count(bench.m) == 3, "%d triggers", crs_model_trigger_count(bench.m));
    flags = bench_flags(&bench, 0);
    expect((flags & (1u << CRS_DFLAG_FE_UE)) && (flags & (1u << CRS_DFLAG_UNCLASSIFIED)),
           "window over the error has flags %04x", flags);
    flags = bench_flags(&bench, 1);
    expect((flags & (1u << CRS_DFLAG_FE_UE)) != 0, "window starting %d frames after the error has flags %04x",
           (int)(402 + 40 + 1 + 150 - 128 - error_frame), flags);
    flags = bench_flags(&bench, 2);
    expect(!(flags & (1u << CRS_DFLAG_FE_UE)), "window after the settling time has flags %04x", flags);
    crs_model_destroy(bench.m);
}

static void test_retriggers_each_count(void)
{
    event_bench_t bench;
    uint32_t count;

    bench_start(&bench);
    bench_write(&bench, 0x040, (128u << 16) | 256);
    bench_write(&bench, 0x044, 300);
    bench_write(&bench, 0x048, (8u << 16) | 2);
    bench_write(&bench, 0x00C, 1);
    bench_write(&bench, 0x008, 3);
    bench_frames(&bench, 400, 0, 0);

    bench_frames(&bench, 1, 0x0003, 3000);
    bench_frames(&bench, 19, 0, 0);
    bench_frames(&bench, 1, 0x000C, 3000);
    bench_frames(&bench, 29, 0, 0);
    /* one channel alone expires after 8 frames */
    bench_frames(&bench, 1, 0x0010, 3000);
    bench_frames(&bench, 19, 0, 0);
    /* two channels three frames apart qualify */
    bench_frames(&bench, 1, 0x0020, 3000);
    bench_frames(&bench, 2, 0, 0);
    bench_frames(&bench, 1, 0x0040, 3000);
    bench_frames(&bench, 26, 0, 0);
    bench_frames(&bench, 1, 0x0180, 3000);
    bench_frames(&bench, 299, 0, 0);
    /* hold-off ended at frame 700 */
    bench_frames(&bench, 1, 0x0600, 3000);
    bench_frames(&bench, 300, 0, 0);

    expect(crs_model_trigger_count(bench.m) == 2, "%d triggers", crs_model_trigger_count(bench.m));
    crs_model_counter(bench.m, CRS_CNT_RETRIGGERS, &count);
    expect(count == 3, "RETRIGGERS %u", count);
    crs_model_counter(bench.m, CRS_CNT_CAND_EXPIRED, &count);
    expect(count == 1, "CAND_EXPIRED %u", count);
    expect((bench_flags(&bench, 0) >> CRS_DFLAG_RETRIGGER) & 1, "RETRIGGER flag missing");
    expect(!((bench_flags(&bench, 1) >> CRS_DFLAG_RETRIGGER) & 1), "RETRIGGER flag on the second event");
    crs_model_destroy(bench.m);
}

/* a record of the model's trigger as a DUT writes it after an age test: WINDOW_UE and class 15, TRUNCATED
 * when the readout ended at its start, and a payload of its own length */
static void ended_record(event_bench_t *bench, int index, int truncated, uint64_t length, uint64_t desc[32])
{
    own_record(bench, index, desc);
    desc[0] &= ~((uint64_t)CLASS_FLAGS_TEST << 16);
    desc[0] |= (uint64_t)((1u << CRS_DFLAG_WINDOW_UE) | (1u << CRS_DFLAG_UNCLASSIFIED)) << 16;
    if (truncated)
        desc[0] |= 1ull << (16 + CRS_DFLAG_TRUNCATED);
    desc[3] = (desc[3] & 0xFFFF) | (15ull << 16);
    for (int i = 6; i < 26; i++)
        desc[i] = 0;
    desc[4] = (desc[4] & 0xFFFFFFFF) | (length << 32);
}

static void test_readout_age(void)
{
    event_bench_t bench;
    uint64_t desc[32];
    int64_t start;

    /* W 256, P 128, no hold-off, a candidate open for 65,535 frames; windows qualified on channel 8 when
     * their first frame is 4,100 and 4,029 frames old */
    bench_start(&bench);
    bench_write(&bench, 0x040, (128u << 16) | 256);
    bench_write(&bench, 0x044, 0);
    bench_write(&bench, 0x048, (65535u << 16) | 2);
    bench_write(&bench, 0x00C, 1);
    bench_write(&bench, 0x008, 3);
    bench_frames(&bench, 400, 0, 0);
    for (int i = 0; i < 2; i++) {
        int age = i == 0 ? 4100 : 4029;
        bench_frames(&bench, 1, 0x0001, 3000);
        bench_frames(&bench, age - 128 - 1, 0, 0);
        bench_frames(&bench, 1, 0x0100, 3000);
        bench_frames(&bench, 100, 0, 0);
        crs_model_slot_release(bench.m, bench.cycle, i);
        bench_frames(&bench, 100, 0, 0);
    }
    expect(crs_model_trigger_count(bench.m) == 2, "%d triggers", crs_model_trigger_count(bench.m));
    expect(crs_model_readout_age(bench.m, 0) == CRS_AGE_START, "window 4,100 frames old: outcomes %d",
           crs_model_readout_age(bench.m, 0));
    expect(crs_model_readout_age(bench.m, 1) == CRS_AGE_READ, "window 4,029 frames old: outcomes %d",
           crs_model_readout_age(bench.m, 1));
    own_record(&bench, 0, desc);
    expect(crs_model_check_descriptor(bench.m, 0, desc, 0) > 0, "late window accepted as read whole");
    ended_record(&bench, 0, 0, 0, desc);
    expect(crs_model_check_descriptor(bench.m, 0, desc, 0) > 0, "late window accepted without TRUNCATED");
    ended_record(&bench, 0, 1, 0, desc);
    desc[3] = (desc[3] & 0xFFFF) | (1ull << 16);
    expect(crs_model_check_descriptor(bench.m, 0, desc, 0) > 0, "late window accepted with a class");
    ended_record(&bench, 0, 1, 64, desc);
    expect(crs_model_check_descriptor(bench.m, 0, desc, 0) == 0, "late window ended at its start refused");
    start = (int64_t)(desc[4] & 0xFFFFFFFF) + 64;
    own_record(&bench, 1, desc);
    expect((int64_t)(desc[4] & 0xFFFFFFFF) == start && crs_model_check_descriptor(bench.m, 1, desc, 0) == 0,
           "window 4,029 frames old refused read whole (start %llu, expected %lld)",
           (unsigned long long)(desc[4] & 0xFFFFFFFF), (long long)start);
    crs_model_destroy(bench.m);

    /* W 2,048 and P 1,024, then 3,500 one-word frames from the fifth frame after the window: the readout keeps
     * one frame per 16 cycles and its next frame reaches 4,064 frames of age */
    bench_start(&bench);
    bench_write(&bench, 0x040, (1024u << 16) | 2048);
    bench_write(&bench, 0x044, 1);
    bench_write(&bench, 0x048, (2u << 16) | 2);
    bench_write(&bench, 0x00C, 1);
    bench_write(&bench, 0x008, 3);
    bench_frames(&bench, 1200, 0, 0);
    bench_frames(&bench, 1, 0x0003, 3000);
    bench_frames(&bench, 1027, 0, 0);
    for (int i = 0; i < 3500; i++)
        crs_model_adc_word(bench.m, bench.cycle++, 15, 0);
    expect(crs_model_trigger_count(bench.m) == 1, "%d triggers", crs_model_trigger_count(bench.m));
    expect(crs_model_readout_age(bench.m, 0) == CRS_AGE_RUNNING, "one-word frames: outcomes %d",
           crs_model_readout_age(bench.m, 0));
    own_record(&bench, 0, desc);
    expect(crs_model_check_descriptor(bench.m, 0, desc, 0) > 0, "overrun window accepted as read whole");
    ended_record(&bench, 0, 0, 4000, desc);
    expect(crs_model_check_descriptor(bench.m, 0, desc, 0) == 0, "readout ended while it ran refused");
    crs_model_destroy(bench.m);

    /* 2,000 one-word frames leave every frame younger than the limit */
    bench_start(&bench);
    bench_write(&bench, 0x040, (1024u << 16) | 2048);
    bench_write(&bench, 0x044, 1);
    bench_write(&bench, 0x048, (2u << 16) | 2);
    bench_write(&bench, 0x00C, 1);
    bench_write(&bench, 0x008, 3);
    bench_frames(&bench, 1200, 0, 0);
    bench_frames(&bench, 1, 0x0003, 3000);
    bench_frames(&bench, 1027, 0, 0);
    for (int i = 0; i < 2000; i++)
        crs_model_adc_word(bench.m, bench.cycle++, 15, 0);
    expect(crs_model_readout_age(bench.m, 0) == CRS_AGE_READ, "2,000 one-word frames: outcomes %d",
           crs_model_readout_age(bench.m, 0));
    crs_model_destroy(bench.m);
}

/* COUNTERS_CLEAR renumbers a trigger whose decision, 25 cycles after its qualifying word, comes at or after it */
static void test_counters_clear_trigger(void)
{
    event_bench_t bench;
    uint64_t desc[32];
    uint64_t care[32];
    int outcome;
    int64_t word;
    int64_t offsets[3] = {24, 25, 26};
    uint32_t numbers[3] = {1, 1, 2};

    for (int i = 0; i < 3; i++) {
        bench_start(&bench);
        bench_write(&bench, 0x040, (128u << 16) | 256);
        bench_write(&bench, 0x044, 0);
        bench_write(&bench, 0x00C, 1);
        bench_write(&bench, 0x008, 3);
        bench_frames(&bench, 400, 0, 0);
        bench_frames(&bench, 1, 0x0003, 3000);
        bench_frames(&bench, 299, 0, 0);
        crs_model_slot_release(bench.m, bench.cycle, 0);
        bench_frames(&bench, 1, 0x0003, 3000);
        word = bench.cycle - 15;
        bench.cycle = word + offsets[i];
        bench_write(&bench, 0x010, 4);
        bench_frames(&bench, 299, 0, 0);
        crs_model_expected_descriptor(bench.m, 1, desc, care, &outcome);
        expect(crs_model_trigger_count(bench.m) == 2 && (uint32_t)(desc[0] >> 32) == numbers[i],
               "clear %lld cycles after the qualifying word: trigger 1 is event %u, expected %u",
               (long long)offsets[i], (uint32_t)(desc[0] >> 32), numbers[i]);
        crs_model_destroy(bench.m);
    }
}

int main(void)
{
    struct {
        const char *name;
        void (*run)(void);
    } tests[] = {
        {"dwt53_round_trip", test_dwt53_round_trip},
        {"schedule", test_schedule},
        {"rice_k_rule", test_rice_k_rule},
        {"rice_round_trip", test_rice_round_trip},
        {"log2", test_log2},
        {"dwt97_against_float", test_dwt97_against_float},
        {"conditioning", test_conditioning},
        {"frame_rules", test_frame_rules},
        {"trees", test_trees},
        {"features", test_features},
        {"event_flow", test_event_flow},
        {"aborted", test_aborted},
        {"pretrigger_short", test_pretrigger_short},
        {"holdoff_before_p", test_holdoff_before_p},
        {"slots_and_drops", test_slots_and_drops},
        {"watchdog_padding", test_watchdog_padding},
        {"watchdog_from_reset", test_watchdog_from_reset},
        {"commit_rules", test_commit_rules},
        {"time_load", test_time_load},
        {"double_loss", test_double_loss},
        {"freeze_per_sample", test_freeze_per_sample},
        {"recurring_channel", test_recurring_channel},
        {"trigger_allowed", test_trigger_allowed},
        {"front_end_apply", test_front_end_apply},
        {"front_end_shadow_write", test_front_end_shadow_write},
        {"front_end_qualification", test_front_end_qualification},
        {"front_end_pending_write", test_front_end_pending_write},
        {"bank_generation0", test_bank_generation0},
        {"bank_write_checks", test_bank_write_checks},
        {"drop_desc_stops_capture", test_drop_desc_stops_capture},
        {"payload_start", test_payload_start},
        {"retriggers_each_count", test_retriggers_each_count},
        {"decode_truncated", test_decode_truncated},
        {"bank_bad", test_bank_bad},
        {"bank_upset", test_bank_upset},
        {"fe_upset", test_fe_upset},
        {"readout_age", test_readout_age},
        {"counters_clear_trigger", test_counters_clear_trigger},
    };
    int passed = 0;
    int failed = 0;

    for (size_t i = 0; i < sizeof tests / sizeof tests[0]; i++) {
        int before = failures;
        long checks_before = checks;
        tests[i].run();
        if (failures == before && checks > checks_before) {
            printf("PASS %s (%ld checks)\n", tests[i].name, checks - checks_before);
            passed++;
        } else {
            printf("FAIL %s (%d mismatches)\n", tests[i].name, failures - before);
            failed++;
        }
    }
    printf("%d passed, %d failed\n", passed, failed);
    return failed ? 1 : 0;
}
