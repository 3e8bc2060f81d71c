#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "crs_model.h"

#define HISTORY 8192
#define INIT_CYCLES 2048
/* a slot release this close to a trigger or a bank write may fall either side of it in the DUT */
#define RACE_CYCLES 64
/* the trigger unit decides a word's hit 25 cycles after the word is at the port and can
 * take a slot freed in that same cycle */
#define DECIDE_LAG 26
#define BLOCK_ID 0x43525301u
/* frame starts are seen at the front end's output this many cycles after the
 * first word at the port; time loads are decided there */
#define FE_LATENCY 24
/* a frame whose first word is FE_LATENCY cycles before a time_sync edge, up to
 * SYNC_AFTER cycles after it, may take the load or leave it to a later frame */
#define SYNC_BEFORE FE_LATENCY
#define SYNC_AFTER 8
#define RECENT_FRAMES 64
/* words whose freeze a slot release may still reach in the DUT's pipeline, when
 * the testbench's release cycle is not exact */
#define RELEASE_REACH 32
#define WORD_LOG 64
/* reporting and flag latency added to a scrub sweep before a bank is surely BAD */
#define SCRUB_SLACK 2048
#define FE_UE_SPANS 16
/* first-word cycles of the frames kept for the readout age tests */
#define FRAME_CYCLES 32768
/* a readout ends at its start when its first frame is older than AGE_START_LIMIT frames, and while it runs
 * when its next frame is AGE_RUN_LIMIT frames old (interface specification, Errors) */
#define AGE_START_LIMIT 4031
#define AGE_RUN_LIMIT 4064
#define FRAME_WORDS 16
/* cycles from the trigger decision to the readout start when no earlier event is in the readout or its drain */
#define START_SLACK 16
/* cycles after the previous event's slot release by which a queued readout has started */
#define QUEUED_SLACK 64
#define RUN_SLACK 32
#define CLASS_FLAGS                                                                                                 \
    ((1u << CRS_DFLAG_UNCLASSIFIED) | (1u << CRS_DFLAG_MALFORMED) | (1u << CRS_DFLAG_NO_BANK) |                     \
     (1u << CRS_DFLAG_BANK_UE) | (1u << CRS_DFLAG_LOW_CONF))

typedef struct {
    uint32_t window;
    uint32_t holdoff;
    uint32_t coinc;
    uint32_t filter;
    uint32_t ms_min;
    uint32_t watchdog;
    uint32_t classify;
    uint32_t gain[8];
    uint32_t thresh[4];
} config_regs_t;

typedef struct {
    int w;
    int p;
    int holdoff;
    int coinc_count;
    int coinc_window;
    int hp_shift;
    int ms_shift;
    uint32_t ms_min;
    uint32_t watchdog;
    int bank_sel;
    uint32_t lowconf;
    int gain[CRS_CHANNELS];
    int thresh[CRS_CHANNELS];
} config_t;

typedef struct {
    int64_t cycle;
    uint32_t event_number;
    int64_t t0;
    uint64_t timestamp;
    int64_t ws;
    int w;
    int p;
    int pretrig;
    int generation;
    int bank;
    uint16_t bank_id;
    int trees;
    int classes;
    uint32_t lowconf;
    uint16_t hit_mask;
    uint64_t thr[CRS_CHANNELS];
    uint32_t flags;
    uint32_t flags_free;
    int timestamp_free;
    int time_epoch;
    int time_spread;
    int holds_bank;
    int class_free;
    int64_t pay_start;
    int64_t pay_bytes;
    int outcome;
    int slot;
    int released;
    int64_t release_cycle;
    int64_t written_end;
    int complete;
    int checked;
    int retired;

    int thresholds_free;
    int64_t ws_alt;
    int16_t *alt_window;
    uint32_t alt_flags;
    int16_t *window;
    int16_t features[CRS_FEATURES];
    crs_tree_result_t result;
    /* other results the walk may give when the bank went BAD at an unknown time */
    crs_tree_result_t alt[3];
    int alts;
    int marks_bad;
    int bank_epoch;
    uint64_t *stream;
    int64_t bits;
    int words;
    uint64_t *received;
    int received_words;
} event_t;

struct crs_model {
    int instance_id;
    int energies;

    int64_t reset_cycle;
    int64_t init_end;
    int64_t cap_first;
    int cap_alt;

    config_regs_t shadow;
    config_regs_t committed;
    config_regs_t active_regs;
    config_t active;
    config_t front;
    int front_pending;
    int generation;
    int commit_pending;
    int64_t commit_cycle;
    int commit_refused;
    int active_holds_bank;
    int apply_hold;
    int64_t trigger_from;
    int check_fail_words;
    uint32_t ctrl;
    uint32_t scrub_interval;
    uint32_t irq_enable;
    uint32_t time_load_lo;
    uint32_t time_load_hi;

    uint64_t time;
    int load_pending;
    int64_t load_cycle;
    int load_candidates;
    int load_second_edge;
    int load_late_any;
    int load_late_all;
    uint64_t load_value;
    uint64_t old_time;
    int time_late_pending;
    int time_late_free;
    int load_triggers;
    int time_epoch;
    int time_spread;
    int epochs;
    struct {
        int64_t seq;
        int64_t cycle;
        uint64_t time;
    } recent[RECENT_FRAMES];

    int64_t seq;
    int frame_open;
    int last_tag;
    int frame_words;
    uint16_t present;
    int16_t current[CRS_CHANNELS];
    int16_t last[CRS_CHANNELS];
    int16_t (*history)[CRS_CHANNELS];
    uint8_t *history_error;
    int64_t *frame_cycle;

    int x_prev[CRS_CHANNELS];
    int32_t acc[CRS_CHANNELS];
    uint32_t ms[CRS_CHANNELS];
    uint32_t ms_low[CRS_CHANNELS];
    uint32_t ms_high[CRS_CHANNELS];
    uint32_t read_low[CRS_CHANNELS];
    uint32_t read_high[CRS_CHANNELS];
    int64_t words;
    int64_t last_word[CRS_CHANNELS];
    uint32_t undecided_hits;
    struct {
        int64_t cycle;
        int channel;
        int z;
        uint32_t ms;
        uint8_t frozen;
        uint8_t capture_only;
    } word_log[WORD_LOG];

    int64_t last_valid;
    int watchdog_fired;

    /* channels whose front-end state holds an uncorrectable word, and the
     * frames from each restart to the end of its settling time */
    uint8_t fe_ue_pending[CRS_CHANNELS];
    struct {
        int64_t first;
        int64_t last;
        int first_event;
    } fe_ue_span[FE_UE_SPANS];
    int fe_ue_spans;

    int candidate_open;
    int64_t candidate_t0;
    uint64_t candidate_time;
    int candidate_time_free;
    int candidate_epoch;
    int candidate_spread;
    uint16_t candidate_mask;
    int candidate_retrigger;
    int have_trigger;
    int64_t holdoff_t0;
    int holdoff_len;
    int holdoff_event;

    int slot_event[2];
    int64_t slot_freed[2];

    event_t *events;
    int event_count;
    int reset_event;
    int event_capacity;
    int *open;
    int open_count;

    uint32_t triggers;
    uint32_t drop_slot;
    uint32_t retriggers;
    uint32_t frame_errors;
    uint32_t watchdogs;
    uint32_t expired;
    uint32_t total_triggers;
    int outcome_conflicts;

    int64_t now;
    crs_bank_t banks[2];
    int bank_ue_words[2];
    int bank_walk_bad[2];
    int64_t bank_bad_by[2];
    int bank_epoch[2];
    int undecided_commits;
    uint32_t node_low[2];
    int node_low_valid[2];
    int64_t bank_released[2];
};

static const uint32_t shadow_reset[] = {0x01000400, 0x00000400, 0x00400002, 0x00000C0A,
                                        0x00000100, 0x00004000, 0x00000000};
static const uint32_t shadow_mask[] = {0x07FF0FFF, 0x0000FFFF, 0xFFFF001F, 0x00000F0F,
                                       0xFFFFFFFF, 0x00FFFFFF, 0xFFFFFF01};

/* configuration */

static void decode_config(const config_regs_t *regs, config_t *config)
{
    config->w = regs->window & 0xFFF;
    config->p = (regs->window >> 16) & 0x7FF;
    config->holdoff = regs->holdoff & 0xFFFF;
    config->coinc_count = regs->coinc & 0x1F;
    config->coinc_window = (regs->coinc >> 16) & 0xFFFF;
    config->hp_shift = regs->filter & 0xF;
    config->ms_shift = (regs->filter >> 8) & 0xF;
    config->ms_min = regs->ms_min;
    config->watchdog = regs->watchdog & 0xFFFFFF;
    config->bank_sel = regs->classify & 1;
    config->lowconf = regs->classify >> 8;
    for (int c = 0; c < CRS_CHANNELS; c++) {
        config->gain[c] = (regs->gain[c / 2] >> (16 * (c & 1))) & 0xFFF;
        config->thresh[c] = (regs->thresh[c / 4] >> (8 * (c & 3))) & 0xFF;
    }
}

static int config_valid(const crs_model_t *m, const config_t *config)
{
    return config->w >= CRS_W_MIN && config->w <= CRS_W_MAX && config->w % 32 == 0 && config->p >= 128 &&
           config->p <= 1024 && config->p < config->w && config->coinc_count >= 1 && config->coinc_count <= 16 &&
           config->coinc_window >= 1 && config->hp_shift >= 2 && config->ms_shift >= 4 &&
           !m->banks[config->bank_sel].bad;
}

static uint32_t *shadow_word(config_regs_t *regs, uint32_t offset, uint32_t *mask)
{
    if (offset >= 0x40 && offset <= 0x58) {
        *mask = shadow_mask[(offset - 0x40) / 4];
        return &regs->window + (offset - 0x40) / 4;
    }
    if (offset >= 0x60 && offset <= 0x7C) {
        *mask = 0x0FFF0FFF;
        return &regs->gain[(offset - 0x60) / 4];
    }
    if (offset >= 0x80 && offset <= 0x8C) {
        *mask = 0xFFFFFFFF;
        return &regs->thresh[(offset - 0x80) / 4];
    }
    return NULL;
}

/* events */

static event_t *new_event(crs_model_t *m)
{
    if (m->event_count == m->event_capacity) {
        m->event_capacity = m->event_capacity ? 2 * m->event_capacity : 256;
        m->events = (event_t *)realloc(m->events, sizeof(event_t) * (size_t)m->event_capacity);
    }
    memset(&m->events[m->event_count], 0, sizeof(event_t));
    m->events[m->event_count].pay_start = -1;
    m->events[m->event_count].pay_bytes = -1;
    m->events[m->event_count].ws_alt = -1;
    m->open = (int *)realloc(m->open, sizeof(int) * (size_t)m->event_capacity);
    m->open[m->open_count++] = m->event_count;
    return &m->events[m->event_count++];
}

static int slot_capturing(const crs_model_t *m, int slot)
{
    const event_t *event;

    if (m->slot_event[slot] < 0)
        return 0;
    event = &m->events[m->slot_event[slot]];
    return !event->complete;
}

static int any_capturing(const crs_model_t *m)
{
    return slot_capturing(m, 0) || slot_capturing(m, 1);
}

/* generation 0, the configuration in force after reset, holds no bank */
static int bank_use(const crs_model_t *m, int bank)
{
    int use = m->active_holds_bank && m->active.bank_sel == bank;

    for (int s = 0; s < 2; s++)
        if (m->slot_event[s] >= 0 && m->events[m->slot_event[s]].holds_bank &&
            m->events[m->slot_event[s]].bank == bank)
            use++;
    return use;
}

/* a write to a bank that a generation-0 event will walk may land before or
 * after its walk, so its classification is not compared */
static void bank_changed(crs_model_t *m, int bank)
{
    for (int i = m->reset_event; i < m->event_count; i++) {
        event_t *event = &m->events[i];
        if (!event->holds_bank && event->bank == bank && !event->released && !event->checked &&
            event->outcome != CRS_OUTCOME_DROP_SLOT)
            event->class_free = 1;
    }
}

static uint32_t class_flags(const event_t *event, const crs_tree_result_t *result)
{
    uint32_t flags = 0;

    if (result->cls == CRS_CLASS_NONE)
        flags |= 1u << CRS_DFLAG_UNCLASSIFIED;
    if (result->malformed && !result->no_bank)
        flags |= 1u << CRS_DFLAG_MALFORMED;
    if (result->no_bank)
        flags |= 1u << CRS_DFLAG_NO_BANK;
    if (result->bank_ue)
        flags |= 1u << CRS_DFLAG_BANK_UE;
    if ((uint32_t)result->margin < event->lowconf)
        flags |= 1u << CRS_DFLAG_LOW_CONF;
    return flags;
}

