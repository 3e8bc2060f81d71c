package crs_model_pkg;

  // outcome of a trigger
  localparam int CRS_OUTCOME_SLOT = 1;  // record, DROP_DESC or DROP_DESC_ERR
  localparam int CRS_OUTCOME_DROP_SLOT = 2;
  localparam int CRS_OUTCOME_EITHER = 3;  // a slot release came too close to decide

  // flags the scoreboard always takes from the DUT
  localparam int unsigned CRS_OBSERVED_FLAGS = 32'h0003;
  // WINDOW_UE, FE_UE and BANK_UE, accepted only after a double flip
  localparam int unsigned CRS_UE_FLAGS = 32'h1044;
  // ABORTED, accepted only where a test allows an event to be ended
  localparam int unsigned CRS_ABORTED_FLAG = 32'h4000;

  // Every call carries the cycle of its input, in nondecreasing cycle order.
  // An index is the trigger's position in the model's list, 0 first.

  // new model of one instance, in reset
  import "DPI-C" function chandle crs_model_new(input int instance_id);
  import "DPI-C" function void crs_model_free(input chandle m);

  // first cycle with rst_n high after a reset; the init sweep is taken to
  // end 2,048 cycles later unless crs_model_init_done says otherwise
  import "DPI-C" function void crs_model_reset(input chandle m, input longint cycle);
  import "DPI-C" function void crs_model_init_done(input chandle m, input longint cycle);

  // ADC word with s_adc_valid high
  import "DPI-C" function void crs_model_adc(input chandle m, input longint cycle, input int channel,
                                             input int data);

  // s_adc_valid low through this cycle, drives the watchdog; call it at least
  // once per WATCHDOG cycles of silence and before every other call in a gap
  import "DPI-C" function void crs_model_idle(input chandle m, input longint cycle);

  // AXI4-Lite write accepted in this cycle, with the response the DUT gave
  // (0 OKAY, 2 SLVERR) or -1 to let the model decide; the write is applied
  // when the response is OKAY. Returns the predicted response, -1 when unsure
  import "DPI-C" function int crs_model_reg_write(input chandle m, input longint cycle, input int addr,
                                                  input int data, input int strb, input int bresp);

  // predicted read data; returns 1 when the model knows the register
  import "DPI-C" function int crs_model_reg_read(input chandle m, input int addr, output int data);

  // rising edge of time_sync after the two-flop synchronizer; a frame whose
  // first word came from 24 cycles before to 8 cycles after it may or may not
  // take the load, and later timestamps get a range until a record settles it
  import "DPI-C" function void crs_model_time_sync(input chandle m, input longint cycle);

  // slot of trigger index freed: the cycle its last descriptor response
  // arrived, or the cycle a DROP_DESC was seen
  import "DPI-C" function void crs_model_slot_release(input chandle m, input longint cycle, input int index);

  // a double flip marked a tree bank BAD (BANK_BAD raised); later commits
  // that select it are refused and events walked on it are NO_BANK
  import "DPI-C" function void crs_model_bank_bad(input chandle m, input int bank);

  // the same at a cycle, in order with the other calls; records of events in
  // flight on the bank are compared without their classification
  import "DPI-C" function void crs_model_bank_bad_cycle(input chandle m, input longint cycle, input int bank);

  // bits flipped in one tree bank word at a cycle: a node (root 0) or a root
  // table entry (root 1, address = tree). Two flipped bits make the word
  // uncorrectable, and the model applies the BAD rule from there
  import "DPI-C" function void crs_model_bank_upset(input chandle m, input longint cycle, input int bank,
                                                    input int root, input int address, input int bits);

  // bits flipped in a channel's front-end state (filter or mean square) while
  // no word of the channel is in the front end; two restart the channel at its
  // next word and flag every window over the settling time FE_UE
  import "DPI-C" function void crs_model_fe_upset(input chandle m, input longint cycle, input int channel,
                                                  input int bits);

  // the trigger's control check failed with this port cycle's word in its hit stage
  import "DPI-C" function void crs_model_trigger_check_fail(input chandle m, input longint cycle, input int words);

  // the model's BAD flag of a bank: 1 BAD, 0 not BAD, -1 not yet known
  import "DPI-C" function int crs_model_bank_state(input chandle m, input int bank);

  // the DUT's slot outcome of a trigger, when the testbench can see it
  // (1 took a slot, 0 DROP_SLOT); returns 1 when it contradicts the model
  import "DPI-C" function int crs_model_slot_outcome(input chandle m, input int index, input int took_slot);

  // triggers listed so far
  import "DPI-C" function int crs_model_expected_count(input chandle m);

  // oldest unchecked trigger with this event number, or -1
  import "DPI-C" function int crs_model_find_event(input chandle m, input int event_number);

  // expected descriptor and care mask (bits to compare) of trigger index, and
  // its outcome; returns 1 when the window is complete, 0 when not yet
  import "DPI-C" function int crs_model_get_expected(input chandle m, input int index,
                                                     output longint desc[32], output longint care[32],
                                                     output int outcome);

  // full payload stream of trigger index
  import "DPI-C" function int crs_model_payload_words(input chandle m, input int index);
  import "DPI-C" function longint crs_model_payload_bits(input chandle m, input int index);
  import "DPI-C" function int crs_model_payload_word(input chandle m, input int index, input int word_index,
                                                     output longint word);

  // compare a DUT descriptor; observed_flags names flags taken from the DUT
  // beyond CRS_OBSERVED_FLAGS (for instance CRS_UE_FLAGS after a double flip).
  // Prints each mismatch and returns their number
  import "DPI-C" function int crs_model_check_record(input chandle m, input int index, input longint desc[32],
                                                     input int observed_flags);

  // outcomes the readout age tests allow for trigger index, as bits: read whole, ended at its start (first
  // frame older than 4,031 frames) or ended while it ran (next frame 4,064 frames old); crs_model_check_record
  // expects an ended record's flags and class and leaves its length and payload to the testbench
  localparam int CRS_AGE_READ = 1;
  localparam int CRS_AGE_START = 2;
  localparam int CRS_AGE_RUNNING = 4;
  import "DPI-C" function int crs_model_readout_age(input chandle m, input int index);

  // one DUT payload word, in order from 0; returns 1 on mismatch
  import "DPI-C" function int crs_model_check_payload(input chandle m, input int index, input int word_index,
                                                      input longint word);

  // rebuild the window from the DUT payload words given so far (Rice decoder
  // and inverse 5/3) and compare it with the model's window; returns the
  // mismatching samples, -1 when the stream does not decode
  import "DPI-C" function int crs_model_decode_window(input chandle m, input int index);

  // sample of the model's window of a trigger (frame from the window start), until it is retired
  import "DPI-C" function int crs_model_window_sample(input chandle m, input int index, input int frame,
                                                      input int channel);

  // free the window and streams of a trigger once it has been checked
  import "DPI-C" function void crs_model_retire(input chandle m, input int index);

  // model's counter value at a register offset; returns 1 when known
  import "DPI-C" function int crs_model_counter_value(input chandle m, input int offset, output int value);

  // at rest: TRIGGERS = RECORDS + DROPS, TRIGGERS and DROP_SLOT against the
  // model; prints and returns the errors
  import "DPI-C" function int crs_model_counters_check(input chandle m, input int triggers, input int records,
                                                       input int drops, input int drop_slot);

  // feature entries 56 to 62 from the 9/7 energies (0 in them while disabled)
  import "DPI-C" function void crs_model_energies(input chandle m, input int enable);

  // payload bytes of a trigger that has no checked record: 0 after DROP_DESC,
  // 8 per payload beat after DROP_DESC_ERR. With these the model compares the
  // payload start of every later record; without them it skips the field
  import "DPI-C" function void crs_model_pay_bytes(input chandle m, input int index, input longint bytes);

  // timestamp range of trigger index after an order-free time_sync edge;
  // returns 1 with the range, 0 when the timestamp is not compared
  import "DPI-C" function int crs_model_time_range(input chandle m, input int index, output longint low,
                                                   output longint high);

  // a timestamp read from the DUT settles an order-free load for the triggers
  // after it (crs_model_check_record does this itself); returns 1 when it is
  // outside the range
  import "DPI-C" function int crs_model_time_seen(input chandle m, input int index, input longint timestamp);

  // hit tests the model could not decide because a channel recurred within
  // four words (corrupted tags) and may have lost a mean-square update; while
  // it is 0 the model's trigger list is exact
  import "DPI-C" function int crs_model_undecided_hits(input chandle m);

  // the trigger as the model stands: bit 0 a candidate is open, bit 1 it is a retrigger candidate, bit 2 a
  // hold-off runs, bit 3 triggering is allowed
  import "DPI-C" function int crs_model_trigger_state_now(input chandle m);

  // ADC stream file from crs_gen.py: one call per cycle, returns 1 with the
  // cycle's port values, 0 at the end, -1 on an error
  import "DPI-C" function chandle crs_adc_open(input string path);
  import "DPI-C" function int crs_adc_next(input chandle stream, output int valid, output int channel,
                                           output int data);
  import "DPI-C" function void crs_adc_close(input chandle stream);

  // tree bank file from crs_gen.py as AXI4-Lite writes (ID, SIZE, roots, node
  // low and high words); returns 1 per write, 0 at the end, -1 on an error
  import "DPI-C" function chandle crs_bank_open(input string path);
  import "DPI-C" function int crs_bank_next(input chandle bank, output int addr, output int data);
  import "DPI-C" function void crs_bank_close(input chandle bank);

endpackage
