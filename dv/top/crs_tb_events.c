#include <stdint.h>
#include <stdio.h>

#include "../model/crs_model.h"

#ifdef __cplusplus
extern "C" {
#endif

/* the testbench model's events, in the layout of the model runner's --dump, so that the float64 pipeline
 * reads exactly the windows and thresholds that the records were checked against */
void *crs_tb_events_open(const char *path)
{
    FILE *file = fopen(path, "wb");

    if (file)
        fwrite("CRSEVT1\n", 1, 8, file);
    return file;
}

void crs_tb_events_close(void *file)
{
    if (file)
        fclose((FILE *)file);
}

/* returns 1 once the event is written, 0 while its window is still open */
int crs_tb_events_write(void *file, void *handle, int index)
{
    const crs_model_t *m = (const crs_model_t *)handle;
    uint64_t desc[32];
    uint64_t care[32];
    uint64_t thresholds[CRS_CHANNELS];
    int16_t window[CRS_W_MAX * CRS_CHANNELS];
    int32_t header[8];
    int outcome;
    int words = 0;
    int64_t bits = 0;
    int w;

    if (crs_model_expected_descriptor(m, index, desc, care, &outcome) != 1)
        return 0;
    crs_model_event_thresholds(m, index, thresholds);
    crs_model_payload_size(m, index, &words, &bits);
    w = (int)(desc[2] & 0xFFF);
    if (w > CRS_W_MAX)
        return 0;
    header[0] = index;
    header[1] = (int32_t)(desc[0] >> 32);
    header[2] = w;
    header[3] = (int32_t)((desc[2] >> 32) & 1);
    header[4] = (int32_t)((desc[0] >> 16) & 0xFFFF);
    header[5] = (int32_t)bits;
    header[6] = outcome;
    header[7] = 0;
    for (int k = 0; k < w; k++)
        for (int c = 0; c < CRS_CHANNELS; c++)
            window[k * CRS_CHANNELS + c] = (int16_t)crs_model_window_sample(m, index, k, c);
    fwrite(header, sizeof header, 1, (FILE *)file);
    fwrite(desc, sizeof desc, 1, (FILE *)file);
    fwrite(thresholds, sizeof thresholds, 1, (FILE *)file);
    fwrite(window, sizeof(int16_t), (size_t)w * CRS_CHANNELS, (FILE *)file);
    return 1;
}

#ifdef __cplusplus
}
#endif