/* a bank whose uncorrectable word the scrubber must have found by now is BAD */
static void bank_update(crs_model_t *m)
{
    for (int b = 0; b < 2; b++) {
        if (!m->banks[b].bad && m->bank_ue_words[b] > 0 && m->now >= m->bank_bad_by[b]) {
            m->banks[b].bad = 1;
            m->bank_walk_bad[b] = 1;
        }
    }
}

/* BAD flag as a walk starting now sees it: 1 BAD, 0 not, -1 either */
static int walk_state(crs_model_t *m, int bank)
{
    bank_update(m);
    if (m->banks[bank].bad || m->bank_walk_bad[bank])
        return 1;
    return m->bank_ue_words[bank] > 0 ? -1 : 0;
}

/* BAD flag as a register access or a commit sees it */
static int register_state(crs_model_t *m, int bank)
{
    bank_update(m);
    if (m->banks[bank].bad)
        return 1;
    return m->bank_ue_words[bank] > 0 ? -1 : 0;
}

static void walk(crs_model_t *m, event_t *event, int bad, crs_tree_result_t *result)
{
    crs_bank_t *bank = &m->banks[event->bank];
    int saved = bank->bad;

    bank->bad = saved || bad;
    crs_tree_eval(bank, event->trees, event->classes, event->features, result);
    bank->bad = saved;
}

static void finish_event(crs_model_t *m, event_t *event)
{
    int x[CRS_W_MAX];
    int *coef[CRS_CHANNELS][CRS_BANDS];
    int *storage = (int *)malloc(sizeof(int) * (size_t)event->w * CRS_CHANNELS);
    uint64_t *stream = (uint64_t *)malloc(sizeof(uint64_t) * ((size_t)event->w * CRS_CHANNELS / 2 + 1));
    int w = event->w;
    int state;

    /* transforms */
    for (int c = 0; c < CRS_CHANNELS; c++) {
        int *base = storage + c * w;
        for (int b = 0; b < CRS_BANDS; b++) {
            coef[c][b] = base;
            base += crs_band_length(w, b);
        }
        for (int k = 0; k < w; k++)
            x[k] = event->window[k * CRS_CHANNELS + c];
        crs_dwt53_forward(x, w, coef[c]);
    }
    event->bits = crs_rice_encode(w, coef, stream);
    event->words = (int)((event->bits + 63) / 64);
    event->stream = (uint64_t *)realloc(stream, sizeof(uint64_t) * (size_t)(event->words ? event->words : 1));
    free(storage);

    /* features */
    crs_features_time(event->window, w, event->thr, event->features);
    if (m->energies) {
        uint64_t energy[CRS_BANDS] = {0};
        uint64_t total = 0;
        int32_t fine_storage[CRS_W_MAX];
        int32_t *fine[CRS_BANDS];
        int *none[CRS_BANDS] = {0};
        int32_t *base = fine_storage;

        for (int b = 0; b < CRS_BANDS; b++) {
            fine[b] = base;
            base += crs_band_length(w, b);
        }
        for (int c = 0; c < CRS_CHANNELS; c++) {
            for (int k = 0; k < w; k++)
                x[k] = event->window[k * CRS_CHANNELS + c];
            crs_dwt97_forward(x, w, none, fine);
            for (int b = 0; b < CRS_BANDS; b++) {
                for (int i = 0; i < crs_band_length(w, b); i++) {
                    energy[b] += (uint64_t)crs_energy_square(b, fine[b][i]);
                }
            }
        }
        for (int b = 0; b < CRS_BANDS; b++) {
            energy[b] <<= crs_energy_shift(b);
            total += energy[b];
        }
        for (int b = 0; b < CRS_BANDS; b++)
            event->features[56 + b] = (int16_t)(crs_log2_q8(energy[b]) - crs_log2_q8(total));
        event->features[62] = (int16_t)crs_log2_q8(total);
    }

    /* classification; a walk that meets an uncorrectable word marks the bank
     * BAD for every later walk, and one that may start after the scrubber
     * found it can also be NO_BANK */
    state = walk_state(m, event->bank);
    event->alts = 0;
    event->marks_bad = 0;
    event->bank_epoch = m->bank_epoch[event->bank];
    walk(m, event, state == 1, &event->result);
    if (state == -1) {
        walk(m, event, 1, &event->alt[event->alts++]);
        if (event->result.bank_ue) {
            event->marks_bad = 1;
            m->bank_walk_bad[event->bank] = 1;
        }
    }
    /* a window that overlaps a front-end restart is walked but unclassified */
    if (event->flags & (1u << CRS_DFLAG_FE_UE)) {
        event->result.cls = CRS_CLASS_NONE;
        for (int i = 0; i < event->alts; i++)
            event->alt[i].cls = CRS_CLASS_NONE;
    }
    event->flags = (event->flags & ~CLASS_FLAGS) | class_flags(event, &event->result);
    event->complete = 1;
}

/* window of W frames from ws, padded past written_end; returns the FRAME_ERR flag */
static uint32_t read_window(const crs_model_t *m, int64_t ws, int w, int64_t written_end, int16_t **window)
{
    uint32_t flags = 0;

    *window = (int16_t *)malloc(sizeof(int16_t) * (size_t)w * CRS_CHANNELS);
    for (int64_t f = ws; f < ws + w; f++) {
        int16_t *row = *window + (f - ws) * CRS_CHANNELS;
        if (f <= written_end) {
            memcpy(row, m->history[f % HISTORY], sizeof(int16_t) * CRS_CHANNELS);
            if (m->history_error[f % HISTORY])
                flags |= 1u << CRS_DFLAG_FRAME_ERR;
        } else {
            memcpy(row, m->last, sizeof(int16_t) * CRS_CHANNELS);
        }
    }
    return flags;
}

static void complete_window(crs_model_t *m, event_t *event, int64_t written_end)
{
    int kept = 0;

    for (int i = 0; i < m->open_count; i++)
        if (&m->events[m->open[i]] != event)
            m->open[kept++] = m->open[i];
    m->open_count = kept;

    event->written_end = written_end;
    event->flags |= read_window(m, event->ws, event->w, written_end, &event->window);
    for (int i = 0; i < m->fe_ue_spans && i < FE_UE_SPANS; i++)
        if (m->fe_ue_span[i].first <= event->ws + event->w - 1 && m->fe_ue_span[i].last >= event->ws &&
            event - m->events >= m->fe_ue_span[i].first_event)
            event->flags |= 1u << CRS_DFLAG_FE_UE;
    if (event->ws_alt >= 0)
        event->alt_flags = read_window(m, event->ws_alt, event->w, written_end, &event->alt_window);
    finish_event(m, event);
}

/* the first written frame was order-free between cap_first - 1 and cap_first;
 * a record's pretrigger settles it for every event */
static void settle_capture_start(crs_model_t *m, int earlier)
{
    const uint32_t window_flags = (1u << CRS_DFLAG_PRETRIG_SHORT) | (1u << CRS_DFLAG_FRAME_ERR) |
                                  (1u << CRS_DFLAG_UNCLASSIFIED) | (1u << CRS_DFLAG_MALFORMED) |
                                  (1u << CRS_DFLAG_NO_BANK) | (1u << CRS_DFLAG_LOW_CONF);

    if (!m->cap_alt)
        return;
    m->cap_alt = 0;
    if (earlier)
        m->cap_first--;
    for (int i = m->reset_event; i < m->event_count; i++) {
        event_t *event = &m->events[i];
        if (event->ws_alt < 0)
            continue;
        if (earlier) {
            event->ws = event->ws_alt;
            event->pretrig = (int)(event->t0 - event->ws);
            event->flags &= ~(1u << CRS_DFLAG_PRETRIG_SHORT);
            if (event->ws > event->t0 - event->p)
                event->flags |= 1u << CRS_DFLAG_PRETRIG_SHORT;
            if (event->alt_window) {
                free(event->window);
                free(event->stream);
                event->window = event->alt_window;
                event->alt_window = NULL;
                event->stream = NULL;
                event->flags = (event->flags & ~window_flags) | event->alt_flags |
                               (event->flags & (1u << CRS_DFLAG_PRETRIG_SHORT));
                finish_event(m, event);
            }
        }
        free(event->alt_window);
        event->alt_window = NULL;
        event->ws_alt = -1;
    }
}

/* commit and boundary */

static int boundary(const crs_model_t *m)
{
    return !m->candidate_open && !any_capturing(m);
}

/* FILTER, MS_MIN and GAIN as held when the pending COMMIT was accepted, the rest of the shadow set as it is now */
static config_regs_t front_end_as_committed(const crs_model_t *m)
{
    config_regs_t regs = m->shadow;

    regs.filter = m->committed.filter;
    regs.ms_min = m->committed.ms_min;
    memcpy(regs.gain, m->committed.gain, sizeof regs.gain);
    return regs;
}

static void settle(crs_model_t *m, int64_t cycle)
{
    config_regs_t applied;
    config_t next;

    if (!m->commit_pending || cycle <= m->commit_cycle || !boundary(m))
        return;
    m->commit_pending = 0;
    applied = front_end_as_committed(m);
    decode_config(&applied, &next);
    if (register_state(m, next.bank_sel) < 0) {
        printf("crs_model: instance %d commit at cycle %lld selects bank %d, which may or may not be BAD yet; the "
               "model cannot decide the commit\n",
               m->instance_id, (long long)cycle, next.bank_sel);
        m->undecided_commits++;
    }
    if (!config_valid(m, &next)) {
        m->commit_refused = 1;
        return;
    }
    m->active_regs = applied;
    m->active = next;
    m->active_holds_bank = 1;
    m->front_pending = 1;
    m->generation = m->generation == 255 ? 1 : m->generation + 1;
    m->apply_hold = 1;
}

/* watchdog */

static void close_frame(crs_model_t *m);

static void watchdog_check(crs_model_t *m, int64_t cycle, int inclusive)
{
    int64_t fire;

    if (m->watchdog_fired || m->active.watchdog == 0)
        return;
    fire = m->last_valid + m->active.watchdog;
    if (inclusive ? fire > cycle : fire >= cycle)
        return;

    settle(m, fire);
    m->watchdog_fired = 1;
    m->watchdogs++;
    m->candidate_open = 0;

    /* the frame in progress closes as if the next one had started, and pads the windows */
    if (m->frame_open) {
        close_frame(m);
        m->frame_open = 0;
    }
    while (m->open_count) {
        event_t *event = &m->events[m->open[0]];
        event->flags |= 1u << CRS_DFLAG_WATCHDOG;
        complete_window(m, event, m->seq);
    }
    m->last_tag = 15;
    settle(m, fire + 1);
}

static void advance(crs_model_t *m, int64_t cycle, int inclusive)
{
    if (cycle > m->now)
        m->now = cycle;
    watchdog_check(m, cycle, inclusive);
    settle(m, cycle);
}

/* frames */

static void close_frame(crs_model_t *m)
{
    uint16_t missing = (uint16_t)~m->present;
    int16_t *row = m->history[m->seq % HISTORY];

    for (int c = 0; c < CRS_CHANNELS; c++)
        row[c] = (missing >> c) & 1 ? m->last[c] : m->current[c];
    memcpy(m->last, row, sizeof m->last);
    m->history_error[m->seq % HISTORY] = missing != 0;
    if (missing)
        m->frame_errors++;

    for (int i = 0; i < m->open_count; i++) {
        event_t *event = &m->events[m->open[i]];
        if (event->ws + event->w - 1 <= m->seq) {
            complete_window(m, event, m->seq);
            i--;
        }
    }
}

/* time */

static uint64_t time_load_value(const crs_model_t *m)
{
    return ((uint64_t)(m->time_load_hi & 0xFFFF) << 32) | m->time_load_lo;
}

static void load_candidate(crs_model_t *m, uint64_t old)
{
    int late = m->load_value < old;

    m->load_late_any |= late;
    m->load_late_all &= late;
}

/* timestamps from this frame on, and the TIME_LATE flag of triggers from this
 * cycle on, depend on which frame took the load */
