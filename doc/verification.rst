Verification plan
=================

The block is tested at two levels. Each unit has a self-checking testbench whose expected values come from an independent implementation written from the specification (a C function over DPI-C or a SystemVerilog model), and the top level is checked against the block's one transaction-level reference model, the C model in ``dv/model``, written from the interface specification without reading the RTL. Where the model and the RTL disagree, the interface specification decides which one is fixed. Every test runs in Verilator with assertions on and from a random initial state (``+verilator+rand+reset+2``), prints one ``RESULT`` line, and stops on a cycle watchdog when the design makes no progress. Bound checkers in ``dv/checkers`` carry the concurrent assertions on handshakes, FIFOs and invariants.

Reference model
---------------

The model takes every input with its cycle number: ADC words, register writes as accepted, ``time_sync`` edges and the slot releases that the testbench observes. It lists every trigger with its expected descriptor and full payload stream. The scoreboard matches each published record by event number and compares all 32 descriptor words and every payload word, accepts a TRUNCATED payload only as a whole-word prefix of the model's stream, decodes every payload through the model's Rice decoder and inverse 5/3 and compares the window, and checks the counter invariant ``TRIGGERS = RECORDS + DROPS`` at rest. The testbench tells the model which bank or front-end state word it flipped and how many bits, and the model applies the BAD rule and the front-end restart from there. Where the scrubber may have found a flipped bank word before a walk did, the model allows both outcomes and takes the one the record shows. Timing-dependent outcomes that the specification leaves to the system (a drop for want of a descriptor, truncation under backpressure, the order inside the stated order-free windows) are taken from the DUT and checked for consistency. The model's self-tests (``dv/model/test/run.sh``) run the 5/3 round trip for every window length, Rice round trips for every ``k`` and the escape code, the log2 table error, hand-worked frame-rule cases and the schedule's coefficient counts.

The NumPy generator (``dv/gen``) builds dispersive extensional and flexural wave packets from random sources on a plate with the arrival delay at each sensor, thermal snaps, EMI spikes, clipped events and noise-only triggers over a range of SNRs, and random tree ensembles, all on fixed seeds. The float64 pipeline computes the 9/7 coefficients by direct convolution, float features and the class from the same trees.

Unit tests
----------

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Tests
     - What they check
   * - ``edac_*``
     - Both RAM backends, every single flip of data and check bits corrected and reported, double flips flagged, never corrected to a wrong value, same-cycle read and write, scrub sweep with planted flips and write-backs, a flop array's sweep and write-backs under a functional write to another word in every cycle and under a user read that finds an error in every cycle, with its dropped scrub reports counted, a functional write racing a pending write-back of a user read or the scrubber, a flop array's user read and scrub corrections in the same cycle both written back and counted (``edac_fix_pair`` runs only these), init sweeps, reset in traffic. ``errq_flips_dwt97``, ``_dwt53``, ``_feature``, ``_record`` and ``_log`` run two instances of the 9/7, 5/3, feature or record error queue or of the error log on the same random reports, flip one copy of a TMR word of the second in one cycle of six (its valid bit alone in a quarter of the idle cycles), and require every output of the two equal in every cycle, no TMR_FIX pulse from the first and one from the second per flip
   * - ``regfile_*``, ``timebase_*``
     - Reset value and access of every register against the software header, AW and W in either order, simultaneous read and write, backpressure on all channels, SLVERR cases, RW1C, counter clear racing an increment, interrupts, every single flip, same-bit pair and two-bit flip of every TMR copy, COMMIT held and refused, bank use and BANK_CLEAR, error log order and overflow, reset in mid-transfer, time loads and TIME_LATE, and in the timebase one flip, two flips in one copy and one flip in each of two copies of its TMR words with outputs unchanged and one correction counted each
   * - ``front_end_*``
     - Conditioning formulas bit-exact, rails with offset, saturating gain, DC settling, dead channel and 3-LSB noise with no hit, frame rules under corrupted tags at full rate, gaps, watchdog, state-array upsets, one flip, two flips in one copy and one flip in each of two copies of every TMR word with outputs unchanged and one correction counted each, flipped tags in the input line, reset in stream. ``front_end_errq_flips`` drives the error queue alone against a reference queue, with one flip of a copy of its entries and registered port in every eight cycles, made while the flipped bit is read, and requires every report, OVERFLOW pulse and count to equal the reference and one correction per flip. ``front_end_boundary`` applies new settings at a hit-stage boundary of every channel and of a watchdog close in frames of 16 words, and a GAIN change at every word of two frames of 1 to 16 words, against the rule that every frame whose first word follows the boundary word takes the applied set. ``front_end_boundary_settings`` does the same with every front-end setting changed (a known failure below eight words per frame). Both emulate the capture's five decide stages with the per-stage decisions
   * - ``trigger_*``, ``acquire_*``
     - Coincidence, expiry, hold-off, retriggers with both slots full, drops, window clamp, slot reuse, freeze mask, boundary, threshold snapshot, two triggers in one frame that both take each channel's next word for their snapshots, a candidate that qualifies 400 frames after its first hit and keeps FRAME_ERR from a lost word in its ended window while later frame errors and a later UE span follow (FE_UE not set), single flips in random copies of the slot words under random traffic with outputs unchanged and one ``tmr_fix`` pulse per flip, single flips in one of the three hit lanes at least 8 cycles apart in the same traffic with outputs unchanged and no pulse, and a commit applied at the first boundary after a watchdog close that leaves a threshold snapshot to fill, with the words resuming during the fill under a new THRESH and MS_MIN, the coincidence in the P-th frame after the silence triggering and the one before it not, and the snapshot holding the products of the settings at the close. ``acquire_*`` runs the front end and trigger together against the reference model
   * - ``capture_*``
     - Packing, ring writes and fill, sample-major readout, gating on the write position, the pause rule with a queued event, ring wrap, watchdog padding, ring upsets, and flips in the packer, last samples, staging word and readout buffer made while the sample is live, each with its flag, exactly one UE count and its error report (``capture_*``, register phase). ``capture_guard`` holds away the ring responses of the macro of channels 14 and 15 in mid-readout, flips one bit of the readout position, and holds a readout at W = 2,048 with an event queued behind it whose first frame is older than the held readout's next frame. Each readout must end with ``rd_last`` and ``rd_ue``, the queued one at its start when its first frame has passed the age limit, each with one report of ID 57 at its address (0 or 2 for a held readout) and one UE count, and the next event must be exact. It also flips one copy of a readout TMR word once per event, which must change nothing and give one ``tmr_fix`` pulse. The testbench's drain pauses on ``rd_pause``, and between readouts ``rd_pause`` must equal ``pay_hwm`` while the waiting windows are young and be low once they are not, and no readout may start with its first frame ``CRS_AGE_LIMIT - 1`` frames old unless an upset held it. ``capture_drain_hold`` holds ``pay_hwm`` high for about 4,300 frames over two windows of W = 2,048 ten frames apart, with a drain of 1,500 cycles. ``capture_short_frames`` sends 3,500 one-word frames, one a cycle, after a captured window of W = 2,048, and the readout must end flagged with one report of ID 57 address 2 before it reads a frame older than 4,080 frames. ``capture_field_copies`` flips one bit of a window field copy of the running slot or of the slot queued behind it, one copy of the pause word, and one registered comparison of the running readout. The readout of the flipped slot must end by the clear with one report of ID 39 address 1 and one UE count, the running readout must stay exact when the queued slot is flipped, a pause word flip must change nothing and give one ``tmr_fix`` pulse, and a flipped comparison must end the readout with one report of ID 57 address 1 and one UE count. ``capture_result_flips`` flips each of the readout's check result and push mark registers and each inverted twin three times, in a cycle where the flip alone would change an outcome: mid-readout for the position parity, the field and comparison checks and both age tests, in the cycle after a start for the field check, and for the push marks in the cycle after a push whose window copies still differ, the later mark with the slot's window fields given a cycle after the push while another readout runs. Every readout must stay exact, with no report, count, abort or clear, and each flip must give one ``tmr_fix`` pulse. ``capture_check_flips`` flips each of the readout's parity registers that guard held or loaded state (pad, closed frame, ring word flags, both lane stages), each inverted twin, and one bit of either inverted copy of the registered comparisons, three times each, in a cycle where the flip alone would fail a sound readout: mid-readout, and for the closed frame's parity in the cycle in which a slot pushed after a watchdog close takes it into its pad parity. It has the same requirements as ``capture_result_flips``. ``capture_check_bits`` runs traffic with ring upsets and scrubbing and flips each of the following four times: the parity bit of the writer's positions and of the poison table and each inverted twin, one register of a ring write's parity pair over the valid and address in any cycle and of its address parity pair in a cycle with a write, a bit of a macro's write address in a cycle without a write, one of the two copies of a sound write's check (``write_poisoned_reg``, ``write_clean_reg``), and one bit of one copy of a macro's waiting reports while one waits, of the staging reports at a random cycle and of the report port while it is valid. Every readout must be exact with no report, count or flagged span, except that a word whose write check copy was flipped may read flagged, and every flip but the idle address must give one ``tmr_fix`` pulse. ``capture_late_push`` takes one or two slots in the last frames before a watchdog close and pushes them only after it, in the silence or at a word of the next frame, as the trigger does while its fill completes a threshold snapshot. Every window must be padded with the closed frame, and every sample is compared with the testbench's own padding
   * - ``dwt53_*``, ``rice_*``
     - Every coefficient against a C implementation of the schedule and transform, every window length, edge and level-boundary impulses, gaps, pauses and backpressure, back-to-back events, reversibility, Rice words bit-exact with a C encoder and rebuilt by a C decoder, every ``k`` and escapes, context upsets, reset in traffic, and one upset per event in a 5/3 or coder flag group or the coder packer entry, check bits included, with its error report. One flipped bit must leave the output bit-exact and count once in CE, and two flipped bits must set the flag and count once in UE (``dwt53_upset_staging``, ``rice_upset_staging``). ``dwt53_upset_regs`` flips one or two bits at random times and bounds the counts by the upsets of each kind. ``dwt53_sched_single`` and ``dwt53_sched_double`` flip one or two bits of one TMR word of the schedule's drain control, window length or slot control in every event, the busy and drain flags also during the readout and every word while the schedule drains, and require every coefficient and payload word exact, one ``tmr_fix`` pulse per flip and no hang. ``rice_guard`` withholds the last coefficient of some events and leaves a stray code in the packer between others, and requires a flagged last word or dropped bits, one report of ID 59 and one UE count each, and exact events between them. The ``dwt53_*`` tests without upsets fail on any report of the coder, and ``dwt53_upset_staging`` on any report it does not expect, so their traffic does not reach the guard. ``dwt53_ctl_upset`` flips one bit of one parity group of the schedule, the 5/3 engine or the coder in every second event, each group in turn, in a cycle that checks it, and requires one report of ID 47 or 63 at its address, one UE count and one ``ctl_abort`` of the right unit per flip. The testbench clears the units in the next cycle, as the record writer does, checks that no unit gives an output until the next event, and compares the event after each clear with the reference model. ``dwt53_clear_mid`` and ``rice_clear_mid`` clear at a random cycle of every second event with the same checks. ``dwt53_tmr_words_single`` and ``dwt53_tmr_words_double`` flip one or two bits of a copy of each TMR word of the 5/3 engine and the coder and of the abort words, and require exact outputs and one ``tmr_fix`` pulse per flip. ``dwt53_early_end`` and ``dwt97_early_end`` end readouts with ``rd_last`` and ``rd_ue`` at their first sample, inside the first 256 frames, at a 32-frame edge, in mid-window (W = 2,048, frame 1,707, channel 4), one sample before the end and at a random sample, each followed by an ordinary event. They require the ended event's coefficients to match the reference of the cut window (interface specification, Payload format) and its end to carry ``coef_ue`` or ``c97_ue``, and the next event to be exact. The 5/3 test also checks the ended event's payload, its last word's ``pay_ue`` and its slot count. The bound checkers' assertions are not checked from a control flip until its clear, and the guard test keeps the coder's control parity in step with the stray code it injects, as for a double upset that the check does not see
   * - ``dwt97_*``
     - The 9/7 engine behind the real schedule, driven by a readout-like stream. Every coefficient and its fine copy (7 fraction bits, 8 for A5) bit-exact with the reference model's fixed-point transform, per channel and band in index order, and within 2 LSB of a float64 direct convolution computed with NumPy. Every window length from 256 to 2,048, impulses at the window edges and level boundaries, full-scale square, alternating and clipped inputs, full-scale inputs that drive each output band and each lifting neighbour sum to its largest value, gaps and payload pauses, back-to-back events, the last coefficient by schedule frame W + 20, one ``c97_done`` per event, single and double flips in every context and queue array, ``slot_ue``, reset in mid-event and a first event right after reset. ``dwt97_pipe_upset`` flips one bit of one copy of a random stage's pipeline word per event, in even events in the 21 cycles after ``slot_last`` and in odd events while the slots run. Every ``c97_done`` must follow the testbench's own unflipped copy of the valid and last pipelines, every coefficient must match the reference model, and each flip must give exactly one ``tmr_fix`` pulse with no report, count, abort or unexplained ``c97_ue``. ``dwt53_sched_*`` flip the schedule's slot level word among its other TMR words. ``dwt97_level_upset`` flips one bit of a level queue's head or tail per event after its last step and requires ``c97_ue`` on the event's done, one report of ID 58 and one UE count per flip. ``dwt97_data_flip`` flips bit 20 of the first lifting step's delayed odd input (``u_path.u_lift_a.base2_reg``) once in each of 16 events, in turn at a step in mid-window, at the event's last step, in a drain cycle after the last step when that stage holds no step, and at the event's first step. Only the event whose step held the flipped value may differ from the reference model, and every other event must be bit-exact. At least one mid-window flip must change its event, and no drain flip may change one
   * - ``feature_energy_*``
     - Entries 56 to 62 from driven 9/7 coefficient streams against the model's energy arithmetic and table logarithm, every log2 ratio within 1/64 of the float64 9/7 of the same input, silent and full-scale bands, 3-LSB noise, one (channel, band) every 16 cycles, ``c97_done`` before, with and after ``rd_last``, ``c97_ue``, single and double flips in the accumulators with their counts and error reports, and a ``c97_done`` that never comes, comes after the time-out or comes inside the next event's readout with ``c97_ue``, each with its zero entries, its flag, one UE count and its error report, and the next event exact
   * - ``feature_*``, ``tree_*``
     - Every vector entry against a C model, ties, no arrival, all channels clipping, back-to-back events, random ensembles of 1 to 64 trees of depth 1 to 8, ties, margins at the threshold, malformed trees, empty bank, node upsets, BANK_CLEAR, the 600-cycle budget for 64 trees. ``feature_tmr_*`` flip one or two bits of one TMR word of the feature unit's event, send and sample pipeline control in every event, the send words during the send and the sample words while they carry the last sample, and ``tree_tmr_*`` flip the tree engine's state, rank index, slot fields, tree count, run flag and root index while each is in use. Every vector entry and result must match the model, every flip must give one ``tmr_fix`` pulse, and the watchdog fails a hang. Two bits are two of one copy, the same bit of two copies, or a bit in each of two copies
   * - ``record_*``
     - Every byte written and every descriptor field against a testbench model, random AXI backpressure and B latency, SLVERR and DECERR on payload and descriptor, full descriptor ring, full payload ring, FIFO overflow, 4 KB splits, wrap, reset with bursts outstanding, TMR upsets (the descriptor room, the payload span words, the FIFO pointers, the skid positions and the send sequencer among them, ``record_tmr``) and buffer upsets, and flips in the skid buffers, the feature word, the held tree result and the payload start and length, each with its flag, exactly one UE count and its error report, and with the exact start and length in word 4 after a double flip of the start, end, length or word 4 skid entry (``record_stage``, ``record_holdue``), and both fields of one held result write flipped together, once or twice each, with a count for each field, one report (the uncorrectable one when there is one) and OVERFLOW for the other (``record_respair``), one flip each of the planner's room and burst address registers while a burst is decided or requested, logged, counted and followed by the clear that ends the event, and of the descriptor address and base while the descriptor is requested, logged and counted with no clear and an exact record (``record_guard_check_room``, ``_burst``, ``_desc``, ``_base``). ``record_guard_check_between`` flips each of the 18 registers of the planner's decide and burst groups, the descriptor address stages and the span stages once in the cycle before an event starts and once while an event waits for its vector with its plan ended, and requires every record exact, no clear, and one UE count and one log entry with ID 63 address 1 per flip (one TMR_FIX count and no UE for a span stage). In the same run, two room registers flipped while a burst is decided and two burst registers flipped while a payload burst is requested must end that event ABORTED, and the descriptor entry flipped while the descriptor is requested must leave the record exact with no clear. ``record_checks`` flips one copy of the planner's check results, the kept descriptor entry check, the register check reports and the error queue's report addresses and lost pulse, the span pick check while word 4 is offered and the entry check while a descriptor is requested, and requires every record exact, no request held by a check, no report, count or OVERFLOW, and one correction per flip. ``record_tmr`` also flips the B queue's response addresses and the error queue's latest addresses and port

Top-level tests
---------------

