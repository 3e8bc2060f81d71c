#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#ifdef CRS_STREAM_ZLIB
#include <zlib.h>
#endif

#include "crs_stream.h"

/* ADC stream and tree bank files written by dv/gen/crs_gen.py */

struct crs_stream {
#ifdef CRS_STREAM_ZLIB
    gzFile file;
#else
    FILE *file;
#endif
    int kind;
    int remaining;
    int channel;
    int error;
};

enum { KIND_FRAMES = 1, KIND_IDLE = 2, KIND_WORDS = 3 };

static int read_bytes(crs_stream_t *stream, void *buffer, int count)
{
#ifdef CRS_STREAM_ZLIB
    return gzread(stream->file, buffer, (unsigned)count) == count;
#else
    return fread(buffer, 1, (size_t)count, stream->file) == (size_t)count;
#endif
}

static int read_u16(crs_stream_t *stream, uint16_t *value)
{
    uint8_t bytes[2];

    if (!read_bytes(stream, bytes, 2))
        return 0;
    *value = (uint16_t)(bytes[0] | bytes[1] << 8);
    return 1;
}

crs_stream_t *crs_stream_open(const char *path)
{
    crs_stream_t *stream = (crs_stream_t *)calloc(1, sizeof *stream);
    char magic[8];

#ifdef CRS_STREAM_ZLIB
    stream->file = gzopen(path, "rb");
#else
    stream->file = fopen(path, "rb");
#endif
    if (!stream->file || !read_bytes(stream, magic, 8) || memcmp(magic, "CRSADC1\n", 8) != 0) {
        fprintf(stderr, "crs_stream: %s is not a readable ADC stream\n", path);
        crs_stream_close(stream);
        return NULL;
    }
    return stream;
}

int crs_stream_next(crs_stream_t *stream, int *valid, int *channel, int *data)
{
    uint16_t header;
    uint16_t word;

    *valid = 0;
    *channel = 0;
    *data = 0;
    if (!stream || stream->error)
        return -1;
    while (stream->remaining == 0) {
        if (!read_u16(stream, &header)) {
            stream->error = 1;
            return -1;
        }
        if (header == 0)
            return 0;
        stream->kind = header >> 13;
        stream->remaining = header & 0x1FFF;
        stream->channel = 0;
        if (stream->kind == KIND_FRAMES)
            stream->remaining *= 16;
        else if (stream->kind != KIND_IDLE && stream->kind != KIND_WORDS) {
            stream->error = 1;
            return -1;
        }
    }

    stream->remaining--;
    if (stream->kind == KIND_IDLE)
        return 1;
    if (stream->kind == KIND_WORDS) {
        if (!read_u16(stream, &word)) {
            stream->error = 1;
            return -1;
        }
        *channel = word & 15;
    } else {
        *channel = stream->channel;
        stream->channel = (stream->channel + 1) & 15;
    }
    if (!read_u16(stream, &word)) {
        stream->error = 1;
        return -1;
    }
    *valid = 1;
    *data = (int16_t)word & 0x3FFF;
    return 1;
}

void crs_stream_close(crs_stream_t *stream)
{
    if (!stream)
        return;
#ifdef CRS_STREAM_ZLIB
    if (stream->file)
        gzclose(stream->file);
#else
    if (stream->file)
        fclose(stream->file);
#endif
    free(stream);
}

/* tree bank file as register writes */

struct crs_bank_file {
    FILE *file;
    int bank;
    int pending_high;
    uint32_t high;
    uint32_t high_addr;
};

crs_bank_file_t *crs_bank_file_open(const char *path)
{
    crs_bank_file_t *bank = (crs_bank_file_t *)calloc(1, sizeof *bank);

    bank->file = fopen(path, "r");
    if (!bank->file) {
        fprintf(stderr, "crs_stream: cannot open tree bank %s\n", path);
        free(bank);
        return NULL;
    }
    return bank;
}

int crs_bank_file_next(crs_bank_file_t *bank, uint32_t *addr, uint32_t *data)
{
    char line[256];

    if (!bank)
        return -1;
    if (bank->pending_high) {
        bank->pending_high = 0;
        *addr = bank->high_addr;
        *data = bank->high;
        return 1;
    }
    while (fgets(line, sizeof line, bank->file)) {
        char word[16];
        unsigned id;
        unsigned trees;
        unsigned classes;
        unsigned index;
        unsigned node;
        unsigned long long value;
        char *comment = strchr(line, '#');

        if (comment)
            *comment = 0;
        if (sscanf(line, "%15s", word) != 1)
            continue;
        if (strcmp(word, "bank") == 0 &&
            sscanf(line, "bank %d id %u trees %u classes %u", &bank->bank, &id, &trees, &classes) == 4) {
            /* the ID write comes first, the size after it */
            bank->pending_high = 1;
            bank->high_addr = 0x1C8u + 16u * (unsigned)bank->bank;
            bank->high = trees | classes << 8;
            *addr = 0x1C4u + 16u * (unsigned)bank->bank;
            *data = id & 0xFFFF;
            return 1;
        }
        if (strcmp(word, "root") == 0 && sscanf(line, "root %u %u", &index, &node) == 2) {
            *addr = 0x1000u + 0x100u * (unsigned)bank->bank + 4u * index;
            *data = node;
            return 1;
        }
        if (strcmp(word, "node") == 0 && sscanf(line, "node %u %llx", &index, &value) == 2) {
            *addr = 0x20000u + 0x10000u * (unsigned)bank->bank + 8u * index;
            *data = (uint32_t)value;
            bank->pending_high = 1;
            bank->high_addr = *addr + 4;
            bank->high = (uint32_t)(value >> 32) & 0xFFFFFF;
            return 1;
        }
        if (strcmp(word, "end") == 0)
            return 0;
        fprintf(stderr, "crs_stream: bad tree bank line: %s", line);
        return -1;
    }
    return 0;
}

void crs_bank_file_close(crs_bank_file_t *bank)
{
    if (!bank)
        return;
    fclose(bank->file);
    free(bank);
}

/* DPI-C entry points */

void *crs_adc_open(const char *path)
{
    return crs_stream_open(path);
}

int crs_adc_next(void *stream, int *valid, int *channel, int *data)
{
    return crs_stream_next((crs_stream_t *)stream, valid, channel, data);
}

void crs_adc_close(void *stream)
{
    crs_stream_close((crs_stream_t *)stream);
}

void *crs_bank_open(const char *path)
{
    return crs_bank_file_open(path);
}

int crs_bank_next(void *bank, int *addr, int *data)
{
    return crs_bank_file_next((crs_bank_file_t *)bank, (uint32_t *)addr, (uint32_t *)data);
}

void crs_bank_close(void *bank)
{
    crs_bank_file_close((crs_bank_file_t *)bank);
}