static void mark_time_free(crs_model_t *m, int64_t seq, int64_t cycle)
{
    for (int i = m->reset_event; i < m->event_count; i++) {
        if (m->events[i].t0 >= seq)
            m->events[i].timestamp_free = 1;
        if (m->events[i].cycle >= cycle) {
            m->events[i].flags_free |= 1u << CRS_DFLAG_TIME_LATE;
            m->load_triggers++;
        }
    }
    if (m->candidate_open && m->candidate_t0 >= seq)
        m->candidate_time_free = 1;
}

static uint64_t frame_time(crs_model_t *m, int64_t cycle)
{
    uint64_t old;
    uint64_t next;

    if (!m->load_pending)
        return (m->time + 1) & 0xFFFFFFFFFFFFull;

    old = (m->old_time + 1) & 0xFFFFFFFFFFFFull;
    m->old_time = old;
    if (!m->load_candidates)
        m->load_value = time_load_value(m);
    load_candidate(m, old);
    next = m->load_candidates ? (m->time + 1) & 0xFFFFFFFFFFFFull : m->load_value;
    if (cycle <= m->load_cycle + SYNC_AFTER) {
        m->load_candidates++;
        return next;
    }

    /* first frame surely after the edge: the load is done */
    m->load_pending = 0;
    m->time_epoch = ++m->epochs;
    m->time_spread = m->load_second_edge ? -1 : m->load_candidates;
    if (m->load_late_any) {
        m->time_late_pending = 1;
        m->time_late_free = !m->load_late_all || m->load_triggers > 0;
    }
    return next;
}

/* frames */

static void start_frame(crs_model_t *m, int64_t cycle)
{
    int slot = (int)((m->seq + 1) % RECENT_FRAMES);

    if (m->frame_open)
        close_frame(m);
    m->frame_open = 1;
    m->seq++;
    m->present = 0;
    m->frame_cycle[m->seq % FRAME_CYCLES] = cycle;

    m->recent[slot].seq = m->seq;
    m->recent[slot].cycle = cycle;
    m->recent[slot].time = m->load_pending ? (m->old_time + 1) & 0xFFFFFFFFFFFFull : (m->time + 1) & 0xFFFFFFFFFFFFull;
    m->time = frame_time(m, cycle);

    if (m->cap_first < 0 && cycle >= m->init_end) {
        int previous = (int)((m->seq + RECENT_FRAMES - 1) % RECENT_FRAMES);
        m->cap_first = m->seq;
        m->cap_alt = m->seq > 0 && m->recent[previous].seq == m->seq - 1 && cycle - m->recent[previous].cycle < 32;
    }
    if (m->front_pending) {
        m->front = m->active;
        m->front_pending = 0;
    }
    if (m->apply_hold) {
        m->trigger_from = m->seq + m->active.p - 1;
        m->apply_hold = 0;
    }
    if (m->candidate_open && m->seq >= m->candidate_t0 + m->active.coinc_window) {
        m->candidate_open = 0;
        m->expired++;
    }
}

/* trigger */

static void take_slot(crs_model_t *m, event_t *event, int index, int64_t cycle)
{
    int slot = m->slot_event[0] < 0 ? 0 : (m->slot_event[1] < 0 ? 1 : -1);

    event->slot = slot;
    if (slot >= 0) {
        m->slot_event[slot] = index;
        event->outcome = CRS_OUTCOME_SLOT;
        /* a slot freed just before may still look busy to the DUT */
        if (cycle - m->slot_freed[slot] < RACE_CYCLES && m->slot_event[slot ^ 1] >= 0)
            event->outcome = CRS_OUTCOME_EITHER;
    } else {
        event->outcome = CRS_OUTCOME_DROP_SLOT;
        m->drop_slot++;
    }
}

static void trigger(crs_model_t *m, int64_t cycle, int channel)
{
    event_t *event;
    int index;
    int64_t first = m->cap_first >= 0 ? m->cap_first : m->seq + 1;

    m->triggers++;
    m->total_triggers++;
    event = new_event(m);
    index = m->event_count - 1;
    event->cycle = cycle;
    event->event_number = m->triggers;
    event->t0 = m->candidate_t0;
    event->timestamp = m->candidate_time;
    event->time_epoch = m->candidate_epoch;
    event->time_spread = m->candidate_spread;
    event->timestamp_free = m->candidate_time_free || m->candidate_spread < 0;
    event->w = m->active.w;
    event->p = m->active.p;
    event->ws = event->t0 - event->p;
    if (event->ws < first) {
        event->ws = first;
        event->flags |= 1u << CRS_DFLAG_PRETRIG_SHORT;
        if (m->cap_alt)
            event->ws_alt = event->t0 - event->p > first - 1 ? event->t0 - event->p : first - 1;
    }
    event->pretrig = (int)(event->t0 - event->ws);
    if (event->pretrig < 0)
        event->pretrig = 0;
    event->generation = m->generation;
    event->bank = m->active.bank_sel;
    event->holds_bank = m->active_holds_bank;
    event->bank_id = m->banks[event->bank].id;
    event->trees = m->banks[event->bank].trees;
    event->classes = m->banks[event->bank].classes;
    event->lowconf = m->active.lowconf;
    event->hit_mask = m->candidate_mask;
    event->slot = -1;
    for (int c = 0; c < CRS_CHANNELS; c++) {
        event->thr[c] = (uint64_t)(m->active.thresh[c] * m->active.thresh[c]) * m->ms[c];
        event->thresholds_free |= m->ms_low[c] != m->ms_high[c];
    }
    if (m->time_late_pending) {
        event->flags |= 1u << CRS_DFLAG_TIME_LATE;
        if (m->time_late_free)
            event->flags_free |= 1u << CRS_DFLAG_TIME_LATE;
        m->time_late_pending = 0;
        m->time_late_free = 0;
    }
    if (m->load_pending && m->load_candidates) {
        event->flags_free |= 1u << CRS_DFLAG_TIME_LATE;
        m->load_triggers++;
    }
    (void)channel;

    m->have_trigger = 1;
    m->holdoff_t0 = event->t0;
    m->holdoff_len = m->active.holdoff;
    m->holdoff_event = index;
    take_slot(m, event, index, cycle);
}

static void retrigger(crs_model_t *m)
{
    event_t *event;

    m->retriggers++;
    if (!m->have_trigger)
        return;
    event = &m->events[m->holdoff_event];
    if (event->outcome == CRS_OUTCOME_DROP_SLOT || event->released)
        return;
    event->flags |= 1u << CRS_DFLAG_RETRIGGER;
    /* once the window is complete the descriptor may already be on its way */
    if (event->complete || event->outcome == CRS_OUTCOME_EITHER)
        event->flags_free |= 1u << CRS_DFLAG_RETRIGGER;
}

static int triggering_allowed(const crs_model_t *m)
{
    return (m->ctrl & 1) && m->cap_first >= 0 && m->seq >= m->cap_first && !m->apply_hold &&
           m->seq >= m->trigger_from;
}

static void hit(crs_model_t *m, int64_t cycle, int channel)
{
    if (!m->candidate_open) {
        m->candidate_open = 1;
        m->candidate_t0 = m->seq;
        m->candidate_time = m->time;
        m->candidate_epoch = m->time_epoch;
        m->candidate_spread = m->time_spread;
        m->candidate_time_free = m->load_pending && m->load_candidates;
        m->candidate_mask = 0;
        m->candidate_retrigger =
            m->have_trigger && m->seq >= m->holdoff_t0 && m->seq < m->holdoff_t0 + m->holdoff_len;
    }
    m->candidate_mask |= (uint16_t)(1u << channel);
    if (__builtin_popcount(m->candidate_mask) < m->active.coinc_count)
        return;

    m->candidate_open = 0;
    if (m->candidate_retrigger)
        retrigger(m);
    else
        trigger(m, cycle, channel);
}

static void fe_state_restart(crs_model_t *m, int channel, int x, const config_t *set)
{
    m->x_prev[channel] = x;
    m->acc[channel] = 0;
    m->ms[channel] = set->ms_min;
    m->ms_low[channel] = set->ms_min;
    m->ms_high[channel] = set->ms_min;
    m->read_low[channel] = set->ms_min;
    m->read_high[channel] = set->ms_min;
    m->last_word[channel] = -1;
}

static void fe_restart(crs_model_t *m, int channel, int x)
{
    int slot = m->fe_ue_spans++ % FE_UE_SPANS;

    m->fe_ue_pending[channel] = 0;
    fe_state_restart(m, channel, x, &m->front);
    m->fe_ue_span[slot].first = m->seq;
    m->fe_ue_span[slot].last = m->seq + ((int64_t)1 << (m->front.hp_shift + 3));
    m->fe_ue_span[slot].first_event = 0;
}

/* one word's conditioning and mean-square update, with the bounds of the mean square it may read */
static int condition_word(crs_model_t *m, int64_t index, int channel, int x, int frozen, const config_t *set,
                          uint32_t *ms_read, uint32_t *low_read, uint32_t *high_read)
{
    int z = crs_condition(x, &m->x_prev[channel], &m->acc[channel], set->hp_shift, set->gain[channel]);
    uint32_t ms = m->ms[channel];
    uint32_t low = m->ms_low[channel];
    uint32_t high = m->ms_high[channel];

    /* a channel that recurs within four words may read its mean square from
     * before the earlier word's update, so the model carries bounds */
    if (m->last_word[channel] >= 0 && index - m->last_word[channel] <= 4) {
        low = low < m->read_low[channel] ? low : m->read_low[channel];
        high = high > m->read_high[channel] ? high : m->read_high[channel];
    }
    m->read_low[channel] = low;
    m->read_high[channel] = high;
    m->last_word[channel] = index;
    *ms_read = ms;
    *low_read = low;
    *high_read = high;

    if (!frozen) {
        m->ms[channel] = crs_ms_update(ms, z, set->ms_shift, set->ms_min);
        low = crs_ms_update(low, z, set->ms_shift, set->ms_min);
        high = crs_ms_update(high, z, set->ms_shift, set->ms_min);
    }
    m->ms_low[channel] = low < m->ms[channel] ? low : m->ms[channel];
    m->ms_high[channel] = high > m->ms[channel] ? high : m->ms[channel];
    return z;
}

static void sample(crs_model_t *m, int64_t cycle, int channel, int x)
{
    int z;
    uint32_t ms;
    uint64_t square;
    uint64_t multiple = (uint64_t)(m->active.thresh[channel] * m->active.thresh[channel]);
    int is_hit;
    int frozen = (m->candidate_open && ((m->candidate_mask >> channel) & 1)) || any_capturing(m);
    uint32_t low;
    uint32_t high;
    int64_t index = m->words;

    /* the word that reads an uncorrectable state restarts its channel */
    if (m->fe_ue_pending[channel])
        fe_restart(m, channel, x);
    z = condition_word(m, index, channel, x, frozen, &m->front, &ms, &low, &high);
    square = (uint64_t)((int64_t)z * z) << 12;
    is_hit = square > multiple * ms;
    if ((square > multiple * low) != (square > multiple * high))
        m->undecided_hits++;
    {
        int slot = (int)(m->words % WORD_LOG);
        m->word_log[slot].cycle = cycle;
        m->word_log[slot].channel = channel;
        m->word_log[slot].z = z;
        m->word_log[slot].ms = ms;
        m->word_log[slot].frozen = (uint8_t)frozen;
        m->word_log[slot].capture_only =
            (uint8_t)(frozen && !(m->candidate_open && ((m->candidate_mask >> channel) & 1)));
    }
    m->words++;

    m->current[channel] = (int16_t)z;
    m->present |= (uint16_t)(1u << channel);
    if (is_hit && m->cap_alt && m->seq == m->cap_first - 1 && (m->ctrl & 1) && !m->apply_hold &&
        m->seq >= m->trigger_from)
        m->undecided_hits++;
    if (is_hit && triggering_allowed(m))
        hit(m, cycle, channel);
}

/* public interface */