The ``top_*`` tests run ``crs_top`` with an ADC model, an AXI4-Lite driver, an AXI4 memory model with random backpressure and error injection, and a software consumer, against the reference model. ``top_dual_sustained`` runs two instances with different instance IDs on one memory model through a testbench interconnect. The test names in ``dv/tests.list`` give the case: one impact, generated events with a 64-tree ensemble, back-to-back events, smallest and largest window and pretrigger, a trigger before the pretrigger has filled, a trigger during the init sweep, a retrigger with both slots full, all channels clipping, a commit during traffic, corrupted tags, ADC gaps and stop, full rings, AXI errors, reset in traffic, bank rules, time loads, tag losses at full rate (lost channel-15 and channel-0 words of consecutive frames, repeated and mistagged words), single and double upsets in rings, TMR words, banks and front-end state (in an ADC gap, and with the ADC running inside an open window in ``top_fe_upset_s2`` and ``s3``), 9/7 contexts and band energy accumulators, an error burst over many words of a ring window, a 5/3 context array and a bank, each burst after the log is emptied and COUNTERS_CLEAR so that CE, UE, OVERFLOW and the log entries are its own, and the scrub sweep of every memory under back-to-back events with payload backpressure. ``top_traffic_long`` runs 225 back-to-back records on one instance. Decision latency is measured in every top-level test from window close to the descriptor's last write response, and a record published without a measured latency fails the test.

Applies of new settings are driven by three tests. ``top_apply_ringing`` keeps an impact ringing when triggering is allowed again, at the P-th frame after each of eight applies whose COMMIT writes meet the frame at different words. ``top_apply_trig_en`` makes eight applies that wait for the boundary made by clearing TRIG_EN at eight words of the frame, under a candidate that one channel holds open, with ringing at the P-th frame after each apply and the gains of the other fifteen channels switched from 0. It checks that the model holds the commit until TRIG_EN is cleared, and clears it four frames after the COMMIT write. ``top_apply_gain`` makes eight applies of new GAIN, FILTER and MS_MIN values with no boundary to wait for while an impact rings through the switch, so that the first frames of each record run under both settings.

The apply at a boundary made by a qualifying word is driven by five tests on the pinned front end with a 1,500-LSB sine on every channel. In each round a trigger is followed by a retrigger candidate 200 frames later while no slot captures, every GAIN register is switched between 1.0 and 1.25 and COMMIT is written from 11 frames after the candidate opens, and the candidate qualifies 50 frames after it opens, in frame n. A probe trigger at frame n + 128, the first frame at which triggering is allowed again when frame n + 1 is the first counted, has its window from frame n, so its payload and features show frame n + 1 under either gain. ``top_fe_qualify_last`` qualifies at the last word of frame n, and ``top_fe_qualify_sweep`` at every word. ``top_fe_same_write`` writes GAIN0_1 with the value just committed, aimed at 13 to 26 cycles after a qualifying word at channels 13 and 14 and at 22 cycles for channels 8 to 12, and takes the write wherever its handshake lands. ``top_fe_cut_frame`` cuts frame n to 1 to 15 words by lost words and qualifies at its last word but one (its only word for one word). ``top_fe_changed_write`` writes a third gain to channel 0 between the COMMIT and the boundary, which must stay in the shadow set. Each round requires the probe record exact against the model, payload and feature words included.

Three more tests make the same rounds with FILTER and MS_MIN in the COMMIT. ``top_fe_filter_sweep`` switches HP_SHIFT and MS_SHIFT between 2 and 4 and 3 and 5 together with the gain and qualifies at every word of frame n. The other two keep the gain at 1.0, set every threshold multiple to 2.0 and move MS_MIN between 2^25, above the mean square of the sine, and 2^20, below it, so that under one set the mean square leaves its floor and MS_MIN and MS_SHIFT change the state. ``top_fe_ms_min_sweep`` qualifies at channels 15, 8, 1 and 0, in both directions at each. ``top_fe_filter_cut`` cuts frame n to 1 to 15 words by lost words with the qualifying word at its last word but one (its only word for one word), and then cuts frames n - 1, n and n + 1 together to one, two and three words. In these rounds the commit must still be pending after its write and applied four frames after frame n starts.

Writes of the front-end settings while a commit is pending are driven by four tests on the same rounds. A commit applies the FILTER, MS_MIN and GAIN values held when its COMMIT write was accepted, and a later write of them waits for the next commit, while the other shadow registers still join the apply until the boundary. ``top_fe_pending_write`` changes GAIN0_1 to 1.5 on channel 0 in a write aimed at 1 to 30 cycles after the qualifying word, ``top_fe_pending_filter`` changes HP_SHIFT to 3 at the odd offsets from 1 to 29, and ``top_fe_pending_ms_min`` changes MS_MIN to 2^31 at the even offsets from 2 to 30. The qualifying word is at channels 15, 8, 14, 11 and 3 in turn. ``top_fe_pending_early`` changes GAIN0_1 1 to 34 cycles before the qualifying word. The write is aimed from the first word of frame n - 3. Its handshake lands up to three cycles off the aim, so each round prints the offset at which it was accepted and requires only that it falls on the aimed side of the qualifying word. It must read back at once, the active register must hold the committed value after the apply, the records must be exact against the model, and a COMMIT after the records must apply the written value. The pinned value is then committed again, and the next round starts P + 16 frames later.

``top_wd_snapshot_pad`` qualifies a trigger at the last word of a frame and holds ``s_adc_valid`` low from the next cycle, so that the watchdog closes the frame before any word completes the trigger's threshold snapshot. Words come again 2, 3, 10, 24 and 47 cycles after the WATCHDOG-th silent cycle, one event each, starting the next frame with tag 0. ``top_wd_snapshot_pad_mid`` qualifies at channel 9 with the rest of the frame lost, and ``top_wd_snapshot_pad_both`` has the other slot capturing from a trigger 50 frames earlier. Each checks that the model repeats the closed frame in every later window frame, the WATCHDOG flag and count, every record against the model, and the first trigger after the hold-off.

``top_wd_commit_boundary``, ``top_expire_commit_gain`` and ``top_capture_end_commit_gain`` write every GAIN register to 1.25 and write COMMIT while a boundary made by the stream is awaited, with the pinned front end, a 1,500-LSB sine on every channel, W = 256, P = 128 and HOLDOFF 40. Frame X holds the boundary. Coincidences of two channels at frames X + 127 and X + 128 must give exactly one trigger, at X + 128, both in the model and in TRIGGERS, STATUS must show the commit pending before frame X and applied after it, and every record is compared with the model. The block is reset before every round, so a round that fails does not carry into the next. In ``top_wd_commit_boundary`` a trigger (COINC 2 in 2 frames) qualifies at the last word of frame X and ``s_adc_valid`` is low from the next cycle. The writes come 40 cycles after the qualifying word while the slot captures, and words come again 28 to 51 cycles after the WATCHDOG-th silent cycle (``top_wd_commit_boundary_late``: 52 to 75, 92, 100 and 130), one round each. ``top_wd_commit_word`` qualifies the trigger at channels 1, 4, 8, 12 and 14 with the rest of frame X lost, and cuts frame X + 1 to 3, 5 or 8 words or starts it at the tag-2 word. ``top_expire_commit_gain`` opens a candidate by one hit 8 frames before frame X (COINC 2 in 8 frames) and writes COMMIT two frames after the hit. ``top_capture_end_commit_gain`` triggers 128 frames before frame X, so the capture ends as frame X starts, and writes COMMIT 20 frames after the trigger. Both run frame X at full length, cut to 3 to 8 words and started at the tag-1 or tag-3 word, and frame X - 1 cut to 5 words and frame X + 1 to 4 words.

``top_expire_commit_sweep``, ``top_capture_end_commit_sweep`` and ``top_wd_commit_sweep`` run the same rounds with a COMMIT that also sets FILTER to HP_SHIFT 3 and MS_SHIFT 6 and MS_MIN to 0x50000000, which keeps the sine below the threshold at the new gain. The first two run frame X at full length and cut at its end to 1 to 15 words, frames X - 1, X and X + 1 all cut at their end to 1 to 15 words, and the same three frames started at the tag-15, 14, 12, 9, 5 or 2 word, one round each. ``top_wd_commit_sweep`` has words again 28, 40, 75, 91 and 200 cycles after the WATCHDOG-th silent cycle, with frames X + 1 to X + 4 of 16, 8, 5, 3, 2 or 1 words.

``top_staging_*`` flip the staging registers with check bits of the capture, the 5/3 and 9/7 engines, the band energies, the coder and the record writer under back-to-back events with payload backpressure: one data bit, one check bit, or two bits of one entry while a register holds an event's data, and one bit while it holds none. A record whose payload start, end or length was flipped twice must be flagged and still carry the exact start and length, with its payload read there and its rebuilt window exact. The coder packer is also flipped between events. After one flipped bit the record must match the model bit for bit, and after two the record must be flagged WINDOW_UE and unclassified with class 15. Every test requires CE and UE to grow by exactly the flips of each kind, and an error log entry with the group's memory identifier, UE bit and word address for every counted flip and for nothing else. ``top_staging_count_*`` wait for each event's record before the next event, so that CE, UE and the log are compared event by event, and a flip where no data is live must leave them unchanged. ``top_staging_s13`` and ``top_staging_count_s7`` flip one bit of one payload length copy, or the same bit of two copies, in the cycle that encodes them, which must leave the record unchanged and count one CE with the start and length address, and a copy between events, which must count nothing. They also hold one copy of the descriptor room flipped from 40 frames before an impact to 120 frames after it, across the capture's start decision, which must leave every record, TRIGGERS, RECORDS and DROPS unchanged and count TMR_FIX once per flipped cycle. ``top_staging_multi_*`` flip two entries at once: two of one group (two packer lanes of one ring word, packer lanes of two channels, two readout buffer channels, two groups of the coder, level-1 5/3, 9/7 or band energy flags, two payload skid entries, two features of one descriptor word, two tree scores checked at one buffer write, the payload start and length), one entry in each of two groups, and a single and a double flip in two entries of one group. A check that covers both entries counts once, in UE when either is uncorrectable. Checks of one group that find errors in the same cycle must all be counted, with one log entry and ERRLOG_STATUS.OVERFLOW set, and checks in different cycles must each be counted and logged. OVERFLOW stays set, so each test has at most one such flip, its last, and the ``+counts`` runs (``top_staging_multi_s11`` to ``s20``) compare OVERFLOW after every event. ``top_generated`` also rebuilds every window from its payload and checks the log2 ratios of the record against the float64 9/7. ``top_energy_lengths`` plays generated events at W of 256, 1,184 and 2,048, on eight channels with the other eight held at code 0 and without noise, and clipped at the rails. ``top_energy_lengths_noise`` plays weak impacts and noise bursts over 3-LSB noise at the same lengths. Both fail on a record that the model compares without its class or any feature entry, and compare entries 56 to 62 of every record with the float64 9/7 by direct convolution of the model's window (``dv/gen/crs_energy_check.py``) against the 1/64 limit. ``top_energy_upset`` flips a 9/7 context word and an accumulator word right after a write to it, because a word flipped between its read and its rewrite is overwritten before any read finds it. ``top_dual_stall`` stops the software consumers of both instances at the onset of the second impact (``+stall=1``) until, in both instances, the descriptor ring holds only records not yet consumed and TRUNCATED and DROP_DESC have grown since the stop, and then lets them resume. It runs with 4 descriptors and a payload ring of 4 pages, and fails when the rings are not full by the time the last impact has rung out, so that every record after the stall is checked and the drain finds no hang.

``top_queue_upset_s1`` to ``top_queue_upset_s6`` flip the event-data queues, one memory each: the 5/3 output queue, the 9/7 queues, the two payload FIFO halves and the descriptor buffers of slot 0 and slot 1. Events come in pairs 420 frames apart under payload backpressure, and 300 frames apart for the slot 1 buffer, so that the second event of a pair may trigger while the first still holds slot 0. The testbench watches the write and read ports of the memory's wrappers and flips a word at the negedge after its write, one bit in an event from the third on and two bits in an event at least two later. A transform, coder or FIFO word is taken while its event is read out past frame 160, so that it holds that event's data, and a descriptor buffer word from the feature words 10 to 25 after the event's readout, owned by the event that the capture last started in that slot. The descriptor buffers' writes are watched on every cycle, and the test requires at least three readouts in the buffer's slot. The flipped word must be read by its user before it is rewritten, which the design description states for the FIFOs and for the 9/7 queues (a push never overwrites a value not yet consumed). A flip that fails this fails a check and is made again on another word, up to four times. The test fails when its single or its double flip was never made and read, and its bounds on CE, UE, flagged records and log entries count only the flips made. The double flip's record must be flagged WINDOW_UE and unclassified with class 15, and every other record must match the model bit for bit. The interface specification lets the scrubber read a flipped word before or after its user, so the counts are bounded, not exact. CE must be 1 or 2, because a scrub read and a user read before the write-back both count. UE must be the user reads seen at the port plus between ``T / ((DEPTH + 3) x SCRUB_INTERVAL)`` and ``T / ((DEPTH - 3) x SCRUB_INTERVAL) + 1`` scrub reads, ``T`` being the cycles from the flip until the word is rewritten (three saved credits can bring two scrub reads of one word closer by three intervals). Every log entry must name the memory and a flipped word's address with the UE bit of its flip, and without overflow the entries must add up to CE and UE. The specification does not say whether an uncorrectable word that the scrubber finds after its event stopped using it, and that is rewritten unread, flags a record, so a double flip that is rewritten unread may add one flagged record, and the test reports it as a failed check.

``top_control_s1`` to ``top_control_s3`` flip one bit of one control register in every event, on seeds 101 to 103, with 200 events each (``+events`` sets the count, and ``+events=2000`` is the longer run outside CI). Each line takes about three minutes. Impacts come 340 frames apart at W = 256, P = 128 and a hold-off of 264 frames, with a 16-tree bank and the memory model stalling AW in 55 percent and W in 80 percent of cycles, so the readout pauses on the payload FIFO's high-water mark. The flip falls at a random cycle between the event's onset and the next one. The register is drawn from one table, ``dv/top/tb_top_control_table.svh``, and from the TMR words, whose copies register themselves at time 0. ``scripts/gen_control_table.py`` writes the table from the design description's register tables, with the few names of ``dv/top/control_extra.txt``, and matches every name, wildcard and instance against the flops of the elaborated ``crs_top`` that ``scripts/list_flops.py`` lists. Each flop that is neither a TMR copy nor a memory word and that no row names is listed at the end of the table, and the control tests fail while any is listed, so a unit that the description leaves out is found. ``make control-table`` fails when the committed table is not the generated one. A TMR word is drawn in one event of three and a table row otherwise. The correction pulses of the TMR words are drawn together as one row in one table draw of 20, and each may move TMR_FIX by one. A TMR copy is flipped through the copy hooks of ``crs_tb_arrays.sv`` and every other register by a hierarchical write from the testbench between clock edges. The trigger's rows are drawn only with ``+trigger``, which the three lines set. A flip that fails the trigger's control check is told to the model 24 cycles ahead, with the port cycle of the word that will be in the hit stage. ``top_control_trig_pmin`` first checks that a commit of P = 0 is refused and then runs at P = 128, the lowest pretrigger WINDOW takes. It flips each of the six compared trigger settings three times: with a first candidate open, with a retrigger candidate open in a hold-off, and in a hold-off with no candidate open, followed by a second impact P + 16 frames after the flip, inside the hold-off that the failure ends. The test waits for each trigger state in the model. After each flip UE must grow by one, the log must hold exactly one uncorrectable entry with ID 23 and address 0, and RETRIGGERS and CAND_EXPIRED must equal the model's. Records and the other counters are judged as in the control tests. A parity flip in the feature unit suspends the feature checkers until the cycle after the next event clear and fails when no clear comes within 16 cycles. ``top_control_rd_*`` flip one of the readout's check result, push mark and parity registers, or its inverted twin, or one of the copies of its registered comparisons, in each of 30 events (``+register``), and require every record equal to the model and TMR_FIX to grow by one per flip. ``top_control_data_s1`` flips one data register (the description's data rows and tables with bit counts) in each of 200 events, suspends the feature checkers until the vector of the next readout has been sent, and requires no hang and every record that no flip could reach equal to the model.

.. list-table::
   :header-rows: 1
   :widths: 14 44 42

   * - Kind
     - Registers
     - Accepted record
   * - tmr
     - Every ``crs_tmr_word`` and ``crs_tmr_counter`` copy, one bit of data or parity
     - Bit-exact with the model, and TMR_FIX counts one per flip
   * - secded
     - The data and check registers of the Register protection table
     - Bit-exact with the model (the flipped bit is corrected, or overwritten before its check)
   * - parity
     - The 9/7 valid, last and parity pipelines
     - Bit-exact, or flagged WINDOW_UE and unclassified
   * - compared
     - The three payload length copies
     - Bit-exact with the model
   * - compared
     - The capture readout's one-cycle check results and push marks and their inverted twins (``track_parity_reg``, ``field_bad_reg``, ``ahead_bad_reg``, ``late_start_reg``, ``aged_reg``, ``pushed_reg``, ``pushed_late_reg`` and each ``*_inv_reg``), its parity pairs (``pad_parity_reg``, ``close_parity_reg``, ``buf_ue_parity_reg``, ``lane_s1_parity_reg``, ``lane_s2_parity_reg`` and each ``*_inv_reg``) and both inverted copies of its registered comparisons (``ahead_inv_reg``, ``u_ahead_copy.word_reg``)
     - Bit-exact with the model, and TMR_FIX counts one per flip
   * - none
     - The control state that the design description lists without check bits, in the capture, schedule, 5/3 engine, coder, record writer, 9/7 engine, band energies, feature unit and tree engine
     - Bit-exact, or flagged with an uncorrectable flag (and MALFORMED in the tree engine) and unclassified

