#ifndef CRS_STREAM_H
#define CRS_STREAM_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

typedef struct crs_stream crs_stream_t;
typedef struct crs_bank_file crs_bank_file_t;

/* ADC stream: one call per cycle; returns 1 with the cycle's port values, 0 at
 * the end, -1 on a read or format error. Build with -DCRS_STREAM_ZLIB -lz to
 * read .adc.gz files as well */
crs_stream_t *crs_stream_open(const char *path);
int crs_stream_next(crs_stream_t *stream, int *valid, int *channel, int *data);
void crs_stream_close(crs_stream_t *stream);

/* tree bank file as the AXI4-Lite writes that load it: ID, SIZE, roots, then
 * each node as its low and high word; returns 1 per write, 0 at the end, -1
 * on a bad line */
crs_bank_file_t *crs_bank_file_open(const char *path);
int crs_bank_file_next(crs_bank_file_t *bank, uint32_t *addr, uint32_t *data);
void crs_bank_file_close(crs_bank_file_t *bank);

/* DPI-C names, see crs_model_pkg */
void *crs_adc_open(const char *path);
int crs_adc_next(void *stream, int *valid, int *channel, int *data);
void crs_adc_close(void *stream);
void *crs_bank_open(const char *path);
int crs_bank_next(void *bank, int *addr, int *data);
void crs_bank_close(void *bank);

#ifdef __cplusplus
}
#endif

#endif