static void reset_state(crs_model_t *m)
{
    m->shadow.window = shadow_reset[0];
    m->shadow.holdoff = shadow_reset[1];
    m->shadow.coinc = shadow_reset[2];
    m->shadow.filter = shadow_reset[3];
    m->shadow.ms_min = shadow_reset[4];
    m->shadow.watchdog = shadow_reset[5];
    m->shadow.classify = shadow_reset[6];
    for (int i = 0; i < 8; i++)
        m->shadow.gain[i] = 0x04000400;
    for (int i = 0; i < 4; i++)
        m->shadow.thresh[i] = 0x50505050;
    m->active_regs = m->shadow;
    m->committed = m->shadow;
    decode_config(&m->shadow, &m->active);
    m->front = m->active;
    m->front_pending = 0;
    m->generation = 0;
    m->commit_pending = 0;
    m->commit_refused = 0;
    m->active_holds_bank = 0;
    m->apply_hold = 0;
    m->trigger_from = m->active.p - 1;
    m->check_fail_words = 0;
    m->ctrl = 4;
    m->scrub_interval = 0x100;
    m->irq_enable = 0;
    m->time_load_lo = 0;
    m->time_load_hi = 0;

    m->time = 0;
    m->load_pending = 0;
    m->time_late_pending = 0;
    m->time_late_free = 0;
    m->time_epoch = ++m->epochs;
    m->time_spread = 0;
    for (int i = 0; i < RECENT_FRAMES; i++)
        m->recent[i].seq = -1;
    m->seq = -1;
    m->frame_open = 0;
    m->last_tag = 15;
    m->frame_words = 0;
    m->present = 0;
    memset(m->current, 0, sizeof m->current);
    memset(m->last, 0, sizeof m->last);
    memset(m->x_prev, 0, sizeof m->x_prev);
    memset(m->acc, 0, sizeof m->acc);
    for (int c = 0; c < CRS_CHANNELS; c++) {
        m->ms[c] = m->active.ms_min;
        m->ms_low[c] = m->ms[c];
        m->ms_high[c] = m->ms[c];
        m->last_word[c] = -1;
    }
    m->words = 0;
    m->watchdog_fired = 0;
    memset(m->fe_ue_pending, 0, sizeof m->fe_ue_pending);
    m->fe_ue_spans = 0;
    m->candidate_open = 0;
    m->have_trigger = 0;
    m->cap_first = -1;
    m->cap_alt = 0;

    for (int s = 0; s < 2; s++) {
        m->slot_event[s] = -1;
        m->slot_freed[s] = INT64_MIN / 2;
        m->bank_released[s] = INT64_MIN / 2;
        memset(&m->banks[s], 0, sizeof m->banks[s]);
        m->banks[s].classes = 2;
        m->node_low[s] = 0;
        m->bank_ue_words[s] = 0;
        m->bank_walk_bad[s] = 0;
        m->bank_bad_by[s] = INT64_MAX;
        m->bank_epoch[s]++;
    }
    for (int i = 0; i < m->open_count; i++)
        m->events[m->open[i]].retired = 1;
    m->open_count = 0;
    m->reset_event = m->event_count;

    m->triggers = 0;
    m->drop_slot = 0;
    m->retriggers = 0;
    m->frame_errors = 0;
    m->watchdogs = 0;
    m->expired = 0;
}

crs_model_t *crs_model_create(int instance_id)
{
    crs_model_t *m = (crs_model_t *)calloc(1, sizeof *m);

    m->instance_id = instance_id & 3;
    m->history = (int16_t(*)[CRS_CHANNELS])calloc(HISTORY, sizeof *m->history);
    m->history_error = (uint8_t *)calloc(HISTORY, 1);
    m->frame_cycle = (int64_t *)calloc(FRAME_CYCLES, sizeof *m->frame_cycle);
    reset_state(m);
    m->reset_cycle = 0;
    m->init_end = INIT_CYCLES;
    m->last_valid = -1;
    return m;
}

void crs_model_destroy(crs_model_t *m)
{
    if (!m)
        return;
    for (int i = 0; i < m->event_count; i++) {
        free(m->events[i].alt_window);
        free(m->events[i].window);
        free(m->events[i].stream);
        free(m->events[i].received);
    }
    free(m->events);
    free(m->open);
    free(m->history);
    free(m->history_error);
    free(m->frame_cycle);
    free(m);
}

void crs_model_reset_end(crs_model_t *m, int64_t cycle)
{
    reset_state(m);
    m->reset_cycle = cycle;
    m->init_end = cycle + INIT_CYCLES;
    m->last_valid = cycle - 1;
}

void crs_model_init_end(crs_model_t *m, int64_t cycle)
{
    m->init_end = cycle;
}

/* the port cycles whose words a failed trigger check turns away whatever P is;
 * the count of P frames starts from the frame of the last of them */
static void check_fail_step(crs_model_t *m)
{
    if (m->check_fail_words > 0 && --m->check_fail_words == 0)
        m->trigger_from = m->seq + m->active.p;
}

static void adc_word(crs_model_t *m, int64_t cycle, int channel, int data);

void crs_model_adc_word(crs_model_t *m, int64_t cycle, int channel, int data)
{
    adc_word(m, cycle, channel, data);
    check_fail_step(m);
}

static void adc_word(crs_model_t *m, int64_t cycle, int channel, int data)
{
    int x = (int)((data & 0x3FFF) ^ 0x2000) - 0x2000;

    channel &= 15;
    advance(m, cycle, 0);
    m->last_valid = cycle;
    m->watchdog_fired = 0;

    /* a frame ends after 16 words, discarded ones included */
    if (channel == 0 || m->last_tag == 15 || m->frame_words >= CRS_CHANNELS) {
        start_frame(m, cycle);
        m->frame_words = 0;
    } else if (channel <= m->last_tag) {
        m->frame_words++;
        return;
    }
    m->frame_words++;
    m->last_tag = channel;
    sample(m, cycle, channel, x);
}

void crs_model_adc_idle(crs_model_t *m, int64_t cycle)
{
    advance(m, cycle, 1);
    check_fail_step(m);
}

void crs_model_time_sync_edge(crs_model_t *m, int64_t cycle)
{
    int first = -1;

    advance(m, cycle, 0);

    /* a second edge replaces nothing, unless the first load may already be done */
    if (m->load_pending) {
        if (m->load_candidates)
            m->load_second_edge = 1;
        return;
    }
    m->load_pending = 1;
    m->load_cycle = cycle;
    m->load_candidates = 0;
    m->load_second_edge = 0;
    m->load_late_any = 0;
    m->load_late_all = 1;
    m->load_triggers = 0;
    m->old_time = m->time;

    /* frames that started shortly before the edge may still take the load */
    for (int i = 0; i < RECENT_FRAMES; i++)
        if (m->recent[i].seq >= 0 && m->recent[i].cycle >= cycle - SYNC_BEFORE &&
            (first < 0 || m->recent[i].seq < m->recent[first].seq))
            first = i;
    if (first < 0)
        return;
    m->load_value = time_load_value(m);
    for (int64_t seq = m->recent[first].seq; seq <= m->seq; seq++) {
        load_candidate(m, m->recent[seq % RECENT_FRAMES].time);
        m->load_candidates++;
    }
    m->time = (m->load_value + (uint64_t)(m->seq - m->recent[first].seq)) & 0xFFFFFFFFFFFFull;
    mark_time_free(m, m->recent[first].seq, m->recent[first].cycle);
}

static int64_t signed48(uint64_t value)
{
    value &= 0xFFFFFFFFFFFFull;
    return value & 0x800000000000ull ? (int64_t)value - ((int64_t)1 << 48) : (int64_t)value;
}

/* settle an order-free load from one observed timestamp; returns 1 when it
 * fits none of the frames that could have taken the load */
static int resolve_time(crs_model_t *m, event_t *event, uint64_t seen)
{
    int64_t offset = signed48(event->timestamp - seen);
    int epoch = event->time_epoch;

    if (event->timestamp_free || event->time_spread <= 0)
        return 0;
    if (offset < 0 || offset > event->time_spread)
        return 1;
    for (int i = m->reset_event; i < m->event_count; i++) {
        if (m->events[i].time_epoch == epoch && m->events[i].time_spread > 0) {
            m->events[i].timestamp = (m->events[i].timestamp - (uint64_t)offset) & 0xFFFFFFFFFFFFull;
            m->events[i].time_spread = 0;
        }
    }
    if (m->candidate_epoch == epoch && m->candidate_spread > 0) {
        m->candidate_time = (m->candidate_time - (uint64_t)offset) & 0xFFFFFFFFFFFFull;
        m->candidate_spread = 0;
    }
    if (m->time_epoch == epoch) {
        if (!m->load_pending || !m->load_candidates) {
            m->time = (m->time - (uint64_t)offset) & 0xFFFFFFFFFFFFull;
            m->time_spread = 0;
        }
        if (m->load_pending)
            m->old_time = (m->old_time - (uint64_t)offset) & 0xFFFFFFFFFFFFull;
    }
    return 0;
}

static int bank_response(crs_model_t *m, int64_t cycle, int bank)
{
    int state = register_state(m, bank);

    if (state > 0)
        return 2;
    for (int s = 0; s < 2; s++)
        if (m->slot_event[s] >= 0 && m->events[m->slot_event[s]].bank == bank &&
            m->events[m->slot_event[s]].holds_bank && m->events[m->slot_event[s]].outcome == CRS_OUTCOME_EITHER)
            return -1;
    if (bank_use(m, bank))
        return 2;
    return state < 0 || cycle - m->bank_released[bank] < RACE_CYCLES ? -1 : 0;
}

static uint32_t merge(uint32_t old, uint32_t data, int strb, uint32_t mask)
{
    uint32_t bytes = 0;

    for (int i = 0; i < 4; i++)
        if ((strb >> i) & 1)
            bytes |= 0xFFu << (8 * i);
    return ((old & ~bytes) | (data & bytes)) & mask;
}

/* response of a write: 0 OKAY, 2 SLVERR, -1 unknown; apply performs it */
static int register_write(crs_model_t *m, int64_t cycle, uint32_t offset, uint32_t data, int strb, int apply)
{
    uint32_t mask;
    uint32_t *word;
    int response;

    if (offset >= 0x20000) {
        int bank = (offset >> 16) & 1;
        int node = (offset & 0xFFFF) >> 3;

        if (offset >= 0x40000 || strb != 0xF)
            return 2;
        response = bank_response(m, cycle, bank);
        if (apply && response != 2) {
            if (!(offset & 4)) {
                m->node_low[bank] = data;
            } else {
                m->banks[bank].nodes[node] = ((uint64_t)(data & 0xFFFFFF) << 32) | m->node_low[bank];
                if (m->banks[bank].node_ue[node]) {
                    m->banks[bank].node_ue[node] = 0;
                    m->bank_ue_words[bank]--;
                }
                bank_changed(m, bank);
            }
        }
        return response;
    }
    if (offset >= 0x1000 && offset < 0x1200) {
        int bank = (offset >> 8) & 1;
        int tree = (offset & 0xFF) >> 2;

        if (tree >= CRS_TREES || strb != 0xF)
            return 2;
        response = bank_response(m, cycle, bank);
        if (apply && response != 2) {
            m->banks[bank].roots[tree] = (uint16_t)(data & 0x1FFF);
            if (m->banks[bank].root_ue[tree]) {
                m->banks[bank].root_ue[tree] = 0;
                m->bank_ue_words[bank]--;
            }
            bank_changed(m, bank);
        }
        return response;
    }
    if (offset >= 0x1C0 && offset < 0x1E0) {
        int bank = (offset >> 4) & 1;
        uint32_t size;

        if ((offset & 0xF) != 4 && (offset & 0xF) != 8)
            return 2;

        /* the size check applies to the word as the strobes leave it */
        size = merge((uint32_t)m->banks[bank].trees | ((uint32_t)m->banks[bank].classes << 8), data, strb, 0xF7F);
        if ((offset & 0xF) == 8 && ((size & 0x7F) > CRS_TREES || ((size >> 8) & 0xF) < 2 || ((size >> 8) & 0xF) > 8))
            return 2;
        response = bank_response(m, cycle, bank);
        if (!apply || response == 2)
            return response;
        if ((offset & 0xF) == 4) {
            m->banks[bank].id = (uint16_t)merge(m->banks[bank].id, data, strb, 0xFFFF);
        } else {
            m->banks[bank].trees = (int)(size & 0x7F);
            m->banks[bank].classes = (int)((size >> 8) & 0xF);
        }
        bank_changed(m, bank);
        return response;
    }

    word = shadow_word(&m->shadow, offset, &mask);
    if (word) {
        if (apply)
            *word = merge(*word, data, strb, mask);
        return 0;
    }

    switch (offset) {
    case 0x008:
        if (apply) {
            m->ctrl = merge(m->ctrl, data, strb, 7);
            if (!(m->ctrl & 1))
                m->candidate_open = 0;
        }
        return 0;
    case 0x00C:
        if (apply && (strb & 1) && (data & 1)) {
            if (!m->commit_pending)
                m->committed = m->shadow;
            m->commit_pending = 1;
            m->commit_cycle = cycle;
            m->commit_refused = 0;
        }
        return 0;
    case 0x010:
        data = merge(0, data, strb, 0xF);
        for (int bank = 0; bank < 2; bank++) {
            if (((data >> bank) & 1) && bank_use(m, bank))
                return 2;
            /* a clear that the DUT accepted in the race window is carried out all the same */
            if (!apply && ((data >> bank) & 1) && cycle - m->bank_released[bank] < RACE_CYCLES)
                return -1;
        }
        if (!apply)
            return 0;
        for (int bank = 0; bank < 2; bank++) {
            if ((data >> bank) & 1) {
                uint16_t id = m->banks[bank].id;
                memset(&m->banks[bank], 0, sizeof m->banks[bank]);
                m->banks[bank].classes = 2;
                m->banks[bank].id = id;
                m->bank_ue_words[bank] = 0;
                m->bank_walk_bad[bank] = 0;
                m->bank_bad_by[bank] = INT64_MAX;
                m->bank_epoch[bank]++;
                bank_changed(m, bank);
            }
        }
        if (data & 4) {
            /* TRIGGERS counts at the trigger's decision, DECIDE_LAG - 1 cycles after its qualifying word, so a
             * trigger listed here whose decision comes at or after the clear is numbered after it */
            int after = 0;

            for (int i = m->reset_event; i < m->event_count; i++)
                if (m->events[i].cycle + DECIDE_LAG - 1 >= cycle)
                    m->events[i].event_number = (uint32_t)++after;
            m->triggers = (uint32_t)after;
            m->drop_slot = 0;
            m->retriggers = 0;
            m->frame_errors = 0;
            m->watchdogs = 0;
            m->expired = 0;
        }
        return 0;
    case 0x018:
        if (apply)
            m->scrub_interval = merge(m->scrub_interval, data, strb, 0xFFFF);
        return 0;
    case 0x020:
        return 0;
    case 0x024:
        if (apply)
            m->irq_enable = merge(m->irq_enable, data, strb, 0x3FFF);
        return 0;
    case 0x038:
        if (apply)
            m->time_load_lo = merge(m->time_load_lo, data, strb, 0xFFFFFFFF);
        return 0;
    case 0x03C:
        if (apply)
            m->time_load_hi = merge(m->time_load_hi, data, strb, 0xFFFF);
        return 0;
    case 0x0A0:
    case 0x0A4:
    case 0x0B0:
    case 0x0B4:
        if (m->ctrl & 2)
            return 2;

        /* a count of 0 is refused; a partial write of a zero byte leaves it to the older byte */
        if (offset == 0x0A4 && (strb & 1) && (data & 0xF) == 0)
            return 2;
        if (offset == 0x0B4 && (strb & 3) == 3 && (data & 0xFFFF) == 0)
            return 2;
        if (offset == 0x0B4 && (strb & 3) && (data & 0xFFFF & ((strb & 1 ? 0xFF : 0) | (strb & 2 ? 0xFF00 : 0))) == 0)
            return -1;
        return m->slot_event[0] >= 0 || m->slot_event[1] >= 0 ? -1 : 0;
    case 0x0AC:
    case 0x0BC:
        return -1;
    default:
        return 2;
    }
}