The scoreboard compares every record with the model as in the other tests but keeps its differences instead of failing on them. A record is equal when it has none, flagged when it carries an accepted flag with class 15 and UNCLASSIFIED, and a silent difference otherwise. A silent difference fails the test and is printed as a short case: the register, bit, copy, cycle and event of the flip, the flip before it, and the first descriptor word that differs with its expected and seen values, or the first payload or window message. A record that is not equal is put down to one of the flips that could have reached it, those made before it was checked while its own trigger, the one before or the one after was the latest: the latest unprotected one, else the latest parity-checked one, else the latest. A flip's outcome is the worst of the records put down to it, equal when there is none, a hang when it is blamed for one, and no record (the column printed as dropped) when its trigger has none, which is a counted drop in a drained segment and most often a trigger after the hang in a hung one. The test prints, per kind, the flips that gave an equal, flagged or silently different record or a counted drop. When a record differs without a flag, the segment ends: the pipeline is drained and judged, and the block and the model are reset and brought up again before the next event, because an upset of an unprotected pointer can spoil every later record. When no record comes for 100,000 cycles while impacts keep arriving, about 18 event spacings, the test fails on a hang, lists the flips made from two event spacings before the last record on, blames the earliest unprotected one, judges the segment's records without a drain and resets the block in the same way, so that one hang does not end the run. The unit's own cycle watchdog (400,000 cycles) stays armed behind it. ``+register=NAME`` flips the named register in every event, to replay a case. The test also requires records in trigger order, the payload FIFO above its high-water mark at least once and no cycle watchdog, and in every segment that ends without a hang ``TRIGGERS = RECORDS + DROPS`` with every trigger recorded or dropped as the model predicts and TMR_FIX equal to the segment's TMR flips. A hung segment is not drained, so its counters are not reconciled. Just before the unit's watchdog would fire the test prints the flips since the last record and the summary so far.

The directed tests of the progress guard and the event clear (``top_guard_*``, ``top_clear_*``) end events by holding a unit's output away with a force, so that the guard fires, or by forcing a unit's ``ctl_abort`` for one cycle, which makes a clear without a report. The design review gives each case with its test. Besides the record checks of every top-level test, the review's tests read every published descriptor back from the ring and require each record to start where the previous one ends and the last one to end at the payload bytes written on the bus. They require one UE count and one log entry of ID 60 with the slot as address per fire and nothing else in the log. An ABORTED record of an event that was cleared while its window was still being captured is published before the window closes, so it has no decision latency and is counted apart.

Gate-level simulation
---------------------

