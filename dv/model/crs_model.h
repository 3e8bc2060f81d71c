#ifndef CRS_MODEL_H
#define CRS_MODEL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

#define CRS_CHANNELS 16
#define CRS_BANDS 6
#define CRS_CONTEXTS (CRS_CHANNELS * CRS_BANDS)
#define CRS_FEATURES 64
#define CRS_CLASSES 8
#define CRS_NODES 8192
#define CRS_TREES 64
#define CRS_DEPTH 8
#define CRS_DESC_WORDS 32
#define CRS_W_MIN 256
#define CRS_W_MAX 2048
#define CRS_LEVELS 5
#define CRS_SCHED_EXTRA 80
#define CRS_RICE_K_INIT 4
#define CRS_RICE_ESC_Q 16
#define CRS_RICE_BLOCK 32
#define CRS_CLASS_NONE 15
#define CRS_DESC_MAGIC 0xC5

/* band numbers, D1 to D5 then A5 */
enum { CRS_BAND_D1, CRS_BAND_D2, CRS_BAND_D3, CRS_BAND_D4, CRS_BAND_D5, CRS_BAND_A5 };

/* descriptor flag bits (word 0, bit 16 + n) */
enum {
    CRS_DFLAG_TRUNCATED = 0,
    CRS_DFLAG_PAYLOAD_ERR = 1,
    CRS_DFLAG_WINDOW_UE = 2,
    CRS_DFLAG_UNCLASSIFIED = 3,
    CRS_DFLAG_MALFORMED = 4,
    CRS_DFLAG_NO_BANK = 5,
    CRS_DFLAG_BANK_UE = 6,
    CRS_DFLAG_LOW_CONF = 7,
    CRS_DFLAG_RETRIGGER = 8,
    CRS_DFLAG_PRETRIG_SHORT = 9,
    CRS_DFLAG_TIME_LATE = 10,
    CRS_DFLAG_FRAME_ERR = 11,
    CRS_DFLAG_FE_UE = 12,
    CRS_DFLAG_WATCHDOG = 13,
    CRS_DFLAG_ABORTED = 14
};

/* flags the testbench takes from the DUT instead of predicting */
#define CRS_OBSERVED_FLAGS ((1u << CRS_DFLAG_TRUNCATED) | (1u << CRS_DFLAG_PAYLOAD_ERR))
#define CRS_UE_FLAGS ((1u << CRS_DFLAG_WINDOW_UE) | (1u << CRS_DFLAG_FE_UE) | (1u << CRS_DFLAG_BANK_UE))
/* an ended event's record, accepted only where the test allows it (observed_flags) */
#define CRS_ABORTED_FLAG (1u << CRS_DFLAG_ABORTED)

/* outcome of a trigger as far as the model can tell */
enum {
    CRS_OUTCOME_SLOT = 1,      /* took a slot: a record, DROP_DESC or DROP_DESC_ERR */
    CRS_OUTCOME_DROP_SLOT = 2, /* both slots busy */
    CRS_OUTCOME_EITHER = 3     /* a slot release was too close to the trigger to decide */
};

/* counter offsets */
enum {
    CRS_CNT_TRIGGERS = 0x0C0,
    CRS_CNT_RECORDS = 0x0C4,
    CRS_CNT_DROPS = 0x0C8,
    CRS_CNT_DROP_SLOT = 0x0CC,
    CRS_CNT_DROP_DESC = 0x0D0,
    CRS_CNT_DROP_DESC_ERR = 0x0D4,
    CRS_CNT_RETRIGGERS = 0x0D8,
    CRS_CNT_FRAME_ERRORS = 0x0DC,
    CRS_CNT_WATCHDOG = 0x0E0,
    CRS_CNT_CAND_EXPIRED = 0x0F8
};

typedef struct crs_model crs_model_t;

/* transaction interface; every call carries the clock cycle of its input,
 * and calls come in nondecreasing cycle order */

/* new model of one instance with its strapped ID, in reset state */
crs_model_t *crs_model_create(int instance_id);
void crs_model_destroy(crs_model_t *m);

/* reset ended: cycle is the first cycle with rst_n high; every register takes
 * its reset value and the init sweep is assumed to end 2,048 cycles later */
void crs_model_reset_end(crs_model_t *m, int64_t cycle);