int crs_model_write_register(crs_model_t *m, int64_t cycle, uint32_t addr, uint32_t data, int strb, int bresp)
{
    uint32_t offset = addr & 0x3FFFC;
    int predicted;

    advance(m, cycle, 0);
    predicted = register_write(m, cycle, offset, data, strb, 0);
    if (bresp < 0 ? predicted == 0 : bresp == 0) {
        register_write(m, cycle, offset, data, strb, 1);
    }
    return predicted;
}

int crs_model_read_register(crs_model_t *m, uint32_t addr, uint32_t *data)
{
    uint32_t offset = addr & 0x3FFFC;
    uint32_t mask;
    uint32_t *word;
    config_regs_t active = m->active_regs;

    *data = 0;
    if ((word = shadow_word(&m->shadow, offset, &mask))) {
        *data = *word;
        return 1;
    }
    if (offset >= 0x140 && (word = shadow_word(&active, offset - 0x100, &mask))) {
        *data = *word;
        return 1;
    }
    if (offset >= 0x1C0 && offset < 0x1E0 && (offset & 0xF) == 4) {
        *data = m->banks[(offset >> 4) & 1].id;
        return 1;
    }

    /* bank window reads of a bank in use or BAD get SLVERR and 0 */
    if (offset >= 0x1000 && offset < 0x1200 && ((offset & 0xFF) >> 2) < CRS_TREES) {
        int bank = (offset >> 8) & 1;
        if (m->banks[bank].bad)
            return 1;
        if (bank_use(m, bank))
            return 0;
        *data = m->banks[bank].roots[(offset & 0xFF) >> 2];
        return 1;
    }
    if (offset >= 0x20000 && offset < 0x40000) {
        int bank = (offset >> 16) & 1;
        uint64_t node = m->banks[bank].nodes[(offset & 0xFFFF) >> 3];
        if (m->banks[bank].bad)
            return 1;
        if (bank_use(m, bank))
            return 0;
        *data = (uint32_t)(offset & 4 ? node >> 32 : node);
        return 1;
    }
    if (offset >= 0x1C0 && offset < 0x1E0 && (offset & 0xF) == 8) {
        const crs_bank_t *bank = &m->banks[(offset >> 4) & 1];
        *data = (uint32_t)bank->trees | ((uint32_t)bank->classes << 8);
        return 1;
    }
    if (offset >= 0x0C0 && offset <= 0x0F8)
        return crs_model_counter(m, offset, data);
    switch (offset) {
    case 0x000:
        *data = BLOCK_ID;
        return 1;
    case 0x004:
        *data = (uint32_t)m->instance_id;
        return 1;
    case 0x008:
        *data = m->ctrl;
        return 1;
    case 0x00C:
        *data = (uint32_t)m->commit_pending | ((uint32_t)m->commit_refused << 1);
        return 1;
    case 0x010:
        return 1;
    case 0x018:
        *data = m->scrub_interval;
        return 1;
    case 0x024:
        *data = m->irq_enable;
        return 1;
    case 0x038:
        *data = m->time_load_lo;
        return 1;
    case 0x03C:
        *data = m->time_load_hi;
        return 1;
    default:
        return 0;
    }
}

/* A trigger decided before a slot release at the port can still find the slot free at the
 * trigger unit. It then holds the slot, and its capture froze every word after its own. */
static void take_late(crs_model_t *m, int index, int slot)
{
    event_t *event = &m->events[index];
    int64_t first = m->words > WORD_LOG ? m->words - WORD_LOG : 0;

    m->slot_event[slot] = index;
    event->slot = slot;
    m->drop_slot--;
    for (int c = 0; c < CRS_CHANNELS; c++) {
        for (int64_t i = first; i < m->words; i++) {
            const int entry = (int)(i % WORD_LOG);
            int exact;

            if (m->word_log[entry].channel != c || m->word_log[entry].cycle <= event->cycle ||
                m->word_log[entry].frozen)
                continue;
            exact = m->ms_low[c] == m->ms[c] && m->ms_high[c] == m->ms[c];
            m->ms[c] = m->word_log[entry].ms;
            m->ms_low[c] = exact || m->ms[c] < m->ms_low[c] ? m->ms[c] : m->ms_low[c];
            m->ms_high[c] = exact || m->ms[c] > m->ms_high[c] ? m->ms[c] : m->ms_high[c];
            break;
        }
    }
}

void crs_model_slot_release(crs_model_t *m, int64_t cycle, int index)
{
    event_t *event;
    int freed = -1;

    if (index < 0 || index >= m->event_count)
        return;
    advance(m, cycle, 0);
    event = &m->events[index];
    event->released = 1;
    event->release_cycle = cycle;
    if (event->slot >= 0 && m->slot_event[event->slot] == index) {
        freed = event->slot;
        m->slot_event[event->slot] = -1;
        m->slot_freed[event->slot] = cycle;
        if (event->holds_bank)
            m->bank_released[event->bank] = cycle;
    }

    /* A slot freed with its window still open stops freezing at the hit stage, so the words that came to the
     * port from FE_LATENCY cycles before the release on update their mean squares. The bounds take in the
     * words from RELEASE_REACH cycles before it, for a release cycle that the testbench does not see exactly. */
    if (!event->complete && !any_capturing(m)) {
        int64_t first = m->words > WORD_LOG ? m->words - WORD_LOG : 0;
        for (int c = 0; c < CRS_CHANNELS; c++) {
            for (int reach = RELEASE_REACH; reach >= FE_LATENCY; reach -= RELEASE_REACH - FE_LATENCY) {
                int started = 0;
                uint32_t other = 0;
                for (int64_t i = first; i < m->words; i++) {
                    const int slot = (int)(i % WORD_LOG);
                    if (m->word_log[slot].channel != c || m->word_log[slot].cycle < cycle - reach)
                        continue;
                    if (!started && !m->word_log[slot].capture_only)
                        continue;
                    if (!started)
                        other = m->word_log[slot].ms;
                    started = 1;
                    if (!m->word_log[slot].frozen || m->word_log[slot].capture_only)
                        other = crs_ms_update(other, m->word_log[slot].z, m->front.ms_shift, m->front.ms_min);
                }
                if (!started)
                    continue;
                if (reach == FE_LATENCY)
                    m->ms[c] = other;
                m->ms_low[c] = other < m->ms_low[c] ? other : m->ms_low[c];
                m->ms_high[c] = other > m->ms_high[c] ? other : m->ms_high[c];
            }
        }
    }

    /* a trigger dropped just before may have found the slot free in the DUT */
    for (int i = m->event_count - 1; i >= 0 && cycle - m->events[i].cycle < RACE_CYCLES; i--) {
        if (m->events[i].outcome != CRS_OUTCOME_DROP_SLOT)
            continue;
        m->events[i].outcome = CRS_OUTCOME_EITHER;
        if (freed >= 0 && m->slot_event[freed] < 0 && cycle - m->events[i].cycle < DECIDE_LAG)
            take_late(m, i, freed);
    }
    settle(m, cycle + 1);
}

int crs_model_slot_outcome(crs_model_t *m, int index, int took_slot)
{
    event_t *event;
    int conflict;

    if (index < 0 || index >= m->event_count)
        return 1;
    event = &m->events[index];
    conflict = event->outcome != CRS_OUTCOME_EITHER &&
               (event->outcome == CRS_OUTCOME_SLOT) != (took_slot != 0);
    if (conflict) {
        printf("crs_model: instance %d trigger %d (event %u) slot outcome %s, model expected %s\n", m->instance_id,
               index, event->event_number, took_slot ? "slot" : "DROP_SLOT",
               event->outcome == CRS_OUTCOME_SLOT ? "slot" : "DROP_SLOT");
        m->outcome_conflicts++;
    }

    /* follow the DUT from here on */
    if (took_slot && event->slot < 0) {
        int slot = m->slot_event[0] < 0 ? 0 : (m->slot_event[1] < 0 ? 1 : -1);
        if (slot >= 0 && !event->released) {
            m->slot_event[slot] = index;
            event->slot = slot;
        }
        m->drop_slot--;
    } else if (!took_slot && event->slot >= 0) {
        if (m->slot_event[event->slot] == index)
            m->slot_event[event->slot] = -1;
        event->slot = -1;
        m->drop_slot++;
    }
    event->outcome = took_slot ? CRS_OUTCOME_SLOT : CRS_OUTCOME_DROP_SLOT;
    if (!took_slot)
        event->flags &= ~(1u << CRS_DFLAG_RETRIGGER);
    return conflict;
}

/* expected results */

int crs_model_trigger_count(const crs_model_t *m)
{
    return m->event_count;
}

int crs_model_find_event(const crs_model_t *m, uint32_t event_number)
{
    for (int i = 0; i < m->event_count; i++)
        if (!m->events[i].checked && m->events[i].event_number == event_number)
            return i;
    return -1;
}

int crs_model_event_ready(const crs_model_t *m, int index)
{
    return index >= 0 && index < m->event_count && m->events[index].complete;
}

/* payload start: the previous events' payload bytes added to the last known
 * start, or to 0 at reset; -1 while a byte count on the way is unknown */
static int64_t payload_start(const crs_model_t *m, int index)
{
    int64_t sum = 0;

    if (index < m->reset_event)
        return -1;
    for (int i = index - 1; i >= m->reset_event; i--) {
        const event_t *event = &m->events[i];
        if (event->outcome == CRS_OUTCOME_DROP_SLOT)
            continue;
        if (event->outcome == CRS_OUTCOME_EITHER || event->pay_bytes < 0)
            return -1;
        sum += event->pay_bytes;
        if (event->pay_start >= 0)
            return (event->pay_start + sum) & 0xFFFFFFFF;
    }
    return sum & 0xFFFFFFFF;
}

