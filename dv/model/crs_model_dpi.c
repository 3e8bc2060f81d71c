#include <stdint.h>

#include "crs_model.h"

#ifdef __cplusplus
extern "C" {
#endif

static crs_model_t *model(void *handle)
{
    return (crs_model_t *)handle;
}

/* DPI-C entry points of crs_model_pkg: chandle is void *, longint is int64_t,
 * and a fixed-size unpacked array of longint arrives as a pointer. The
 * functions crs_model_slot_release, crs_model_slot_outcome,
 * crs_model_find_event, crs_model_retire, crs_model_bank_bad, crs_model_bank_upset,
 * crs_model_bank_state and crs_model_fe_upset are imported
 * directly, because their C signatures already match the DPI types */

void *crs_model_new(int instance_id)
{
    return crs_model_create(instance_id);
}

void crs_model_free(void *handle)
{
    crs_model_destroy(model(handle));
}

void crs_model_reset(void *handle, int64_t cycle)
{
    crs_model_reset_end(model(handle), cycle);
}

void crs_model_init_done(void *handle, int64_t cycle)
{
    crs_model_init_end(model(handle), cycle);
}

void crs_model_adc(void *handle, int64_t cycle, int channel, int data)
{
    crs_model_adc_word(model(handle), cycle, channel, data);
}

void crs_model_idle(void *handle, int64_t cycle)
{
    crs_model_adc_idle(model(handle), cycle);
}

int crs_model_reg_write(void *handle, int64_t cycle, int addr, int data, int strb, int bresp)
{
    return crs_model_write_register(model(handle), cycle, (uint32_t)addr, (uint32_t)data, strb, bresp);
}

int crs_model_reg_read(void *handle, int addr, int *data)
{
    uint32_t value;
    int known = crs_model_read_register(model(handle), (uint32_t)addr, &value);

    *data = (int)value;
    return known;
}

void crs_model_time_sync(void *handle, int64_t cycle)
{
    crs_model_time_sync_edge(model(handle), cycle);
}

int crs_model_expected_count(void *handle)
{
    return crs_model_trigger_count(model(handle));
}

int crs_model_get_expected(void *handle, int index, int64_t *desc, int64_t *care, int *outcome)
{
    return crs_model_expected_descriptor(model(handle), index, (uint64_t *)desc, (uint64_t *)care, outcome);
}

int crs_model_payload_words(void *handle, int index)
{
    int words = 0;
    int64_t bits = 0;

    crs_model_payload_size(model(handle), index, &words, &bits);
    return words;
}

int64_t crs_model_payload_bits(void *handle, int index)
{
    int words = 0;
    int64_t bits = 0;

    crs_model_payload_size(model(handle), index, &words, &bits);
    return bits;
}

int crs_model_payload_word(void *handle, int index, int word_index, int64_t *word)
{
    return crs_model_stream_word(model(handle), index, word_index, (uint64_t *)word);
}

int crs_model_check_record(void *handle, int index, const int64_t *desc, int observed_flags)
{
    return crs_model_check_descriptor(model(handle), index, (const uint64_t *)desc, (uint32_t)observed_flags);
}

int crs_model_check_payload(void *handle, int index, int word_index, int64_t word)
{
    return crs_model_check_payload_word(model(handle), index, word_index, (uint64_t)word);
}

int crs_model_decode_window(void *handle, int index)
{
    int compared;

    return crs_model_decode_check(model(handle), index, &compared);
}

int crs_model_counter_value(void *handle, int offset, int *value)
{
    return crs_model_counter(model(handle), (uint32_t)offset, (uint32_t *)value);
}

int crs_model_counters_check(void *handle, int triggers, int records, int drops, int drop_slot)
{
    return crs_model_check_counters(model(handle), (uint32_t)triggers, (uint32_t)records, (uint32_t)drops, (uint32_t)drop_slot);
}

void crs_model_energies(void *handle, int enable)
{
    crs_model_enable_energies(model(handle), enable);
}

void crs_model_pay_bytes(void *handle, int index, int64_t bytes)
{
    crs_model_payload_bytes(model(handle), index, bytes);
}

int crs_model_time_range(void *handle, int index, int64_t *low, int64_t *high)
{
    return crs_model_timestamp_range(model(handle), index, (uint64_t *)low, (uint64_t *)high);
}

int crs_model_time_seen(void *handle, int index, int64_t timestamp)
{
    return crs_model_timestamp_seen(model(handle), index, (uint64_t)timestamp);
}

void crs_model_bank_bad_cycle(void *handle, int64_t cycle, int bank)
{
    crs_model_bank_bad_at(model(handle), cycle, bank);
}

int crs_model_undecided_hits(void *handle)
{
    return (int)crs_model_undecided_hit_count(model(handle));
}

int crs_model_trigger_state_now(void *handle)
{
    return crs_model_trigger_state(model(handle));
}

#ifdef __cplusplus
}
#endif