/* the init sweep ended at this cycle (optional, overrides the 2,048-cycle
 * assumption). The first frame written to the rings is the first whose first
 * word comes at or after it, or the frame before when that one came fewer
 * than 32 cycles earlier; crs_model_check_descriptor settles which from the
 * pretrigger of a clamped window */
void crs_model_init_end(crs_model_t *m, int64_t cycle);

/* ADC word with s_adc_valid high in this cycle */
void crs_model_adc_word(crs_model_t *m, int64_t cycle, int channel, int data);

/* s_adc_valid was low up to and including this cycle (drives the watchdog) */
void crs_model_adc_idle(crs_model_t *m, int64_t cycle);

/* AXI4-Lite write accepted in this cycle; bresp is the response the DUT gave
 * (0 OKAY, 2 SLVERR) or -1 when the model should decide. The model applies the
 * write when the response is OKAY. Returns the response it predicts (0 or 2),
 * or -1 when the outcome hangs on a slot release too close to call */
int crs_model_write_register(crs_model_t *m, int64_t cycle, uint32_t addr, uint32_t data, int strb, int bresp);

/* predicted read data of a register; returns 1 when the model knows the value */
int crs_model_read_register(crs_model_t *m, uint32_t addr, uint32_t *data);

/* rising edge of time_sync as seen after the two-flop synchronizer. A frame
 * whose first word came from 24 cycles before this cycle to 8 cycles after it
 * may or may not take the load, so later timestamps get a range (see
 * crs_model_timestamp_range) until a record settles it */
void crs_model_time_sync_edge(crs_model_t *m, int64_t cycle);

/* the slot of trigger number index was freed in this cycle (last descriptor B
 * response, or a drop for want of a descriptor as seen by the testbench); a
 * slot dropped while its window is still open stops capturing here */
void crs_model_slot_release(crs_model_t *m, int64_t cycle, int index);

/* the testbench flipped bits of one word of a tree bank: a node word (root 0)
 * or a root table entry (root 1, address = tree). One flipped bit is
 * corrected and changes nothing. Two make the word uncorrectable: a walk that
 * meets it stops that tree (BANK_UE, unclassified) and marks the bank BAD, and
 * the scrubber marks it BAD within one sweep (2,048 * SCRUB_INTERVAL cycles)
 * when scrubbing is on. Until one of these is certain the bank may or may not
 * be BAD, and records walked meanwhile may be either */
void crs_model_bank_upset(crs_model_t *m, int64_t cycle, int bank, int root, int address, int bits);

/* the testbench flipped bits of a channel's front-end state (filter or mean
 * square word) while no word of the channel was in the front end. Two flipped
 * bits restart the channel at its next word (x_prev = that code, acc = 0, ms =
 * MS_MIN), and every window that overlaps the frames from that word's frame to
 * 2^(HP_SHIFT+3) frames after it is flagged FE_UE and unclassified */
void crs_model_fe_upset(crs_model_t *m, int64_t cycle, int channel, int bits);

/* the trigger's control check failed, told ahead of the words of the next
 * `words` ADC port cycles, which it turns away (all but the last when P is 0):
 * the open candidate is cancelled (not counted as expired), the hold-off ends,
 * no trigger is taken in the P frames from the frame of the last of them, and
 * every window that overlaps the frames from the current one to
 * 2^(HP_SHIFT+3) frames after it is flagged FE_UE and unclassified */
void crs_model_trigger_check_fail(crs_model_t *m, int64_t cycle, int words);

/* the model's view of a bank's BAD flag: 1 BAD, 0 not BAD, -1 not yet known */
int crs_model_bank_state(crs_model_t *m, int bank);

/* the testbench's double flip in a tree bank marked it BAD (BANK_BAD raised);
 * BANK_CLEAR clears it again */
void crs_model_bank_bad(crs_model_t *m, int bank);
/* the same, ordered with the other calls at this cycle; events in flight on
 * the bank are then compared without their classification */
void crs_model_bank_bad_at(crs_model_t *m, int64_t cycle, int bank);

/* the testbench saw the DUT's slot outcome of a trigger (1 took a slot, 0
 * dropped); resolves CRS_OUTCOME_EITHER, and counts a contradiction otherwise */
int crs_model_slot_outcome(crs_model_t *m, int index, int took_slot);

/* expected results; triggers are listed in order, index 0 first, and an
 * index stays valid for the model's life */

/* triggers listed so far (also the model's TRIGGERS count since creation) */
int crs_model_trigger_count(const crs_model_t *m);