/* readout age tests */

static int frame_known(const crs_model_t *m, int64_t seq)
{
    return seq >= 0 && seq <= m->seq && seq > m->seq - FRAME_CYCLES;
}

static int64_t frame_cycle(const crs_model_t *m, int64_t seq)
{
    return m->frame_cycle[seq % FRAME_CYCLES];
}

/* last frame whose first word came at or before the cycle */
static int64_t frame_at(const crs_model_t *m, int64_t cycle)
{
    int64_t seq = m->seq;

    while (frame_known(m, seq) && frame_cycle(m, seq) > cycle)
        seq--;
    return seq;
}

/* Outcomes the age tests allow for a trigger's readout (CRS_AGE_* bits). The readout starts between the trigger
 * decision and START_SLACK cycles later when the event ahead has released its slot, and otherwise by QUEUED_SLACK
 * cycles after that release. Ages are counted in frames at the front end's output. A running readout reads a
 * frame in 16 cycles at the most, so it has surely ended when even that pace leaves a frame unread when it is
 * AGE_RUN_LIMIT frames old. It is surely whole when the slowest unpaused pace reads every frame in time and every
 * frame since the start had 16 words, so that the pause rule held its promise. */
static int age_outcomes(const crs_model_t *m, int index)
{
    const event_t *event = &m->events[index];
    const event_t *previous = NULL;
    int64_t start_lo = event->cycle + DECIDE_LAG;
    int64_t start_hi;
    int64_t last;
    int64_t short_frame = -1;
    int outcomes = 0;
    int either = 0;

    if (index < m->reset_event || !event->complete || event->outcome == CRS_OUTCOME_DROP_SLOT ||
        !frame_known(m, event->ws))
        return CRS_AGE_READ;
    for (int i = index - 1; i >= m->reset_event && !previous; i--)
        if (m->events[i].outcome != CRS_OUTCOME_DROP_SLOT)
            previous = &m->events[i];
    if (!previous || (previous->released && previous->release_cycle <= start_lo))
        start_hi = start_lo + START_SLACK;
    else if (previous->released)
        start_hi = previous->release_cycle + QUEUED_SLACK;
    else
        start_hi = m->now + QUEUED_SLACK;

    /* at the start */
    if (frame_at(m, start_lo - FE_LATENCY - 8) - event->ws > AGE_START_LIMIT)
        return CRS_AGE_START;
    if (frame_at(m, start_hi - FE_LATENCY + 8) - event->ws > AGE_START_LIMIT)
        outcomes |= CRS_AGE_START;

    /* while it runs */
    for (int64_t seq = frame_at(m, start_lo - FE_LATENCY) + 1; seq <= m->seq && short_frame < 0; seq++)
        if (frame_known(m, seq - 1) && frame_cycle(m, seq) - frame_cycle(m, seq - 1) < FRAME_WORDS)
            short_frame = seq;
    last = event->written_end < event->ws + event->w - 1 ? event->written_end : event->ws + event->w - 1;
    for (int64_t f = event->ws; f <= last; f++) {
        int64_t k = f - event->ws;
        int64_t old = f + AGE_RUN_LIMIT;
        int64_t aged;
        int64_t fast;
        int64_t slow;

        if (old > m->seq)
            break;
        if (!frame_known(m, old) || !frame_known(m, f + 1)) {
            either = 1;
            break;
        }
        aged = frame_cycle(m, old) + FE_LATENCY;
        fast = start_lo + FRAME_WORDS * (k + 1);
        if (frame_cycle(m, f + 1) + FE_LATENCY > fast)
            fast = frame_cycle(m, f + 1) + FE_LATENCY;
        if (fast > aged + RUN_SLACK)
            return outcomes | CRS_AGE_RUNNING;
        slow = start_hi + FRAME_WORDS * (k + 1);
        if (frame_known(m, f + 5) && frame_cycle(m, f + 5) + FE_LATENCY + 64 > slow)
            slow = frame_cycle(m, f + 5) + FE_LATENCY + 64;
        if (slow + RUN_SLACK >= aged || (short_frame >= 0 && short_frame <= old))
            either = 1;
    }
    return outcomes | CRS_AGE_READ | (either ? CRS_AGE_RUNNING : 0);
}

int crs_model_readout_age(const crs_model_t *m, int index)
{
    if (index < 0 || index >= m->event_count)
        return -1;
    return age_outcomes(m, index);
}

static void expected_words(const crs_model_t *m, int index, uint64_t desc[32], uint64_t care[32])
{
    const event_t *event = &m->events[index];
    uint64_t free_flags = (uint64_t)(event->flags_free | CRS_OBSERVED_FLAGS);
    int64_t start = payload_start(m, index);
    int instance = m->instance_id;

    memset(desc, 0, sizeof(uint64_t) * 32);
    for (int i = 0; i < 32; i++)
        care[i] = ~0ull;

    desc[0] = CRS_DESC_MAGIC | ((uint64_t)instance << 8) | ((uint64_t)(event->flags & 0xFFFF) << 16) |
              ((uint64_t)event->event_number << 32);
    care[0] &= ~(free_flags << 16);
    desc[1] = (event->timestamp & 0xFFFFFFFFFFFFull) | ((uint64_t)event->generation << 48);
    if (event->timestamp_free || event->time_spread != 0)
        care[1] &= ~0xFFFFFFFFFFFFull;
    desc[2] = (uint64_t)event->w | ((uint64_t)event->pretrig << 16) | ((uint64_t)event->bank << 32) |
              ((uint64_t)event->bank_id << 48);
    desc[3] = event->hit_mask | ((uint64_t)(event->result.cls & 15) << 16) |
              ((uint64_t)(event->result.margin & 0xFFFFFF) << 24);
    desc[4] = start >= 0 ? (uint64_t)start : 0;
    care[4] = start >= 0 ? 0xFFFFFFFFull : 0;
    desc[5] = (uint64_t)event->w * CRS_CHANNELS;
    for (int i = 0; i < 4; i++)
        desc[6 + i] = (uint64_t)(uint32_t)event->result.scores[2 * i] |
                      ((uint64_t)(uint32_t)event->result.scores[2 * i + 1] << 32);
    for (int i = 0; i < CRS_FEATURES; i++)
        desc[10 + i / 4] |= (uint64_t)(uint16_t)event->features[i] << (16 * (i % 4));

    /* window start still order-free */
    if (event->ws_alt >= 0) {
        care[0] &= ~((uint64_t)((1u << CRS_DFLAG_PRETRIG_SHORT) | (1u << CRS_DFLAG_FRAME_ERR) |
                                (1u << CRS_DFLAG_UNCLASSIFIED) | (1u << CRS_DFLAG_MALFORMED) |
                                (1u << CRS_DFLAG_NO_BANK) | (1u << CRS_DFLAG_LOW_CONF))
                     << 16);
        care[2] &= ~(0x7FFull << 16);
        care[3] &= 0xFFFFull;
        for (int i = 6; i < 26; i++)
            care[i] = 0;
    }

    /* thresholds taken while a mean square was in doubt */
    if (event->thresholds_free) {
        for (int i = 16; i < 56; i++)
            if (i < 38 || i > 38)
                care[10 + i / 4] &= ~(0xFFFFull << (16 * (i % 4)));
    }

    /* a generation-0 event whose bank changed before its walk */
    if (event->class_free || event->thresholds_free) {
        uint64_t loose = (1u << CRS_DFLAG_UNCLASSIFIED) | (1u << CRS_DFLAG_LOW_CONF) | (1u << CRS_DFLAG_MALFORMED) |
                         (1u << CRS_DFLAG_NO_BANK);
        care[0] &= ~(loose << 16);
        if (event->class_free)
            care[2] &= 0x0000FFFFFFFFFFFFull;
        care[3] &= 0xFFFFull;
        for (int i = 6; i < 10; i++)
            care[i] = 0;
    }
}

int crs_model_expected_descriptor(const crs_model_t *m, int index, uint64_t desc[32], uint64_t care[32],
                                  int *outcome)
{
    if (index < 0 || index >= m->event_count)
        return -1;
    *outcome = m->events[index].outcome;
    if (!m->events[index].complete)
        return 0;
    expected_words(m, index, desc, care);
    return 1;
}

int crs_model_payload_size(const crs_model_t *m, int index, int *words, int64_t *bits)
{
    if (!crs_model_event_ready(m, index))
        return 0;
    *words = m->events[index].words;
    *bits = m->events[index].bits;
    return 1;
}

int crs_model_stream_word(const crs_model_t *m, int index, int word_index, uint64_t *word)
{
    const event_t *event;

    *word = 0;
    if (!crs_model_event_ready(m, index))
        return 0;
    event = &m->events[index];
    if (!event->stream || word_index < 0 || word_index >= event->words)
        return 0;
    *word = event->stream[word_index];
    return 1;
}

/* the descriptor's classification fields agree with one walk result */
static int class_matches(const event_t *event, const crs_tree_result_t *result, const uint64_t desc[32])
{
    uint32_t seen = (uint32_t)(desc[0] >> 16) & CLASS_FLAGS;

    if (seen != class_flags(event, result) || ((desc[3] >> 16) & 15) != (uint64_t)(result->cls & 15) ||
        ((desc[3] >> 24) & 0xFFFFFF) != (uint64_t)(result->margin & 0xFFFFFF))
        return 0;
    for (int i = 0; i < 4; i++)
        if (desc[6 + i] != ((uint64_t)(uint32_t)result->scores[2 * i] |
                            ((uint64_t)(uint32_t)result->scores[2 * i + 1] << 32)))
            return 0;
    return 1;
}

/* take the walk result that the record shows when the model allowed several;
 * a walk that met an uncorrectable word, or found the bank BAD, leaves it BAD */
static void settle_walk(crs_model_t *m, event_t *event, const uint64_t desc[32])
{
    const crs_tree_result_t *chosen = &event->result;

    for (int i = 0; i < event->alts && !class_matches(event, chosen, desc); i++)
        if (class_matches(event, &event->alt[i], desc))
            chosen = &event->alt[i];
    if (chosen != &event->result) {
        event->result = *chosen;
        event->flags = (event->flags & ~CLASS_FLAGS) | class_flags(event, chosen);
    }
    if (event->bank_epoch == m->bank_epoch[event->bank] && m->bank_ue_words[event->bank] > 0 &&
        (event->marks_bad || (event->alts && (event->result.bank_ue || (event->result.no_bank && event->trees))))) {
        m->banks[event->bank].bad = 1;
        m->bank_walk_bad[event->bank] = 1;
    }
    event->alts = 0;
}

/* fields of an ABORTED record that arrive from different units: word, lowest bit, width */
static const struct {
    int word;
    int low;
    int width;
} aborted_fields[] = {
    {1, 0, 48}, {1, 48, 8}, {2, 0, 12}, {2, 16, 11}, {2, 32, 1}, {2, 48, 16}, {3, 0, 16}, {3, 24, 24}, {5, 0, 32},
    {6, 0, 32}, {6, 32, 32}, {7, 0, 32}, {7, 32, 32}, {8, 0, 32}, {8, 32, 32}, {9, 0, 32}, {9, 32, 32},
};

/* An event ended before its record was complete (the progress guard or a control check). Word 0 and word 4 are
 * the writer's own and exact, with ABORTED, WINDOW_UE, UNCLASSIFIED and class 15. Every other field is either the
 * value the model gives, when it had arrived, or 0. The payload is an exact prefix of the stream, and a payload
 * shorter than the stream is TRUNCATED. */
