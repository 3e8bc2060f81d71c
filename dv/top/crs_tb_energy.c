#include <math.h>
#include <stdint.h>
#include <stdlib.h>
#include <string.h>

#include "../model/crs_model.h"

#ifdef __cplusplus
extern "C" {
#endif

/* float64 9/7 with the exact lifting constants and the specification's mirrored edges */
void crs_float97(const int *x, int w, double *band[CRS_BANDS])
{
    const double alpha = -1.586134342059924, beta = -0.052980118572961;
    const double gamma = 0.882911075530934, delta = 0.443506852043971, k = 1.230174104914001;
    double work[CRS_W_MAX];
    double s[CRS_W_MAX / 2];
    double d[CRS_W_MAX / 2];
    int n = w;

    for (int i = 0; i < w; i++)
        work[i] = x[i];
    for (int level = 0; level < CRS_LEVELS; level++) {
        int half = n / 2;
        for (int i = 0; i < half; i++)
            d[i] = work[2 * i + 1] + alpha * (work[2 * i] + (2 * i + 2 < n ? work[2 * i + 2] : work[n - 2]));
        for (int i = 0; i < half; i++)
            s[i] = work[2 * i] + beta * ((i > 0 ? d[i - 1] : d[0]) + d[i]);
        for (int i = 0; i < half; i++)
            d[i] += gamma * (s[i] + (i + 1 < half ? s[i + 1] : s[half - 1]));
        for (int i = 0; i < half; i++)
            s[i] += delta * ((i > 0 ? d[i - 1] : d[0]) + d[i]);
        for (int i = 0; i < half; i++) {
            band[level][i] = d[i] * k;
            work[i] = s[i] / k;
        }
        n = half;
    }
    memcpy(band[CRS_BAND_A5], work, sizeof(double) * (size_t)n);
}

/* a record's payload, rebuilt through the model's Rice decoder and inverse 5/3, then the float band energies */
static uint64_t payload[CRS_CHANNELS * CRS_W_MAX];
static int payload_words;
static int payload_w;
static double band_energy[CRS_BANDS];

void et_begin(int w)
{
    payload_w = w;
    payload_words = 0;
}

void et_word(long long word)
{
    if (payload_words < CRS_CHANNELS * CRS_W_MAX)
        payload[payload_words++] = (uint64_t)word;
}

/* returns 1 when every coefficient of the window decoded */
int et_finish(void)
{
    static int storage[CRS_CHANNELS][CRS_W_MAX];
    static uint8_t valid_storage[CRS_CHANNELS][CRS_W_MAX];
    int *coef[CRS_CHANNELS][CRS_BANDS];
    uint8_t *valid[CRS_CHANNELS][CRS_BANDS];
    int w = payload_w;
    int decoded;

    memset(band_energy, 0, sizeof band_energy);
    if (w < CRS_W_MIN || w > CRS_W_MAX || w % 32)
        return 0;
    for (int c = 0; c < CRS_CHANNELS; c++) {
        int *base = storage[c];
        uint8_t *flags = valid_storage[c];
        for (int b = 0; b < CRS_BANDS; b++) {
            coef[c][b] = base;
            valid[c][b] = flags;
            base += crs_band_length(w, b);
            flags += crs_band_length(w, b);
        }
    }
    decoded = crs_rice_decode(w, payload, (int64_t)payload_words * 64, coef, valid);
    if (decoded != CRS_CHANNELS * w)
        return 0;
    for (int c = 0; c < CRS_CHANNELS; c++) {
        int x[CRS_W_MAX];
        double float_storage[CRS_BANDS][CRS_W_MAX / 2];
        double *band[CRS_BANDS];
        crs_dwt53_inverse(coef[c], w, x);
        for (int b = 0; b < CRS_BANDS; b++)
            band[b] = float_storage[b];
        crs_float97(x, w, band);
        for (int b = 0; b < CRS_BANDS; b++)
            for (int i = 0; i < crs_band_length(w, b); i++)
                band_energy[b] += band[b][i] * band[b][i];
    }
    return 1;
}

/* float64 log2 ratio of a band to the total; returns 0 where either is zero */
int et_ratio(int band, double *ratio)
{
    double total = 0.0;
    for (int b = 0; b < CRS_BANDS; b++)
        total += band_energy[b];
    if (band_energy[band] <= 0.0 || total <= 0.0)
        return 0;
    *ratio = log2(band_energy[band] / total);
    return 1;
}

#ifdef __cplusplus
}
#endif