/* oldest unchecked trigger carrying this event number, or -1 */
int crs_model_find_event(const crs_model_t *m, uint32_t event_number);

/* 1 once the trigger's window is complete and its record fields are known */
int crs_model_event_ready(const crs_model_t *m, int index);

/* expected descriptor with a care mask per word (bits the testbench must
 * compare), and the trigger's outcome; returns 1 when ready, 0 when not yet,
 * -1 for a bad index */
int crs_model_expected_descriptor(const crs_model_t *m, int index, uint64_t desc[32], uint64_t care[32],
                                  int *outcome);

/* full payload of the trigger: word count and bit count of the stream */
int crs_model_payload_size(const crs_model_t *m, int index, int *words, int64_t *bits);
int crs_model_stream_word(const crs_model_t *m, int index, int word_index, uint64_t *word);

/* outcomes the readout age tests allow for a trigger, as CRS_AGE_* bits: read whole, ended at its start
 * (first frame older than 4,031 frames, WINDOW_UE and TRUNCATED), or ended while it ran (next frame 4,064
 * frames old, WINDOW_UE); -1 for a bad index. crs_model_check_descriptor expects an ended record's flags
 * and class and takes its length and payload from the DUT */
enum { CRS_AGE_READ = 1, CRS_AGE_START = 2, CRS_AGE_RUNNING = 4 };
int crs_model_readout_age(const crs_model_t *m, int index);

/* compare a DUT descriptor with the expected one; flags in observed_flags are
 * taken from the DUT (TRUNCATED and PAYLOAD_ERR always are, and a UE flag is
 * accepted when named there). Prints every mismatch and returns their number */
int crs_model_check_descriptor(crs_model_t *m, int index, const uint64_t desc[32], uint32_t observed_flags);

/* one DUT payload word of the trigger, in order from word 0; stored for the
 * decoder and compared with the model's stream; returns 1 on mismatch */
int crs_model_check_payload_word(crs_model_t *m, int index, int word_index, uint64_t word);

/* decode the stored DUT payload words of the trigger with the Rice decoder
 * and the inverse 5/3, compare with the model's window; returns mismatching
 * samples (codes that are not wholly inside the words are skipped), -1 when
 * the stream cannot be decoded */
int crs_model_decode_check(crs_model_t *m, int index, int *samples_compared);

/* the trigger's window sample (frame from the window start) */
int crs_model_window_sample(const crs_model_t *m, int index, int frame, int channel);

/* the trigger's threshold products T*T*ms from the slot snapshot */
int crs_model_event_thresholds(const crs_model_t *m, int index, uint64_t thr[CRS_CHANNELS]);

/* payload bytes written for a trigger that has no checked record (0 for
 * DROP_DESC, the payload beats times 8 for DROP_DESC_ERR); the payload start of
 * later records is predicted from these and from the checked lengths */
void crs_model_payload_bytes(crs_model_t *m, int index, int64_t bytes);

/* timestamps the trigger may carry: returns 1 with the range when the model
 * knows it to within the frames that could have taken an order-free time
 * load, 0 when the timestamp is not compared, -1 for a bad index */
int crs_model_timestamp_range(const crs_model_t *m, int index, uint64_t *low, uint64_t *high);

/* a timestamp seen in the DUT's record settles an order-free load for every
 * trigger after it (crs_model_check_descriptor does this itself); returns 1
 * when the value is outside the range */
int crs_model_timestamp_seen(crs_model_t *m, int index, uint64_t timestamp);

/* free the trigger's window and streams once it has been checked */
void crs_model_retire(crs_model_t *m, int index);

/* the model's value of a counter (offsets above); returns 1 when known */
int crs_model_counter(const crs_model_t *m, uint32_t offset, uint32_t *value);

/* consistency checks at rest: triggers = records + drops with the DUT's
 * counters; prints and returns the number of errors */
int crs_model_check_counters(crs_model_t *m, uint32_t triggers, uint32_t records, uint32_t drops,
                             uint32_t drop_slot);

/* closed frames so far, a closed frame's sample and error flag, and the time
 * counter (for the self-tests and for debugging) */
int64_t crs_model_frames(const crs_model_t *m);
int crs_model_frame_sample(const crs_model_t *m, int64_t seq, int channel, int *frame_error);
uint64_t crs_model_time(const crs_model_t *m);
uint32_t crs_model_mean_square(const crs_model_t *m, int channel);