static int check_aborted(crs_model_t *m, int index, const uint64_t desc[32], uint32_t observed_flags)
{
    uint64_t expected[32];
    uint64_t care[32];
    event_t *event = &m->events[index];
    uint32_t seen_flags = (uint32_t)(desc[0] >> 16) & 0xFFFF;
    uint32_t needed = CRS_ABORTED_FLAG | (1u << CRS_DFLAG_WINDOW_UE) | (1u << CRS_DFLAG_UNCLASSIFIED);
    uint32_t classified = CLASS_FLAGS & ~(1u << CRS_DFLAG_UNCLASSIFIED);
    uint32_t trigger_flags = 0xFFFF & ~(CLASS_FLAGS | CRS_OBSERVED_FLAGS | observed_flags | needed);
    uint64_t length = desc[4] >> 32;
    int short_payload = length < (uint64_t)event->words * 8;
    int errors = 0;

    if (event->ws_alt >= 0 && ((desc[2] >> 16) & 0x7FF) != 0)
        settle_capture_start(m, (int)((desc[2] >> 16) & 0x7FF) == (int)(event->t0 - event->ws_alt));
    if ((desc[1] & 0xFFFFFFFFFFFFull) != 0 && resolve_time(m, event, desc[1])) {
        printf("crs_model: instance %d trigger %d (event %u) ABORTED record timestamp %llu outside the model's range\n",
               m->instance_id, index, event->event_number, (unsigned long long)(desc[1] & 0xFFFFFFFFFFFFull));
        errors++;
    }
    expected_words(m, index, expected, care);
    if (event->time_spread > 0)
        care[1] &= ~0xFFFFFFFFFFFFull;
    if ((seen_flags & needed) != needed || ((desc[3] >> 16) & 15) != CRS_CLASS_NONE) {
        printf("crs_model: instance %d trigger %d (event %u) ABORTED record with flags %04x class %d, expected "
               "WINDOW_UE, UNCLASSIFIED and class 15\n",
               m->instance_id, index, event->event_number, seen_flags, (int)((desc[3] >> 16) & 15));
        errors++;
    }
    if (((seen_flags ^ (uint32_t)event->flags) & trigger_flags & (uint32_t)(care[0] >> 16)) != 0) {
        printf("crs_model: instance %d trigger %d (event %u) ABORTED record with trigger flags %04x, model %04x\n",
               m->instance_id, index, event->event_number, seen_flags & trigger_flags, event->flags & trigger_flags);
        errors++;
    }
    if ((seen_flags & classified) != 0 && (seen_flags & classified) != (event->flags & classified) &&
        (care[0] >> 16 & classified) == classified) {
        printf("crs_model: instance %d trigger %d (event %u) ABORTED record with class flags %04x, model %04x or 0\n",
               m->instance_id, index, event->event_number, seen_flags & classified, event->flags & classified);
        errors++;
    }
    if ((desc[0] ^ expected[0]) & 0xFFFFFFFF0000FFFFull) {
        printf("crs_model: instance %d trigger %d (event %u) ABORTED record word 0 %016llx, expected %016llx in its "
               "magic, instance and event number\n",
               m->instance_id, index, event->event_number, (unsigned long long)desc[0],
               (unsigned long long)expected[0]);
        errors++;
    }
    if (((seen_flags >> CRS_DFLAG_TRUNCATED) & 1) != (uint32_t)short_payload || length % 8 ||
        length > (uint64_t)event->words * 8 || ((desc[4] ^ expected[4]) & care[4])) {
        printf("crs_model: instance %d trigger %d (event %u) ABORTED record payload start %llu length %llu "
               "TRUNCATED=%d, expected start %llu and at most %d words, TRUNCATED when shorter\n",
               m->instance_id, index, event->event_number, (unsigned long long)(desc[4] & 0xFFFFFFFF),
               (unsigned long long)length, (seen_flags >> CRS_DFLAG_TRUNCATED) & 1,
               (unsigned long long)(expected[4] & 0xFFFFFFFF), event->words);
        errors++;
    }
    for (size_t f = 0; f < sizeof aborted_fields / sizeof aborted_fields[0]; f++) {
        int word = aborted_fields[f].word;
        uint64_t mask = (aborted_fields[f].width == 64 ? ~0ull : ((1ull << aborted_fields[f].width) - 1))
                        << aborted_fields[f].low;
        if ((desc[word] & mask) != 0 && ((desc[word] ^ expected[word]) & mask & care[word]) != 0) {
            printf("crs_model: instance %d trigger %d (event %u) ABORTED record word %d bits %d up: %llx, expected "
                   "%llx or 0\n",
                   m->instance_id, index, event->event_number, word, aborted_fields[f].low,
                   (unsigned long long)((desc[word] & mask) >> aborted_fields[f].low),
                   (unsigned long long)((expected[word] & mask) >> aborted_fields[f].low));
            errors++;
        }
    }
    for (int word = 10; word < 26; word++)
        for (int j = 0; j < 4; j++) {
            uint64_t mask = 0xFFFFull << (16 * j);
            if ((desc[word] & mask) != 0 && ((desc[word] ^ expected[word]) & mask & care[word]) != 0) {
                printf("crs_model: instance %d trigger %d (event %u) ABORTED record feature %d: %04llx, expected "
                       "%04llx or 0\n",
                       m->instance_id, index, event->event_number, 4 * (word - 10) + j,
                       (unsigned long long)((desc[word] & mask) >> (16 * j)),
                       (unsigned long long)((expected[word] & mask) >> (16 * j)));
                errors++;
            }
        }
    for (int word = 1; word < 32; word++) {
        uint64_t listed = 0;
        if (word >= 10 && word < 26)
            continue;
        for (size_t f = 0; f < sizeof aborted_fields / sizeof aborted_fields[0]; f++)
            if (aborted_fields[f].word == word)
                listed |= (aborted_fields[f].width == 64 ? ~0ull : ((1ull << aborted_fields[f].width) - 1))
                          << aborted_fields[f].low;
        if (word == 3)
            listed |= 0xFull << 16;
        if (word == 4)
            listed = ~0ull;
        if (desc[word] & ~listed) {
            printf("crs_model: instance %d trigger %d (event %u) ABORTED record word %d %016llx has bits outside "
                   "its fields\n",
                   m->instance_id, index, event->event_number, word, (unsigned long long)desc[word]);
            errors++;
        }
    }
    event->pay_start = (int64_t)(desc[4] & 0xFFFFFFFF);
    event->pay_bytes = (int64_t)length;
    return errors;
}

int crs_model_check_descriptor(crs_model_t *m, int index, const uint64_t desc[32], uint32_t observed_flags)
{
    uint64_t expected[32];
    uint64_t care[32];
    event_t *event;
    uint32_t seen_flags = (uint32_t)(desc[0] >> 16) & 0xFFFF;
    uint64_t length = desc[4] >> 32;
    int errors = 0;
    int outcomes;
    int ended;

    if (!crs_model_event_ready(m, index)) {
        printf("crs_model: instance %d trigger %d has no complete window yet\n", m->instance_id, index);
        return 1;
    }
    event = &m->events[index];
    event->checked = 1;
    if (seen_flags & observed_flags & CRS_ABORTED_FLAG)
        return check_aborted(m, index, desc, observed_flags);
    if (event->ws_alt >= 0)
        settle_capture_start(m, (int)((desc[2] >> 16) & 0x7FF) == (int)(event->t0 - event->ws_alt));
    settle_walk(m, event, desc);
    if (resolve_time(m, event, desc[1])) {
        printf("crs_model: instance %d trigger %d (event %u) timestamp %llu, model allows %llu to %llu\n",
               m->instance_id, index, event->event_number, (unsigned long long)(desc[1] & 0xFFFFFFFFFFFFull),
               (unsigned long long)((event->timestamp - (uint64_t)event->time_spread) & 0xFFFFFFFFFFFFull),
               (unsigned long long)event->timestamp);
        errors++;
    }
    expected_words(m, index, expected, care);
    if (event->time_spread > 0)
        care[1] &= ~0xFFFFFFFFFFFFull;
    care[0] &= ~((uint64_t)(observed_flags & CRS_UE_FLAGS) << 16);

    /* a readout ended by an age test: WINDOW_UE and class 15, TRUNCATED when it ended at its start, and
     * the trigger's own flags as for any record */
    outcomes = age_outcomes(m, index);
    ended = (outcomes & (CRS_AGE_START | CRS_AGE_RUNNING)) &&
            (!(outcomes & CRS_AGE_READ) || (seen_flags & (1u << CRS_DFLAG_WINDOW_UE)));
    if (ended) {
        uint32_t loose = CLASS_FLAGS & ~(1u << CRS_DFLAG_UNCLASSIFIED);
        uint32_t want = (1u << CRS_DFLAG_WINDOW_UE) | (1u << CRS_DFLAG_UNCLASSIFIED);

        if (outcomes & CRS_AGE_RUNNING) {
            loose |= event->flags & (1u << CRS_DFLAG_FRAME_ERR);
        } else {
            want |= 1u << CRS_DFLAG_TRUNCATED;
            care[0] |= (uint64_t)(1u << CRS_DFLAG_TRUNCATED) << 16;
        }
        expected[0] = (expected[0] & ~(0xFFFFull << 16)) | ((uint64_t)((event->flags & ~CLASS_FLAGS) | want) << 16);
        care[0] &= ~((uint64_t)loose << 16);
        expected[3] = (expected[3] & 0xFFFFull) | ((uint64_t)CRS_CLASS_NONE << 16);
        care[3] = 0xFFFFFull;
        for (int i = 6; i < 26; i++)
            care[i] = 0;
        printf("crs_model: instance %d trigger %d (event %u) readout ended by the age test %s\n", m->instance_id,
               index, event->event_number,
               outcomes & CRS_AGE_READ ? "(either outcome allowed)"
                                       : (outcomes & CRS_AGE_RUNNING ? "while it ran" : "at its start"));
    } else if (outcomes != CRS_AGE_READ) {
        printf("crs_model: instance %d trigger %d (event %u) read whole, an age test allowed either outcome\n",
               m->instance_id, index, event->event_number);
    }

    /* an accepted uncorrectable error leaves the event unclassified with any scores */
    if (seen_flags & observed_flags & CRS_UE_FLAGS) {
        uint64_t loose = (1u << CRS_DFLAG_UNCLASSIFIED) | (1u << CRS_DFLAG_LOW_CONF) | (1u << CRS_DFLAG_MALFORMED) |
                         (1u << CRS_DFLAG_NO_BANK);
        care[0] &= ~(loose << 16);
        care[3] &= 0xFFFFull;
        for (int i = 6; i < 10; i++)
            care[i] = 0;
        if (((desc[3] >> 16) & 15) != CRS_CLASS_NONE || !(seen_flags & (1u << CRS_DFLAG_UNCLASSIFIED))) {
            printf("crs_model: instance %d trigger %d (event %u) flagged UE but classified (class %d)\n",
                   m->instance_id, index, event->event_number, (int)((desc[3] >> 16) & 15));
            errors++;
        }
        if (seen_flags & (1u << CRS_DFLAG_WINDOW_UE | 1u << CRS_DFLAG_FE_UE))
            for (int i = 10; i < 26; i++)
                care[i] = 0;
    }

    for (int i = 0; i < 32; i++) {
        if ((desc[i] ^ expected[i]) & care[i]) {
            printf("crs_model: instance %d trigger %d (event %u) descriptor word %d expected %016llx seen %016llx "
                   "(compared bits %016llx)\n",
                   m->instance_id, index, event->event_number, i, (unsigned long long)expected[i],
                   (unsigned long long)desc[i], (unsigned long long)care[i]);
            errors++;
        }
    }

    /* a window read with an uncorrectable error or cut short codes other samples, so its length is the DUT's */
    if (ended || (seen_flags & observed_flags & (1u << CRS_DFLAG_WINDOW_UE | 1u << CRS_DFLAG_FE_UE))) {
        if (length % 8) {
            printf("crs_model: instance %d trigger %d (event %u) payload length %llu is not whole words\n",
                   m->instance_id, index, event->event_number, (unsigned long long)length);
            errors++;
        }
    } else if (length % 8 || (seen_flags & (1u << CRS_DFLAG_TRUNCATED) ? length >= (uint64_t)event->words * 8
                                                                         : length != (uint64_t)event->words * 8)) {
        printf("crs_model: instance %d trigger %d (event %u) payload length %llu with TRUNCATED=%d, stream is %d "
               "words\n",
               m->instance_id, index, event->event_number, (unsigned long long)length,
               (seen_flags >> CRS_DFLAG_TRUNCATED) & 1, event->words);
        errors++;
    }
    event->pay_start = (int64_t)(desc[4] & 0xFFFFFFFF);
    event->pay_bytes = (int64_t)length;
    return errors;
}

int crs_model_check_payload_word(crs_model_t *m, int index, int word_index, uint64_t word)
{
    event_t *event;

    if (!crs_model_event_ready(m, index) || m->events[index].retired || word_index < 0)
        return 1;
    event = &m->events[index];
    if (word_index >= event->received_words) {
        event->received = (uint64_t *)realloc(event->received, sizeof(uint64_t) * (size_t)(word_index + 1));
        memset(event->received + event->received_words, 0,
               sizeof(uint64_t) * (size_t)(word_index + 1 - event->received_words));
        event->received_words = word_index + 1;
    }
    event->received[word_index] = word;
    if (word_index >= event->words || event->stream[word_index] != word) {
        printf("crs_model: instance %d trigger %d (event %u) payload word %d expected %016llx seen %016llx\n",
               m->instance_id, index, event->event_number, word_index,
               (unsigned long long)(word_index < event->words ? event->stream[word_index] : 0),
               (unsigned long long)word);
        return 1;
    }
    return 0;
}