The synthesized netlist of ``crs_top`` (cells of the kit, with the 16 macros on the project's own macro model) runs the top-level testbench in the event-driven simulator, four-state and from X, with the kit's cell models and no specify timing (``make gate-top TEST=...``, described in ``tools/``). The testbench is built with ``CRS_GATE`` from ``dv/gate/top_files.f``, which leaves out every test and bound module that reaches into the RTL hierarchy (the upset, staging and queue tests, the memory and TMR copy registries and the unit checkers) and keeps the port-level checker of ``crs_top`` and the reference model. The port checker counts the memory model's bursts (modulo 256, the width of its counter), so each log shows that it was bound to the netlist. Only the port checker and the reference model check the netlist. Three tests of ``tb_top`` and the two tests of ``dv/gate/tb_top_gate.svh`` run on it, each by the command below.

.. list-table::
   :header-rows: 1
   :widths: 20 56 24

   * - Test
     - What it checks
     - Command
   * - ``smoke``
     - The line ``top_smoke`` of ``dv/tests.list``: one impact, its record bit for bit against the reference model, the counters and the interrupt
     - ``make gate-top TEST=smoke``
   * - ``back_to_back``
     - The line ``top_back_to_back`` (seed 3): eight impacts 530 frames apart on a 64-tree ensemble
     - ``make gate-top TEST=back_to_back SEED=3``
   * - ``generated``
     - The line ``top_generated`` (seed 2, six events): a generated stream of six events on a generated 64-tree bank, every record and the log2 ratios of the rebuilt windows against float64
     - ``make gate-top TEST=generated SEED=2 ARGS=+events=6``
   * - ``reset_x``
     - From time 0 with every register and macro word at X and ``rst_n`` low: one copy register of a TMR word is X before the first clock edge, and the AXI4-Lite ready and valid outputs, the AXI4 valid and ready outputs and ``irq`` are known and low before the first edge and in every cycle of reset, and known in every cycle after it through the init sweep and three register reads
     - ``make gate-top TEST=reset_x``
   * - ``netlist_upset``
     - The smoke test's traffic and a second impact after the first record. One bit of a ring macro word in the first event's pretrigger is flipped, then one register of one copy in each of seven TMR words (the active WINDOW word, the descriptor count, a trigger slot word, the schedule's busy flag, the feature unit's control, the tree engine's state and the descriptor producer index), three while the window is captured and four while the event is processed. A flip must leave the copy different from the other two in the cycle after it and all three equal four cycles later. Both records must match the model, CE must be 1 or 2 with one corrected log entry per count naming the ring macro and word, UE must be 0 and TMR_FIX must equal the flips made
     - ``make gate-top TEST=netlist_upset``

A flip of a copy forces the D pin of the copy's register cell to the complement of its Q for one clock edge. ``dv/gate/netlist_upsets.py`` finds the cells by the instance names of the kept ``crs_tmr_copy`` modules and fails when a word, copy or bit is missing from the netlist. The macro bit is flipped in the macro model's storage, as in the RTL tests. The outputs of ``crs_top`` are gated by ``rst_n`` in the netlist, so they are known and low during reset whatever the registers hold, and only the cycles after reset in ``reset_x`` show that the registers behind them were reset.

``make gate-test UNIT=crs_timebase TEST=timebase_s1`` runs ``timebase_s1`` or ``timebase_s2`` on the routed ``crs_timebase`` from X. ``dv/gate/crs_timebase.sv`` forms the internal nets that the testbench reads (``load_now``, ``sync_edge`` and ``load_pending_reg``) again from the netlist's registers. The testbench keeps both edges of every ``time_sync`` pulse off the rising clock edges, because on an edge the RTL samples the old level and the netlist, whose clock passes the zero-delay buffers of the clock tree, the new one. No other unit testbench runs on a netlist, because each reaches into the RTL hierarchy for upsets or bound checkers.

Upsets and reconfiguration at scale
-----------------------------------

Two scenarios of the top-level testbench run use cases 5 and 6 over many events. Each takes ``+seed=S`` and ``+events=E``, prints its ``RESULT`` line and one ``SCALE <key> <integer>`` line per figure, and ``make upsets`` and ``make reconfig`` split a run into shards of them (``scripts/shard_run.py``), sum the keys, take the largest value of each key with ``_max`` in its name and pass only when every shard passed. ``top_upsets_scale_s1`` and ``top_reconfig_scale_s1`` are short runs of the same scenarios in ``make test``.

``+test=upsets_scale`` first makes the run of ``top_scrub_traffic`` (one flipped bit in every word of every memory at the reset SCRUB_INTERVAL under back-to-back events with payload backpressure), which checks the sweep of every memory against 2,000,000 cycles and its own bound and gives ``sweep_max_cycles``. It then resets the block and brings it up again, so that the counters, the error log and the event numbers belong to the flips, loads a second bank, sets SCRUB_INTERVAL to ``+interval`` (16 by default) and makes E flips under the same traffic, in batches of up to ``+batch`` (8) flips 150 to 900 cycles apart with at most one double flip in a batch. A flip takes a random word and bit of a random flop array or macro from the array registry, or a random TMR word. A double flip is two bits of one word, or for a TMR word two bits of one copy, the same bit of two copies or a bit in each of two copies. Front-end state is flipped with the ADC running and told to the model as in ``top_fe_upset``, and a double flip in a tree bank's nodes or root table is told to the model. A memory holds one flip at a time, and one that keeps an uncorrectable word is left alone until its use rewrites it. Every flipped word is scanned every 512 cycles and on the cycle of its bound, DEPTH x SCRUB_INTERVAL cycles plus 768 on a macro, plus the three cycles to the write-back. After the last flip of a batch has met its bound and 1,200 more frames have passed, the test requires:

* every single-flipped word gone by its bound, and CE grown by at least the words corrected (rewritten words need not be counted);
* UE grown by at least the double-flipped words still held at their bound, because the scrubber has read them by then, and not at all in a batch of single flips with no uncorrectable word left from before;
* TMR_FIX grown by exactly the flipped TMR words, one or two bits each, and the three copies equal four cycles after the flip;
* no record flagged WINDOW_UE, BANK_UE, FE_UE or NO_BANK in a batch of single flips that follows one, except FE_UE alone while the settling span of a front-end double flip (``2^(HP_SHIFT+3)`` frames, 8,192 at the reset FILTER) can reach the batch's windows;
* a bank that took a double flip BAD, with the model not saying otherwise. The other bank is then selected if the BAD bank is in use, and the BAD bank is cleared and loaded with a new ensemble once no slot uses it.

Every record is compared with the model as in every top-level test, with the DUT's uncorrectable flags accepted, and a record that differs from the model without such a flag is counted in ``silent_wrong``. At the end every error log entry must match a flip. The keys are ``events``, ``flips_single``, ``flips_double`` (TMR flips included, ``tmr_single`` and ``tmr_double`` alone), ``counted_single`` (corrected words and TMR flips counted), ``rewritten_single``, ``flagged_double`` (batches whose double flip gave a flagged record or a BAD bank), ``bad_bank_double``, ``counted_double``, ``silent_wrong``, ``false_flags``, ``records``, ``bank_loads``, ``late_memories``, ``sweep_max_cycles`` and ``flip_clear_max_cycles``. ``+sweep=0`` leaves out the first run and prints ``sweep_measured 0``, and its ``sweep_max_cycles`` of 0 is then no measurement.

``+test=reconfig_scale`` runs impacts W + 150 frames apart under payload backpressure, with bank 1 selected and bank 0 loaded, and makes a change every 2 to ``+every`` (4) records until E records are checked. A change writes the shadow registers and commits: new threshold multiples for every channel, a new W (256 to 2,048) with a new P, or a new P alone, HOLDOFF equal to W, and in a third of the changes a new random ensemble loaded into the bank not in use and selected. Every fourth change is a new W committed behind an impact that follows a quiet stretch, so that it applies while that event holds its slot, which STATUS.SLOT_BUSY shows after the apply (``w_changes_queued``). A commit that finds no boundary within 60,000 cycles clears TRIG_EN until it applies. The test counts the generations it applied and compares STATUS.GENERATION after each commit. Every record must be equal to the model's record and carry the generation, W, P (unless PRETRIG_SHORT), bank and bank ID of the set applied under that generation, and any other record is counted in ``mixed_records``. The keys are ``events``, ``commits``, ``refused_commits``, ``trig_en_held_commits``, ``bank_loads``, ``w_changes``, ``w_changes_queued``, ``threshold_changes``, ``p_changes``, ``records_checked`` and ``mixed_records``.

Scale runs
----------

``make full``, ``make traffic``, ``make upsets`` and ``make reconfig`` run outside CI through ``scripts/shard_run.py``. It builds the testbench once with the options of ``scripts/run_tests.py``, with assertions and the bound checkers on, runs one simulator process per shard on a fixed seed over NPROC jobs, keeps each shard's log and exit status in the target's build folder, and prints a summary with the design cycles simulated per second of the simulator's CPU time and of its wall time. A shard fails when it prints no ``RESULT`` line of its testbench with PASS, prints FAIL, crashes, runs past its wall-clock limit (TIMEOUT seconds, 14,400 by default, and 600 plus 35 per impact for ``make traffic``) or prints a metrics line that does not parse. A run fails when any shard fails or a target below is missed. While shards are missing the run is reported as not finished, every figure is marked partial, and the exit status is nonzero. ``SUMMARY=1`` with the same knobs summarises the shards written so far and runs nothing.

.. list-table::
   :header-rows: 1
   :widths: 14 40 46

   * - Target
     - Shards
     - Pass rule
   * - ``make full``
     - ``tb_stream``, 50 generated events each from stimulus seed 1 (400 shards for the 20,000 events, EVENTS=n runs the first n), W = 256 + 32 ((23 s) mod 57) for shard s so that 57 shards reach every W, P = W / 4 held to 128 to 1,024, HOLDOFF 1,024 and bank s mod 2. Onsets are W + 1,024 frames apart after a lead-in of 16,384 frames, so that each event starts after the previous trigger's window and hold-off. The testbench writes the model's event of every record it checked (header, descriptor, thresholds and window, in the model runner's dump layout) for the float64 side
     - every record bit-exact with the model, class agreement with the float64 pipeline of at least 99.5 percent with each disagreement printed with its event, both classes and both margins, every decision within 80,000 cycles of window close with the worst case and its event printed, every record log closed by the testbench (a shard that stops early fails) and every record paired with its event in the testbench's dump by the model's trigger index and event number
   * - ``make traffic``
     - ``tb_dual`` with ``+test=sustained``, one shard per seed of SEEDS (1 to 28 by default) with EVENTS impacts per instance (100 by default) at W = 2,048, P = 512, HOLDOFF = 1,024, Poisson onsets at a mean of 600 per second, 256 descriptors and a 64-page payload ring. SLOW_SEEDS run with 4 descriptors and a consumer that polls every 500,000 cycles, and STALL_SEEDS with 16 descriptors and both consumers stopped after impact STALL_AFTER (5) until both rings of both instances are full
     - on SEEDS, the upper end of the two-sided 95 percent Clopper-Pearson interval of drops over triggers below 1 percent and at least 2,000 triggers on each instance; on every seed, each instance's triggers equal to its records plus its drops, no record out of timestamp order and no hang (the drain's cycle limit and the wall-clock limit). SLOW_SEEDS and STALL_SEEDS are not judged on the drop rate, and must count DROP_DESC, and STALL_SEEDS TRUNCATED too
   * - ``make upsets``, ``make reconfig``
     - ``tb_top`` with ``+test=upsets_scale`` or ``+test=reconfig_scale``, one shard per seed of SEEDS with ``+events=`` EVENTS (25 by default)
     - every shard passes. Each ``SCALE <key> <integer>`` line is summed over the shards, and a key that ends in ``_max`` or holds ``_max_`` takes the maximum

.. list-table:: Scale run results
   :header-rows: 1
   :widths: 30 70

   * - Run
     - Result
   * - ``make full``
     - not measured on this RTL. A run with NPROC=3 started its shards and had finished none at the last reading. A shard takes about 400 s on the shared machine
   * - ``make traffic``
     - not run at its default size on this RTL. A run of ``EVENTS=100 SEEDS="1 ... 24" SLOW_SEEDS=25 SLOW_EVENTS=20 TIMEOUT=14400`` had finished 3 of its 25 shards, all passing, at the last reading, and a seed of 100 impacts takes about 3,100 s. The latest completed runs are those of Measured results
   * - ``make upsets``, ``make reconfig``
     - not run at scale. Their short lines ``top_upsets_scale_s1`` and ``top_reconfig_scale_s1`` run in ``make test``

Simulation speed
----------------

``make full`` runs on ``tb_stream`` (``dv/top/stream``), which holds the stream test of ``tb_top`` (``dv/top/tb_top_stream.svh``), ``crs_tb_unit`` with every check, and the same bound checkers and assertions, without the array hooks and the other tests. ``tb_stream`` builds its fast code at -O2, and ``tb_dual`` and ``tb_top`` build theirs at -O1. ``tb_top`` holds the staging test, one coroutine of 133,472 lines of C++, which keeps it at -O1. Splitting that test into tasks would not shrink the coroutine, because Verilator inlines a testbench's tasks into the calling process (the 10 MB coroutine of ``tb_edac`` holds the inlined tasks of its test). Keeping the tasks out of line was not tried, and no ``tb_top`` build at -O2 was timed. A build of ``tb_dual`` at -O2 did not finish and was stopped, so ``make traffic`` stays at -O1.

Builds that hold the array hooks of ``crs_tb_arrays.sv`` and ``crs_tb_mem_ids.sv`` (``tb_top``) settle the design's combinational logic again in the active region on every clock edge and every delay wakeup, because the hooks' processes write the design's memories and TMR copies on the tests' commands. Builds without them (``tb_dual``, ``tb_stream``) have no such evaluation. The cause was not isolated further than the file list. The profile below was taken with perf (CPU clock sampling at 499 Hz) on one ``tb_top`` run of a ``make full`` shard (shard 0 of stimulus seed 1, W = 256, 25 events and 2,025,213 cycles at onsets 4,096 frames apart) and one ``make traffic`` seed on ``tb_dual`` (seed 1 with 10 impacts per instance). Samples are attributed by the names of the generated functions. In ``tb_top`` the testbench's clocked always blocks (ADC playback, port monitors, memory model) are inlined into the same functions as the design, so they are counted with it, and in ``tb_dual``, where each design instance is a function of its own, the functions that hold them took 6.5 percent.

.. list-table:: Share of the simulator's CPU time
   :header-rows: 1
   :widths: 56 22 22

   * - Part
     - ``tb_top``
     - ``tb_dual``
   * - Design and bound checkers after each clock edge, with the testbench's always blocks
     - 49.1 percent
     - 93.8 percent
   * - The design's combinational logic evaluated again in the active region
     - 35.2 percent
     - none
   * - Assertion enable tests of the simulator's runtime
     - 4.9 percent
     - 0.2 percent
   * - Scheduler and coroutine switching
     - 7.9 percent
     - 2.0 percent
   * - Testbench processes and coroutines, the record checks among them
     - 0.5 percent
     - 1.1 percent
   * - DPI reference model
     - 0.2 percent
     - 0.4 percent
   * - Runtime library (strings, queues, allocation, file input)
     - 2.1 percent
     - 2.3 percent

Outside the simulator, stimulus generation takes 1.3 s per 25-event shard, once before the first shard starts, and the float64 side took 0.9 s for the 18 records of one shard in the summary.

.. list-table:: Design cycles per second of the simulator's CPU time, one process
   :header-rows: 1
   :widths: 52 24 24

   * - Run
     - Cycles per second
     - Peak memory
   * - ``make full EVENTS=100``, shard 0 (W = 256, 50 events, 20 triggers, 1,410,810 cycles) and shard 1 (W = 992, 50 events, 37 triggers, 1,999,790 cycles) on ``tb_stream`` at -O2
     - 12,800 and 12,300
     - 7 MB
   * - ``make full`` shard 0 of seed 1 at onsets 4,096 frames apart, 25 events, W = 256, on ``tb_top`` at -O1
     - 5,663
     - 15 MB
   * - ``make traffic`` seed 1, 10 impacts per instance, on ``tb_dual`` at -O1
     - 7,060
     - 14 MB

The CPU time is the simulator's own report, taken on a machine shared with other jobs at a load of 11 to 22 on its 8 cores, where wall time was 2 to 4 times the CPU time. The two ``tb_stream`` shards gave 57 records, each bit-exact with the model, paired with its event in the testbench's dump and in class agreement with the float64 pipeline (summarised by ``SUMMARY=1``). By the spacing rule the 400 shards of the 20,000 events hold about 850 million cycles, which at 12,400 cycles per second is an estimate of about 19 hours of CPU time, or 2.4 hours on eight cores that run nothing else. ``make traffic`` takes seeds 1 to 28 by default, because about 0.9 triggers come per impact (362 from 400 in one run), so 2,800 impacts per instance are needed to pass 2,000 triggers with some margin. Compile times at two jobs on the shared machine were 709 s for ``tb_top`` at -O1 (21 minutes of CPU), 433 s for ``tb_dual`` at -O1 (11 minutes), and 560 s for ``tb_stream`` at -O2 (10 minutes) when the machine was lightly loaded and 1,542 s (21 minutes) under a load of 20.

Formal proofs and coverage
--------------------------

``make formal`` runs the SymbiYosys proofs of ``dv/formal`` and ``formal-sim`` side by side. Each proof reads the RTL through Yosys's slang front end and wraps one unit in a harness that drives its inputs as the interface allows, keeps its own model of what the unit should have done, and states each property as an immediate assertion. A proof states its depth, or that it is unbounded (k-induction, or PDR with ``abc pdr``), and sby fails on any task that is not decided. Where a unit's submodules do not bear on a property, the harness reads them as black boxes and Yosys cuts their outputs to free inputs (``cutpoint -blackbox``), so the property is proved for every behaviour of the cut logic, not only for the real one. An unbounded proof that needs them carries induction lemmas on the unit's registers, and each lemma is itself proved. No upsets are injected in these proofs. The TMR and SECDED proofs cover upsets on their own.

.. list-table::
   :header-rows: 1
   :widths: 16 34 12 38

   * - Proof (task)
     - Property
     - Depth, engine
     - Size, assumptions and what is left out
   * - ``tmr_word`` (``two_flips``, ``prove_bit``)
     - A TMR word keeps its value under any two flipped bits
     - Unbounded, ``abc pdr``
     - 4-bit and 1-bit words. ``over_budget`` must fail with three flips, ``reach`` covers two flips with a refresh between them.
   * - ``secded``
     - The codec corrects every single flip and flags every double flip
     - Combinational, ``smtbmc``
     - 56 data bits. ``over_budget`` must fail with three flips.
   * - ``axi_writer`` (``bmc``)
     - AXI4 writer keeps burst order, beat counts, WLAST, held AW and W while not ready, and at most four outstanding bursts
     - Depth 12, ``smtbmc yices``
     - Bursts of 1 to 4 beats, addresses and data restricted to a few bits.
   * - ``axi_writer`` (``progress``)
     - While the writer holds any burst, it never goes three cycles in a row without taking an address, a data beat or a response, starting a burst's data or discarding a word
     - Unbounded, k-induction depth 8, ``smtbmc yices``
     - AWREADY and WREADY low at most one cycle in a row, each response at most two cycles after its burst's address and last beat, payload and descriptor words always ready, bursts of 1 to 16 beats. Two cycles without a step are reachable (a BMC with the limit at two fails). Lemmas tie the model's pointers to the writer's queues.
   * - ``record`` (``desc``)
     - Descriptor bursts go only to the descriptor at DESC_PROD and only while ``DESC_PROD - DESC_CONS`` is below the ring size. Each event's descriptor is written once and whole (first half, second half, then at most the 4-beat repair), for the oldest event only. Events end in start order, each with exactly one of RECORDS and DROP_DESC_ERR, and DESC_PROD counts the records.
     - Unbounded, k-induction depth 4, ``smtbmc bitwuzla``
     - ``crs_record`` with rings of 2, 4 and 8 descriptors. The payload FIFO, descriptor buffer, error queue and payload planner are cut. DESC_BASE and DESC_COUNT fixed, DESC_CONS 0 at reset and moved forward by no more than the published records, ``ev_start`` only on ``desc_avail``, on a slot the writer does not hold and never in two consecutive cycles, responses only to bursts whose address and last beat are in. Properties are checked at the writer's request port. Only the bounded ``axi_writer`` proof (depth 12) ties that port to the AXI addresses, so at the AXI port the result is as strong as that proof.
   * - ``record`` (``reach``)
     - Covers both halves of a descriptor taken while a second event is held
     - Depth 12, ``smtbmc bitwuzla``
     - A finished record and a full ring are not reached in the cover. The simulation runs below reach both.
   * - ``record_plan`` (``space_ind``)
     - Payload bursts start at PAY_PROD's place in the ring, end at or before ``PAY_CONS + PAY_PAGES * 4096``, never cross a 4 KB page and have 1 to 16 beats, and PAY_PROD counts the bytes of every burst that passed the room check
     - Unbounded, k-induction depth 4, ``smtbmc bitwuzla``
     - ``crs_record_plan`` alone, with every input free except PAY_BASE and PAY_PAGES (1 to 3 pages) fixed and PAY_CONS 0 at reset, 8-byte aligned and moved forward by no more than PAY_PROD. Lemmas cover the ring offset's rebuild after reset, the two-cycle room registers and the registered page limits. Properties are checked at the planner's request outputs, which ``crs_record`` passes to the writer when no descriptor request is up, and the bound checkers check them again at the writer's request port in simulation.
   * - ``record_plan`` (``reach``)
     - Covers the first payload burst, after the ring offset is built
     - Depth 24, ``smtbmc bitwuzla``
     - A wrap and a full ring are not reached in the cover.
   * - ``trigger`` (``own``)
     - A trigger takes slot 0 when free, else slot 1, and is counted as DROP_SLOT exactly when both slots are held. The slots' VALID bits match the model's owners, so a slot is never taken while held. Every announcement (``trig_valid``) is of a held slot not yet announced, the older one first when both wait.
     - Unbounded, ``abc pdr``
     - ``crs_trigger`` with the hit stage, hold-off, error history, threshold snapshot and error counter cut, so hits, frame starts and hold-off are free. ``slot_free`` only for a held, announced slot.
   * - ``trigger`` (``reach``)
     - Covers slot 1 taken while slot 0 is held, and a DROP_SLOT
     - Depth 8, ``smtbmc bitwuzla``
     - An announcement, which waits for a word of every channel, is not reached in the cover. ``trigger_seed1`` reaches it with the same properties as SVA.
   * - ``record_guard`` (``guard``)
     - The progress guard fires exactly at its reference count, clears or drops as specified, and never counts past its limit
     - Depth 32, ``smtbmc bitwuzla``
     - ``crs_record`` with a small limit, and with the planner, the descriptor buffer, the payload FIFO and the error queue cut. Its induction did not hold, so the proof is bounded.
   * - ``record_guard`` (``reach``)
     - Covers an event clear with an event reserved, and a guard drop
     - Depth 40, ``smtbmc bitwuzla``
     - None beyond the ``guard`` task's.

Together the ``trigger`` and ``record`` proofs give the accounting of the interface's counters for the two units: every accepted trigger is either counted as dropped in its own count cycle or holds a slot that is announced once and freed only after that, and every event that the record writer starts ends once, in start order, as a record or a descriptor error drop.

Progress is proved for the AXI writer only, as the gap above. From it, with at most two idle cycles between steps, a descriptor whose request the writer takes behind its eight queued entries of up to 16 beats (each 35 steps: start, 16 loads, 16 beats, address and response) and four outstanding responses has its last response within ``3 * (8 * 35 + 4 + 81)`` = 1,095 cycles (81 steps for its own two halves and the repair). That bound is arithmetic on the proved gap, not a proof. It leaves out the descriptor buffer's check pass and stream, the feature pass, the tree walk and the payload planner, whose timing is not proved, and it assumes the interconnect limits stated above. A PDR run of an end-to-end bound on ``crs_record`` and on the writer's per-burst age did not finish in ten minutes.

``formal-sim`` runs the same properties as concurrent SVA in the event-driven simulator: the TMR, SECDED and AXI writer assertions in ``tb_formal_sva`` under random stimulus with upsets (the writer's progress as ``a_no_self_stall``, which allows a cycle without a step only while the writer waits on AWREADY, WREADY, its data source or a response, because the random stimulus does not keep to the proof's backpressure limits), and the trigger and record properties in their bound checkers (``a_drop_when_owned``, ``a_one_owner``, ``a_announce_owned``, ``a_announce_order`` in ``crs_trigger_checker``, and ``a_desc_free``, ``a_desc_at_prod``, ``a_desc_oldest``, ``a_desc_bursts``, ``a_end_oldest``, ``a_prod_records``, ``a_pay_prod``, ``a_pay_at_prod``, ``a_pay_free`` in ``crs_record_checker``) through the unit tests ``trigger_seed1``, ``record_random``, ``record_descfull``, ``record_ringfull`` and ``record_pages``, which fill both rings and change the payload ring's size. The same checkers are bound in every unit test of the two units, so ``make test`` checks them too. ``make formal`` runs in CI.

``make test`` runs the test list once, on a build with line, branch and cover-point coverage, and takes both each test's verdict and the coverage from that run (``make coverage`` is the same target). It measures line and branch coverage of the RTL over every test against the 90 percent target, with the cover points of the bound checkers. It fails when either figure is under the target, when a cover point is not hit or missing from the data, and when a test leaves no data or the data cannot be read. Code that cannot run in simulation, such as constant functions evaluated at elaboration, is excluded in ``dv/coverage_exclusions.vlt`` with its reason. The run is in CI. ``make test-plain`` runs the list again on the plain build, outside CI, and fails on every test whose verdict differs from that of the last coverage run, known failures included.

Mutants
-------

``dv/mutants.tsv`` holds deliberate test bugs, one-line faults drawn with ``shuf`` by ``scripts/mutants_draw.sh`` across the units and applied to copies of ``rtl/``. Each row names the test that must fail. A survivor is proved equal to the design by eqy, by induction in sby or by identical elaborated netlists, or, at most twice in the whole table, waived with its reason. ``dv/mutants_active.list`` must name every unit that has rows, and ``make mutants`` runs them all. It ends with one line of counts (killed, proved equal, waived, survived, build errors, gone and undecided) and fails when any of the last four is above zero. A row is gone when its old text is no longer on its line, and a proof that times out or cannot run is undecided. A wall-clock time-out of a test counts as a survivor.

An eqy proof reads the files that the fault leaves alone as black boxes and proves the rest partition by partition. A rule file named in the row adds lines to the mutated side's script and match rules.

A fault in the reset value of a register that is loaded before it is read is proved by k-induction in sby on a miter of the two copies. Both copies start in reset and in the same state, except for the faulty register. The miter compares the outputs and every register, except those named free in the row. A free register is compared through a tap module (``dv/mutants/crs_mutant_tap.sv``), bound into the proof, only while the condition under which it is read holds. An invariant that one copy needs for the induction is an assertion in the bind file, which the proof checks as well. With ``cut`` the unit's submodules become cut points, whose inputs are compared and whose outputs the two copies share. Without ``cut`` the hierarchy is dissolved before the miter is built, because a tap may name a register inside a submodule. Both halves of the induction run at depth 4 and must pass: the base case, four cycles from reset, in abc's ``bmc3``, and the induction step in smtbmc with Yices. The base case runs in ``bmc3`` because smtbmc did not end M031's within 13 minutes with Yices, nor within 3 with Bitwuzla, where ``bmc3`` takes one to two minutes. A base case that fails counts the row as a survivor, and an induction step that does not close leaves it undecided. A proof over a bounded number of cycles from reset alone is not accepted. sby runs with a short TMPDIR of its own and with TERM set, because abc can hang without them.

A fault in a constant function can leave every module as it was. Its row names the top (``same crs_top``), which is elaborated from both copies at its own parameters, and the netlist of every module must be identical apart from its source locations. A module that differs leaves the row undecided. M042, which eqy proves equal, changes one module's netlist and so fails this check, which shows that the comparison sees a change of width.

.. list-table:: Proofs of the rows that survive their test
   :header-rows: 1

   * - Row
     - Proof
     - Limit
   * - M005, M011, M029, M042, M044
     - eqy on the unit or module of the faulty file (M029 on ``crs_front_end_lane``, which holds its line)
     - none
   * - M018
     - the whole design elaborated from both copies, with the 3,215 modules of ``crs_top`` identical
     - none, every instance of ``crs_ram_secded`` at its own parameters
   * - M035
     - eqy on ``crs_dwt97`` with the slot level free, every level 0 to 7, and the mutant's x bits tied to 0
     - At levels 6 and 7 the extra loop pass reads one bit past the end of the context and the queue valid vectors. Both bits are x and are read only as if conditions, which simulation skips on x, so tying them to 0 gives simulation's result. A synthesis tool may set such an x to 1, and that netlist is not covered. Only three flipped bits in the schedule's voted slot level (``u_dwt_sched.u_slot_level``) give these levels
   * - M036
     - eqy with the bits that the fault leaves without a driver tied to 0
     - The undriven bits are the write enables of the four extra queues (``queue_write_next[11:8]``) and report and response bits of the extra error sources. The proof covers only a netlist that ties them to 0, not other values and not four-state simulation, where they are z. With the bits left free (``setundef -undriven -anyseq``) eqy stopped in its partitioning on conflicting clock matches, and with ``-expose`` it refused the new ports, which the design does not have. No proof with free bits was made
   * - M031
     - 4-induction on ``crs_trigger`` with ``cut``, with ``cand_time_reg`` free while no candidate is open
     - none

M010 and M021 are waived. M021's ``closed_seq_reg`` is loaded from the frame sequence at capture start, and before that it only feeds the write position, which nothing reads while no frame is captured. M010 puts a fault in the reset value of the schedule's voted window length. Because the schedule counts its positions from the window length, the reset value reaches the view that its proof compares in the first cycle after reset, so its induction proof fails from reset, and no test sees a difference because the first readout sample loads the word. Which output differs there was not traced.

In a run of the rows with proofs by ``scripts/mutants_run.py --only`` on 2 jobs, each half of M031's proof took 31 seconds, M018's two elaborations 62 seconds side by side, and the eqy proofs of M035 and M036 207 and 251 seconds. Under heavier load M031's took 203 seconds.

A row leaves the table only when its mutant no longer builds or its old text is gone from the file, and later draws only add rows. When a line is rewritten and its logic stays in the design, the row moves to the line that now does that job with the same fault, or comes back under a new ID. IDs missing from the sequence left the table by this rule, and ``git log -p -- dv/mutants.tsv`` gives the reason for each.

Deliberate test bugs were also run outside the table, each once on a copy of the RTL or of a netlist and outside the make targets.

.. list-table:: Deliberate test bugs run outside the mutant table
   :header-rows: 1
   :widths: 44 56

   * - Test bug
     - Outcome
   * - The record writer's failed checks hold no request
     - ``record_guard_check_burst`` and ``record_guard_check_desc`` failed on the record checker's burst address assertions (``a_pay_at_prod``, ``a_desc_at_prod``). ``record_guard_check_room`` passed, because its decision hold was left in
   * - A TMR word gives copy 0 unvoted and rewrites its copies only when written
     - All six control upset tests failed: ``dwt53_sched_*`` on the schedule checker (a drain flag set during the readout) and on wrong coefficients, ``feature_tmr_single`` on a vector entry out of order, ``feature_tmr_double`` on the cycle watchdog, and ``tree_tmr_*`` on the tree checker and on wrong results
   * - The readout's bound left out of its end
     - ``capture_guard`` failed on its first held readout, not ended
   * - The readout's position check left out
     - ``capture_guard`` failed on its first position flip
   * - The coder's guard never acting
     - ``rice_guard`` failed on the cycle watchdog
   * - The level check left out of ``c97_ue``
     - ``dwt97_level_upset`` failed on its first event
   * - The start ignored in the selection of the readout's registered comparisons
     - ``capture_s1`` failed on ``a_group_ready`` and ``a_pad_beyond``
   * - The readout's step ignored in that selection
     - ``capture_s1`` failed on ``a_group_ready``
   * - A pad load ignored in that selection
     - ``capture_s1`` failed on ``a_pad_ready`` only, twice. Neither ``a_pad_beyond`` nor ``a_pad_at`` fired, and the test's own sample checks passed
   * - The trigger's hold-off frames counted from frame starts at its hit stage
     - ``top_apply_ringing`` failed at its first apply, with the DUT two frames early
   * - The trigger's skip after an apply lengthened from 24 to 31 cycles
     - ``top_apply_ringing`` failed at its fifth apply, one frame late
   * - ``netlist_upset`` with bit 5 of the active WINDOW word and its parity bit flipped in two copies, so that the vote takes the wrong value
     - Failed as it must, with the second record's descriptor, payload and window differing from the model
   * - One NAND gate of the routed ``crs_tree_walker`` netlist made an AND gate
     - The equivalence check failed (exit 1)

CI run time
-----------

``make ci`` runs in two stages on NPROC cores, and every phase runs to its end before a failure in any of them fails the target. In the first stage ``make test-coverage`` builds the testbenches with coverage and starts each testbench's tests as soon as its build is done, while lint, elaboration, the control table check (``make control-table``) and the model's self-tests (``make model-test``) run beside it as single processes. Up to NPROC / 2 builds run at once with up to four compile jobs each, and a build holds one of NPROC slots and a test another. The testbench with the most test time is built first at normal priority, and the other builds run at a lower priority. Tests start longest first by ``dv/test_times.tsv``, the seconds per test of a coverage run, which ``scripts/run_tests.py`` writes to ``times.tsv`` in its build folder after every run. A test missing from the file counts as the median of its testbench's tests, and a stale time changes only the order. In the second stage the mutants run beside ``make formal``, whose proofs and formal-sim runs share NPROC job slots through make's jobserver, with the two longest proofs listed first.

Every generated C++ file is compiled on its own (``--output-groups 0``) and through ccache, which ``.ci/run`` installs. A mutant's build then takes from the cache the objects of every file that its fault leaves unchanged, after the baseline build of ``make mutants`` has filled it. ``tb_edac`` is compiled at -O0, because its test coroutine kept gcc about 20 minutes at -O1 while its three tests run for seconds.

A whole ``.ci/run`` on a clean clone of commit d27dd60 with an empty HOME passed in 88 minutes on 8 cores that it shared with layout, synthesis and test runs of other work (``make ci``). The tree landed after it differs in the capture's and the trigger's error counters, the front end's state array responses, the engines' stage read flags and the read stage words in idle cycles, and was run through ``scripts/run_tests.py`` on the plain build, not through a whole ``.ci/run``. The time of each phase was not recorded. The requirements aim at half an hour.

Measured results
----------------

Each row gives the latest run of the figure and names the make target that measured it.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Figure
     - Result
     - Target
   * - Records of the top-level tests bit-exact with the reference model (descriptor, payload, rebuilt window)
     - every record of the passing ``top_*`` tests (``make test``)
     - every record
   * - Decision latency, window close to the descriptor's last write response
     - 31,453 cycles worst, ``top_retrigger_full`` (``make test``)
     - 80,000 cycles
   * - Compressed size of generated events
     - 4.45 bits per sample, 0.318 of 14 bits, ``top_generated`` (``make test``)
     - reported only
   * - 64 trees of depth 8
     - 529 cycles from the last feature to the result, ``tree_s1`` (``make test``)
     - about 600 cycles
   * - Lint and elaboration
     - no warning, no latch, loop, undriven or multiply driven net (``make lint``, ``make elab``)
     - none
   * - Mutants
     - 33 deliberate one-line faults: 22 killed, 9 proved equal, 2 waived with their reasons (M010, M021), none survived, in ``make mutants`` of a ``.ci/run`` on a clean clone of commit a9631e9, where M021 was gone because its line had moved. M021 was pointed at its new line and run again alone (``scripts/mutants_run.py --only M021``), and stays waived
     - every row killed or proved equal, at most two waived
   * - Formal proofs
     - TMR word of 4 bits and of 1 bit under any two flips (unbounded), SECDED single and double flips, AXI4 writer order and beats (bounded, depth 12), AXI4 writer never three cycles without a step while busy under bounded backpressure (unbounded), descriptor writes only into freed descriptors, at DESC_PROD, once per event and in start order, with one outcome per event (unbounded, rings of 2 to 8 descriptors), payload bursts only into freed payload space and inside a page (unbounded, 1 to 3 pages), trigger slots never held by two events and DROP_SLOT exactly when both are held (unbounded), the progress guard's count, clear and drop (bounded, depth 32), all passing (``make formal``). No end-to-end progress bound of the readout and record path is proved
     - proofs pass
   * - Synthesis of ``crs_top`` at the slow corner
     - not met: 1,026,905 cells (139,931 registers), setup WNS -0.40 ns and TNS -3.06 ns over 14 endpoints by ideal clocks before repair, layout estimate +0.14 ns (``make synth``, commit 06b7887, Known issues)
     - 64 MHz
   * - Layout unit by unit at 64 MHz, slow and fast corners
     - every unit that ``crs_top`` instantiates, and ``crs_tree_walker``, with every net routed, no router DRC violation and no negative setup or hold slack (``make pnr UNIT=...``, Layout of units), but the layouts of ``crs_capture``, ``crs_record``, ``crs_regfile``, ``crs_dwt97``, ``crs_dwt53``, ``crs_feature`` and ``crs_tree`` are of earlier RTL and were not run again on the current one. ``crs_top`` as a whole was not laid out
     - every net routed, no router DRC violation, no negative setup or hold slack at the slow and fast corners
   * - Equivalence of routed netlists with their RTL
     - every routed unit netlist proved equal, macros compared at their pins (``make equiv UNIT=...``), the seven units above on their earlier RTL
     - each routed netlist equal to its RTL
   * - Gate-level run from X
     - the synthesized ``crs_top`` of commit 06b7887, whose RTL is the current one, passes ``reset_x`` (159 checks, every control output known from reset) and ``smoke`` (3,112) from X (``make gate-top``). ``back_to_back`` with seed 3, ``generated`` with seed 2 and six events and ``netlist_upset`` passed on the netlist of commit e4f5ca9 and were not run on a later one
     - one top-level test passes on the synthesized netlist, which leaves reset from X with every control output known
   * - Class agreement with the float64 pipeline
     - on the RTL not measured (``make full``). Reference model alone with 9/7 energies: 99.89 percent of 1,756 events from 2,000 generated (``make model-run EVENTS=2000``)
     - 99.5 percent of 20,000 events
   * - 9/7 coefficients against float64
     - 0.82 LSB worst (D5), reference model's fixed-point arithmetic on generated events (``make model-run EVENTS=2000``)
     - 2 LSB
   * - 9/7 coefficients of the RTL engine against float64, every window length, full-scale worst-case inputs
     - 0.91 LSB worst (A5), D1 0.78, D2 0.68, D3 0.66, D4 0.72, D5 0.86, every coefficient bit-exact with the reference model, largest output 21,505 (D2), ``dwt97_*`` (``make test``)
     - 2 LSB
   * - Log2 ratio error
     - 0.0060 worst on the RTL over the 7 records of ``top_generated``, 0.0042 over the 5 records of ``top_energy_lengths_noise`` and 0.0056 over the 28 records of ``top_energy_lengths`` (noise-free ringing at 30 to 100 LSB on eight channels and clipped input, W of 256, 1,184 and 2,048), each against the float64 convolution, 0.0068 over the random and full-scale bands of ``feature_energy_random*``, 0.0152 for 3-LSB noise in ``feature_energy_noise`` (``make test``); 0.0079 worst, reference model only (``make model-run EVENTS=2000``); 0.029 worst for one 3-LSB noise channel at W = 256, reference model only, and larger misses for single spikes and slow waves on one channel (``make model-noise``, Known issues)
     - 1/64
   * - Sustained traffic, two instances
     - 0.93 percent of 535 triggers dropped (5 DROP_SLOT, no DROP_DESC or DROP_DESC_ERR), and the upper end of the two-sided 95 percent Clopper-Pearson interval over both runs is 2.17 percent, so the target is not shown (Known issues). By seed (1 to 6, 8, 9) 0, 0, 0, 1.43, 1.32, 2.70, 2.04 and 0 percent, at most 4.2 percent on one instance (1 of 24). 530 records, none TRUNCATED, and 1,020,183 retriggers from 592 impacts at W = 2,048, P = 512 and HOLDOFF = 1,024, with a payload ring of 64 pages (256 KB) and 256 descriptors per instance: 40 impacts per instance on each of seeds 1 to 6 (``make traffic EVENTS=40 SEEDS="1 2 3 4 5 6" SLOW_SEEDS="7" SLOW_EVENTS=20``) and 28 on seeds 8 and 9 (``make traffic EVENTS=28 SEEDS="8 9" SLOW_SEEDS="7" SLOW_EVENTS=20``). Every trigger ended as one record or one counted drop, no record was out of timestamp order and no run hung. With 4 descriptors and a consumer that polls every 500,000 cycles (slow seed 7 of the second run, 20 impacts per instance) the descriptor ring filled: 33 triggers, 29 records and 4 DROP_DESC, every trigger one record or one counted drop, in order, and no hang. 6 impacts each at W = 1,024, 6 and 5 triggers, as many records and 0 drops, ``top_dual_sustained`` (its line of ``dv/tests.list`` run on the ``make traffic`` build, not through ``make test``). Both consumers stopped after the second impact until both rings of both instances were full, with 4 descriptors and 4 pages: 9 and 6 triggers, 6 and 5 records, 3 and 1 DROP_DESC, 3 TRUNCATED on each instance, every trigger one record or one counted drop and no hang after the consumers resumed, ``top_dual_stall`` (``make test``). The run at 2,000 triggers per instance had not finished (``make traffic``, Known issues)
     - fewer than 1 percent dropped
   * - Scrub sweep of every memory at the reset SCRUB_INTERVAL, ADC stopped
     - within 524,288 cycles, ``top_scrub_sweep`` (``make test``)
     - 2,000,000 cycles
   * - Scrub sweep of every memory at the reset SCRUB_INTERVAL under back-to-back events with payload backpressure, one flip in every word, observed every 2,048 cycles and on the cycle of each bound
     - every memory inside its bound: tree bank macros 524,288 cycles (bound 525,056); capture rings 63,488, swept by their own writes; tree root tables 6,144 and 16,384 (bound 16,384); the tree engine's feature vector 6,144 (16,384); trigger snapshot not given for this RTL (bound 8,192); descriptor buffers 6,144 and 8,192 (8,192); every other flop array (9/7 contexts, queues and samples, energy accumulators, feature state, 5/3 arrays, coder contexts, front-end state, payload FIFO, error log) 2,048, ``top_scrub_traffic`` (``make test``). A figure is the first scan that found no flipped word, and a memory passes when the scan on the cycle of its bound finds no flipped word. The run also requires the payload FIFO to pass its high-water mark.
     - 2,000,000 cycles, and DEPTH x SCRUB_INTERVAL, plus 768 on a macro, for each memory
   * - Upsets in the registers with check bits (capture packer, last samples, staging word and readout buffer, 5/3, 9/7, band energy and coder written flags, coder packer, record writer registers, payload length copies and descriptor room) under back-to-back events with payload backpressure
     - one flipped bit, data or check: every record bit-exact with the model, CE counted once and one log entry with the group's memory ID and address; two flipped bits in one entry: the record flagged WINDOW_UE and unclassified, UE counted once, and after two flipped bits in the payload start, end or length its start, length, payload and rebuilt window still exact (``top_staging_s4``, ``top_staging_s9``); one or two flipped length copies: the record unchanged and CE counted once; a flipped descriptor room copy: records and DROPS unchanged, TMR_FIX counted once per cycle; 20 tests ``top_staging_s1`` to ``s13`` and ``top_staging_count_s1`` to ``s7`` (``make test``). Two entries flipped at once, of one group, of two groups, or one entry once and another twice: counts, log entries and OVERFLOW as the counting rules give, every record bit-exact or flagged as expected, 20 tests ``top_staging_multi_s1`` to ``s20`` (``make test``)
     - a single flip leaves outputs unchanged and is counted, a double flip flags the record
   * - Upsets in the TMR control words of the lifting schedule, the feature unit and the tree engine, one flip of one or two bits per event in the phase that uses the word
     - every coefficient, payload word, vector entry and result bit-exact with the unit's reference, one ``tmr_fix`` pulse per flip and no hang: 11 flips of one bit and 62 of two in the schedule's eight words, the window length and slot control included (``dwt53_sched_single``, ``dwt53_sched_double``), 32 and 32 in the feature unit (``feature_tmr_single``, ``feature_tmr_double``), 119 and 120 in the tree engine (``tree_tmr_single``, ``tree_tmr_double``) (``make test``)
     - a single flip leaves outputs unchanged and is counted, a double flip flags the record, nothing hangs
   * - A readout held or misplaced by an upset, and a coder event whose end is lost
     - ``capture_guard``: 4 readouts with the ring responses of one macro held away, 4 with one flipped position bit and 4 held at W = 2,048 with an event queued behind them each ended with a flagged last sample, the queued ones at their start, with one report of ID 57 and one UE count each, and the event after each was bit-exact. 12 flips of one copy of a readout TMR word changed nothing and gave 12 ``tmr_fix`` pulses. ``rice_guard``: 6 events without their last coefficient ended with ``pay_ue`` and 6 stray codes between events were dropped, with one report of ID 59 and one UE count each, and the events between them were bit-exact. ``dwt97_level_upset``: 12 flipped level state bits, one per event after its last step, flagged 12 events with 12 reports of ID 58 and 12 UE counts (``make test``)
     - a single flip leaves outputs unchanged and is counted, a double flip flags the record, nothing hangs
   * - The pause rule between readouts, a run of one-word frames, and upsets in the readout's window field copies and pause word
     - ``capture_drain_hold``: 11 events, the oldest first frame at a start 3,995 frames, 61,290 checks of ``rd_pause`` between readouts. ``capture_short_frames``: both windows behind 3,500 one-word frames ended flagged on their age, each with one report of ID 57 address 2 and one UE count, and the events after them were exact. ``capture_field_copies``: 6 flips of a running slot's copies and 6 of a queued slot's copies each ended that slot's readout by the clear with one report and one UE count, 18 pause word flips gave 18 ``tmr_fix`` pulses, and 12 flips of a registered comparison each ended the readout with one report of ID 57 address 1 and one UE count (``make test``)
     - a window is never read after its ring has overwritten it, and a flip never changes a later event, the protocol, or holds the block
   * - Upsets in the capture's writer, poison table and ring write check bits and in the error queue's waiting reports
     - ``capture_check_bits``: 52 flips of a check bit, an inverted twin, a write check copy or a report word copy gave 52 ``tmr_fix`` pulses, and 4 flips of an idle write address gave none. 32 reads of words whose write check copy was flipped were flagged, every other read was exact, and no report, count or flagged span came (``scripts/run_tests.py``, line ``capture_check_bits``, commit 06f374d)
     - a single flip leaves outputs unchanged and is counted
   * - Upsets in the control registers, one flipped bit of one register per event at a random cycle, under back-to-back events with payload backpressure, 200 events on each of seeds 101 to 103
     - In a ``.ci/run`` on a clean clone of commit 06b7887, whose RTL is the current one, ``top_control_s1`` to ``_s4``, ``top_control_data_s1``, ``_s2``, the four front-end data lines, ``top_control_data_lift_a``, ``top_control_trigger_check``, the trigger settings lines (``top_control_trig_w``, ``_p``, ``_coinc_window``, ``_coinc_count``, ``_holdoff``, ``_w_s121``, ``_copy``, ``_pmin``), the four ``top_control_trig_lane_*`` lines, the 9/7 and slot level lines and every ``top_control_rd_*``, ``_rec_*`` and ``top_control_fe_errq`` line passed. Each passes with every record that differs from the model inside the scope of a flip that allows it, no silent difference and no hang. One run each. ``top_control_rec_check``, ``_rec_entry``, ``_rec_stage``, ``_rec_errq_stage`` and ``top_control_fe_errq`` flip one copy of the planner's check word, the kept entry check, the writer's and its error queue's stage words and the front end error queue's port word in each of 30 events at a random cycle, and each gave 30 TMR_FIX counts, no CE or UE and every record equal to the model
     - a single flip leaves outputs unchanged and is counted, a double flip flags the record, nothing hangs
   * - Upsets at random words of random memories and TMR words under back-to-back events with payload backpressure, after a flip in every word of every memory at the reset SCRUB_INTERVAL
     - 32 flips at SCRUB_INTERVAL 16: 29 single (22 in memories, 15 of them corrected and counted, 7 rewritten before any read, and 7 TMR words, each counted once in TMR_FIX) and 3 double (two in tree bank 0, each marking the bank BAD and followed by BANK_CLEAR and a reload, and one in the 5/3 output queue, counted in UE by the scrubber with no record of its batch flagged), every single-flipped word gone within its bound (slowest 32,256 cycles, bound 33,539 for a macro), 18 records, none differing from the model and none flagged after single flips only. Every memory swept within its bound at SCRUB_INTERVAL 256 under traffic, slowest 524,288 cycles. ``top_upsets_scale_s1`` (``make test``). ``make upsets`` was not run (Known issues)
     - a single flip leaves outputs unchanged and is counted, a double flip flags the record or marks the bank BAD and the event unclassified, never a silent wrong class, every memory swept within 2,000,000 cycles
   * - Reconfiguration under traffic: banks reloaded, thresholds, W and P changed by COMMIT every few records
     - 4 commits, none refused and none needing TRIG_EN cleared, 3 bank loads, 3 W changes (one applied while the event before it held its slot), 1 threshold and 3 P changes over 13 records, every record equal to the model and carrying the generation, W, P, bank and bank ID of its own set, STATUS.GENERATION equal to the applies counted. ``top_reconfig_scale_s1`` (``make test``). ``make reconfig`` was not run (Known issues)
     - every record carries its bank ID and is classified wholly by the old or the new set
   * - Line and branch coverage of ``rtl/*.v`` over every test, and the checkers' cover points
     - 99.7 percent of lines (3,742 of 3,755), 99.5 percent of branches (1,694 of 1,702), 29 of 29 cover points hit (``make test``, in the ``.ci/run`` on a clean clone of commit a9631e9)
     - 90 percent, every cover point
   * - CI run time
     - 51 minutes on 8 cores shared with layout, equivalence and netlist runs, with the mutant step failed on one row whose line had moved (``.ci/run`` on a clean clone of commit a9631e9, CI run time)
     - half an hour aimed at

Layout of units
---------------

Each unit is synthesized alone and laid out from ``syn/config.mk`` and ``syn/crs.sdc`` with ``clk`` at 15.625 ns, an uncertainty of 0.3 ns, and on every other port a maximum delay of 5.47 ns and a minimum delay of 0.8 ns (inputs) or 0.3 ns (outputs). Cells and area of synthesis come from ``make synth UNIT=...``, and the area of a unit with macros includes them. The routed cells (without fill cells and macros) and their area, the worst slack at each corner after detailed route with extracted parasitics and the router's DRC count come from ``make pnr UNIT=...``, and the equivalence result from ``make equiv UNIT=...``. Slacks are in ns and areas in um2. The rows of ``crs_front_end``, ``crs_trigger`` and ``crs_dwt_sched`` were run on commit 57ba541, and those of ``crs_timebase``, ``crs_rice`` and ``crs_tree_walker`` on commit c8e8021, and the RTL of these units has not changed since. The rows of ``crs_capture``, ``crs_record`` and ``crs_regfile`` (commit e4f5ca9) and of ``crs_dwt97``, ``crs_dwt53``, ``crs_feature`` and ``crs_tree`` (commit c8e8021) are of earlier RTL. These seven units changed later (the check pairs of the capture, the record writer's clear condition, the held front-end settings, and the TMR report ports of the error queues, the error log, the tree engine and the AXI writer) and were not laid out or proved equal again. Every net of every layout was routed. ``crs_tree_walker`` was laid out alone. The equivalence jobs ran with the synthesized netlist among their hints, and for the larger units the hint ladder ran out of its share and the proof came from the search.

.. list-table::
   :header-rows: 1
   :widths: 16 17 15 13 13 8 18

   * - Unit
     - Synthesis: cells (registers), area
     - Routed: cells, area
     - Setup slack slow, fast
     - Hold slack slow, fast
     - Router DRC
     - Equivalence
   * - ``crs_timebase``
     - 1,902 (176), 25,443
     - 2,366, 30,408
     - 2.38, 3.65
     - 0.60, 0.20
     - 0
     - equivalent
   * - ``crs_dwt_sched``
     - 1,386 (184), 20,756
     - 1,622, 23,063
     - 6.91, 8.66
     - 0.40, 0.20
     - 0
     - equivalent
   * - ``crs_front_end``
     - 71,849 (10,798), 1,112,495
     - 90,882, 1,325,330
     - 3.16, 3.85
     - 0.27, 0.15
     - 0
     - equivalent
   * - ``crs_rice``
     - 37,186 (4,922), 571,398
     - 45,815, 660,951
     - 4.24, 7.58
     - 0.30, 0.17
     - 0
     - equivalent
   * - ``crs_trigger``
     - 68,619 (9,835), 1,037,781
     - 86,061, 1,241,880
     - 2.99, 3.81
     - 0.29, 0.16
     - 0
     - equivalent
   * - ``crs_feature``
     - 83,688 (13,133), 1,349,543
     - 109,347, 1,620,940
     - 3.48, 4.00
     - 0.33, 0.16
     - 0
     - equivalent
   * - ``crs_dwt53``
     - 86,188 (12,667), 1,374,207
     - 114,578, 1,642,470
     - 4.91, 7.81
     - 0.32, 0.16
     - 0
     - equivalent
   * - ``crs_dwt97``
     - 228,345 (35,493), 3,698,198
     - 306,580, 4,483,530
     - 3.72, 7.45
     - 0.26, 0.15
     - 0
     - equivalent
   * - ``crs_regfile``
     - 91,915 (9,381), 1,244,141
     - 110,089, 1,447,730
     - 2.99, 3.82
     - 0.29, 0.18
     - 0
     - equivalent
   * - ``crs_record``
     - 115,902 (15,959), 1,793,732
     - 150,432, 2,138,100
     - 3.04, 3.83
     - 0.24, 0.16
     - 0
     - equivalent
   * - ``crs_capture``, with 8 macros
     - 95,196 (12,084), 5,340,866
     - 118,395, 1,654,010
     - 0.66, 3.63
     - 0.38, 0.10
     - 0
     - equivalent
   * - ``crs_tree``, with 8 macros
     - 86,475 (10,999), 5,207,604
     - 105,793, 1,480,090
     - 2.51, 3.64
     - 0.08, 0.11
     - 0
     - equivalent
   * - ``crs_tree_walker``, alone
     - 1,945 (333), 32,528
     - 2,720, 41,025
     - 1.82, 3.32
     - 0.47, 0.20
     - 0
     - equivalent

Known issues
------------

Each line is a failing test, a missed target, an unbuilt feature or a known weakness, with its reason.

* The control tests' register table names every flop of the elaborated ``crs_top`` that is neither a TMR copy nor a memory word (``CTL_UNCOVERED`` is 0, ``make control-table``). The registers of ``crs_ram_secded`` and ``crs_err_log`` are named relative to each module and expanded onto every instance, and a register that holds both checked control bits and data, such as the 5/3 output queue entries, is drawn field by field. The 9/7 engine's context write and output stages (``u_to_write``, ``u_to_out``) are drawn as parity-checked control state although 624 of their bits are data, so a flip of one of those bits in the control tests could give an unflagged difference in the event in flight that the test blames on control state. The control tests require every record that differs from the reference model to lie in the scope of a flip that allows it. A TMR copy flip, a single flip of a register with check bits, an outvoted lane flip and a flip of a control register without a check leave every record exact. A data register without a check, and a memory wrapper's read stage outside the front end, may change one record, that of the event whose window holds the flipped frame (front end, trigger, capture write address) or of an event between its trigger and its record (later units, for which the design description names no owner). A failed check may only flag the events in flight and the next trigger, widened for the trigger check and the capture writer as the interface specification (Errors) gives. The events in flight and the next trigger are the testbench's reading, not statements of the specification.
* The read stages of every ``crs_ram_secded`` are TMR words (``edac_stage``), after flips of the plain ``sc2_ce_reg`` of a flop array's scrub stage gave unflagged feature and descriptor differences in the control tests and a flip of ``s2_user_reg`` a hang. Unflagged differences seen in runs of the control tests on earlier RTL of this round (feature words after a parity flip of ``u_trigger.u_holdoff.line_skip_reg``, descriptor word 1 of two events with the time field 1,264 ticks off, and two descriptor differences with one trigger fewer than the model in ``top_control_s3``) were not reproduced by replays of the registers flipped near them (200 to 300 flips each) and were not traced. The final runs of ``top_control_s1`` to ``_s3`` gave none.
* ``top_control_s1`` to ``_s3`` count TMR_FIX 5 to 10 above the flipped TMR copies, because a flip of a correction pulse register counts once more. Parity rows check that UE grew, not which memory ID was logged.
* A flip of one compared trigger setting (the window length, pretrigger, coincidence window, coincidence count, hold-off or their copy) is found in its own cycle. The word then at the hit stage and the word in the next cycle are turned away, the candidate is cancelled without a count in CAND_EXPIRED or RETRIGGERS, the hold-off ends, UE is counted and ID 23 is logged. The control tests tell the model of a failed check in the port cycle after the flip, ahead of that cycle's word. ``top_control_trig_w``, ``_p``, ``_coinc_window``, ``_coinc_count``, ``_holdoff``, ``_w_s121`` and ``_copy`` and ``top_control_trigger_check`` pass. P = 0, for which the design description lets the second word through, cannot be set at the top level, because WINDOW takes P from 128 and ``top_control_trig_pmin`` finds a commit of P = 0 refused, so that case is run by no top-level test. ``top_control_trig_pmin`` passes (one run with ``scripts/run_tests.py``, seed 131): in all 18 cases UE grew by one, the log held one uncorrectable entry with ID 23 and address 0, RETRIGGERS and CAND_EXPIRED equalled the model's and every record lay in the scope of its flip. It flips just after a rising edge, as the control tests do.
* The hit stages of the trigger run in three lanes that meet at a bitwise majority (design description, Trigger). ``top_control_trig_lane_s1``, ``_s2``, ``_s3`` and ``_out`` flip one bit of one lane's word of stage 1, 2, 3 or of the hit stage in each of 30 events, and every record must equal the model. A lane that disagrees is outvoted without a count, so TMR_FIX and the UE count do not show these flips. The four lines pass on this RTL, each with 30 flips and every record equal to the model.
* No control test is set to flip the payload skid's UE word (``u_record.u_pay_fifo.u_skid_ue_word``), and which registers a seed draws changes with the register table. Its copies are flipped in ``record_tmr``, which requires every record exact and one TMR_FIX count per flip.
* On an earlier tree (commit fad2e8a), ``top_control_data_s1`` failed because a flip of bit 20 of the 9/7 engine's data register ``u_dwt97.u_path.u_lift_a.base2_reg`` at cycle 56397 changed the records of two events (triggers 6 and 7, the log2 ratio word 24 of both), where a data register may change only the event that holds its data. No path from that register to a second event was found in ``crs_dwt97_lift.v``, ``crs_dwt97_path.v`` and ``crs_dwt97.v``. The register holds the odd input of one slot for one cycle, so a flip changes the lifting results of that slot only, and they reach the slot's outputs, the context word of its channel and level and the level queue. The next event's first slot clears the written flags, so that event reads its contexts as zero until it writes them, and its level state starts empty, so it reads a queue entry only after its own push has been written. An event's last step comes by schedule frame W + 20 and its last context write 14 cycles later, well before the next first slot after frame W + 80. ``dwt97_data_flip`` flipped bit 20 in 16 events: the 4 mid-window flips changed their own events, the flips at an event's last and first steps and in the drain changed none, and every other event was bit-exact. ``top_control_data_lift_a`` flipped a random bit of the register in 60 events (bit 20 in four of them): 22 records differed from the model, each in the scope of its own flip, 36 flips changed nothing, 2 fell on dropped triggers, and no flip changed a second record. The old tree (commit fad2e8a) was rerun with ``top_control_data_s1`` cut to 12 events and gave the same two records, trigger 6 changed in four fields of word 24 and trigger 7 by 1 in its low field (f9a4 for f9a3). With that one flip left out and every draw the same, trigger 6 was equal to the model and trigger 7 differed by the same 1, so the flip changed only trigger 6. The judge put trigger 7 on it because it was the latest flip whose scope held trigger 7. The cause of trigger 7's difference on that tree was not traced, and the feature unit's band energy and ratio path was not read for it. On the final tree the seed of ``top_control_data_s1`` draws other registers and the test passes. Before the judge was scoped, single flips of the 5/3 read stages ``u_dwt53.u_level1.s2_data_reg`` and ``u_level24.s2_data_reg`` changed the payload of the event in the transform, which the design description allows for a read stage.
* The control test judges a record flagged when it carries an accepted flag with UNCLASSIFIED and class 15, even when its trigger fields differ from the model, so a lost trigger inside a span of FE_UE records after trigger check failures is seen only when the span ends (80 events later on seed 4103 before the model was told of compared-setting failures).
* Four fresh seeds each of ``top_control_s1`` (4101 to 4104) and ``top_control_data_s1`` (4201 to 4204) were run once on commit 5165a20. 4101, 4102, 4104, 4201, 4203 and 4204 passed with no silent difference and no hang. 4103 lost a trigger after a flip of ``u_trigger.coinc_window_reg`` that the model was not told of (the testbench now tells it) and is kept as ``top_control_s4``. 4202 read DESC_PROD wrong after a flip of the AXI4-Lite read data register, which is now a TMR word, and is kept as ``top_control_data_s2``, which since then draws no flip of the read data. On the final tree with the scoped judge, ``top_control_s1``, ``_s3``, ``top_control_data_s1`` and the four front-end data lines pass, and ``top_control_s2`` fails as below (one run each with ``scripts/run_tests.py``). Three more seeds of each, 4105 to 4107 of the control test with the trigger's registers and 4205 to 4207 of the data test, 200 events each, were run once on commit 6445daa and passed with no record outside a flip's scope, no silent difference and no hang, and none drew a flip of ``u_record.u_pay_fifo.skid_ue``. Being passes, they are not kept in the tests list.
* That the port tests of this round's mended cases (design review, Cases found at the ports) fail on the RTL before their mends rests on the design review's rows and, for the TRUNCATED flag, on the runs that listed ``top_early_end_next_exact`` and ``top_late_window_alone`` as known failures. They were not run again on the earlier RTL. The unit tests of the control-state mends flip copies of TMR words that the earlier RTL does not have, so no run shows them failing there.
* ``make control-table`` fails when a flop of the elaborated design is named in no table of the design description (a trial without ``late_start_reg`` in its table made the generator exit 1 naming the flop). A name in the description that matches no flop is only listed as not drawn, so a table that names registers the RTL no longer has still passes.
* The testbench draws every random number from one stream, which the memory model's stall and burst-latency draws share, and the number of burst-latency draws follows the block's AXI traffic. A change of the RTL, or a flip that changes a payload, therefore changes the ADC noise that follows for the same seed, and a register added to the design changes which register a control test's seed flips, so the counts of one seed cannot be compared across RTL versions.
* The front end's state arrays give their response as the bit-wise vote of three kept copies of the decoded word (design description, Memories and EDAC). A flip of one copy is outvoted and not counted, as in the front end's lanes, and the same bit flipped in two copies in one cycle passes the vote. No test flips two copies.
* The trigger's data registers (the frame times of the hit stages, the snapshot product and the held settings of the watchdog fill) are drawn only with ``+trigger``, and the data control test draws no trigger register, so no top-level data test flips them.
* A flip of one of the stage read flags of the 5/3 engine, the 9/7 engine or the coder (``s1_read_reg``, ``s2_read_reg``, ``s1_fetch_reg``, ``s1_context_reg`` and their stage 2 copies) ends the event flagged by the stage parity, where a flip of the memory wrappers' read-stage copies that they replace in the datapath is corrected. Runs that flip only four of these flags for 20 events each passed. No assertion compares the flags with the wrappers' response bits.
* ``top_error_burst`` checks the memory counts against the counting rule of the interface specification (Errors), not one count per flipped word. For the ring and tree bank macros the testbench watches each flipped word at the macro's port, against its value before the flips or as last written, and counts the reads that return it with one or two flipped bits. CE and UE must equal those reads, every flipped word must be found at least once, a single flip may be found again only by its user reads and by one rescan read, and a double flip by its user reads and at most as many rescans as the block's single flips had user reads. So its expected CE and UE come from the reads that the design issued, judged against the testbench's own copy of each word, and not from the reference model. It tells a rescan read from another scrub read only because SCRUB_EN is 0. The 5/3 context array keeps one count per word, which rests on the test's set-up (scrubber off, each context read once before its rewrite).
* The macro rescan counts a corrected word once more when that word's own correction marked its block, as the interface specification (Errors) states. Suppressing only that count would need state per word rather than per block, so no such rule was added.
* ``top_wd_snapshot_pad``, ``_mid`` and ``_both`` run the pinned front end, so every mean square stays at its floor and the end of mean-square freezing at the watchdog close does not show in their records.
* A FILTER, MS_MIN or GAIN write that changes the shadow set while a word is still undecided decides that word for its old settings. Such a write can reach the front end only while no commit is pending, because one accepted while a commit is pending is held in the register file until the commit is applied or refused, and then reaches it with ``shadow_write`` in that cycle (``regfile_commit_hold`` at the register file's ports, ``top_fe_pending_write``, ``_filter``, ``_ms_min``, ``_early`` and ``top_fe_changed_write`` at the block's ports). A write that leaves the value as it is has no effect (``regfile_shadow_write``).
* A FILTER or MS_MIN change at a boundary where a channel repeats within 9 cycles, in frames of fewer than eight words after tag errors or a watchdog close, gives the first counted frame a high-pass or mean-square state continued under the applied set from the frame before it (design description, Front end). ``front_end_boundary_settings`` fails at 51 of its 272 boundaries, all in frames of 1 to 7 words. A GAIN change is exact at every frame length. At the ports the same fault shows at a boundary made by an expired candidate or an ended capture, where ``top_expire_commit_sweep`` and ``top_capture_end_commit_sweep`` fail in every round with frame X, or frames X - 1 to X + 1, of 1 to 7 words, and pass with 8 words or more. The first difference is a sample of frame X + 1 in the probe record, for example channel 0 at -1724 where the model gives -1570 (frame X of 7 words, expired candidate). An exact mend needs one alternative per place where the boundary can still fall ahead of a word, which at the high-pass stage is floor(7 / L) + 2 versions for frames of L words (9 for one-word frames, 3 for 4 to 7 words). From unit syntheses of the high-pass, rounding and mean-square blocks (``make synth UNIT=...``), the extra blocks alone for one-word frames add about 19,400 cells over the three lanes, 27 percent of ``crs_front_end``, before their stage registers, gain multipliers, selects and a state array of about twice the width, and the capture would need up to six sample versions in its decide stages. Recomputing a channel's words once the earlier word is decided would need up to eight high-pass steps in one cycle on the front end's critical loop. No mend was built.
* The front end's unit testbench holds ``settings_lag`` at 0, so the decision rule with a lag open (age at most 8 - ``settings_lag``) and ``settings_hold`` are not driven in unit tests. The capture unit testbench ties the decisions low, so the capture's per-stage decide stages run only in top-level tests.
* The capture's delay words of the conditioning under both settings load the channel and end mask cleared while ``fe_valid`` is low, because both come from unreset front-end registers, and without that their unknowns from power-up reached TMR_FIX and the writer check in the netlist run from X. ``fe_sample`` and ``fe_ms`` are taken from each lane's own copy of its stages' decisions.
* The alternative of the word at stage 9 is taken from ``cfg_apply`` and ``settings_lag`` in the apply cycle itself, for its mean-square write and the capture's last open stage, picked after the lanes' vote.
* The apply at a boundary made by a qualifying word is tested at the ports in frames of 16 words, with frame n cut to 1 to 15 words and with frames n - 1 to n + 1 cut together to 1 to 3 words, and with one write of the shadow set per round, made before the COMMIT (``top_fe_*``). Threshold and bank changes are not made at such a boundary. FILTER and MS_MIN changes in frames of 16 words match the model at every qualifying channel that was run on the RTL of commit e7963c4 (``top_fe_filter_sweep``, ``top_fe_ms_min_sweep``). With frame n cut to one to seven words, or with three short frames in a row, the probe window differs from the model from frame n + 1 on, while frames n of 8 to 15 words match (``top_fe_filter_cut``, a known failure).
* ``top_fe_ms_min_sweep`` and ``top_fe_filter_cut`` take the sine's mean square to lie between their two MS_MIN values, as worked out from the conditioning rules. The tests read no mean square, so this is not checked.
* ``dwt97_dense`` fails in the event-driven simulator (its run target in ``tools/``), because the 9/7 unit testbench finds no flop array for its upset hooks there. It passes in Verilator.

* ``crs_top`` misses 64 MHz at the slow corner in synthesis (``make synth``, commit 06b7887): -0.40 ns of worst setup slack and -3.06 ns of TNS over 14 endpoints by ideal clocks before repair, while the estimate of its own layout meets the clock with +0.14 ns (1,026,905 cells, 139,931 registers). The failing endpoints are the record writer's error queue waiting word (-0.40 ns, three copies) and its port word (-0.03 ns, three copies), the time base's time word (-0.37 ns, three copies), the planner's burst parity (-0.20 ns), the capture readout's track parity pair from ``fseq_after_reg`` (-0.20 and -0.18 ns), the tree engine's ``check_reg`` (-0.11 ns) and the poison table's inverted parity twin (-0.01 ns). Whole-design runs of nearly the same RTL have differed by more than 1 ns in the units outside the front end.
* ``crs_top`` was not laid out as a whole. Every unit is laid out with the same port budgets (a maximum of 35 percent of the period on each side), not with the delays of the units around it, so a unit that passes alone does not show that the paths between units meet 64 MHz.
* Synthesized alone by ideal clocks (``make synth UNIT=...``), ``crs_capture`` misses setup at ``u_readout.slot_ws_next_reg`` from the input ``slot_info``, by 0.85 ns without the readout's and the writer's check pairs and by 0.70 and 0.89 ns with each added alone (the RTL with both was not synthesized alone), ``crs_trigger`` by 0.78 ns (TNS -3.66 ns), and ``crs_timebase`` by 0.05 ns at the output ``time_frame``. ``crs_tree`` missed by 0.16 ns at ``check_reg`` before its report port became a TMR word and met the clock with +0.56 ns after. These failing paths start or end at a port, whose budget is 35 percent of the period. The layouts of ``crs_tree`` and ``crs_timebase`` meet the clock (Layout of units). The layouts in that table of ``crs_capture``, ``crs_record``, ``crs_regfile``, ``crs_dwt97``, ``crs_dwt53``, ``crs_feature`` and ``crs_tree`` are of earlier RTL, and none of these units has been laid out or proved equal on its current RTL. ``crs_front_end``, ``crs_trigger`` and ``crs_dwt_sched`` were laid out and proved equal on commit 57ba541, whose RTL of them is the current one.
* The layout of ``crs_tree`` keeps 0.08 ns of hold slack at the slow corner, on the path from the input ``fv_data[11]`` to a word of ``u_store`` (``make pnr UNIT=crs_tree``).
* The layouts' hold repair uses a margin of 0.2 ns and added 50,622 buffers in ``crs_dwt97``, 22,701 in ``crs_record`` and 9,786 in ``crs_tree`` (``make pnr UNIT=...``). The counts of the other units were not recorded. The final hold slack at the fast corner is below that margin in every unit, 0.11 ns at the least, and never negative.
* Use case 4's drop rate is not shown below 1 percent. ``make traffic`` counted 5 drops (all DROP_SLOT) in 535 triggers, 0.93 percent, over its two runs (Measured results), and the upper end of the two-sided 95 percent Clopper-Pearson interval is 2.17 percent over both runs, from the script's bound (2.34 and 5.39 percent for the runs alone). Four of the eight seeds dropped more than 1 percent. An upper end below 1 percent needs at least 368 triggers with no drop, or about 1,450 triggers at a true rate of 0.5 percent. The two runs took about 50 minutes on two simulation jobs, at 12 to 21 s of wall time per impact pair on a loaded machine, and a run of 2,000 triggers per instance has not finished (``make traffic``).
* Log2 ratios of bands whose coefficients are a few tenths of an LSB can miss 1/64. On one channel against the float64 9/7, the reference model's arithmetic misses in 0.83 percent of 3-LSB noise windows at W = 256 (worst 0.029) and 0.03 percent at W = 512 (worst 0.019), in 10.6 and 32.8 percent of the positions of a 30- and a 20-LSB spike at W = 256 (worst 0.43, A5 of a spike at the window edge), and in 1.6 to 6.0 percent of noise-free decaying slow waves of 10 to 300 LSB (worst 0.076, D5 at W = 512) (``make model-noise``). Float lifting with the 16-bit constants stays within 0.014 on the same inputs, and the ``fine`` values squared and logged in float64 miss about as often as the entries, so the error comes from the 9 fraction bits of the 26-bit lifting path and the 7 fraction bits of the ``fine`` values, not from the energy sums or the log2 unit. One more ``fine`` bit would need energy lanes wider than 16 bits. ``feature_energy_noise`` passes with little margin (0.0152 against 0.0156, D5 of one 3-LSB noise channel at W = 256), and no test drives a spike or a slow wave on one channel alone.
* The 9/7 engine holds 22,656 bits of SECDED flop arrays by its design description (the unit testbench counts 13,152 bits in the eight arrays it finds), more on its own than the storage budget of about 20 Kbit for all flop arrays. The queues are deep because the lowest-level-first drain rule lets up to six lows wait at levels 3 to 5. A rule that drains the highest level first, and takes a low only from the second frame after its push, needs at most three and ends by frame W + 24 in a simulation of the step rule. It changes the step rule and was not built.
* One file is past the house guide of about 600 lines of logic, counted as lines that are neither blank nor comments: ``crs_top.v`` (759, instance wiring only). It is not split, because every unit connects to the register file and its error and count inputs. A sub-top of related units (the time base, front end and trigger, the feature unit, tree engine and record writer, or the register file and record writer) would take off no more than about 70 of its 752 lines of logic, as counted from the nets that each group keeps inside and the ports of its instance, and the groups that would take off 150 lines or more join unrelated units. The front end's mean-square update is in ``crs_front_end_mean_square.v`` (86) and its error report queue in ``crs_front_end_errq.v``, which leaves ``crs_front_end.v`` at 575.

* ``make full``, ``make traffic`` at its default size, ``make upsets`` and ``make reconfig`` have not run to their end on this RTL, so class agreement and decision latency over the 20,000 events are not measured on the RTL, and the figures of use cases 5 and 6 come from the short runs ``top_upsets_scale_s1`` and ``top_reconfig_scale_s1`` only.
* ``make gate-test UNIT=crs_timebase`` passed ``timebase_s1`` and ``timebase_s2`` on the routed ``crs_timebase`` of commit d27dd60 from X, and was not run on the routed units of the final RTL. ``make gate-top`` ran on the synthesized ``crs_top`` of commit e4f5ca9 (964,271 cells), not on a routed netlist, in 13 to 2,425 s of wall-clock time and at most 2.2 GB each, on a machine shared with other runs. ``generated`` skipped one record as overwritten or incomplete. Each netlist flip holds the copy's register output at the flipped value until the falling edge after the next rising edge, and the bound checkers of ``crs_tmr_word`` are not applied on the netlist.
* The sweep time of the threshold snapshot, two arrays of 16 words (one per slot), is not given (``top_scrub_traffic``).
* No test ran on a routed netlist of ``crs_top``, and no run used timing (SDF) or a random start state. The kit's DRC and LVS decks were not run on any layout, and ``syn/check_pnr.py`` does not check antenna violations, of which the router reported none.
* The SRAM read plus SECDED decode fits the fixed two-cycle latency with +1.51 ns at the slow corner, from a timing run of the synthesized netlist outside the make targets, and no make target repeats that figure.
* A stall seed of ``make traffic`` needs enough impacts after STALL_AFTER to fill 16 descriptors and the payload ring on both instances. A check run with 25 impacts per instance (``scripts/shard_run.py --mode traffic --events 25 --seeds "" --stall-seeds 3``) failed because instance 2 had neither TRUNCATED nor DROP_DESC when its last impact had rung out, and a stall seed at the default 100 impacts was not run.
* Seeds other than 1 of the upset scale scenario were not run on this RTL. On the last build they ran on, seeds 5 (bank 1 reload writes after a BAD bank got OKAY where SLVERR was expected) and 9 (events 29 to 38 flagged after front-end flips, and the batch check of single flips failed) of ``+sweep=0 +events=64`` failed for causes not traced.

* The report address registers of the 5/3 engine, the coder, the 9/7 engine and the band energy pass that are held one cycle (``stage_group_reg``, ``flags_group_reg``, ``guard_addr_reg``, ``flag_report_addr_reg``) have no check bits. A flip misaddresses one log entry and changes no count or record.
* The error report words of the tree (``g_hold[*].u_report``, ``u_port``) and the B queue's response addresses of the AXI writer (``g_bq[*].u_addr``) are flipped only in tests that do not compare the report or AXI_ERR_ADDR that they carry with an unflipped run. ``tree_window_single`` and ``_double`` flip them while a report waits and check the fix count and that every planted error is logged, and ``record_tmr`` checks the fix count and every record with no error response on the bus. That these flips leave the reported address unchanged rests on the vote of ``crs_tmr_word``, which ``errq_flips_*`` exercise in the other queues.
* The trigger's held memory report (``u_trigger.mem_hold_ue_reg``, ``mem_hold_addr_reg``) is plain. A flip misaddresses one log entry or changes its UE bit.
* The trigger's checked groups are checked in every cycle, also while they decide nothing: the candidate's fields and state (``cand_fields_parity_reg``, ``cand_state_parity_reg``) while no candidate is open, the hold-off's fields (``u_holdoff.hold_parity_reg``, ``count_parity_reg``) while no hold-off runs, and the error history (``u_history.history_parity_reg``, ``ue_span_reg``). Their check bits are single. A flip of a check bit alone, or of a field that is not live, fails the trigger check, which restarts the P frames of hold-off and opens a 32-frame FE_UE span, so an impact in those frames is lost and a later sound record can come out flagged. The bits that decide (``cand_open_reg``, ``hold_valid_reg``, ``drop_reg``, ``lag_reg``, ``skip_reg``, ``line_skip_reg``, ``settle_reg``) carry parity, not TMR, so one flip of them costs the same. This was found by reading the RTL. A change that checks each group only while it is live and keeps every check bit with an inverted twin passed the trigger's unit tests, but it made ``crs_trigger`` synthesized alone 0.08 ns slower on a path it does not touch, and the control tests tell the model of a failed check for every flip of such a group, which that change would contradict, so it was not taken.
* Every unit's control check feeds one event clear (``crs_top``), which ends every reserved event that is not complete. A lone flip of a check bit of the tree walker, the 5/3 engine or the coder while an event waits behind another therefore ends both events ABORTED, although only one of them used the register. The readout's, the capture writer's and the poison table's check bits are kept in pairs and fail only on a flip of the data, but the other units' check bits are single. This was found by reading the RTL, and no test flips a check bit with two events reserved.
* ``time_sync`` passes three synchronizers voted two of three and kept apart by synthesis. A flip of one is outvoted and not counted, because the three can also differ for a cycle at a real edge (``timebase_s1``, ``timebase_s2``, 300 synchronizer flips each).
* The front end's conditioning and mean-square update run in three lanes voted bit by bit at the state writes and the outputs. An outvoted lane flip and a corrected input line entry are counted neither in TMR_FIX nor in CE, so their upsets leave no trace in the counters, and the same bit flipped in two lanes within one pass is not corrected.

* Parity finds an odd number of flipped bits in a group, not an even one. Outside the record writer, a flip in a checked group between events makes an event clear and a UE count, so a sound event can come out ABORTED (flagged, never silent). The record writer's checks make the clear only while the planner runs for an event that the clear ends (design description, Record writer).
* A planner check that fails while the planner runs makes the event clear of the interface specification (Control state), which ends every event that holds a reservation and is not complete. A later event whose readout has already started therefore comes out ABORTED with the planned event, although it has not read the planner's registers. This was found by reading the RTL, and no test puts a second reserved event beside such a flip.
* Every check bit of the capture readout is kept in a pair with an inverted twin, and its registered comparisons with two inverted copies. A check failure in the same cycle as a flip of one register of its pair acts on nothing, and a pad parity failed on purpose after a flipped window copy is written again from the pad when one register of its pair flips. Each takes two upsets. This was found by reading the RTL. ``capture_result_flips`` reaches the later push mark only with window fields given a cycle after the push, and whether the trigger ever gives them that late was not examined. The ``top_control_rd_*`` lines flip at a random cycle, so most of their flips land where the register decides nothing.
* The readout position carries one parity bit, and the 9/7 level state one per level and one over the stored flag and W, so two flips in one group within a cycle pass unseen. A flip of the readout position between readouts is neither found nor counted, and it cannot reach a record because the position is loaded at each start, except ``written_seq_reg``, which the next frame group's write overwrites. A flip of the 9/7 level state between events flags the next event although that event's first slot clears the state. ``dwt97_level_upset`` flips only a queue head or tail after the event's last step, so no test flips the state while it steps.
* The record writer's registers formed again every cycle (the planner's page, address and room registers, 205 bits, and the descriptor entry, base and address, 72 bits) carry parity by field, formed from the next value and checked every cycle, with ID 63 address 1 on every failure and an event clear only as the design description gives (Record writer) (``record_guard_check_room``, ``_burst``, ``_desc``, ``_base``, ``_between``). The top-level tests were not run on this form of the clear condition. ``top_smoke`` and ``top_control_s1`` passed on commit 7bc5ab2, in which a burst group failure cleared only while a payload burst was requested, and a control run with ``+register=u_record.u_plan.room_left_reg`` (30 events, seed 165) on that commit ended each of its 30 events ABORTED with one UE count each, no record outside a flip's scope and no hang. A run with ``+register=u_record.desc_addr_reg`` (30 events, seed 166) on that commit, whose descriptor address check already made no clear, gave 28 records equal to the model, 2 flips on dropped triggers, UE 30 and no ABORTED record. Two flips in one parity field in one cycle pass unseen, and no test shows that the decision hold after a failed room check is needed (Mutants, deliberate test bugs).
* A flagged record's payload start and length come from the planner's TMR span words through ``u_record.u_plan.span_pick_reg`` and ``span_word_reg``, which carry parity per stage. A stage that fails its check holds word 4 of every record, not only of flagged records, for up to two cycles. No top-level test injects a flip there.
* The payload length waits one cycle in three copies between its subtraction and its encode, for timing. Copies that disagree are counted and the length is formed again once, and then voted, but the same bit flipped in all three copies within that one cycle, or in two copies at both encodes, reaches the record with good check bits and no flag. The copies stay apart by the kept hierarchy of ``crs_copy_reg``, which ``make synth`` checks in the netlist.
* The register of every TMR copy carries the ``keep`` attribute, because synthesis merged the parity register of a one-bit copy into its data register, inverted, in 21 of the trigger's one-bit words, which outvotes a double flip to the wrong value. ``make synth`` fails when any register of a TMR copy is merged or removed. The trigger's compared settings and their copy are kept the same way. No netlist upset run shows the two-flip case.
* The register file checks the shadow set's limits from the value that each shadow word takes next. A voted shadow word that changes without a write, which takes two flipped copies of one word, reaches the held check a cycle late. The held check is a TMR word whose corrections are counted with the commit word's, so one flip in each of them in one cycle counts once.
* The trigger's slot words, the capture's words, the coder's guard, the record writer's words, the schedule's words, the feature unit's words and the tree engine's words each send one ``fix`` line to the register file, so upsets corrected in the same cycle in two words of one of these units count once in TMR_FIX.
* The capture readout's window field copies (``u_capture.u_readout.slot_ws_reg``, ``slot_ws_next_reg``, ``slot_w_reg``) are compared with the voted fields in every cycle, and a difference while the slot is queued or read ends that slot's readout flagged, also when the flip decided nothing. A flip of the queued slot's copy can also decide one pause of the running readout, which then sends one sample under ``pay_hwm`` or pauses one cycle, and that record is unchanged. ``capture_field_copies`` does not flip a copy in the cycle of a start, so the start comparison (ID 57 address 1) is run by no test.
* The readout's registered comparisons are exact only while a queued slot's window fields do not change, which holds because the trigger writes them at the take alone. The capture checker asserts this (``a_queued_window``), asserts that a copy that differs from them is found in the next cycle (``a_copy_found``, ``a_copy_found_1``) and compares every registered comparison with the same comparison made from the registers of its cycle (``a_pad_beyond``, ``a_pad_at``, ``a_pad_ready``, ``a_group_ready``). A cycle in which the readout position fails its parity or a registered comparison differs from its inverted copy is left out of the last four, because ``capture_guard`` and ``capture_field_copies`` flip these bits and the readout then ends. No test is known to reach a pad set on the slot being read at a frame whose position against the pad then differs, so that case is checked only by these assertions. The capture checker is bound only in the capture unit testbench (``dv/unit/capture/files.f``), so these assertions run in ``capture_*`` and in no top-level test.
* The readout's bound (``32 * W`` cycles in which the readout is neither paused nor waiting for an unwritten frame) does not run while the readout waits for the writer. A readout held by an upset in that state while the ADC is silent, with WATCHDOG at 0, is not ended until the ADC delivers the frame. A held readout at W = 2,048 (65,536 counted cycles, about 4,096 frames) ends on the age of its next frame at 4,064 frames instead, and an event queued behind it whose first frame is older than that frame has then aged past the limit and ends at its start on the age test, so one upset can flag two records. The most counted cycles beyond ``16 * W`` seen in ordinary traffic were 815 (``capture_s1``, ``capture_hwm``, ``capture_wrap``), and the bound was set from that figure and from reading the readout, not from a proof.
* The feature unit's collect state and the lifting schedule wait for the readout's last sample with no bound of their own. Their end comes from the readout's bound (``capture_guard``), and the record writer's progress guard ends any event whose record is not written 4,096 frames after its window closed plus 8,192 cycles in which the interconnect does not hold the writer, and clears the units between the readout and the record writer (interface specification, Control state).
* The coder's end guard acts 255 cycles after the schedule's last slot, or after the coder has become busy outside an event. It relies on the readout waiting for ``rice_idle`` before the next event, so that stray bits are dropped before the next event's first code. The record writer's own wait for an event's end was not examined.
* When the readout ends an event before a channel's first sample, the feature unit sends that channel's state word as the previous event left it, so the vector of the ended event, which is flagged WINDOW_UE and unclassified, carries the previous event's peak, arrival and clip values for that channel. No later event is affected. This was found by reading the RTL, and no test checks the feature words of an early-ended event.
* The reference model takes the TRIG_EN of a CTRL write from the cycle in which the write is accepted, while the interface specification (Events) gives it for the words that reach the ADC port from 22 cycles before that cycle. A hit of a word in those cycles can therefore open or qualify a candidate in the model and not in the DUT, or the reverse. ``top_apply_trig_en`` keeps hits away from its CTRL writes.
* In the port tests of boundaries made by an expired candidate, an ended capture and the watchdog (``top_expire_commit_*``, ``top_capture_end_commit_*``, ``top_wd_commit_*``) every mean square stays at its floor under both settings, so an MS_SHIFT or MS_MIN change made one frame late shows in no record, and MS_MIN can reach a record only through the probe trigger's threshold products. HP_SHIFT and GAIN show in the payload of frame X + 1.
* No test puts ringing at the P-th frame after an apply made by a DROP_DESC, whose span of 25 cycles from the drop was set by reading the RTL and the model.
* Three or more flipped bits in one entry of a staging register can be miscorrected, as in the memories. The staging tests flip at most two bits of one entry, and at most two entries at once. ``top_staging_multi_*`` flip two entries of the packer, the readout buffer, the coder, level-1 5/3, 9/7 and band energy flags, the payload skid buffer, the feature word assembly, the tree scores and the payload start and length, but no pair in the last samples, the staging word, the descriptor skid buffer or the class, flags and margin of the tree result, and the 5/3 flag pairs stay inside level 1 because the design description does not say whether a slot checks the flags of other levels. A payload skid pair is taken as live when the earlier entry's word leaves on the AXI W channel after the flips, which holds because the skid buffer is a queue. ``record_respair`` flips both fields of one held tree result write in the record writer's unit test.
* A flip in a staging register that is overwritten before its check, for example a packer lane after its word was written, is neither corrected nor counted, and cannot reach a record. Some upsets count more than once by the counting rules of the design description: a packer lane in error at both ring writes of a watchdog close, a last sample in error at every ring write that holds a fill copied from it, and an uncorrectable readout sample at every padded frame that repeats it.
* Features in error in one feature word of the record writer count once for the word, as the design description gives, so two upsets in features of one word give one count, while two upsets in the fields of one held tree result write give two.
* A watchdog close writes the lanes that no frame of the group has reached with the previous group's samples, and the ring write checks them, so an upset there is counted and a double flip poisons the word and flags a window that never reads that sample.
* The record writer's error queue keeps one latest address per memory and forwards uncorrectable reports first, so a waiting corrected report of the record registers can be logged after a later uncorrectable report and with that report's address.
* Two poisoned ring words in one macro within 4,104 frames make every read of that macro uncorrectable until the words are rewritten. This is conservative, never silent.
* A flip of one of the two copies of a ring write's check (``write_poisoned_reg``, ``write_clean_reg``) cannot be told from a poisoned write, so the word is entered in the poison table and flags the windows that read it until it is written again. While the macro already holds a poisoned word, that entry overflows the table as above.
* The capture's ring write check addresses (``u_capture.write_addr_reg``, 88 bits) have no check. A flip in the cycle in which a ring write check finds an error misaddresses that report. This was found by reading the RTL.
* ``capture_check_bits`` flips the staging reports' TMR word at a random cycle, mostly while no staging report waits.
* A flop array's scrub report that comes in the same cycle as a user read's report of the same array is counted and sets OVERFLOW but is not logged, because the array's error port carries one report a cycle. While a walk re-reads one uncorrectable feature word for about 600 cycles, the scrubber's findings in that array are therefore missing from the log. The sweep and its write-backs do not wait (``edac_s1``, ``edac_s2``). No top-level test drives such a run.
* A user read's correction of a macro that finds both write-back registers holding corrections of other words marks its block of 64 words, and the scrubber rescans marked blocks in cycles that the sweep does not want, so no correction is dropped on either backend (design description, Memories and EDAC, ``edac_fix_burst``). The rescan's three TMR words add about 1,700 cells and 186 registers per macro (``make synth UNIT=crs_capture`` and ``UNIT=crs_tree``, 8 macros each). A macro's rescan reads run also while SCRUB_EN is 0, and each counts and logs a word that a user read already counted.
* The interface specification's 768 extra cycles of a macro's sweep equal three tick intervals at the reset SCRUB_INTERVAL, and the design description loses credits when a macro's port is busy for three tick intervals, so the stated macro bound may not hold at a SCRUB_INTERVAL of 16 under traffic. One run of the upset scale test (seed 2, ``+sweep=0 +events=64``) held a ring macro word flipped twice (word 1605 of ring macro 2) at its bound of 2048 x 16 + 768 + 3 cycles with no UE counted and no log entry, and the case was not reproduced.
* A word that stays uncorrectable is counted in UE again at every read of it, user or scrubber, until it is rewritten, as the interface specification states. At a short SCRUB_INTERVAL one upset can therefore count many UE and fill the error log (13 double flips gave 124 UE counts at a scrub tick every cycle in ``dwt97_upset_double``).
* A 5/3 context word flipped between its read and its rewrite in the same slot is overwritten before any read finds it, so it is never counted. ``top_error_burst`` flips those words during an ADC gap.
* The bound checker's assertion that no energy lane reaches its rail is not gated on an event whose 9/7 reads found an uncorrectable word, so a double flip that drives a 9/7 intermediate far out of range could fire it in an upset run although the event is correctly flagged. No run has fired it.

* The trigger's own unit test uses a cycle model written with the RTL. The independent checks are ``acquire_*`` and the top-level tests.
* Untested by any run: a hit in the frame just before the first captured frame when two frame starts reach the trigger within four cycles of capture start, and the one-cycle delay of the voted window, coincidence, hold-off and HP_SHIFT settings into the trigger, which the P-frame hold-off after an apply is argued to hide.
* The reference model accepts either record (BANK_UE or NO_BANK) while it cannot tell whether a walk or the scrubber found a bank's uncorrectable word first, bank window reads are not fed to it, and its scrub deadline uses the SCRUB_INTERVAL in force at the flip.
* The reference model gives a slot to a trigger whose slot is released up to 25 cycles after the qualifying word was at the ADC port, which is the DUT's decision cycle as measured in ``top_scrub_traffic_late`` (event 56 of seed 31, released 25 cycles after its word). Only that one case was measured. The testbench still accepts either outcome when the release comes within 64 cycles, but a DUT that decided otherwise inside that range would leave the model's mean squares unfrozen and show as later record mismatches. A channel whose next word came in the cycles between the trigger and the release had its hit decided on the unfrozen mean square, which the model does not correct.
* The reference model applies the age rules of the interface specification (Errors) from a readout start that it bounds by the trigger decision and by the slot release of the event ahead. The slack of 16 cycles after the decision and 64 cycles after a release is the model's own, not the specification's. Where the bounds straddle a limit it accepts either outcome, which it did for the queued windows of ``top_queued_age_drain``, ``top_queued_age_coder``, ``top_queued_age_bursts`` and ``top_one_word_next_exact``, and there the tests' own checks decide. The payload of a readout ended by an age test is not compared with the model, only its start, flags and class. No port test makes the feature pass the stage that holds the next readout's start, and no variant of the second trigger's threshold snapshot was written.
* The top-level tests of the progress guard and the event clear (``top_guard_*``, ``top_clear_*``) cover the design review's cases 1 (silent ADC only), 3 and 14 and a held tree result or payload with and without a second event. ``top_clear_span``, ``_planned``, ``_axi_pending``, ``_flip``, ``_queue``, ``_desc_fields`` and ``top_guard_streaming``, ``_slot_reuse``, ``_noreserve`` and ``_complete`` cover its cases 4 to 12 and 14 as the design review gives them, with a descriptor held on the bus instead of a fire during its stream (case 7), no drop with the other slot reserved (case 11) and a whole lost vector instead of one cut in its middle (case 12). The legal-wait test runs the silent-ADC case only, at W = 256 with 20 percent ADC gaps.
* The front-end flips with the ADC running (``+traffic``) tell the model of the flip just before the channel's word reaches the ADC port and flip the state word 12 words later. This relies on the design description's 16-cycle input line and its trigger decision 25 cycles after the port, which put the channel's previous state write before the flip and its next state read after it. A design whose state pipeline differed would show as a record mismatch, not as a wrong restart.
* The TMR words of the schedule, the feature unit and the tree engine are flipped at the top level only as ``top_upset_arrays`` and ``_s1`` to ``_s3`` flip every TMR copy, one bit of one copy at a time at random cycles while ten events pass, with TMR_FIX and every record checked. Those flips are not timed to the phase that uses each word, and no top-level test flips two copies of one of these words. The unit tests flip one bit, or two bits in one copy or in two copies, once per event in the phase that uses the word.
* The 9/7 checker has no cover point of a ``c97_done`` without a last slot. Since the 9/7 control pipeline became TMR words no single flip makes one, and no test flips two copies of one of its stage words, so the cover point could no longer be hit and was taken out. The feature unit's handling of a stray or late ``c97_done`` is driven at its own input (``feature_energy_*``).
* ``netlist_upset`` flips one copy of seven TMR words and one bit of one ring macro word, so the netlist run shows no double flip, and it runs with one seed only.
* The queue upset tests take the word to flip from writes seen by a test over two cycles, which looks at every other cycle only. A memory written at a fixed even interval can therefore have whole events whose writes no flip reaches, and which words are flipped is biased. The descriptor buffers, whose feature words are written every fourth cycle, are watched on every cycle, and the other memories' tests keep the two-cycle test.
* The queue upset tests bound CE and UE instead of giving exact counts, because the scrubber may read a flipped word before or after its user and a word that stays uncorrectable is counted at every read until it is rewritten. Scrub reads are not seen at a wrapper's ports, so the UE bound assumes one scrub read of a word per sweep, at most three intervals early.
* ``top_scrub_traffic`` scans every 2,048 cycles and on the cycle of each memory's bound, so a memory that clears late fails, but the clear time of each flipped word is not measured exactly. No run has shown the scan at the bound fail.
* ``top_upsets_scale_s1`` checks CE, UE and TMR_FIX per batch of up to eight flips, not per flip. CE is only bounded from below by the corrected words, because a flipped word that its memory rewrites before any read is never counted, as the interface specification allows, and a word read by a user and by the scrubber before its write-back counts twice. A double flip counts as flagged when its batch gave a flagged record or a BAD bank, so the figure does not tie each flagged record to its flip.
* The upset scale run never flips two bits in the error log, because a read of an uncorrectable entry gets SLVERR and the testbench's log reader takes that as a failure. Double flips outside the front end and the tree banks are not told to the model, which then compares a record that the DUT flagged without its class and feature entries, so a flag that the DUT sets without cause is caught only in a batch of single flips that does not follow a double flip.
* ``top_reconfig_scale_s1`` does not see the thresholds of a record's generation in the record itself. They are checked only through the model, whose features and class depend on them.
* COUNTERS_CLEAR restarts event numbers, so the testbench allows it only with no event in flight and every earlier trigger recorded (``top_error_burst``, ``top_fe_upset``).
* ``make traffic`` truncated none of its 530 records with a payload ring of 64 pages (256 KB, about ten events of 24 KB at W = 2,048). The memory model stalls AW and W in 30 percent of cycles and answers within 40 cycles, and the run does not report how close the payload FIFO came to an overflow, so truncation by a full ring or a FIFO overflow in sustained traffic was not measured. A smaller ring was not run on this RTL.
* The descriptor ring filled only on the slow seed (4 descriptors, a consumer polling every 500,000 cycles), with 4 DROP_DESC in 33 triggers. A DROP_DESC frees its slot but is not visible at the ports, so ``tb_dual`` enables only the DROP interrupt, holds the model feed at each rising edge of ``irq``, clears the interrupt and reads DROP_DESC to tell a descriptor drop from a slot drop. The dropped event is the oldest one without a record, or the one after it when a descriptor is reserved but not published at the edge. Two drops behind one edge fail the run, because their release cycles are then unknown. The cycle watchdog on the slow seed is 900,000 cycles, 400,000 beyond the consumer's poll. The other interrupt causes are not enabled in ``tb_dual``, including ``top_dual_sustained``.
* ``tb_dual`` waits for the impacts to ring out in steps that note progress, so its cycle watchdog cannot fire while traffic runs. A hang there is caught by the drain's cycle limit or by the wall-clock limit of the run. Found by reading.
* ``make full`` fails while any record cannot be compared with the float64 pipeline, for example a trigger after the end of a shard's stream, once the testbench has restarted the ADC model after playback, which has no generated event.
* No top-level record had a band of zero energy, so the ``L(0) = 0`` case is exercised in the feature unit tests only.
* A frame with a repeated valid word (17 words) starts the next frame early and advances time by one frame, with frame errors counted, as the frame rules state.
* RETRIGGERS counts every qualified coincidence in a hold-off, so the triggering impact's own ringing dominates it and it does not count independent impacts.
* With corrupted tags, a channel that recurs within four words loses the earlier word's mean-square update, which the reference model bounds but cannot predict.
* The announcement of a taken trigger slot is not proved to come at all, because it waits for a word of every channel (or the watchdog's fill), and a PDR run of a bound on that wait under a full-rate hit stream did not finish in twenty minutes.
* The progress of the record path is proved only in part. ``record_guard`` is bounded, and that an ended record is then written within the writer's drain is shown by the unit tests ``record_guard_*`` only. The concurrent assertions of the same properties run in four of those tests in the simulator (``make formal-sim``).
* The record and trigger proofs cut submodules to free inputs (Formal proofs and coverage), so the properties hold for any behaviour of those parts and say nothing about them. The descriptor proof fixes DESC_COUNT at 1 to 3 and the payload proof PAY_PAGES at 1 to 3, so a ring register change while RING_EN is 0 is not covered. Their covers reach a descriptor's second half and a first payload burst, not a finished record, a full ring or a wrap, which the bound checkers reach in ``record_descfull`` and ``record_ringfull``.
* The equivalence check runs in mode ``replace`` with free registers: every power-up of the routed netlist must act as some power-up of the RTL, and registers are not paired one to one. An x of the RTL as read, found in every unit but ``crs_timebase`` and ``crs_trigger``, must be matched for every value it could take (``golden_x: free``).
* Coverage exclusions are the constant functions that only set parameters at elaboration (``dv/coverage_exclusions.vlt``). A line counts as hit when any point on it is hit, and Verilator counts case items as lines, so the branch figure holds only if, else and conditional arms.
* Coverage holes that no test reaches: a capture queue push and pop in the same cycle, a second poisoned ring word in one macro while the first is held, an uncorrectable read in the feature unit's send pipeline that alone sets the event error, the record error queue's lost flag at a saturated count, and a tree event that finds its bank still initializing. The recovery arms of the descriptor buffer's, the record's and the payload planner's state machines from an unused encoding are reached only by an upset of the state register, which no test injects, so they stay in the measure. A coverage report leaves points unhit in ``crs_capture_poison.v`` (24 of 27 lines), ``crs_capture_readout.v`` (154 of 159 lines, 64 of 66 branches), ``crs_record_errq.v`` (64 of 66 lines, 32 of 34 branches), ``crs_desc_buf.v``, ``crs_record.v``, ``crs_record_plan.v`` and ``crs_feature.v`` (one each), and these were not all matched to the list.