/* hit tests the model could not decide because a channel recurred within four
 * words (corrupted tags) and may have lost a mean-square update; while this
 * count is 0 the trigger list is exact. Events whose threshold snapshot was
 * taken with such a channel in doubt are compared without their
 * threshold-dependent features and classification */
uint32_t crs_model_undecided_hit_count(const crs_model_t *m);
/* bit 0 candidate open, 1 it is a retrigger candidate, 2 hold-off running, 3 triggering allowed */
int crs_model_trigger_state(const crs_model_t *m);
int crs_model_generation(const crs_model_t *m);

/* fill feature entries 56 to 62 from the 9/7 energies (0 in them while disabled) */
void crs_model_enable_energies(crs_model_t *m, int enable);

/* arithmetic shared with the self-tests and the float pipeline */

/* conditioned sample of one channel: updates x_prev and acc */
int crs_condition(int x, int *x_prev, int32_t *acc, int hp_shift, int gain);
uint32_t crs_ms_update(uint32_t ms, int z, int ms_shift, uint32_t ms_min);

/* 5/3 over five levels: coef[b] gets band b (length W/2, W/4, ..., W/32, W/32) */
void crs_dwt53_forward(const int *x, int w, int *coef[CRS_BANDS]);
void crs_dwt53_inverse(int *const coef[CRS_BANDS], int w, int *x);
int crs_band_length(int w, int band);

/* slot schedule: fills channel, band and index of every coefficient of the
 * stream in order, returns the count (16 * W); last_slot gets (frame, channel)
 * of the last output */
int crs_schedule(int w, int16_t *channel, int8_t *band, int16_t *index, int *last_frame, int *last_channel);

/* Rice code of one window; stream[] must hold 16 * W * 32 bits. Returns bits */
int64_t crs_rice_encode(int w, int *const coef[CRS_CHANNELS][CRS_BANDS], uint64_t *stream);
/* decode: returns coefficients decoded (16 * W when whole), -1 on a bad code */
int crs_rice_decode(int w, const uint64_t *stream, int64_t bits, int *coef[CRS_CHANNELS][CRS_BANDS],
                    uint8_t *valid[CRS_CHANNELS][CRS_BANDS]);
int crs_rice_k_next(uint32_t sum);

/* 9/7 fixed point over five levels; coef[b] integer outputs, fine[b] the engine's
 * copy with CRS_FINE_FRACTION (details) or CRS_FINE_FRACTION_A5 fraction bits */
#define CRS_FINE_FRACTION 7
#define CRS_FINE_FRACTION_A5 8
#define CRS_ENERGY_FRACTION 7
void crs_dwt97_forward(const int *x, int w, int *coef[CRS_BANDS], int32_t *fine[CRS_BANDS]);
int crs_fine_fraction(int band);

/* energy square of a fine value, rounded to 2 * crs_energy_fraction(band)
 * fraction bits, and the left shift of the band's sum to 2 * CRS_ENERGY_FRACTION
 * fraction bits */
int crs_energy_fraction(int band);
int64_t crs_energy_square(int band, int32_t fine);
int crs_energy_shift(int band);

/* table logarithm, Q8.8 (L(0) = 0) */
int crs_log2_q8(uint64_t e);
int crs_log2_table(int i);

/* tree ensemble walk */
typedef struct {
    uint64_t nodes[CRS_NODES];
    uint16_t roots[CRS_TREES];
    int trees;
    int classes;
    uint16_t id;
    int bad;
    /* words that hold an uncorrectable error: a walk that meets one stops that tree */
    uint8_t node_ue[CRS_NODES];
    uint8_t root_ue[CRS_TREES];
} crs_bank_t;

typedef struct {
    int cls;
    int32_t scores[CRS_CLASSES];
    int32_t margin;
    int malformed;
    int no_bank;
    int bank_ue;
} crs_tree_result_t;

void crs_tree_eval(const crs_bank_t *bank, int trees, int classes, const int16_t features[CRS_FEATURES],
                   crs_tree_result_t *result);

/* time-domain part of the feature vector from a window (x[frame * 16 + channel]) */
void crs_features_time(const int16_t *x, int w, const uint64_t thr[CRS_CHANNELS], int16_t features[CRS_FEATURES]);

#ifdef __cplusplus
}
#endif

#endif
