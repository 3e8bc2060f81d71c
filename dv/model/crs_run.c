#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "crs_model.h"
#include "crs_stream.h"

/* runs ADC stream files through the reference model alone, as a DUT with an
 * idle memory would see them, and dumps every recorded event */

typedef struct {
    const char *name;
    uint32_t offset;
    int shift;
    uint32_t mask;
} setting_t;

static const setting_t settings[] = {
    {"w", 0x040, 0, 0xFFF},          {"p", 0x040, 16, 0x7FF},       {"holdoff", 0x044, 0, 0xFFFF},
    {"coinc_count", 0x048, 0, 0x1F}, {"coinc_window", 0x048, 16, 0xFFFF}, {"hp_shift", 0x04C, 0, 0xF},
    {"ms_shift", 0x04C, 8, 0xF},     {"ms_min", 0x050, 0, 0xFFFFFFFF}, {"watchdog", 0x054, 0, 0xFFFFFF},
    {"bank", 0x058, 0, 1},           {"lowconf", 0x058, 8, 0xFFFFFF},
};

static uint32_t shadow[0x24];

static int64_t load_bank(crs_model_t *m, const char *path, int64_t cycle)
{
    crs_bank_file_t *bank = crs_bank_file_open(path);
    uint32_t addr;
    uint32_t data;
    int status;

    if (!bank)
        exit(2);
    while ((status = crs_bank_file_next(bank, &addr, &data)) == 1)
        if (crs_model_write_register(m, cycle++, addr, data, 0xF, -1) != 0) {
            fprintf(stderr, "crs_run: bank write %05x refused\n", addr);
            exit(2);
        }
    crs_bank_file_close(bank);
    if (status < 0)
        exit(2);
    return cycle;
}

static void apply_setting(const char *text)
{
    char name[32];
    unsigned long value;

    if (sscanf(text, "%31[^=]=%lu", name, &value) != 2) {
        fprintf(stderr, "crs_run: bad setting %s\n", text);
        exit(2);
    }
    if (strcmp(name, "thresh") == 0) {
        for (int i = 0; i < 4; i++)
            shadow[(0x80 - 0x40) / 4 + i] = (uint32_t)(value & 0xFF) * 0x01010101u;
        return;
    }
    for (size_t i = 0; i < sizeof settings / sizeof settings[0]; i++) {
        if (strcmp(name, settings[i].name) == 0) {
            uint32_t *word = &shadow[(settings[i].offset - 0x40) / 4];
            *word = (*word & ~(settings[i].mask << settings[i].shift)) |
                    (((uint32_t)value & settings[i].mask) << settings[i].shift);
            return;
        }
    }
    fprintf(stderr, "crs_run: unknown setting %s\n", name);
    exit(2);
}

static void dump_event(FILE *out, crs_model_t *m, int index)
{
    uint64_t desc[32];
    uint64_t care[32];
    uint64_t thr[CRS_CHANNELS];
    int outcome;
    int32_t header[8];
    int w;
    int16_t *window;

    crs_model_expected_descriptor(m, index, desc, care, &outcome);
    crs_model_event_thresholds(m, index, thr);
    w = (int)(desc[2] & 0xFFF);
    header[0] = index;
    header[1] = (int32_t)(desc[0] >> 32);
    header[2] = w;
    header[3] = (int32_t)((desc[2] >> 32) & 1);
    header[4] = (int32_t)((desc[0] >> 16) & 0xFFFF);
    {
        int words = 0;
        int64_t bits = 0;
        crs_model_payload_size(m, index, &words, &bits);
        header[5] = (int32_t)bits;
    }
    header[6] = outcome;
    header[7] = 0;
    fwrite(header, sizeof header, 1, out);
    fwrite(desc, sizeof desc, 1, out);
    fwrite(thr, sizeof thr, 1, out);
    window = (int16_t *)malloc(sizeof(int16_t) * (size_t)w * CRS_CHANNELS);
    for (int k = 0; k < w; k++)
        for (int c = 0; c < CRS_CHANNELS; c++)
            window[k * CRS_CHANNELS + c] = (int16_t)crs_model_window_sample(m, index, k, c);
    fwrite(window, sizeof(int16_t), (size_t)w * CRS_CHANNELS, out);
    free(window);
}