int crs_model_decode_check(crs_model_t *m, int index, int *samples_compared)
{
    event_t *event;
    int w;
    int *storage;
    uint8_t *valid_storage;
    int *coef[CRS_CHANNELS][CRS_BANDS];
    uint8_t *valid[CRS_CHANNELS][CRS_BANDS];
    int decoded;
    int errors = 0;

    *samples_compared = 0;
    if (!crs_model_event_ready(m, index) || m->events[index].retired)
        return -1;
    event = &m->events[index];
    w = event->w;
    storage = (int *)calloc((size_t)w * CRS_CHANNELS, sizeof(int));
    valid_storage = (uint8_t *)calloc((size_t)w * CRS_CHANNELS, 1);
    for (int c = 0; c < CRS_CHANNELS; c++) {
        int offset = c * w;
        for (int b = 0; b < CRS_BANDS; b++) {
            coef[c][b] = storage + offset;
            valid[c][b] = valid_storage + offset;
            offset += crs_band_length(w, b);
        }
    }

    decoded = event->received_words ? crs_rice_decode(w, event->received, (int64_t)event->received_words * 64,
                                                      coef, valid)
                                    : 0;
    if (decoded < 0) {
        printf("crs_model: instance %d trigger %d (event %u) payload does not decode\n", m->instance_id, index,
               event->event_number);
        errors = -1;
    } else if (decoded == w * CRS_CHANNELS) {
        int x[CRS_W_MAX];
        for (int c = 0; c < CRS_CHANNELS; c++) {
            crs_dwt53_inverse(coef[c], w, x);
            for (int k = 0; k < w; k++) {
                int expected = event->window[k * CRS_CHANNELS + c];
                (*samples_compared)++;
                if (x[k] != expected) {
                    if (errors < 8)
                        printf("crs_model: instance %d trigger %d (event %u) decoded frame %d channel %d expected "
                               "%d seen %d\n",
                               m->instance_id, index, event->event_number, k, c, expected, x[k]);
                    errors++;
                }
            }
        }
    } else {
        /* a truncated stream leaves every channel partial, so compare coefficients */
        int x[CRS_W_MAX];
        int reference_storage[CRS_W_MAX];
        int *reference[CRS_BANDS];
        for (int c = 0; c < CRS_CHANNELS; c++) {
            int offset = 0;
            for (int b = 0; b < CRS_BANDS; b++) {
                reference[b] = reference_storage + offset;
                offset += crs_band_length(w, b);
            }
            for (int k = 0; k < w; k++)
                x[k] = event->window[k * CRS_CHANNELS + c];
            crs_dwt53_forward(x, w, reference);
            for (int b = 0; b < CRS_BANDS; b++) {
                for (int i = 0; i < crs_band_length(w, b); i++) {
                    if (!valid[c][b][i])
                        continue;
                    (*samples_compared)++;
                    if (coef[c][b][i] == reference[b][i])
                        continue;
                    if (errors < 8)
                        printf("crs_model: instance %d trigger %d (event %u) decoded channel %d band %d coefficient %d "
                               "expected %d seen %d\n",
                               m->instance_id, index, event->event_number, c, b, i, reference[b][i], coef[c][b][i]);
                    errors++;
                }
            }
        }
    }
    free(storage);
    free(valid_storage);
    return errors;
}

int crs_model_window_sample(const crs_model_t *m, int index, int frame, int channel)
{
    const event_t *event;

    if (!crs_model_event_ready(m, index) || m->events[index].retired)
        return 0;
    event = &m->events[index];
    if (frame < 0 || frame >= event->w)
        return 0;
    return event->window[frame * CRS_CHANNELS + (channel & 15)];
}

void crs_model_retire(crs_model_t *m, int index)
{
    event_t *event;

    if (index < 0 || index >= m->event_count)
        return;
    event = &m->events[index];
    if (!event->complete)
        return;
    event->retired = 1;
    free(event->alt_window);
    event->alt_window = NULL;
    free(event->window);
    free(event->stream);
    free(event->received);
    event->window = NULL;
    event->stream = NULL;
    event->received = NULL;
    event->received_words = 0;
}

static int open_either(const crs_model_t *m)
{
    int count = 0;

    for (int i = 0; i < m->event_count; i++)
        count += m->events[i].outcome == CRS_OUTCOME_EITHER;
    return count;
}

int crs_model_counter(const crs_model_t *m, uint32_t offset, uint32_t *value)
{
    *value = 0;
    switch (offset) {
    case CRS_CNT_TRIGGERS:
        *value = m->triggers;
        return m->undecided_hits == 0;
    case CRS_CNT_DROP_SLOT:
        *value = m->drop_slot;
        return open_either(m) == 0 && m->undecided_hits == 0;
    case CRS_CNT_RETRIGGERS:
        *value = m->retriggers;
        return m->undecided_hits == 0;
    case CRS_CNT_FRAME_ERRORS:
        *value = m->frame_errors;
        return 1;
    case CRS_CNT_WATCHDOG:
        *value = m->watchdogs;
        return 1;
    case CRS_CNT_CAND_EXPIRED:
        *value = m->expired;
        return m->undecided_hits == 0;
    default:
        return 0;
    }
}

int crs_model_check_counters(crs_model_t *m, uint32_t triggers, uint32_t records, uint32_t drops,
                             uint32_t drop_slot)
{
    int errors = 0;
    int either = open_either(m);

    if (triggers != records + drops) {
        printf("crs_model: instance %d TRIGGERS %u differs from RECORDS %u + DROPS %u\n", m->instance_id, triggers,
               records, drops);
        errors++;
    }
    if (triggers != m->triggers) {
        printf("crs_model: instance %d TRIGGERS %u, model %u\n", m->instance_id, triggers, m->triggers);
        errors++;
    }
    if (drop_slot < m->drop_slot || drop_slot > m->drop_slot + (uint32_t)either) {
        printf("crs_model: instance %d DROP_SLOT %u, model %u with %d undecided\n", m->instance_id, drop_slot,
               m->drop_slot, either);
        errors++;
    }
    if (m->undecided_commits) {
        printf("crs_model: instance %d had %d commits it could not decide (bank BAD flag not yet known)\n",
               m->instance_id, m->undecided_commits);
        errors += m->undecided_commits;
    }
    if (errors && m->undecided_hits)
        printf("crs_model: instance %d had %u hit tests it could not decide (a channel recurred within four "
               "words), so its trigger list may differ\n",
               m->instance_id, m->undecided_hits);
    return errors + m->outcome_conflicts;
}

void crs_model_enable_energies(crs_model_t *m, int enable)
{
    m->energies = enable;
}

int64_t crs_model_frames(const crs_model_t *m)
{
    return m->seq < 0 ? 0 : m->seq + !m->frame_open;
}

int crs_model_frame_sample(const crs_model_t *m, int64_t seq, int channel, int *frame_error)
{
    if (seq < 0 || seq >= crs_model_frames(m) || m->seq - seq > HISTORY - 1) {
        *frame_error = 0;
        return 0;
    }
    *frame_error = m->history_error[seq % HISTORY];
    return m->history[seq % HISTORY][channel & 15];
}

uint64_t crs_model_time(const crs_model_t *m)
{
    return m->time;
}

int crs_model_generation(const crs_model_t *m)
{
    return m->generation;
}

int crs_model_event_thresholds(const crs_model_t *m, int index, uint64_t thr[CRS_CHANNELS])
{
    if (index < 0 || index >= m->event_count)
        return 0;
    memcpy(thr, m->events[index].thr, sizeof(uint64_t) * CRS_CHANNELS);
    return 1;
}

void crs_model_bank_bad(crs_model_t *m, int bank)
{
    bank &= 1;
    m->banks[bank].bad = 1;

    /* events already in flight on the bank may have been walked before or after it went bad */
    for (int i = m->reset_event; i < m->event_count; i++) {
        event_t *event = &m->events[i];
        if (event->bank == bank && !event->released && !event->checked && event->outcome != CRS_OUTCOME_DROP_SLOT)
            event->class_free = 1;
    }
}

void crs_model_bank_upset(crs_model_t *m, int64_t cycle, int bank, int root, int address, int bits)
{
    crs_bank_t *target;
    uint8_t *word;
    int64_t interval = m->scrub_interval & 0xFFFF ? m->scrub_interval & 0xFFFF : 1;

    advance(m, cycle, 0);
    if (bits < 2)
        return;
    bank &= 1;
    target = &m->banks[bank];
    word = root ? &target->root_ue[address & (CRS_TREES - 1)] : &target->node_ue[address & (CRS_NODES - 1)];
    if (!*word) {
        *word = 1;
        m->bank_ue_words[bank]++;
    }
    if (!target->bad && (m->ctrl & 4) && cycle + 2048 * interval + SCRUB_SLACK < m->bank_bad_by[bank])
        m->bank_bad_by[bank] = cycle + 2048 * interval + SCRUB_SLACK;

    /* events whose window is complete may be walked before or after the flip */
    for (int i = m->reset_event; i < m->event_count; i++) {
        event_t *event = &m->events[i];
        if (event->bank != bank || !event->complete || event->checked || event->released ||
            event->outcome == CRS_OUTCOME_DROP_SLOT || event->result.no_bank || event->alts > 1)
            continue;
        if (event->alts == 0)
            walk(m, event, 1, &event->alt[event->alts++]);
        walk(m, event, 0, &event->alt[event->alts++]);
    }
}

int crs_model_bank_state(crs_model_t *m, int bank)
{
    return register_state(m, bank & 1);
}

void crs_model_fe_upset(crs_model_t *m, int64_t cycle, int channel, int bits)
{
    advance(m, cycle, 0);
    if (bits >= 2)
        m->fe_ue_pending[channel & 15] = 1;
}

void crs_model_trigger_check_fail(crs_model_t *m, int64_t cycle, int words)
{
    int slot = m->fe_ue_spans++ % FE_UE_SPANS;

    advance(m, cycle, 0);
    m->candidate_open = 0;
    m->have_trigger = 0;
    /* with P at 0 the last of the words is already let through */
    m->check_fail_words = words - (m->active.p == 0);
    m->trigger_from = m->check_fail_words > 0 ? INT64_MAX : m->seq + m->active.p;
    /* slots already held are not flagged, only triggers from this cycle on */
    m->fe_ue_span[slot].first = m->seq;
    m->fe_ue_span[slot].last = m->seq + ((int64_t)1 << (m->front.hp_shift + 3));
    m->fe_ue_span[slot].first_event = m->event_count;
}

void crs_model_bank_bad_at(crs_model_t *m, int64_t cycle, int bank)
{
    advance(m, cycle, 0);
    crs_model_bank_bad(m, bank);
}

void crs_model_payload_bytes(crs_model_t *m, int index, int64_t bytes)
{
    if (index >= 0 && index < m->event_count)
        m->events[index].pay_bytes = bytes;
}

int crs_model_timestamp_range(const crs_model_t *m, int index, uint64_t *low, uint64_t *high)
{
    const event_t *event;

    *low = 0;
    *high = 0;
    if (index < 0 || index >= m->event_count)
        return -1;
    event = &m->events[index];
    if (event->timestamp_free || event->time_spread < 0)
        return 0;
    *high = event->timestamp;
    *low = (event->timestamp - (uint64_t)event->time_spread) & 0xFFFFFFFFFFFFull;
    return 1;
}

int crs_model_timestamp_seen(crs_model_t *m, int index, uint64_t timestamp)
{
    if (index < 0 || index >= m->event_count)
        return 1;
    return resolve_time(m, &m->events[index], timestamp);
}

uint32_t crs_model_mean_square(const crs_model_t *m, int channel)
{
    return m->ms[channel & 15];
}

uint32_t crs_model_undecided_hit_count(const crs_model_t *m)
{
    return m->undecided_hits;
}

int crs_model_trigger_state(const crs_model_t *m)
{
    int holding = m->have_trigger && m->seq >= m->holdoff_t0 && m->seq < m->holdoff_t0 + m->holdoff_len;

    return m->candidate_open | (m->candidate_open && m->candidate_retrigger) << 1 | holding << 2 |
           triggering_allowed(m) << 3;
}
