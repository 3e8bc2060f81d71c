#include <math.h>
#include <stdint.h>
#include <string.h>

#include "../../model/crs_model.h"

#ifdef __cplusplus
extern "C" {
#endif

#define ENERGY_UNIT 16384.0

/* largest fine value per band for full-scale input, the bound of the design description */
static const int32_t fine_max[CRS_BANDS] = {2721408, 2752896, 2675456, 2590336, 2582144, 2726656};

static int32_t fine[CRS_CHANNELS][CRS_BANDS][CRS_W_MAX / 2];
static int32_t data[CRS_CHANNELS][CRS_BANDS][CRS_W_MAX / 2];
static double float_energy[CRS_BANDS];
static uint64_t exact_energy[CRS_BANDS];
static int length[CRS_BANDS];
static uint32_t rng = 1;

static uint32_t next_random(void)
{
    rng ^= rng << 13;
    rng ^= rng >> 17;
    rng ^= rng << 5;
    return rng;
}

static int pick(int low, int high) { return low + (int)(next_random() % (uint32_t)(high - low + 1)); }

static double gaussian(void)
{
    double u = (next_random() + 1.0) / 4294967297.0;
    double v = (next_random() + 1.0) / 4294967297.0;
    return sqrt(-2.0 * log(u)) * cos(6.283185307179586 * v);
}

static int clamp14(double v)
{
    long r = lround(v);
    return r < -8192 ? -8192 : (r > 8191 ? 8191 : (int)r);
}

void em_seed(int seed)
{
    rng = (uint32_t)seed * 2246822519u + 7u;
    if (rng == 0)
        rng = 1;
}

int em_random(int low, int high) { return pick(low, high); }

/* float64 9/7 of the top-level testbench helper */
void crs_float97(const int *x, int w, double *band[CRS_BANDS]);

/* one channel's input through the model's fixed-point transform and the float one */
static void transform_channel(int c, const int *x, int w)
{
    int coef_storage[CRS_BANDS][CRS_W_MAX / 2];
    int32_t fine_storage[CRS_BANDS][CRS_W_MAX / 2];
    double float_storage[CRS_BANDS][CRS_W_MAX / 2];
    int *coef[CRS_BANDS];
    int32_t *copy[CRS_BANDS];
    double *band[CRS_BANDS];

    for (int b = 0; b < CRS_BANDS; b++) {
        coef[b] = coef_storage[b];
        copy[b] = fine_storage[b];
        band[b] = float_storage[b];
    }
    crs_dwt97_forward(x, w, coef, copy);
    crs_float97(x, w, band);
    for (int b = 0; b < CRS_BANDS; b++) {
        for (int i = 0; i < length[b]; i++) {
            fine[c][b][i] = copy[b][i];
            data[c][b][i] = coef[b][i];
            float_energy[b] += ENERGY_UNIT * band[b][i] * band[b][i];
        }
    }
}

/* coefficients set directly; the float reference is then the fine values themselves */
static void direct_channel(int c, int mode, int silent_mask)
{
    for (int b = 0; b < CRS_BANDS; b++) {
        int silent = (silent_mask >> b) & 1;
        int fraction = crs_fine_fraction(b);
        int scale = pick(1, fine_max[b]);
        for (int i = 0; i < length[b]; i++) {
            int32_t v;
            double value;
            if (silent)
                v = 0;
            else if (mode == 4)
                v = (next_random() & 1) ? fine_max[b] - pick(0, 63) : -fine_max[b] + pick(0, 63);
            else
                v = pick(-scale, scale);
            fine[c][b][i] = v;
            data[c][b][i] = (v + (1 << (fraction - 1))) >> fraction;
            value = (double)v / (double)(1 << fraction);
            float_energy[b] += ENERGY_UNIT * value * value;
        }
    }
}

/* modes through the transform: 0 bursts and tones, 1 3-LSB noise on one channel, 2 3-LSB noise on every
   channel, 6 full-scale random input; modes set directly: 3 silent bands, 4 full-scale bound, 5 all silent,
   7 random values */
void em_generate(int w, int mode)
{
    int x[CRS_W_MAX];
    int noisy = pick(0, 15);
    int silent_mask = mode == 5 ? 0x3F : (mode == 3 ? pick(1, 0x3E) : 0);

    memset(float_energy, 0, sizeof float_energy);
    memset(exact_energy, 0, sizeof exact_energy);
    for (int b = 0; b < CRS_BANDS; b++)
        length[b] = crs_band_length(w, b);
    for (int c = 0; c < CRS_CHANNELS; c++) {
        if (mode == 3 || mode == 4 || mode == 5 || mode == 7) {
            direct_channel(c, mode, silent_mask);
            continue;
        }
        double amplitude = pick(0, 6000);
        double period = pick(3, 400);
        int onset = pick(0, w - 1);
        double noise = pick(0, 60);
        for (int k = 0; k < w; k++) {
            double v;
            if (mode == 1)
                v = c == noisy ? 3.0 * gaussian() : 0.0;
            else if (mode == 2)
                v = 3.0 * gaussian();
            else if (mode == 6)
                v = (next_random() & 1) ? 8191 : -8192;
            else
                v = noise * gaussian() +
                    (k >= onset ? amplitude * exp(-(k - onset) / 300.0) * sin(6.283185307179586 * k / period) : 0.0);
            x[k] = clamp14(v);
        }
        transform_channel(c, x, w);
    }
    for (int c = 0; c < CRS_CHANNELS; c++) {
        for (int b = 0; b < CRS_BANDS; b++) {
            for (int i = 0; i < length[b]; i++) {
                exact_energy[b] += (uint64_t)crs_energy_square(b, fine[c][b][i]);
            }
        }
    }
    for (int b = 0; b < CRS_BANDS; b++)
        exact_energy[b] <<= crs_energy_shift(b);
}

int em_length(int band) { return length[band]; }
int em_fine(int c, int band, int i) { return fine[c][band][i]; }
int em_data(int c, int band, int i) { return data[c][band][i]; }

/* entries 56 to 62 with the model's logarithm */
int em_feature(int index)
{
    uint64_t total = 0;
    for (int b = 0; b < CRS_BANDS; b++)
        total += exact_energy[b];
    if (index == 62)
        return (int16_t)crs_log2_q8(total);
    return (int16_t)(crs_log2_q8(exact_energy[index - 56]) - crs_log2_q8(total));
}

/* float64 log2 ratio of band b; returns 0 where the band or the total is silent */
int em_float_ratio(int band, double *ratio)
{
    double total = 0.0;
    for (int b = 0; b < CRS_BANDS; b++)
        total += float_energy[b];
    if (float_energy[band] <= 0.0 || total <= 0.0 || exact_energy[band] == 0)
        return 0;
    *ratio = log2(float_energy[band] / total);
    return 1;
}

#ifdef __cplusplus
}
#endif