int main(int argc, char **argv)
{
    crs_model_t *m = crs_model_create(0);
    const char *banks[2] = {NULL, NULL};
    const char *dump = NULL;
    FILE *out = NULL;
    int64_t latency = 4000;
    int64_t cycle = 1;
    int next = 0;
    int64_t *due = NULL;
    int recorded = 0;
    int dropped = 0;
    int64_t payload_bits = 0;
    int64_t samples = 0;
    uint32_t value;

    for (int i = 0; i < 0x24; i++) {
        uint32_t addr = 0x40 + 4 * (uint32_t)i;
        crs_model_read_register(m, addr, &shadow[i]);
    }

    int first_stream = argc;
    for (int i = 1; i < argc; i++) {
        if (strcmp(argv[i], "--bank0") == 0 && i + 1 < argc)
            banks[0] = argv[++i];
        else if (strcmp(argv[i], "--bank1") == 0 && i + 1 < argc)
            banks[1] = argv[++i];
        else if (strcmp(argv[i], "--dump") == 0 && i + 1 < argc)
            dump = argv[++i];
        else if (strcmp(argv[i], "--latency") == 0 && i + 1 < argc)
            latency = atoll(argv[++i]);
        else if (strcmp(argv[i], "--energies") == 0)
            crs_model_enable_energies(m, 1);
        else if (strcmp(argv[i], "--set") == 0 && i + 1 < argc) {
            char *list = argv[++i];
            for (char *item = strtok(list, ","); item; item = strtok(NULL, ","))
                apply_setting(item);
        } else {
            first_stream = i;
            break;
        }
    }
    if (first_stream >= argc) {
        fprintf(stderr, "usage: crs_run [--bank0 file] [--bank1 file] [--set name=value,...] [--dump file] "
                        "[--latency cycles] [--energies] stream...\n");
        return 2;
    }

    /* reset, banks, configuration; the reset configuration holds no bank */
    crs_model_reset_end(m, 0);
    for (int b = 0; b < 2; b++)
        if (banks[b])
            cycle = load_bank(m, banks[b], cycle);
    for (int i = 0; i < 0x24; i++) {
        uint32_t addr = 0x40 + 4 * (uint32_t)i;
        uint32_t old;
        if (crs_model_read_register(m, addr, &old) && old != shadow[i])
            crs_model_write_register(m, cycle++, addr, shadow[i], 0xF, -1);
    }
    crs_model_write_register(m, cycle++, 0x00C, 1, 0xF, -1);
    crs_model_write_register(m, cycle++, 0x008, 7, 0xF, -1);
    crs_model_read_register(m, 0x00C, &value);
    if (value & 2) {
        fprintf(stderr, "crs_run: configuration refused\n");
        return 2;
    }
    if (dump) {
        out = fopen(dump, "wb");
        fwrite("CRSEVT1\n", 1, 8, out);
    }

    for (int s = first_stream; s < argc; s++) {
        crs_stream_t *stream = crs_stream_open(argv[s]);
        int valid;
        int channel;
        int data;
        int status;

        if (!stream)
            return 2;
        while ((status = crs_stream_next(stream, &valid, &channel, &data)) == 1) {
            if (valid)
                crs_model_adc_word(m, cycle, channel, data);
            else
                crs_model_adc_idle(m, cycle);
            cycle++;

            /* a slot is freed a fixed time after its window is complete */
            due = (int64_t *)realloc(due, sizeof(int64_t) * (size_t)(crs_model_trigger_count(m) + 1));
            while (next < crs_model_trigger_count(m) && crs_model_event_ready(m, next)) {
                due[next] = cycle + latency;
                next++;
            }
            for (int i = recorded + dropped; i < next && due[i] <= cycle; i++) {
                uint64_t desc[32];
                uint64_t care[32];
                int outcome;
                crs_model_expected_descriptor(m, i, desc, care, &outcome);
                if (outcome == CRS_OUTCOME_DROP_SLOT) {
                    dropped++;
                } else {
                    int words;
                    int64_t bits;
                    crs_model_slot_release(m, cycle, i);
                    crs_model_payload_size(m, i, &words, &bits);
                    payload_bits += bits;
                    samples += (int64_t)(desc[2] & 0xFFF) * CRS_CHANNELS;
                    if (out)
                        dump_event(out, m, i);
                    recorded++;
                }
                crs_model_retire(m, i);
            }
        }
        crs_stream_close(stream);
        if (status < 0) {
            fprintf(stderr, "crs_run: %s is damaged\n", argv[s]);
            return 2;
        }
    }

    printf("cycles %lld\n", (long long)cycle);
    printf("triggers %d\n", crs_model_trigger_count(m));
    printf("recorded %d\n", recorded);
    printf("dropped %d\n", dropped);
    crs_model_counter(m, CRS_CNT_RETRIGGERS, &value);
    printf("retriggers %u\n", value);
    crs_model_counter(m, CRS_CNT_CAND_EXPIRED, &value);
    printf("expired %u\n", value);
    crs_model_counter(m, CRS_CNT_FRAME_ERRORS, &value);
    printf("frame_errors %u\n", value);
    printf("undecided_hits %u\n", crs_model_undecided_hit_count(m));
    printf("payload_bits %lld\n", (long long)payload_bits);
    printf("samples %lld\n", (long long)samples);
    printf("bits_per_sample %.3f\n", samples ? (double)payload_bits / (double)samples : 0.0);
    if (out)
        fclose(out);
    free(due);
    crs_model_destroy(m);
    return 0;
}
