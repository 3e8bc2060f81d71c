#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* reference Hsiao code, written from the description of the code and not from the RTL */

static int binomial(int n, int k)
{
    long long value = 1;
    int i;

    if (k < 0 || k > n)
        return 0;
    for (i = 1; i <= k; i++)
        value = value * (n - k + i) / i;
    return (int)value;
}

int ref_check_width(int data_w)
{
    int r;

    for (r = 3; r <= 12; r++)
        if (binomial(r, 3) + binomial(r, 5) > data_w)
            return r;
    return -1;
}

/* next larger integer with the same number of ones */
static unsigned next_same_weight(unsigned v)
{
    unsigned low = v & -v;
    unsigned ripple = v + low;

    return ripple | (((v ^ ripple) >> 2) / low);
}

static int column_table(int data_w, int r, unsigned *columns)
{
    int count = 0;
    int weight;

    for (weight = 3; weight <= 7 && count < data_w; weight += 2) {
        unsigned v;

        if (weight > r)
            break;
        for (v = (1u << weight) - 1; v < (1u << r) && count < data_w; v = next_same_weight(v))
            columns[count++] = v;
    }
    return count;
}

static int check_bits(int data_w, int r, uint64_t data)
{
    unsigned columns[128];
    int check = 0;
    int i;

    column_table(data_w, r, columns);
    for (i = 0; i < data_w; i++)
        if ((data >> i) & 1)
            check ^= (int)columns[i];
    return check;
}

static uint64_t data_mask(int data_w)
{
    return data_w >= 64 ? ~0ULL : ((1ULL << data_w) - 1);
}

int ref_encode(int data_w, long long data)
{
    int r = ref_check_width(data_w);

    return check_bits(data_w, r, (uint64_t)data & data_mask(data_w));
}

void ref_decode(int data_w, long long data, int check, long long *data_out, int *ce, int *ue,
                int *syndrome)
{
    unsigned columns[128];
    int r = ref_check_width(data_w);
    uint64_t word = (uint64_t)data & data_mask(data_w);
    int s;
    int i;

    column_table(data_w, r, columns);
    s = check_bits(data_w, r, word) ^ (check & ((1 << r) - 1));
    *syndrome = s;
    *data_out = (long long)word;
    *ce = 0;
    *ue = 0;
    if (s == 0)
        return;
    if ((s & (s - 1)) == 0) {
        *ce = 1;
        return;
    }
    for (i = 0; i < data_w; i++) {
        if ((int)columns[i] == s) {
            *data_out = (long long)(word ^ (1ULL << i));
            *ce = 1;
            return;
        }
    }
    *ue = 1;
}

#ifdef __cplusplus
}
#endif
