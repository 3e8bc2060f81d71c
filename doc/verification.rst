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
     - Both RAM backends, every single flip of data and check bits corrected and reported, double flips flagged, never corrected to a wrong value, same-cycle read and write, scrub sweep with planted flips and write-backs, a flop array's sweep and write-backs under a functional write to another word in every cycle and under a user read that finds an error in every cycle, with its dropped scrub reports counted, a functional write racing a pending write-back of a user read or the scrubber, a flop array's user read and scrub corrections in the same cycle both written back and counted (``edac_fix_pair`` runs only these), init sweeps, reset in traffic
   * - ``regfile_*``, ``timebase_*``
     - Reset value and access of every register against the software header, AW and W in either order, simultaneous read and write, backpressure on all channels, SLVERR cases, RW1C, counter clear racing an increment, interrupts, every single flip, same-bit pair and two-bit flip of every TMR copy, COMMIT held and refused, bank use and BANK_CLEAR, error log order and overflow, reset in mid-transfer, time loads and TIME_LATE, and in the timebase one flip, two flips in one copy and one flip in each of two copies of its TMR words with outputs unchanged and one correction counted each
   * - ``front_end_*``
     - Conditioning formulas bit-exact, rails with offset, saturating gain, DC settling, dead channel and 3-LSB noise with no hit, frame rules under corrupted tags at full rate, gaps, watchdog, state-array upsets, one flip, two flips in one copy and one flip in each of two copies of every TMR word with outputs unchanged and one correction counted each, flipped tags in the input line, reset in stream. ``front_end_boundary`` applies new settings at a hit-stage boundary of every channel and of a watchdog close
   * - ``trigger_*``, ``acquire_*``
     - Coincidence, expiry, hold-off, retriggers with both slots full, drops, window clamp, slot reuse, freeze mask, boundary, threshold snapshot, two triggers in one frame that both take each channel's next word for their snapshots, a candidate that qualifies 400 frames after its first hit and keeps FRAME_ERR from a lost word in its ended window while later frame errors and a later UE span follow (FE_UE not set), single flips in random copies of the slot words under random traffic with outputs unchanged and one ``tmr_fix`` pulse per flip. ``acquire_*`` runs the front end and trigger together against the reference model
   * - ``capture_*``
     - Packing, ring writes and fill, sample-major readout, gating on the write position, the pause rule with a queued event, ring wrap, watchdog padding, ring upsets, and flips in the packer, last samples, staging word and readout buffer made while the sample is live, each with its flag, exactly one UE count and its error report (``capture_*``, register phase). ``capture_guard`` holds away the ring responses of the macro of channels 14 and 15 in mid-readout, flips one bit of the readout position, and holds a readout at W = 2,048 with an event queued behind it whose first frame is older than the held readout's next frame. Each readout must end with ``rd_last`` and ``rd_ue``, the queued one at its start when its first frame has passed the age limit, each with one report of ID 57 at its address (0 or 2 for a held readout) and one UE count, and the next event must be exact. It also flips one copy of a readout TMR word once per event, which must change nothing and give one ``tmr_fix`` pulse. The testbench's drain pauses on ``rd_pause``, and between readouts ``rd_pause`` must equal ``pay_hwm`` while the waiting windows are young and be low once they are not, and no readout may start with its first frame ``CRS_AGE_LIMIT - 1`` frames old unless an upset held it. ``capture_drain_hold`` holds ``pay_hwm`` high for about 4,300 frames over two windows of W = 2,048 ten frames apart, with a drain of 1,500 cycles. ``capture_short_frames`` sends 3,500 one-word frames, one a cycle, after a captured window of W = 2,048, and the readout must end flagged with one report of ID 57 address 2 before it reads a frame older than 4,080 frames. ``capture_field_copies`` flips one bit of a window field copy of the running slot or of the slot queued behind it, one copy of the pause word, and one registered comparison of the running readout. The readout of the flipped slot must end by the clear with one report of ID 39 address 1 and one UE count, the running readout must stay exact when the queued slot is flipped, a pause word flip must change nothing and give one ``tmr_fix`` pulse, and a flipped comparison must end the readout with one report of ID 57 address 1 and one UE count
   * - ``dwt53_*``, ``rice_*``
     - Every coefficient against a C implementation of the schedule and transform, every window length, edge and level-boundary impulses, gaps, pauses and backpressure, back-to-back events, reversibility, Rice words bit-exact with a C encoder and rebuilt by a C decoder, every ``k`` and escapes, context upsets, reset in traffic, and one upset per event in a 5/3 or coder flag group or the coder packer entry, check bits included, with its error report. One flipped bit must leave the output bit-exact and count once in CE, and two flipped bits must set the flag and count once in UE (``dwt53_upset_staging``, ``rice_upset_staging``). ``dwt53_upset_regs`` flips one or two bits at random times and bounds the counts by the upsets of each kind. ``dwt53_sched_single`` and ``dwt53_sched_double`` flip one or two bits of one TMR word of the schedule's drain control, window length or slot control in every event, the busy and drain flags also during the readout and every word while the schedule drains, and require every coefficient and payload word exact, one ``tmr_fix`` pulse per flip and no hang. ``rice_guard`` withholds the last coefficient of some events and leaves a stray code in the packer between others, and requires a flagged last word or dropped bits, one report of ID 59 and one UE count each, and exact events between them. The ``dwt53_*`` tests without upsets fail on any report of the coder, and ``dwt53_upset_staging`` on any report it does not expect, so their traffic does not reach the guard. ``dwt53_ctl_upset`` flips one bit of one parity group of the schedule, the 5/3 engine or the coder in every second event, each group in turn, in a cycle that checks it, and requires one report of ID 47 or 63 at its address, one UE count and one ``ctl_abort`` of the right unit per flip. The testbench clears the units in the next cycle, as the record writer does, checks that no unit gives an output until the next event, and compares the event after each clear with the reference model. ``dwt53_clear_mid`` and ``rice_clear_mid`` clear at a random cycle of every second event with the same checks. ``dwt53_tmr_words_single`` and ``dwt53_tmr_words_double`` flip one or two bits of a copy of each TMR word of the 5/3 engine and the coder and of the abort words, and require exact outputs and one ``tmr_fix`` pulse per flip. ``dwt53_early_end`` and ``dwt97_early_end`` end readouts with ``rd_last`` and ``rd_ue`` at their first sample, inside the first 256 frames, at a 32-frame edge, in mid-window (W = 2,048, frame 1,707, channel 4), one sample before the end and at a random sample, each followed by an ordinary event. They require the ended event's coefficients to match the reference of the cut window (interface specification, Payload format) and its end to carry ``coef_ue`` or ``c97_ue``, and the next event to be exact. The 5/3 test also checks the ended event's payload, its last word's ``pay_ue`` and its slot count. The bound checkers' assertions are not checked from a control flip until its clear, and the guard test keeps the coder's control parity in step with the stray code it injects, as for a double upset that the check does not see
   * - ``dwt97_*``
     - The 9/7 engine behind the real schedule, driven by a readout-like stream. Every coefficient and its fine copy (7 fraction bits, 8 for A5) bit-exact with the reference model's fixed-point transform, per channel and band in index order, and within 2 LSB of a float64 direct convolution computed with NumPy. Every window length from 256 to 2,048, impulses at the window edges and level boundaries, full-scale square, alternating and clipped inputs, full-scale inputs that drive each output band and each lifting neighbour sum to its largest value, gaps and payload pauses, back-to-back events, the last coefficient by schedule frame W + 20, one ``c97_done`` per event, single and double flips in every context and queue array, ``slot_ue``, reset in mid-event and a first event right after reset. ``dwt97_pipe_upset`` flips one bit of the valid or last pipeline per event, in the 21 cycles after ``slot_last`` and at a stage that holds an earlier slot of the event. Every ``c97_done`` must follow the testbench's own copy of both pipelines with the same flip, a done made by the flip must carry ``c97_ue``, and after any other flip the event's done must carry it. ``dwt97_level_upset`` flips one bit of a level queue's head or tail per event after its last step and requires ``c97_ue`` on the event's done, one report of ID 58 and one UE count per flip
   * - ``feature_energy_*``
     - Entries 56 to 62 from driven 9/7 coefficient streams against the model's energy arithmetic and table logarithm, every log2 ratio within 1/64 of the float64 9/7 of the same input, silent and full-scale bands, 3-LSB noise, one (channel, band) every 16 cycles, ``c97_done`` before, with and after ``rd_last``, ``c97_ue``, single and double flips in the accumulators with their counts and error reports, and a ``c97_done`` that never comes, comes after the time-out or comes inside the next event's readout with ``c97_ue``, each with its zero entries, its flag, one UE count and its error report, and the next event exact
   * - ``feature_*``, ``tree_*``
     - Every vector entry against a C model, ties, no arrival, all channels clipping, back-to-back events, random ensembles of 1 to 64 trees of depth 1 to 8, ties, margins at the threshold, malformed trees, empty bank, node upsets, BANK_CLEAR, the 600-cycle budget for 64 trees. ``feature_tmr_*`` flip one or two bits of one TMR word of the feature unit's event, send and sample pipeline control in every event, the send words during the send and the sample words while they carry the last sample, and ``tree_tmr_*`` flip the tree engine's state, rank index, slot fields, tree count, run flag and root index while each is in use. Every vector entry and result must match the model, every flip must give one ``tmr_fix`` pulse, and the watchdog fails a hang. Two bits are two of one copy, the same bit of two copies, or a bit in each of two copies
   * - ``record_*``
     - Every byte written and every descriptor field against a testbench model, random AXI backpressure and B latency, SLVERR and DECERR on payload and descriptor, full descriptor ring, full payload ring, FIFO overflow, 4 KB splits, wrap, reset with bursts outstanding, TMR upsets (the descriptor room, the payload span words, the FIFO pointers, the skid positions and the send sequencer among them, ``record_tmr``) and buffer upsets, and flips in the skid buffers, the feature word, the held tree result and the payload start and length, each with its flag, exactly one UE count and its error report, and with the exact start and length in word 4 after a double flip of the start, end, length or word 4 skid entry (``record_stage``, ``record_holdue``), and both fields of one held result write flipped together, once or twice each, with a count for each field, one report (the uncorrectable one when there is one) and OVERFLOW for the other (``record_respair``), and one flip each of the planner's room and burst address registers and the descriptor address while they are used, with the writer's control check logged, counted and followed by the clear (``record_guard_check_*``)

The tests ``record_guard_check_burst`` and ``record_guard_check_desc`` were run once on a copy of the RTL in which the failed checks hold no request, outside the make targets, and both failed on the record checker's burst address assertions (``a_pay_at_prod``, ``a_desc_at_prod``). ``record_guard_check_room`` passed on that copy, because its decision hold was left in.

The control upset tests were also run once on a copy of the RTL in which a TMR word gives copy 0 unvoted and rewrites its copies only when written. All six failed: ``dwt53_sched_*`` on the schedule checker (a drain flag set during the readout) and on wrong coefficients, ``feature_tmr_single`` on a vector entry out of order, ``feature_tmr_double`` on the cycle watchdog, and ``tree_tmr_*`` on the tree checker and on wrong results.

The guard tests were run once each on copies of the RTL with one deliberate test bug, outside the make targets: the readout's bound left out of its end (``capture_guard`` failed on its first held readout, not ended), the readout's position check left out (``capture_guard`` failed on its first position flip), the coder's guard never acting (``rice_guard`` failed on the cycle watchdog), and the level check left out of ``c97_ue`` (``dwt97_level_upset`` failed on its first event).

Top-level tests
---------------

The ``top_*`` tests run ``crs_top`` with an ADC model, an AXI4-Lite driver, an AXI4 memory model with random backpressure and error injection, and a software consumer, against the reference model. ``top_dual_sustained`` runs two instances with different instance IDs on one memory model through a testbench interconnect. The test names in ``dv/tests.list`` give the case: one impact, generated events with a 64-tree ensemble, back-to-back events, smallest and largest window and pretrigger, a trigger before the pretrigger has filled, a trigger during the init sweep, a retrigger with both slots full, all channels clipping, a commit during traffic, an impact still ringing when triggering is allowed again after each of eight applies whose COMMIT writes meet the frame at different words, the same after eight applies that wait for the boundary made by clearing TRIG_EN and that give fifteen channels a gain again, eight applies of new GAIN, FILTER and MS_MIN values with an impact ringing through the switch, corrupted tags, ADC gaps and stop, full rings, AXI errors, reset in traffic, bank rules, time loads, tag losses at full rate (lost channel-15 and channel-0 words of consecutive frames, repeated and mistagged words), single and double upsets in rings, TMR words, banks and front-end state, 9/7 contexts and band energy accumulators, an error burst over many words of a ring window, a 5/3 context array and a bank, and the scrub sweep of every memory under back-to-back events with payload backpressure. The test names in ``dv/tests.list`` give the case: one impact, generated events with a 64-tree ensemble, back-to-back events, smallest and largest window and pretrigger, a trigger before the pretrigger has filled, a trigger during the init sweep, a retrigger with both slots full, all channels clipping, a commit during traffic, corrupted tags, ADC gaps and stop, full rings, AXI errors, reset in traffic, bank rules, time loads, tag losses at full rate (lost channel-15 and channel-0 words of consecutive frames, repeated and mistagged words), single and double upsets in rings, TMR words, banks and front-end state (in an ADC gap, and with the ADC running inside an open window in ``top_fe_upset_s2`` and ``s3``), 9/7 contexts and band energy accumulators, an error burst over many words of a ring window, a 5/3 context array and a bank, each burst after the log is emptied and COUNTERS_CLEAR so that CE, UE, OVERFLOW and the log entries are its own, and the scrub sweep of every memory under back-to-back events with payload backpressure. ``top_staging_*`` flip the staging registers with check bits of the capture, the 5/3 and 9/7 engines, the band energies, the coder and the record writer under back-to-back events with payload backpressure: one data bit, one check bit, or two bits of one entry while a register holds an event's data, and one bit while it holds none. A record whose payload start, end or length was flipped twice must be flagged and still carry the exact start and length, with its payload read there and its rebuilt window exact. The coder packer is also flipped between events. After one flipped bit the record must match the model bit for bit, and after two the record must be flagged WINDOW_UE and unclassified with class 15. Every test requires CE and UE to grow by exactly the flips of each kind, and an error log entry with the group's memory identifier, UE bit and word address for every counted flip and for nothing else. ``top_staging_count_*`` wait for each event's record before the next event, so that CE, UE and the log are compared event by event, and a flip where no data is live must leave them unchanged. ``top_staging_s13`` and ``top_staging_count_s7`` flip one bit of one payload length copy, or the same bit of two copies, in the cycle that encodes them, which must leave the record unchanged and count one CE with the start and length address, and a copy between events, which must count nothing. They also hold one copy of the descriptor room flipped from 40 frames before an impact to 120 frames after it, across the capture's start decision, which must leave every record, TRIGGERS, RECORDS and DROPS unchanged and count TMR_FIX once per flipped cycle. ``top_staging_multi_*`` flip two entries at once: two of one group (two packer lanes of one ring word, packer lanes of two channels, two readout buffer channels, two groups of the coder, level-1 5/3, 9/7 or band energy flags, two payload skid entries, two features of one descriptor word, two tree scores checked at one buffer write, the payload start and length), one entry in each of two groups, and a single and a double flip in two entries of one group. A check that covers both entries counts once, in UE when either is uncorrectable. Checks of one group that find errors in the same cycle must all be counted, with one log entry and ERRLOG_STATUS.OVERFLOW set, and checks in different cycles must each be counted and logged. OVERFLOW stays set, so each test has at most one such flip, its last, and the ``+counts`` runs (``top_staging_multi_s11`` to ``s20``) compare OVERFLOW after every event. ``top_generated`` also rebuilds every window from its payload and checks the log2 ratios of the record against the float64 9/7. ``top_energy_lengths`` plays generated events at W of 256, 1,184 and 2,048, on eight channels with the other eight held at code 0 and without noise, and clipped at the rails. ``top_energy_lengths_noise`` plays weak impacts and noise bursts over 3-LSB noise at the same lengths. Both fail on a record that the model compares without its class or any feature entry, and compare entries 56 to 62 of every record with the float64 9/7 by direct convolution of the model's window (``dv/gen/crs_energy_check.py``) against the 1/64 limit. ``top_energy_upset`` flips a 9/7 context word and an accumulator word right after a write to it, because a word flipped between its read and its rewrite is overwritten before any read finds it. Decision latency is measured in every top-level test from window close to the descriptor's last write response, and a record published without a measured latency fails the test. ``top_dual_stall`` stops the software consumers of both instances at the onset of the second impact (``+stall=1``) until, in both instances, the descriptor ring holds only records not yet consumed and TRUNCATED and DROP_DESC have grown since the stop, and then lets them resume. It runs with 4 descriptors and a payload ring of 4 pages, and fails when the rings are not full by the time the last impact has rung out, so that every record after the stall is checked and the drain finds no hang.

``top_queue_upset_s1`` to ``top_queue_upset_s6`` flip the event-data queues, one memory each: the 5/3 output queue, the 9/7 queues, the two payload FIFO halves and the descriptor buffers of slot 0 and slot 1. Events come in pairs 420 frames apart under payload backpressure, and 300 frames apart for the slot 1 buffer, so that the second event of a pair may trigger while the first still holds slot 0. The testbench watches the write and read ports of the memory's wrappers and flips a word at the negedge after its write, one bit in an event from the third on and two bits in an event at least two later. A transform, coder or FIFO word is taken while its event is read out past frame 160, so that it holds that event's data, and a descriptor buffer word from the feature words 10 to 25 after the event's readout, owned by the event that the capture last started in that slot. The descriptor buffers' writes are watched on every cycle, and the test requires at least three readouts in the buffer's slot. The flipped word must be read by its user before it is rewritten, which the design description states for the FIFOs and for the 9/7 queues (a push never overwrites a value not yet consumed). A flip that fails this fails a check and is made again on another word, up to four times. The test fails when its single or its double flip was never made and read, and its bounds on CE, UE, flagged records and log entries count only the flips made. The double flip's record must be flagged WINDOW_UE and unclassified with class 15, and every other record must match the model bit for bit. The interface specification lets the scrubber read a flipped word before or after its user, so the counts are bounded, not exact. CE must be 1 or 2, because a scrub read and a user read before the write-back both count. UE must be the user reads seen at the port plus between ``T / ((DEPTH + 3) x SCRUB_INTERVAL)`` and ``T / ((DEPTH - 3) x SCRUB_INTERVAL) + 1`` scrub reads, ``T`` being the cycles from the flip until the word is rewritten (three saved credits can bring two scrub reads of one word closer by three intervals). Every log entry must name the memory and a flipped word's address with the UE bit of its flip, and without overflow the entries must add up to CE and UE. The specification does not say whether an uncorrectable word that the scrubber finds after its event stopped using it, and that is rewritten unread, flags a record, so a double flip that is rewritten unread may add one flagged record, and the test reports it as a failed check.. Decision latency is measured in every top-level test from window close to the descriptor's last write response, and a record published without a measured latency fails the test.

``top_control_s1`` to ``top_control_s3`` flip one bit of one control register in every event, on seeds 101 to 103, with 200 events each (``+events`` sets the count, and ``+events=2000`` is the longer run outside CI). Each line takes about three minutes. Impacts come 340 frames apart at W = 256, P = 128 and a hold-off of 264 frames, with a 16-tree bank and the memory model stalling AW in 55 percent and W in 80 percent of cycles, so the readout pauses on the payload FIFO's high-water mark. The flip falls at a random cycle between the event's onset and the next one. The register is drawn from one table, ``dv/top/tb_top_control_table.svh``, and from the TMR words, whose copies register themselves at time 0. ``scripts/gen_control_table.py`` writes the table from the design description's register tables, with the few names of ``dv/top/control_extra.txt``, and matches every name, wildcard and instance against the flops of the elaborated ``crs_top`` that ``scripts/list_flops.py`` lists. Each flop that is neither a TMR copy nor a memory word and that no row names is listed at the end of the table, and the control tests fail while any is listed, so a unit that the description leaves out is found. ``make control-table`` fails when the committed table is not the generated one. A TMR word is drawn in one event of three and a table row otherwise. The correction pulses of the TMR words are drawn together as one row in one table draw of 20, and each may move TMR_FIX by one. A TMR copy is flipped through the copy hooks of ``crs_tb_arrays.sv`` and every other register by a hierarchical write from the testbench between clock edges. The trigger's rows are drawn only with ``+trigger``, which the three lines set. A flip that fails the trigger's control check is told to the model 24 cycles ahead, with the port cycle of the word that will be in the hit stage. A parity flip in the feature unit suspends the feature checkers until the cycle after the next event clear and fails when no clear comes within 16 cycles. ``top_control_data_s1`` flips one data register (the description's data rows and tables with bit counts) in each of 200 events, suspends the feature checkers until the vector of the next readout has been sent, and requires no hang and every record that no flip could reach equal to the model.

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
   * - none
     - The control state that the design description lists without check bits, in the capture, schedule, 5/3 engine, coder, record writer, 9/7 engine, band energies, feature unit and tree engine
     - Bit-exact, or flagged with an uncorrectable flag (and MALFORMED in the tree engine) and unclassified

The scoreboard compares every record with the model as in the other tests but keeps its differences instead of failing on them. A record is equal when it has none, flagged when it carries an accepted flag with class 15 and UNCLASSIFIED, and a silent difference otherwise. A silent difference fails the test and is printed as a short case: the register, bit, copy, cycle and event of the flip, the flip before it, and the first descriptor word that differs with its expected and seen values, or the first payload or window message. A record that is not equal is put down to one of the flips that could have reached it, those made before it was checked while its own trigger, the one before or the one after was the latest: the latest unprotected one, else the latest parity-checked one, else the latest. A flip's outcome is the worst of the records put down to it, equal when there is none, a hang when it is blamed for one, and no record (the column printed as dropped) when its trigger has none, which is a counted drop in a drained segment and most often a trigger after the hang in a hung one. The test prints, per kind, the flips that gave an equal, flagged or silently different record or a counted drop. When a record differs without a flag, the segment ends: the pipeline is drained and judged, and the block and the model are reset and brought up again before the next event, because an upset of an unprotected pointer can spoil every later record. When no record comes for 100,000 cycles while impacts keep arriving, about 18 event spacings, the test fails on a hang, lists the flips made from two event spacings before the last record on, blames the earliest unprotected one, judges the segment's records without a drain and resets the block in the same way, so that one hang does not end the run. The unit's own cycle watchdog (400,000 cycles) stays armed behind it. ``+register=NAME`` flips the named register in every event, to replay a case. The test also requires records in trigger order, the payload FIFO above its high-water mark at least once and no cycle watchdog, and in every segment that ends without a hang ``TRIGGERS = RECORDS + DROPS`` with every trigger recorded or dropped as the model predicts and TMR_FIX equal to the segment's TMR flips. A hung segment is not drained, so its counters are not reconciled. Just before the unit's watchdog would fire the test prints the flips since the last record and the summary so far.

The directed tests of the progress guard and the event clear (``top_guard_*``, ``top_clear_*``) end events by holding a unit's output away with a force, so that the guard fires, or by forcing a unit's ``ctl_abort`` for one cycle, which makes a clear without a report. The design review gives each case with its test. Besides the record checks of every top-level test, the review's tests read every published descriptor back from the ring and require each record to start where the previous one ends and the last one to end at the payload bytes written on the bus. They require one UE count and one log entry of ID 60 with the slot as address per fire and nothing else in the log. An ABORTED record of an event that was cleared while its window was still being captured is published before the window closes, so it has no decision latency and is counted apart.

Gate-level simulation
---------------------

The synthesized netlist of ``crs_top`` (676,408 cells of the kit, with the 16 macros on the project's own macro model) runs the top-level testbench in the event-driven simulator, four-state and from X, with the kit's cell models and no specify timing (``make gate-top TEST=...``, described in ``tools/``). The testbench is built with ``CRS_GATE`` from ``dv/gate/top_files.f``, which leaves out every test and bound module that reaches into the RTL hierarchy (the upset, staging and queue tests, the memory and TMR copy registries and the unit checkers) and keeps the port-level checker of ``crs_top`` and the reference model. Three tests of ``tb_top`` and the two tests of ``dv/gate/tb_top_gate.svh`` were run on it. In each run the port checker counted the memory model's bursts (modulo 256, the width of its counter), which shows that it was bound to the netlist.

.. list-table::
   :header-rows: 1
   :widths: 20 50 30

   * - Test
     - What it checks
     - Result
   * - ``smoke``
     - The line ``top_smoke`` of ``dv/tests.list``: one impact, its record bit for bit against the reference model, the counters and the interrupt
     - pass, 3,111 checks, 19,989 cycles
   * - ``back_to_back``
     - The line ``top_back_to_back`` (seed 3): eight impacts 530 frames apart on a 64-tree ensemble
     - pass, 37,250 checks, 125,813 cycles
   * - ``generated``
     - The line ``top_generated`` (seed 2, ``ARGS=+events=6``): a generated stream of six events on a generated 64-tree bank, every record and the log2 ratios of the rebuilt windows against float64
     - pass, 42,869 checks, 419,850 cycles, 8 records, log2 ratio within 0.0060
   * - ``reset_x``
     - From time 0 with every register and macro word at X and ``rst_n`` low: one copy register of a TMR word is X before the first clock edge, and the AXI4-Lite ready and valid outputs, the AXI4 valid and ready outputs and ``irq`` are known and low before the first edge and in every cycle of reset, and known in every cycle after it through the init sweep and three register reads
     - pass, 141 checks, 2,235 cycles
   * - ``netlist_upset``
     - The smoke test's traffic and a second impact after the first record. One bit of a ring macro word in the first event's pretrigger is flipped, then one register of one copy in each of seven TMR words (the active WINDOW word, the descriptor count, a trigger slot word, the schedule's busy flag, the feature unit's control, the tree engine's state and the descriptor producer index), three while the window is captured and four while the event is processed. A flip must leave the copy different from the other two in the cycle after it and all three equal four cycles later. Both records must match the model, CE must be 1 or 2 with one corrected log entry per count naming the ring macro and word, UE must be 0 and TMR_FIX must equal the flips made
     - pass, 6,059 checks, 34,770 cycles, CE 1, TMR_FIX 7

A flip of a copy forces the D pin of the copy's register cell to the complement of its Q for one clock edge. ``dv/gate/netlist_upsets.py`` finds the cells by the instance names of the kept ``crs_tmr_copy`` modules and fails when a word, copy or bit is missing from the netlist. The macro bit is flipped in the macro model's storage, as in the RTL tests. The upset test was also run once, outside the make target, with the WINDOW word's bit 5 and its parity bit flipped in two copies, so that the vote takes the wrong value. It failed as it must, with the second record's descriptor, payload and window differing from the model. Two earlier runs of a one-impact version, with only one data bit flipped in two copies of the WINDOW word or of the descriptor producer index, passed. The parity of each copy lets the one good copy win there, as the formal proof of the TMR word states, but the copies' values after those flips were not recorded.

The simulator compiled the netlist with the testbench in 8 to 16 seconds and ran 150 to 440 cycles per second, on a machine shared with other jobs (``smoke`` took 105 seconds in all, ``back_to_back`` 592 and ``generated`` 2,071). The peak memory was 1.5 GB.

Only these tests ran on a netlist of ``crs_top``. No test ran on a routed netlist of ``crs_top``, which was not laid out, and no run used timing (SDF) or a random start state.

Upsets and reconfiguration at scale
-----------------------------------

Two scenarios of the top-level testbench run use cases 5 and 6 over many events. Each takes ``+seed=S`` and ``+events=E``, prints its ``RESULT`` line and one ``SCALE <key> <integer>`` line per figure, and ``make upsets`` and ``make reconfig`` split a run into shards of them (``scripts/shard_run.py``), sum the keys, take the largest value of each key with ``_max`` in its name and pass only when every shard passed. The shard runner is not yet in the tree, so neither target runs in this release. ``top_upsets_scale_s1`` and ``top_reconfig_scale_s1`` are short runs of the same scenarios in ``make test``.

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
   * - ``make full NPROC=8 TIMEOUT=40000``, on the RTL of the previous landing
     - not finished. It was started at low priority beside the other work of this release on the RTL before this release's changes, and 86 of its 400 shards had finished at the last reading for this release. Those gave 3,000 triggers and 2,770 records, every record bit-exact with the model, class agreement with the float64 pipeline on 2,767 of 2,770 (99.89 percent, target 99.5 percent of 20,000 events; events_052 event 10, events_071 event 26 and events_078 event 15 disagree, each printed with both classes and margins), a worst decision latency of 41,182 cycles (events_032 event 11, limit 80,000) and 13,217 design cycles per second of simulator CPU time (``make full SUMMARY=1``). These are partial figures of an older RTL, not this release's, and why 230 triggers have no record in the summary was not read.
   * - ``make full NPROC=3``
     - not finished. The runner started all 800 shards on three jobs, and at the last reading for this release it had built the testbench and was generating the stimulus, with no shard finished. A first start on the replaced script was stopped after 9 shards, because its model runner left the band energies out of the model-alone dumps and no record could be compared. Those 9 shards, summarised by the runner with dumps made again with the energies, gave 162 records bit-exact with the model, 150 of 150 compared records in class agreement and a worst decision latency of 36,213 cycles (shard 7, event 23), and 12 records that could not be compared, so that partial result fails (known issues). A shard took about 400 s, so the run needs about 30 hours
   * - ``make traffic EVENTS=100 SEEDS="1 ... 24" SLOW_SEEDS=25 SLOW_EVENTS=20 TIMEOUT=14400``
     - not finished, run on the replaced script and summarised by the runner (``SUMMARY=1`` with the same knobs). At the last reading for this release 3 of 25 shards had finished and passed. Seeds 1 and 2 (partial, not final): 179 and 183 triggers, 179 and 182 records, 1 DROP_SLOT, 0.28 percent of 362 triggers dropped (upper end of the 95 percent interval 1.53 percent), every trigger one record or one counted drop, no record out of order. Slow seed 25: 19 and 16 triggers, 16 and 14 records, 3 and 2 DROP_DESC. A seed of 100 impacts took about 3,100 s, so the run needs about 11 hours
   * - ``make upsets``, ``make reconfig``
     - not run at scale in this release. Their short lines ``top_upsets_scale_s1`` and ``top_reconfig_scale_s1`` run in ``make test``

Simulation speed
----------------

The scale targets were profiled with perf (CPU clock sampling at 499 Hz) on the simulator binaries as they were built before the changes below: one ``make full`` shard (shard 0 of stimulus seed 1, W = 256, 25 events and 2,025,213 cycles on ``tb_top`` at -O1) and one ``make traffic`` seed (seed 1 with 10 impacts per instance on ``tb_dual`` at -O1). Samples are attributed by the names of the generated functions. In ``tb_top`` the testbench's clocked always blocks (ADC playback, port monitors, memory model) are inlined into the same functions as the design, so they are counted with it, and in ``tb_dual``, where each design instance is a function of its own, the functions that hold them took 6.5 percent.

.. list-table:: Share of the simulator's time before the changes
   :header-rows: 1
   :widths: 56 22 22

   * - Part
     - ``make full`` shard
     - ``make traffic`` seed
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

Outside the simulator, stimulus generation took 1.3 s per 25-event shard, once before the first shard starts, and the float64 side took 0.9 s for the 18 records of one shard in the summary.

The active-region evaluation appears only in builds that hold the array hooks of ``crs_tb_arrays.sv`` and ``crs_tb_mem_ids.sv``. Their processes write the design's memories and TMR copies on the tests' commands, and the simulator then settles the design's combinational logic on every clock edge and every delay wakeup. Builds without them (``tb_dual``, ``tb_stream``) have none, and the cause was not isolated further than the file list. ``tb_top`` also holds the staging test, one coroutine of 133,472 lines of C++, which keeps its fast code at -O1.

``make full`` therefore runs on ``tb_stream`` (``dv/top/stream``), which holds the stream test of ``tb_top`` (``dv/top/tb_top_stream.svh``), ``crs_tb_unit`` with every check, and the same bound checkers and assertions, without the hooks and the other tests. ``tb_stream`` builds its fast code at -O2, and ``tb_dual`` and ``tb_top`` stay at -O1. Onsets in ``make full`` are W + 1,024 frames apart where they were 4,096 at every W, which takes the mean from 4,096 to 2,176 frames, and a shard holds 50 events where it held 25, which halves the lead-in and the bank loads per event. ``make traffic`` runs NPROC jobs where it ran two, and takes seeds 1 to 28 by default, because an earlier run gave about 0.9 triggers per impact (362 from 400), so 2,800 impacts per instance are needed to pass 2,000 triggers with some margin. Its spacing is the use case's rate and was not changed. At the rate measured before the changes, a seed of 100 impacts per instance (about 10.8 million cycles) takes about 1,500 s of CPU time, so the 28 seeds take about four rounds of eight jobs, 1.7 hours on eight cores that run nothing else. This too is an estimate, and ``make traffic`` was not run.

.. list-table:: Design cycles per second of the simulator's CPU time, one process, same stimulus and seed
   :header-rows: 1
   :widths: 40 20 20 20

   * - Run
     - Before
     - After
     - Peak memory before and after
   * - ``make full`` shard 0 of seed 1, 25 events at the old spacing, W = 256
     - 5,663 (``tb_top``, -O1)
     - 14,394 (``tb_stream``, -O2)
     - 15 MB, 7 MB
   * - ``make traffic`` seed 1, 10 impacts per instance (two instances)
     - 7,060 (``tb_dual``, -O1)
     - unchanged build, not measured again
     - 14 MB

The CPU time is the simulator's own report, taken on a machine shared with other jobs at a load of 11 to 22 on its 8 cores. Wall time on the shared machine was 2 to 4 times the CPU time. A build of ``tb_dual`` at -O2 was started and stopped before it finished, so ``make traffic`` keeps -O1, and its rate after the change is that of before, with more jobs.

At the new spacing, ``make full`` shard 0 (W = 256, 50 events, 20 triggers) took 1,410,810 cycles and shard 1 (W = 992, 50 events, 37 triggers) 1,999,790, at 12,800 and 12,300 cycles per second of CPU time, with every one of the 57 records bit-exact with the model, paired with its event in the testbench's dump and in class agreement with the float64 pipeline (``make full EVENTS=100`` run by hand as its two shards on a ``tb_stream`` build, summarised by ``SUMMARY=1``). Before, a 25-event shard at W = 256 took 2,025,213 cycles, 81,000 per event where shard 0 now takes 28,200. By the spacing rule the 400 shards of the 20,000 events hold about 850 million cycles against 1,620 million before. At 12,400 cycles per second that is about 19 hours of CPU time, or 2.4 hours on eight cores that run nothing else, against about 80 hours of CPU time before. This is an estimate from two shards and one rate, not a run, and ``make full`` at 20,000 events was not run.

Compile times at two jobs on the shared machine: ``tb_top`` at -O1 709 s (21 minutes of CPU), ``tb_dual`` at -O1 433 s (11 minutes), ``tb_stream`` at -O2 560 s (10 minutes) when the machine was lightly loaded and 1,542 s (21 minutes) under a load of 20.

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

Together the ``trigger`` and ``record`` proofs give the accounting of the interface's counters for the two units: every accepted trigger is either counted as dropped in its own count cycle or holds a slot that is announced once and freed only after that, and every event that the record writer starts ends once, in start order, as a record or a descriptor error drop. The announcement of a taken slot is not proved to come at all, because it waits for a word of every channel (or the watchdog's fill), and a PDR run of a bound on that wait under a full-rate hit stream did not finish in twenty minutes.

Progress is proved for the AXI writer only, as the gap above. From it, with at most two idle cycles between steps, a descriptor whose request the writer takes behind its eight queued entries of up to 16 beats (each 35 steps: start, 16 loads, 16 beats, address and response) and four outstanding responses has its last response within ``3 * (8 * 35 + 4 + 81)`` = 1,095 cycles (81 steps for its own two halves and the repair). That bound is arithmetic on the proved gap, not a proof. It leaves out the descriptor buffer's check pass and stream, the feature pass, the tree walk and the payload planner, whose timing is not proved, and it assumes the interconnect limits stated above. A PDR run of an end-to-end bound on ``crs_record`` and on the writer's per-burst age did not finish in ten minutes.

``formal-sim`` runs the same properties as concurrent SVA in the event-driven simulator: the TMR, SECDED and AXI writer assertions in ``tb_formal_sva`` under random stimulus with upsets (the writer's progress as ``a_no_self_stall``, which allows a cycle without a step only while the writer waits on AWREADY, WREADY, its data source or a response, because the random stimulus does not keep to the proof's backpressure limits), and the trigger and record properties in their bound checkers (``a_drop_when_owned``, ``a_one_owner``, ``a_announce_owned``, ``a_announce_order`` in ``crs_trigger_checker``, and ``a_desc_free``, ``a_desc_at_prod``, ``a_desc_oldest``, ``a_desc_bursts``, ``a_end_oldest``, ``a_prod_records``, ``a_pay_prod``, ``a_pay_at_prod``, ``a_pay_free`` in ``crs_record_checker``) through the unit tests ``trigger_seed1``, ``record_random``, ``record_descfull``, ``record_ringfull`` and ``record_pages``, which fill both rings and change the payload ring's size. The same checkers are bound in every unit test of the two units, so ``make test`` checks them too. ``make formal`` runs in CI.

``make test`` runs the test list once, on a build with line, branch and cover-point coverage, and takes both each test's verdict and the coverage from that run (``make coverage`` is the same target). It measures line and branch coverage of the RTL over every test against the 90 percent target, with the cover points of the bound checkers. It fails when either figure is under the target, when a cover point is not hit or missing from the data, and when a test leaves no data or the data cannot be read. Code that cannot run in simulation, such as constant functions evaluated at elaboration, is excluded in ``dv/coverage_exclusions.vlt`` with its reason. The run is in CI. ``make test-plain`` runs the list again on the plain build, outside CI, and fails on every test whose verdict differs from that of the last coverage run, known failures included.

Mutants
-------

``dv/mutants.tsv`` holds deliberate test bugs, one-line faults drawn with ``shuf`` by ``scripts/mutants_draw.sh`` across the units and applied to copies of ``rtl/``. Each row names the test that must fail. A survivor is proved equal to the design by eqy, by induction in sby or by identical elaborated netlists, or, at most twice in the whole table, waived with its reason. ``dv/mutants_active.list`` must name every unit that has rows, and ``make mutants`` runs them all. It ends with one line of counts (killed, proved equal, waived, survived, build errors, gone and undecided) and fails when any of the last four is above zero. A row is gone when its old text is no longer on its line, and a proof that times out or cannot run is undecided. A wall-clock time-out of a test counts as a survivor.

An eqy proof reads the files that the fault leaves alone as black boxes and proves the rest partition by partition. A rule file named in the row adds lines to the mutated side's script and match rules. Where a unit is equal to its mutant only under its input protocol, a view module drives it as its producer does (``dv/mutants/crs_dwt_sched_view.sv`` for M010).

A fault in the reset value of a register that is loaded before it is read is proved by k-induction in sby on a miter of the two copies. Both copies start in reset and in the same state, except for the faulty register. The miter compares the outputs and every register, except those named free in the row. A free register is compared through a tap module (``dv/mutants/crs_mutant_tap.sv``), bound into the proof, only while the condition under which it is read holds. An invariant that one copy needs for the induction is an assertion in the bind file, which the proof checks as well. With ``cut`` the unit's submodules become cut points, whose inputs are compared and whose outputs the two copies share. Without ``cut`` the hierarchy is dissolved before the miter is built, because a tap may name a register inside a submodule. Both halves of the induction run at depth 4 and must pass: the base case, four cycles from reset, in abc's ``bmc3``, and the induction step in smtbmc with Yices. The base case of M031 had not ended in smtbmc after 13 minutes with Yices, nor after 3 with Bitwuzla, where ``bmc3`` takes one to two minutes. A base case that fails counts the row as a survivor, and an induction step that does not close leaves it undecided. A proof over a bounded number of cycles from reset alone is not accepted. sby runs with a short TMPDIR of its own and with TERM set, because abc can hang without them.

A fault in a constant function can leave every module as it was. Its row names the top (``same crs_top``), which is elaborated from both copies at its own parameters, and the netlist of every module must be identical apart from its source locations. A module that differs leaves the row undecided. M042, which eqy proves equal, changes one module's netlist and so fails this check, which shows that the comparison sees a change of width.

.. list-table:: Proofs of the surviving rows
   :header-rows: 1

   * - Row
     - Proof
     - Limit
   * - M005, M011, M029, M042, M044
     - eqy on the unit or module of the faulty file
     - none
   * - M018
     - the whole design elaborated from both copies, with the 3,215 modules of ``crs_top`` identical
     - none, every instance of ``crs_ram_secded`` at its own parameters
   * - M035
     - eqy on ``crs_dwt97`` with the slot level free, every level 0 to 7, and the mutant's x bits tied to 0
     - At levels 6 and 7 the extra loop pass reads one bit past the end of the context and the queue valid vectors. Both bits are x and are read only as if conditions, which simulation skips on x, so tying them to 0 gives simulation's result. A synthesis tool may set such an x to 1, and that netlist is not covered. Only an upset of the schedule's unprotected ``slot_level_reg`` gives these levels
   * - M036
     - eqy with the bits that the fault leaves without a driver tied to 0
     - The undriven bits are the write enables of the four extra queues (``queue_write_next[11:8]``) and report and response bits of the extra error sources. The proof covers only a netlist that ties them to 0, not other values and not four-state simulation, where they are z. With the bits left free (``setundef -undriven -anyseq``) eqy stopped in its partitioning on conflicting clock matches, and with ``-expose`` it refused the new ports, which the design does not have. No proof with free bits was made
   * - M010
     - 4-induction through the schedule's view, with the window length's three copies and ``slot_w_reg`` free while no readout sample has arrived, and the assertion that the schedule neither drains nor gives a slot before one
     - none
   * - M031
     - 4-induction on ``crs_trigger`` with ``cut``, with ``cand_time_reg`` free while no candidate is open
     - none

In a run of these five rows by ``scripts/mutants_run.py --only`` on 2 jobs, each half of M031's proof took 31 seconds, M018's two elaborations 62 seconds side by side, and the eqy proofs of M035 and M036 207 and 251 seconds. Under heavier load M031's took 203 seconds, and M010's took 6 to 19 seconds in runs of its own.

M010 and M031 were earlier counted as equal on proofs from reset of 24 and 16 cycles. Those proofs were bounded, and the induction proofs above replace them. In CI's first run of the whole table with the induction proofs, both rows ended undecided. M010's miter did not build, because its taps name registers inside submodules that the elaboration had kept as modules. M031's cause was not read from CI's log, but its base case in smtbmc ran past 13 minutes under load here, and the limit is 30 minutes. M021 and M023 are the two waived rows.

A row leaves the table only when its mutant no longer builds or its old text is gone from the file, and later draws only add rows. When a line is rewritten and its logic stays in the design, the row moves to the line that now does that job with the same fault, or comes back under a new ID. The table's history (``git log -p -- dv/mutants.tsv``) gives the following.

.. list-table:: Rows that left the table or changed their text
   :header-rows: 1

   * - Row
     - What happened
     - Now
   * - M016, M022, M027
     - The fault turned a nonblocking assignment into a comparison (``active_reg < 1'b0``, ``pend_reg < ...``, ``time_reg < time_next``), which does not build
     - Out of the table, because a build error is no kill. M027 was renumbered M033 before it was dropped, and the ID M033 was then used for a new draw
   * - M020
     - Reset value of the scrubber's pending flag, killed by ``edac_s1``. The flag became a credit counter and the line went
     - M041 puts the same fault on the counter's reset (``credit_reg <= 2'd1``), so M020 was not added again. M041 was drawn as M034 and renumbered when a merge met the 9/7 engine's M034
   * - M037
     - The declared width of the 9/7 error queue's count limit widened by two bits. It survived with no proof and was dropped as rewritten when the tally grew from 6 to 8 bits, although only the literal changed
     - M042, the same fault on the same line
   * - M039
     - The A5 band's written flag set to 0, killed by ``feature_energy_random``. Dropped when the energy path was pipelined and the update moved from stage 4 to stage 6
     - M043, the same fault on the stage 6 set of the written flags
   * - M040
     - Zero extension of a band sum widened, proved equal by eqy. Lost in a merge after the band sums were aligned before the total
     - M044, the same fault on the extension in the band alignment (``crs_feature_energy_ratio.v``)
   * - M003, M006, M010, M013, M015, M023, M024, M030
     - Their lines were rewritten (a register stage added, a name changed, a reset moved into a TMR word's ``RESET`` parameter, a product split in parts)
     - The same fault on the rewritten line
   * - M033
     - Drawn as ``load_value < time_count`` made ``<=`` in the timebase's late test. When the comparison was split into 16-bit parts against the time itself, the row was rewritten to drop ``part_equal[0]``
     - A different fault of the same comparison. The original has no one-line form on the split comparison and was not added again

CI run time
-----------

``make ci`` runs in two stages on NPROC cores, and every phase runs to its end before a failure in any of them fails the target. In the first stage ``make test-coverage`` builds the testbenches with coverage and starts each testbench's tests as soon as its build is done, while lint, elaboration and the model's self-tests (``make model-test``) run beside it as single processes. Up to NPROC / 2 builds run at once with up to four compile jobs each, and a build holds one of NPROC slots and a test another. The testbench with the most test time is built first at normal priority, and the other builds run at a lower priority. Tests start longest first by ``dv/test_times.tsv``, the seconds per test of an earlier coverage run, which ``scripts/run_tests.py`` writes to ``times.tsv`` in its build folder after every run. A test missing from the file counts as the median of its testbench's tests, and a stale time changes only the order. In the second stage the mutants run beside ``make formal``, whose proofs and formal-sim runs share NPROC job slots through make's jobserver, with the two longest proofs listed first.

Every generated C++ file is compiled on its own (``--output-groups 0``) and through ccache, which ``.ci/run`` installs. A mutant's build then takes from the cache the objects of every file that its fault leaves unchanged, after the baseline build of ``make mutants`` has filled it. ``tb_edac`` is compiled at -O0, because its test coroutine kept gcc about 20 minutes at -O1 while its three tests run for seconds.

The figures below were taken on the shared 8-core machine under a load of 20 to 25 from other jobs, so they are longer than on a machine of its own. Each names the make target that was timed.

.. list-table:: Wall-clock time of the CI phases
   :header-rows: 1
   :widths: 24 38 38

   * - Phase (target)
     - Before the changes
     - After the changes
   * - Lint (``make lint``)
     - 2 min 47 s, 68 s of CPU time
     - unchanged, beside the coverage builds
   * - Elaboration (``make elab``)
     - 6 s
     - unchanged, beside the coverage builds
   * - Model self-tests (``make model-test``)
     - 2 min 50 s with ``make elab`` beside it, 42 s of CPU time
     - unchanged, beside the coverage builds
   * - Test list on the coverage build (``make test``)
     - 43 min 1 s and 259 min of CPU time in the last CI run. The ``tb_top`` build took 1,003 s, and no test started before every build was done
     - not run as a whole
   * - Formal proofs and formal-sim (``make formal``)
     - 24 min 57 s and 10 min 11 s of CPU time, one proof after another
     - 11 min 54 s and 9 min 46 s of CPU time at NPROC = 4, the two ``record_plan`` tasks and ``axi_writer``'s ``bmc`` the last to end
   * - Mutants (``make mutants``)
     - not ended after 37 min 32 s, when the run was stopped. The baseline took 25 min 48 s, 20 min 20 s of it the ``tb_edac`` build, and in the next 11 minutes three mutants were built (504 to 516 s each at one compile job) and run
     - not run as a whole

.. list-table:: Builds and runs timed in part
   :header-rows: 1
   :widths: 40 30 30

   * - Build or run
     - Before the changes
     - After the changes
   * - ``tb_edac`` plain build, the baseline of ``make mutants``
     - 20 min 20 s at four compile jobs, -O1
     - 4 min 35 s at one compile job, -O0, with its three tests (99 s of CPU time in all)
   * - ``edac_s1``, ``edac_s2``, ``edac_fix_pair`` run time
     - 2 s, 2 s and under 1 s
     - 18.1 s, 18.6 s and 2.7 s
   * - Build of mutant M001 (``tb_record``) at one compile job
     - 147 s, 98 s of CPU time
     - 63 s, 30 s of CPU time, 20 of 23 compiles from the cache
   * - Build of mutant M017 (``tb_edac``) at one compile job
     - not timed, the whole testbench at -O1 in one group
     - 74 s, 12 s of CPU time, 18 of 20 compiles from the cache
   * - Build of ``tb_record`` with every file compiled alone, at two compile jobs and an empty cache
     - 98 s of CPU time in one group
     - 106 s of CPU time
   * - ``make mutants`` on rows M001 to M003, M017, M019 and M041 (``--only``) with four jobs and an empty cache
     - not run alone. In the whole-table run above the ``tb_edac`` baseline alone took 20 min 20 s, and M001 to M003 were still building 12 minutes after the baseline
     - 10 min 20 s and 7.6 min of CPU time, 5 min 35 s of it the two baseline builds and their tests. All six rows killed

``make ci`` was not run after the changes, so its time is an estimate from the parts above, not a measurement. The coverage run's 259 minutes of CPU time fill eight cores for 32 minutes, and its longest chain, the ``tb_top`` build (1,003 s under the old contention) and then ``top_traffic_long`` (831 s), takes 31 minutes. In the last CI run no test ran during the first 17 minutes, while the builds ran, and the unit tests now fill that time, so the first stage is estimated at 33 to 36 minutes, with lint, elaboration and the model's self-tests inside it. In the second stage the mutant baseline waits on the longest unit build, ``tb_regfile`` (7 min 13 s in the same mutant run), and the 37 mutants are then built mostly from the cache, at about one to two minutes each, eight at a time. The equivalence proofs of the ten rows that survive their test were not timed here, and they carry most of the uncertainty. That stage is estimated at 20 to 25 minutes, with ``make formal`` (12 minutes at four slots) beside it. With two minutes of set-up in ``.ci/run``, ``make ci`` is estimated at 55 to 65 minutes on eight cores, where before it had not ended after 96 minutes. The requirements aim at half an hour, and this estimate is about twice that.

A whole ``.ci/run`` of this release's RTL after the changes, on a clean clone with an empty HOME and with two other jobs and a low-priority scale run on the machine, took 68 min 13 s of wall-clock time and 301 minutes of user CPU time (``make ci``, with the mutant phase at five jobs beside the proofs at three). The first stage, the coverage run with lint, elaboration and the model's self-tests, ended about 45 minutes after the start, the proofs about 8 minutes into the second stage, and the mutant table about 23 minutes into it. That is inside the 120 minutes that CI allows and about twice the half hour that the requirements aim at.

Not done: ``tb_top`` still builds its fast code at -O1. Its largest coroutine holds the staging test, and splitting that test into tasks would not shrink it, because Verilator inlines a testbench's tasks into the calling process (the 10 MB coroutine of ``tb_edac`` holds the inlined tasks of its test). Keeping the tasks out of line was not tried, and no ``tb_top`` build at -O2 was timed.

Measured results in detail
--------------------------

Results measured on this release. Each row names the make target that produced it.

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
     - 37 deliberate one-line faults, 2 of them waived with their reasons. CI's last whole run of the table gave 25 killed, 8 proved equal, 2 waived and 2 undecided (M010 and M031, whose induction proofs did not build or end), and failed. A run of the five rows whose proofs have changed since (M010, M018, M031, M035 and M036, by ``scripts/mutants_run.py --only``) gave 5 proved equal and nothing undecided in 31 minutes on 2 jobs, with the four testbench builds the longest part. The whole table has not been run since. M010 and M031 are proved by 4-induction from reset, and M018 on the whole design at its own parameters. M035 holds for every slot level with two x bits of the mutant tied to 0, as simulation reads them, and M036 only with its undriven bits tied to 0. M042 to M044 bring back M037, M039 and M040, whose lines were rewritten, and M016, M022 and M027 are out because they did not build (``make mutants``)
     - every row killed or proved equal, at most two waived
   * - Formal proofs
     - TMR word of 4 bits and of 1 bit under any two flips (unbounded), SECDED single and double flips, AXI4 writer order and beats (bounded, depth 12), AXI4 writer never three cycles without a step while busy under bounded backpressure (unbounded), descriptor writes only into freed descriptors, at DESC_PROD, once per event and in start order, with one outcome per event (unbounded, rings of 2 to 8 descriptors), payload bursts only into freed payload space and inside a page (unbounded, 1 to 3 pages), trigger slots never held by two events and DROP_SLOT exactly when both are held (unbounded) (``make formal``). No end-to-end progress bound of the readout and record path is proved (known issues)
     - proofs pass
   * - Synthesis at the slow corner
     - 772,771 cells (109,043 registers), 585 TMR words in 1,755 copies and 3 length copies kept, setup WNS -0.62 ns, TNS -1.83 ns by ideal clocks over 5 endpoints (the capture readout's field check, the record writer's burst decision word and the tree engine's check register), layout estimate +0.05 ns (``make synth``, known issues). The run before the record writer decided its bursts a cycle ahead gave 772,577 cells, WNS -2.01 ns and TNS -556.36 ns, all in the record writer's planner and AXI writer. On the RTL before the control-state protection: 736,486 cells (106,027 registers), 19.32 mm2 with the same 16 macros as before, 517 TMR words in 1,551 copies and 3 length copies kept, setup WNS +0.06 ns, TNS 0, worst endpoints the front end's high-pass accumulator (``u_front_end.r3_acc_reg``) from ``u_front_end.r2_filter_snoop_reg`` and the readout's field check (``u_capture.u_readout.field_bad_reg``, +0.07 ns), the same in two runs of the final RTL (``make synth``). The layout estimate of the same runs gives +0.10 ns. A run before the readout's parity and increment were split missed by -1.14 ns (known issues)
     - 64 MHz met
   * - Layout unit by unit at 64 MHz, slow and fast corners
     - every unit that ``crs_top`` instantiates, and ``crs_tree_walker`` inside ``crs_tree``, with every net routed, no router DRC violation and no negative setup or hold slack (``make pnr UNIT=...``, table below), on the RTL before this release's last changes. Every laid-out unit but ``crs_timebase`` changed after its layout and was not laid out again, and ``crs_top`` as a whole was not laid out (known issues)
     - every net routed, no router DRC violation, no negative setup or hold slack at the slow and fast corners
   * - Equivalence of routed netlists with their RTL
     - every routed unit netlist proved equal, macros compared at their pins (``make equiv UNIT=...``, table below)
     - each routed netlist equal to its RTL
   * - Gate-level run from X
     - On the synthesized ``crs_top`` (676,408 cells) from X, without timing: ``top_smoke``, ``top_back_to_back`` and ``top_generated`` pass with every record bit-exact with the reference model (3,111, 37,250 and 42,869 checks, ``make gate-top TEST=smoke``, ``make gate-top TEST=back_to_back SEED=3`` and ``make gate-top TEST=generated SEED=2 ARGS=+events=6``), and the log2 ratios of ``top_generated`` are within 0.0060 of float64 as on the RTL. Every control output is known and low before the first clock edge and in every reset cycle, and known in every cycle after reset (``make gate-top TEST=reset_x``). One flipped bit of a ring macro word and one flipped copy in each of seven TMR words leave both records of two impacts bit-exact, with CE 1, UE 0 and TMR_FIX 7 (``make gate-top TEST=netlist_upset``). The simulator compiled the netlist in 8 to 16 seconds and ran 150 to 440 cycles per second in at most 1.5 GB on the shared machine (``top_generated``, 419,850 cycles, took 35 minutes). ``timebase_s1`` and ``timebase_s2`` pass on the routed ``crs_timebase`` from X (31,969 and 30,423 checks, ``make gate-test UNIT=crs_timebase TEST=timebase_s1``)
     - one top-level test passes on the synthesized netlist, which leaves reset from X with every control output known
   * - Class agreement with the float64 pipeline
     - 99.89 percent of 1,756 events, reference model only with 9/7 energies, 2,000 events (``make model-run EVENTS=2000``); on the RTL not finished (``make full``, known issues)
     - 99.5 percent of 20,000 events
   * - 9/7 coefficients against float64
     - 0.82 LSB worst (D5), reference model's fixed-point arithmetic on generated events (``make model-run EVENTS=2000``)
     - 2 LSB
   * - 9/7 coefficients of the RTL engine against float64, every window length, full-scale worst-case inputs
     - 0.91 LSB worst (A5), D1 0.78, D2 0.68, D3 0.66, D4 0.72, D5 0.86, every coefficient bit-exact with the reference model, largest output 21,505 (D2), ``dwt97_*`` (``make test``)
     - 2 LSB
   * - Log2 ratio error
     - 0.0060 worst on the RTL over the 7 records of ``top_generated``, 0.0042 over the 5 records of ``top_energy_lengths_noise`` and 0.0056 over the 28 records of ``top_energy_lengths`` (noise-free ringing at 30 to 100 LSB on eight channels and clipped input, W of 256, 1,184 and 2,048), each against the float64 convolution, 0.0068 over the random and full-scale bands of ``feature_energy_random*``, 0.0152 for 3-LSB noise in ``feature_energy_noise`` (``make test``); 0.0079 worst, reference model only (``make model-run EVENTS=2000``); 0.029 worst for one 3-LSB noise channel at W = 256, reference model only, and larger misses for single spikes and slow waves on one channel (``make model-noise``, known issue)
     - 1/64
   * - Sustained traffic, two instances
     - 0.93 percent of 535 triggers dropped (5 DROP_SLOT, no DROP_DESC or DROP_DESC_ERR), and the upper end of the two-sided 95 percent Clopper-Pearson interval over both runs is 2.17 percent, so the target is not shown (known issues). By seed (1 to 6, 8, 9) 0, 0, 0, 1.43, 1.32, 2.70, 2.04 and 0 percent, at most 4.2 percent on one instance (1 of 24). 530 records, none TRUNCATED, and 1,020,183 retriggers from 592 impacts at W = 2,048, P = 512 and HOLDOFF = 1,024, with a payload ring of 64 pages (256 KB) and 256 descriptors per instance: 40 impacts per instance on each of seeds 1 to 6 (``make traffic EVENTS=40 SEEDS="1 2 3 4 5 6" SLOW_SEEDS="7" SLOW_EVENTS=20``) and 28 on seeds 8 and 9 (``make traffic EVENTS=28 SEEDS="8 9" SLOW_SEEDS="7" SLOW_EVENTS=20``). Every trigger ended as one record or one counted drop, no record was out of timestamp order and no run hung. With 4 descriptors and a consumer that polls every 500,000 cycles (slow seed 7 of the second run, 20 impacts per instance) the descriptor ring filled: 33 triggers, 29 records and 4 DROP_DESC, every trigger one record or one counted drop, in order, and no hang. 6 impacts each at W = 1,024, 6 and 5 triggers, as many records and 0 drops, ``top_dual_sustained`` (its line of ``dv/tests.list`` run on the ``make traffic`` build, not through ``make test``). Both consumers stopped after the second impact until both rings of both instances were full, with 4 descriptors and 4 pages: 9 and 6 triggers, 6 and 5 records, 3 and 1 DROP_DESC, 3 TRUNCATED on each instance, every trigger one record or one counted drop and no hang after the consumers resumed, ``top_dual_stall`` (``make test``). The run at 2,000 triggers per instance had not finished (``make traffic``, known issues)
     - fewer than 1 percent dropped
   * - Scrub sweep of every memory at the reset SCRUB_INTERVAL, ADC stopped
     - within 524,288 cycles, ``top_scrub_sweep`` (``make test``)
     - 2,000,000 cycles
   * - Scrub sweep of every memory at the reset SCRUB_INTERVAL under back-to-back events with payload backpressure, one flip in every word, observed every 2,048 cycles and on the cycle of each bound
     - every memory inside its bound: tree bank macros 524,288 cycles (bound 525,056); capture rings 63,488, swept by their own writes; tree root tables 6,144 and 16,384 (bound 16,384); the tree engine's feature vector 6,144 (16,384); trigger snapshot 4,096 (8,192); descriptor buffers 6,144 and 8,192 (8,192); every other flop array (9/7 contexts, queues and samples, energy accumulators, feature state, 5/3 arrays, coder contexts, front-end state, payload FIFO, error log) 2,048, ``top_scrub_traffic`` (``make test``). A figure is the first scan that found no flipped word, and a memory passes when the scan on the cycle of its bound finds no flipped word. The run also requires the payload FIFO to pass its high-water mark.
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
   * - Upsets in the control registers, one flipped bit of one register per event at a random cycle, under back-to-back events with payload backpressure, 200 events on each of seeds 101 to 103
     - not met on this RTL: ``top_control_s1`` to ``_s3`` fail (known failures), because the register table leaves 1,986 flops of the elaborated design unnamed, and on the trigger's count pulses and the W data register (Known issues). Over the three runs of 200 flips (flips, equal, flagged, silent, no record, hung): none 134 (19, 111, 2, 2, 0), TMR 183 (141, 39, 0, 3, 0), SECDED 16 (15, 1, 0, 0, 0), parity 262 (60, 198, 0, 4, 0), compared 5 (4, 1, 0, 0, 0). No run hung, and the two silent differences (s1) follow flips of the trigger's count pulses and parity rows. ``top_control_data_s1`` (one data-register flip per event, 200 events): no hang and no record that no flip could reach differs from the model, and it fails only on two W data flips that break W stability. These figures come from one run of each line (``make test`` lines, run with ``scripts/run_tests.py --only``)
     - a single flip leaves outputs unchanged and is counted, a double flip flags the record, nothing hangs
   * - Upsets at random words of random memories and TMR words under back-to-back events with payload backpressure, after a flip in every word of every memory at the reset SCRUB_INTERVAL
     - 32 flips at SCRUB_INTERVAL 16: 29 single (22 in memories, 15 of them corrected and counted, 7 rewritten before any read, and 7 TMR words, each counted once in TMR_FIX) and 3 double (two in tree bank 0, each marking the bank BAD and followed by BANK_CLEAR and a reload, and one in the 5/3 output queue, counted in UE by the scrubber with no record of its batch flagged), every single-flipped word gone within its bound (slowest 32,256 cycles, bound 33,539 for a macro), 18 records, none differing from the model and none flagged after single flips only. Every memory swept within its bound at SCRUB_INTERVAL 256 under traffic, slowest 524,288 cycles. ``top_upsets_scale_s1`` (``make test``). ``make upsets`` was not run (known issues)
     - a single flip leaves outputs unchanged and is counted, a double flip flags the record or marks the bank BAD and the event unclassified, never a silent wrong class, every memory swept within 2,000,000 cycles
   * - Reconfiguration under traffic: banks reloaded, thresholds, W and P changed by COMMIT every few records
     - 4 commits, none refused and none needing TRIG_EN cleared, 3 bank loads, 3 W changes (one applied while the event before it held its slot), 1 threshold and 3 P changes over 13 records, every record equal to the model and carrying the generation, W, P, bank and bank ID of its own set, STATUS.GENERATION equal to the applies counted. ``top_reconfig_scale_s1`` (``make test``). ``make reconfig`` was not run (known issues)
     - every record carries its bank ID and is classified wholly by the old or the new set
   * - Line and branch coverage of ``rtl/*.v`` over every test, and the checkers' cover points
     - 99.8 percent of lines (4,092 of 4,100), 99.9 percent of branches (1,706 of 1,708), 29 of 29 cover points hit, from the one test run on the coverage build of a clean clone of this release (``make test``, in CI), without ``top_upsets_scale_s1``, which failed in that run (Known issues). ``top_clear_skew`` stops before it writes coverage data (known failure). The previous release gave 99.6 and 99.6 percent
     - 90 percent, every cover point

Layout of units
---------------

Each unit is synthesized alone and laid out from ``syn/config.mk`` and ``syn/crs.sdc`` with ``clk`` at 15.625 ns, an uncertainty of 0.3 ns, and on every other port a maximum delay of 5.47 ns and a minimum delay of 0.8 ns (inputs) or 0.3 ns (outputs). Cells and area of synthesis come from ``make synth UNIT=...``. The routed cells (without fill cells) and their area, the worst slack at each corner after detailed route with extracted parasitics and the router's DRC count come from ``make pnr UNIT=...``, and the equivalence result from ``make equiv UNIT=...``. Slacks are in ns and areas in um2. Every row is of this release's RTL.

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
     - 1,900 (172), 25,177
     - 2,373, 30,112
     - 2.50, 3.62
     - 0.55, 0.20
     - 0
     - equivalent
   * - ``crs_dwt_sched``
     - 1,309 (165), 19,129
     - 1,549, 21,482
     - 6.62, 8.52
     - 0.42, 0.20
     - 0
     - equivalent
   * - ``crs_front_end``
     - 24,868 (4,182), 407,256
     - 33,338, 506,172
     - 4.97, 7.91
     - 0.28, 0.18
     - 0
     - equivalent
   * - ``crs_rice``
     - 35,653 (4,718), 550,623
     - 44,267, 639,505
     - 5.22, 7.98
     - 0.35, 0.18
     - 0
     - equivalent
   * - ``crs_trigger``
     - 59,005 (8,096), 875,748
     - 75,148, 1,056,610
     - 2.84, 6.95
     - 0.31, 0.18
     - 0
     - not proved (no answer, exit 2)
   * - ``crs_feature``
     - 80,248 (12,232), 1,281,041
     - 103,806, 1,538,490
     - 2.65, 3.90
     - 0.33, 0.15
     - 0
     - equivalent
   * - ``crs_dwt53``
     - 84,008 (12,082), 1,331,308
     - 112,827, 1,599,290
     - 4.70, 7.82
     - 0.33, 0.17
     - 0
     - equivalent
   * - ``crs_dwt97``
     - 220,105 (33,574), 3,546,701
     - 288,893, 4,271,780
     - 3.63, 7.42
     - 0.35, 0.14
     - 0
     - equivalent
   * - ``crs_regfile``
     - 87,130 (8,749), 1,170,695
     - 104,891, 1,365,390
     - 3.07, 3.83
     - 0.34, 0.15
     - 0
     - equivalent
   * - ``crs_record``
     - 112,990 (15,292), 1,744,528
     - 147,466, 2,079,520
     - 2.59, 3.63
     - 0.32, 0.15
     - 0
     - equivalent
   * - ``crs_capture``, with 8 macros
     - 64,448 (8,434), 4,893,756
     - 82,977, 1,172,430
     - 1.82, 3.69
     - 0.24, 0.10
     - 0
     - equivalent
   * - ``crs_tree``, with 8 macros
     - 64,178 (8,495), 4,903,525
     - 80,963, 1,156,280
     - 2.40, 3.68
     - 0.27, 0.13
     - 0
     - equivalent
   * - ``crs_tree_walker``, inside ``crs_tree``
     - 1,958 (333), 32,593
     - 2,795, 41,477
     - 1.76, 3.30
     - 0.45, 0.19
     - 0
     - equivalent

Known issues
------------

Each line is a failing test, a missed target, an unbuilt feature or a known weakness, with its reason.

* The trigger's count pulses, its check result and the valid and flag bits of its hit pipeline are voted words, and its registered settings are compared with a copy. The votes of ``hit_valid``, ``hit_frame_start``, ``hit_wd`` and ``check_fail_reg`` sit at the head of the trigger decision. ``make synth UNIT=crs_trigger`` on this RTL gives -1.43 ns of worst setup slack by ideal clocks (58,170 cells, 7,962 registers, 442 TMR words). Every endpoint that misses is reached from an input port under the unit's port budget (``cap_first_seq`` into the first window bits of the hit stage, ``fe_sample`` into the squares), and the worst path between two registers keeps 1.86 ns. The estimate of its layout meets the clock with 0.09 ns to spare. Layout, the equivalence check and the ``crs_top`` synthesis were not run on this RTL.
* The threshold snapshot is two arrays of 16 words, one per slot. ``top_scrub_traffic`` was not run on this organization, so the design description gives no measured sweep for it.
* A flip of a data register of the trigger's hit path (a square, a threshold product, a frame number or ``hit_over``) can add, lose or move one trigger, and a trigger added or moved also moves the hold-off after it, which can turn a later candidate into a retrigger or back. This reaches beyond the event that holds the data, and no check finds it. The arithmetic of the hit test carries no check bits.
* Timing: ``make synth`` on this release's final RTL misses 64 MHz at the slow corner by ideal clocks before repair: -2.48 ns of worst setup slack and a TNS of -87.05 ns, 839,746 cells with 116,070 registers, 928 TMR words in 2,784 copies kept, while the estimate of its own layout meets the clock with +0.02 ns. The worst endpoints are new in this release: the feature unit's error queue entries from its voted count (``u_feature.u_errq.queue_reg``, -2.48 ns, from ``u_feature.u_errq.u_count``), the 9/7 error queue's voted count from the written-flag tallies (``u_dwt97.u_errq.u_count_word``, -1.86 ns), the AXI writer's W check bits from the descriptor skid buffer's voted head (``u_record.u_axi_writer.wdata_check_reg``, -1.73 ns), the front end's watchdog gap word (-1.27 ns) and the error log's overflow event (-1.25 ns). No attempt was made on these paths in this release, so the miss is listed and not closed. The run before this release's control-state work gave the figures that follow. ``make synth`` on that RTL missed 64 MHz at the slow corner by ideal clocks before repair: -1.51 ns of worst setup slack and a TNS of -16.27 ns, 773,335 cells with 109,135 registers, 591 TMR words in 1,773 copies kept, while the estimate of its own layout meets the clock with +0.007 ns. Every failing path starts at a word of the capture readout's queue (``u_capture.u_readout.g_queue[2].u_word``) and ends at the readout's bound guard word (``u_capture.u_readout.u_guard``, -1.51 ns), the record writer's guard word (``u_record.u_guard_word``, -0.93 ns), the planner's word (``u_record.u_plan.u_plan_word``, -0.70 ns), the record error counter (``u_record.u_errq.u_err_count``, -0.46 ns) or the record writer's flag word (-0.25 ns), apart from the planner's burst parity (``u_record.u_plan.burst_parity_reg``, -0.44 ns from PAY_PROD). These are paths between units, which the unit runs do not time. Two attempts were made on the record writer's side this release (the bursts decided a cycle ahead, then the planner's registers checked by field), so the miss is listed here with its figure. An earlier run, with the control-state protection, the progress guard and the record writer's bursts decided a cycle ahead, missed 64 MHz at the slow corner by ideal clocks before repair: -0.62 ns of worst setup slack and a TNS of -1.83 ns over 5 endpoints, 772,771 cells with 109,043 registers, 585 TMR words in 1,755 copies kept. The worst endpoints are the capture readout's field check (``u_capture.u_readout.field_bad_reg``, -0.62 ns), the record writer's burst decision word (``u_record.u_plan.u_burst_word``, -0.36 ns, from the planner's voted slot flags through the end pointer select, the available count, the beat count and the room check) and the tree engine's check register (``u_tree.check_reg``, -0.13 ns). The estimate of its own layout gives +0.05 ns, from the capture start's voted word (``u_capture.u_ready_wait``) to a ring scrubber's write-back data. This run was made on the RTL before the record writer's page, room and descriptor address registers got their parity checks, which add parity trees beside the payload and descriptor requests and were synthesized in ``crs_record`` alone only (below). The run before the bursts were decided a cycle ahead missed by -2.01 ns (TNS -556.36 ns), with every worst endpoint in the record writer: PAY_PROD, the planner's slot word, the AXI writer's queue entries and queue word, each from the planner's voted word (``u_record.u_plan.u_plan_word``) through the available count and the burst decision. Registering the available count alone would have left the room check, the request and its fan-out in one cycle, so the whole decision moved a cycle ahead instead. The figures that follow are of the RTL before this change: ``make synth`` on that RTL met 64 MHz at the slow corner (ideal clock before repair) with +0.06 ns of worst setup slack and a TNS of 0, on the front end's high-pass accumulator (``u_front_end.r3_acc_reg``) from ``u_front_end.r2_filter_snoop_reg``, through the same-channel select, the leak shift, the three-operand sum and the saturation, a one-cycle loop that was not changed, and the estimate of its own layout gives +0.10 ns from a ring macro's read data to ``u_capture.g_ring[3].u_ring.s2_ce_reg``. It has 736,486 cells with 106,027 registers. The next endpoint is the readout's field check (``u_capture.u_readout.field_bad_reg[1]`` from ``slot_ws_reg``, +0.07 ns). Two runs of the final RTL gave the same figures. On the RTL before the record writer's span words and TMR positions were merged, two runs gave +0.03 ns on the trigger slots' prior words (``u_trigger.g_slot[0].u_slot.g_prior[3].u_word``) from ``u_trigger.u_hit.hit_seq``, with 730,690 cells. The run before, with the readout's run state newly in a TMR word (``u_state``), missed by -1.14 ns (TNS -3.05 ns over 4 endpoints), all in ``u_capture.u_readout`` from the voted run bit: the position parity (``track_parity_reg``) through a parity tree of about 300 bits behind emit and step, and ``fseq_after_reg[31:28]`` through a 32-bit incrementer that synthesis built with step as its carry in. The readout now forms the parity of each outcome of emit, step and a finished word from registers and lets those signals select last, and holds the increment of ``fseq_after_reg`` in a register of its own. A run of the design before the TMR run state met with +0.10 ns on the record writer's length copies and had 726,836 cells. A run of the same design before the front end's split gave the same cell count and the same endpoints (``make synth``). Two runs of ``make synth`` on the RTL before the flop arrays' second write-back port and the front end's split gave the same figures as each other: 676,408 cells, +0.15 ns of worst setup slack and a TNS of 0, on the trigger slots' window words (``u_trigger.g_slot[1].u_slot.g_take``) from ``u_capture.u_readout.queue_first_reg``, with the front end's accumulator at +0.42 ns (``u_front_end.r3_acc_reg[12]``), the trigger's threshold stage at +0.47 ns and no 5/3 stage 3 word among the 200 endpoints of the report, whose last had +0.55 ns. The estimate of its own layout gave +0.07 ns from ``rst_n`` to ``irq`` in both. Those two runs missed nowhere, so no RTL was changed for timing until the readout's TMR run state. The two runs of the same RTL were alike, and the spread of about 1.5 ns given below is between runs of slightly different RTL, where synthesis spends the slack on other paths. The second write-back port moved the worst endpoint to the record writer, whose RTL did not change, so the margin of +0.10 ns that it gave was inside that spread. A run of nearly the same RTL, before the trigger's apply spans, the front end's held settings and the TMR control words were merged, missed by -0.39 ns (total -6.98 ns over 19 endpoints), all in the front end's high-pass accumulator (``u_front_end.r3_acc_reg`` from ``u_front_end.r2_filter_snoop_reg``, through the same-channel select of the filter state, the leak shift, the three-operand sum and the saturation), a one-cycle loop that was not changed. In the run before, which failed only on the 5/3 engine's stage 3 words (-0.13 ns, -0.25 ns in total, from ``u_dwt53.s2_level1_reg`` through the word select and four adders in series), it had more slack than the trigger's threshold stage (+0.17 ns). The 5/3 predict and update now take one carry-save row and one adder each, and the worst 5/3 endpoint (``u_dwt53.s3_word35_reg[63]``) meets with +0.04 ns, because synthesis built the shorter sums as ripple adders and spent the time gained on area. The new step was proved equal to the old one on every output by a SAT proof of a miter of the two modules, run outside the make targets. After the front end the worst are three more 5/3 stage 3 words (+0.09 to +0.10 ns) and the trigger's threshold stage (``u_trigger.u_hit.s3_thr_reg``, +0.43 ns). The capture readout buffer, which missed by -0.61 ns with a total of -103.57 ns from ``u_capture.u_readout.slot_reg`` through the full-width comparison of the frame with its padding, the buffer check and its write-back, is no longer among the 200 endpoints that the report lists, whose last has +1.07 ns, and the capture's worst listed endpoint is ``u_capture.u_poison.entry_addr_reg`` at +0.68 ns. The readout now registers its comparisons of frame, padding and write position a cycle ahead and reads queued window fields from registers, and the register file checks the shadow set's limits a cycle ahead, because runs made on the way failed on the readout's own new comparisons (-2.66 and -1.01 ns) and on the trigger's hold-off and slot registers from the shadow W and P word through the commit check and the apply (-1.28 and -0.84 ns). Earlier in this release the payload length's encode moved a cycle after its subtraction through three compared copies (-0.86 ns on ``u_record.u_plan.info_check_reg`` before), the 9/7 queue write was decoded a cycle early and its error queue counts off the report path (-0.84 ns on ``u_dwt97.u_to_out`` before), and the front end's watchdog limit was registered (-0.51 ns before). The trigger's slots moved to TMR words voted in narrow words, and the capture's queued-age test was split in two parts, because a wide vote took about a third of the cycle. The design grew from 583,112 cells before this release's EDAC and timing changes to 647,594 in a run with the flop arrays' second write port for scrub write-backs, the bounded 9/7 wait and the length copies, and the share of each was not measured. Synthesis builds every path just fast enough for its own estimate of the layout and spends the rest on area, so the slack timed here with ideal clocks and unbuffered fan-out lands near zero on whichever paths carry wide fan-out, and runs of nearly the same RTL have varied by about 1.5 ns. An earlier run of this release also failed on one 5/3 stage 3 word (-0.08 ns).
* The capture readout's window field copies (``u_capture.u_readout.slot_ws_reg``, ``slot_ws_next_reg``, ``slot_w_reg``) are compared with the voted fields in every cycle, and a difference while the slot is queued or read ends that slot's readout flagged. This flags the event also when the flip decided nothing. A flip of the queued slot's copy can also decide one pause of the running readout, which then sends one sample under ``pay_hwm`` or pauses one cycle, and that record is unchanged. ``capture_field_copies`` flips the copies of a running or queued slot, but not in the cycle of a start, so the start comparison (ID 57 address 1) is still run by no test.
* The readout's registered comparisons are exact only while a queued slot's window fields do not change, which holds because the trigger writes them at the take alone. The capture checker asserts this (``a_queued_window``), asserts that a copy that differs from them is found in the next cycle (``a_copy_found``, ``a_copy_found_1``) and compares every registered comparison with the same comparison made from the registers of its cycle (``a_pad_beyond``, ``a_pad_at``, ``a_pad_ready``, ``a_group_ready``). A cycle in which the readout position fails its parity or a registered comparison differs from its inverted copy is left out of ``a_pad_beyond``, ``a_pad_at``, ``a_pad_ready`` and ``a_group_ready``, because ``capture_guard`` and ``capture_field_copies`` flip these bits and the readout then ends. These assertions ran in ``capture_*``, ``acquire_*``, ``top_window_extremes``, ``top_pretrigger_short``, ``top_upset_arrays_s1``, ``top_staging_s1`` and ``top_staging_s10`` to ``s13``, not in the rest of the suite.
* Three deliberate test bugs, planted on copies of the RTL and run once in ``capture_s1``, were each caught by the new assertions: the start ignored in the selection of the registered comparisons (``a_group_ready``, ``a_pad_beyond``), the step ignored (``a_group_ready``), and a pad load ignored (``a_pad_ready`` only, twice). With the pad load ignored neither ``a_pad_beyond`` nor ``a_pad_at`` fired and the test's own sample checks passed, so no run reached a pad set on the slot being read at a frame whose position against the pad then differs. Such a case is checked only by those assertions, and no test is known to reach it.
* The register file checks the shadow set's limits from the value that each shadow word takes next. A voted shadow word that changes without a write, which takes two flipped copies of one word, reaches the held check a cycle late. The held check is a TMR word whose corrections are counted with the commit word's, so one flip in each of them in one cycle counts once.
* The payload length waits one cycle in three copies between its subtraction and its encode, for timing. Copies that disagree are counted and the length is formed again once, and then voted, but the same bit flipped in all three copies within that one cycle, or in two copies at both encodes, reaches the record with good check bits and no flag. The copies stay apart by the kept hierarchy of ``crs_copy_reg``, which ``make synth`` checks in the netlist.
* A one-bit TMR word (the descriptor room, and the trigger slots' status and window bits) keeps odd parity, so that synthesis cannot merge a copy's parity register with its data register as it did with even parity. Every one of the 98 one-bit copy modules of the ``make synth`` netlist was seen to keep two registers, by a count over the netlist outside the make target, which does not repeat it. No netlist upset run shows the two-flip case.
* The design has 736,486 cells (``make synth``), 5,796 more than before the record writer's span words and TMR positions. Before the readout's TMR run state it had 726,836, 50,428 more than the 676,408 of the two runs before the flop arrays' second write-back port, which takes a data select on every bit of every flop array and an encoder per array. The 9/7 engine synthesized alone, before that port, was 182,811 cells with 31,484 registers (``make synth UNIT=crs_dwt97``). An earlier run gave it about 128,600 cells, most of them the SECDED flop arrays of its contexts and level queues, and the share of the arrays was not measured again.
* The 9/7 engine holds 22,656 bits of SECDED flop arrays by its design description (the unit testbench counts 13,152 bits in the eight arrays it finds), more on its own than the storage budget of about 20 Kbit for all flop arrays. The queues are deep because the lowest-level-first drain rule lets up to six lows wait at levels 3 to 5. A rule that drains the highest level first, and takes a low only from the second frame after its push, needs at most three and ends by frame W + 24 in a simulation of the step rule. It changes the step rule and was not built.
* The readout's bound and checks, the schedule's new TMR words, the coder's end guard and the 9/7 level check were run in ``capture_*``, ``dwt53_*``, ``rice_*``, ``dwt97_*``, ``top_smoke``, ``top_back_to_back``, ``top_generated``, ``top_upset_arrays`` (1,527 TMR copy flips, 1,527 TMR_FIX), ``top_staging_s1`` and ``top_scrub_traffic``, all passing, with ``make lint`` and ``make elab`` clean. The rest of ``make test``, ``make coverage``, ``make mutants`` and ``make formal`` were not run on this RTL, so the coverage, mutant and formal figures above are those of the earlier RTL, and the new lines of the guards are not in the coverage figure. The top-level tests ran on a build made before the 9/7 checker took the level check's report, which no top-level test makes.
* Every unit changed in this release (control-state protection, the readout's age rules, the early end through the schedule, the trigger's snapshot and frame error history, the register file's clear rules). On this RTL ``make pnr`` was run for every unit that ``crs_top`` instantiates and for ``crs_tree_walker``, and each met its checks (Layout of units). ``make equiv`` proved every routed netlist equal to its RTL except that of ``crs_trigger``, for which it gave no answer (exit 2): it paired no registers and suspects a hit-stage flag word (``u_hit.g_stage[2].g_flag[5]``) against the stage before it, with 142 golden registers merged by synthesis, and this was not traced, so that netlist is not proved equal to its RTL. ``make gate-top`` was not run on this RTL, so the netlist runs are of an earlier RTL. ``crs_top`` as a whole was not laid out.
* Every unit is constrained with the same port budgets (a maximum of 35 percent of the period on each side), not with the delays of the units around it in ``crs_top``. A unit that passes alone therefore does not show that the paths between units meet 64 MHz.
* By the synthesis estimate with ideal clocks, ``crs_trigger``, ``crs_capture`` and ``crs_feature`` miss setup by 1.43, 1.54 and 0.46 ns when synthesized alone (``make synth UNIT=...``), while the layouts of ``crs_capture`` and ``crs_feature`` meet it with 1.27 and 3.72 ns at the slow corner (the trigger's layout is not of this RTL, above). ``crs_capture`` holds every failing endpoint of the ``crs_top`` synthesis above, but its layout alone has other port budgets and a built clock tree, so it does not settle that miss.
* The flow's repair with a hold margin of 0.2 ns inserted from 151 (``crs_dwt_sched``) to 70,134 (``crs_dwt97``) buffers, in every unit past 1,000 cells most of them counted as hold buffers (53,514 in ``crs_dwt97``), and these are most of the growth from the synthesized to the routed cell count (``crs_dwt97`` from 182,811 to 258,576). The final hold slack at the fast corner is below the margin in all but three small units, 0.09 ns at the least (``crs_capture``), and never negative.
* The layout checks are the router's DRC count, the nets left without wires and static timing. The kit's DRC and LVS decks were not run on any layout. The router reported no antenna violation, which ``syn/check_pnr.py`` does not check.
* The equivalence check runs in mode ``replace`` with free registers: every power-up of the routed netlist must act as some power-up of the RTL, and registers are not paired one to one. An x of the RTL as read, found in every unit but ``crs_timebase`` and ``crs_trigger``, must be matched for every value it could take (``golden_x: free``). The check was seen to fail (exit 1) once, on a copy of the routed ``crs_tree_walker`` netlist with one NAND gate made an AND gate, run by hand outside the make target.
* ``timebase_s1`` and ``timebase_s2`` failed on the routed ``crs_timebase`` at first (1,121 and 609 errors), because the testbench could raise or drop ``time_sync`` exactly on a rising clock edge, where the RTL sampled the old level and the netlist, whose clock passes the zero-delay buffers of the clock tree, the new one. The testbench now keeps both edges of every pulse off the clock edges, and both tests pass on the netlist from X (``make gate-test UNIT=crs_timebase TEST=timebase_s1``). ``dv/gate/crs_timebase.sv`` forms the three internal nets that the testbench reads (``load_now``, ``sync_edge`` and ``load_pending_reg``) again from the netlist's registers. No other unit testbench runs on a netlist, because each reaches into the RTL hierarchy for upsets or bound checkers.
* Only ``top_smoke``, ``top_back_to_back`` and ``top_generated`` of the top-level tests ran on the netlist of ``crs_top`` (``make gate-top``), besides its own tests ``reset_x`` and ``netlist_upset``. The netlist was the synthesized one, because ``crs_top`` was not laid out, and it ran with zero-delay cells and no SDF timing. The netlist build of the testbench leaves out the unit checkers and the upset, staging and queue tests, which reach into the RTL hierarchy. Only the port checker of ``crs_top`` and the reference model check the netlist.
* The outputs of ``crs_top`` are gated by ``rst_n`` in the netlist, so they are known and low during reset whatever the registers hold. Only the cycles after reset in ``reset_x`` show that the registers behind them were reset.
* ``netlist_upset`` flips one copy of seven of the 503 TMR words and one bit of one ring macro word. It does not flip two copies of one word or two bits of one macro word, so the netlist run shows no double flip. It was run with one seed only. A run outside the make target with bit 5 and the parity bit of the active WINDOW word flipped in two copies failed on the second record, as it must.
* ``top_smoke`` fails on this RTL from X in the event-driven simulator (its run target in ``tools/``, ``TEST=top_smoke``): the readout's inverted copies of its registered comparisons are checked every cycle, and at the first start the comparisons that the start does not select (``group_fseq_reg``, ``group_fseq_next_reg``, ``position_held_reg``, ``position_load_reg`` and their next values) are still unknown, because the position they come from is loaded only at a start. The check is then unknown, the readout's run state becomes unknown and the event comes out ABORTED, and the TMR_FIX sum, which counts its own word's correction, keeps ``irq`` unknown from then on. In two-state simulation and in silicon a comparison and its copy are formed from the same value and agree. The mend is to check only the comparisons that the cycle selects, or to reset the position registers. Three earlier causes found by the same run were mended (voted UE flags of the 5/3 output queue and the coder, and the tree engine's bank window stages, each now taken with its valid). The run passed on the RTL before this release.
* The SRAM read plus SECDED decode fits the fixed two-cycle latency with +1.51 ns at the slow corner, from a timing run of the synthesized netlist outside the make targets, so no make target repeats that figure yet.
* Coverage exclusions are the constant functions that only set parameters at elaboration. Before they were excluded the same tests gave 96.4 percent of lines and 97.2 percent of branches (``make coverage``). A line counts as hit when any point on it is hit, and Verilator counts case items as lines, so the branch figure holds only if, else and conditional arms.
* Coverage holes that no test reaches: a capture queue push and pop in the same cycle, a second poisoned ring word in one macro while the first is held, an uncorrectable read in the feature unit's send pipeline that alone sets the event error, the record error queue's lost flag at a saturated count, and a tree event that finds its bank still initializing. The recovery arms of the descriptor buffer's, the record's and the payload planner's state machines from an unused encoding are reached only by an upset of the state register, which no test injects, so they stay in the measure. This list was read from an earlier coverage report. The report of this release (``make coverage``) leaves points unhit in ``crs_capture_poison.v`` (24 of 27 lines), ``crs_capture_readout.v`` (154 of 159 lines, 64 of 66 branches), ``crs_record_errq.v`` (64 of 66 lines, 32 of 34 branches), ``crs_desc_buf.v``, ``crs_record.v``, ``crs_record_plan.v`` and ``crs_feature.v`` (one each), and these were not all matched to the list.
* The full 20,000-event run on the RTL (``make full``) had not finished, so class agreement and latency over that set are not measured on the RTL. Its first 9 shards (225 events) gave 162 records bit-exact with the model, 150 of 150 compared records in class agreement with the float64 pipeline and a worst decision latency of 36,213 cycles. These figures are partial and not final (verification plan, Scale runs).
* ``make full`` fails while any record cannot be compared with the float64 pipeline, and 12 of those 162 records could not be. Four triggered after the end of their shard's stream (frame 118,785 or 118,786 of 118,784), once the testbench has restarted the ADC model after playback, so they are no generated event. Eight, in shard 4 (W = 1,376), have a first-hit time that the model-alone run also gives, with another class or margin. The model-alone run frees each slot a fixed 4,000 cycles after its window, where the testbench's memory does not, and that difference was not traced further. The float64 side takes its windows from that run, so a comparison of every record needs the testbench to dump the events of its own model, which ``tb_top`` does not do yet.
* ``tb_dual`` waits for the impacts to ring out in steps that note progress, so its cycle watchdog cannot fire while traffic runs. A hang there is caught by the drain's cycle limit or by the wall-clock limit of the run. Found by reading.
* A stall seed of ``make traffic`` needs enough impacts after STALL_AFTER to fill 16 descriptors and the payload ring on both instances. A check run with 25 impacts per instance (``scripts/shard_run.py --mode traffic --events 25 --seeds "" --stall-seeds 3``) failed because instance 2 had neither TRUNCATED nor DROP_DESC when its last impact had rung out, and a stall seed at the default 100 impacts was not run.
* ``scripts/shard_run.py`` takes the maximum of a ``SCALE`` key that ends in ``_max`` or holds ``_max_`` (such as ``sweep_max_cycles``) and sums the rest. It judges a shard of the replaced scripts, which kept no exit status, from its log alone.
* Use case 4's drop rate is not shown below 1 percent. A run aimed at 2,000 triggers per instance (``make traffic EVENTS=100 SEEDS="1 ... 24" SLOW_SEEDS=25 SLOW_EVENTS=20 TIMEOUT=14400``) had not finished (verification plan, Scale runs). Its figures below are of earlier runs. ``make traffic`` counted 5 drops in 535 triggers (0.93 percent) over its two runs (``make traffic EVENTS=40 SEEDS="1 2 3 4 5 6" SLOW_SEEDS="7" SLOW_EVENTS=20`` and ``make traffic EVENTS=28 SEEDS="8 9" SLOW_SEEDS="7" SLOW_EVENTS=20``), and the upper end of the two-sided 95 percent Clopper-Pearson interval is 2.17 percent over both runs, from the script's bound (2.34 and 5.39 percent for the runs alone). Four of the eight seeds dropped more than 1 percent. Every drop was DROP_SLOT. One impact pair took 12 to 21 s of wall time on a loaded machine, so the two runs filled about 50 minutes on two simulation jobs, and longer runs were not made. An upper end below 1 percent needs at least 368 triggers with no drop, or about 1,450 triggers at a true rate of 0.5 percent. An earlier run on older RTL with an 8-page payload ring counted 7 drops in 861 triggers (``make traffic EVENTS=120 SEEDS="1 2 3 4"``), and it is not pooled with these figures because its testbench and RTL differed. ``top_traffic_long`` runs 225 back-to-back records on one instance.
* ``make traffic`` failed on seed 4 (``tb_dual`` with ``+seed=4 +test=sustained +events=1 +w=2048 +p=512 +holdoff=1024`` repeats it in seconds), where an impact still rang at the P-th frame after the apply. The trigger counted the P frames of the hold-off from frame starts at its hit stage, 25 cycles after the ADC port, so a frame already in progress when the COMMIT write was accepted counted as the first, and the DUT triggered one frame before the model (time 3,212 against 3,213). The interface specification now counts those frames at the ADC port from the first one that starts after the COMMIT write is accepted, as the model did, and the trigger leaves out the frame starts that were ahead of the write. That ``tb_dual`` case now passes and ``top_apply_ringing`` puts ringing at the P-th frame after eight applies at different words of the frame. On copies of the RTL, ``top_apply_ringing`` failed at its first apply with the old count (the DUT two frames early) and at its fifth with the skip lengthened from 24 to 31 cycles (one frame late). Seed 4 ran again for 40 impacts per instance in ``make traffic EVENTS=40 SEEDS="1 2 3 4 5 6" SLOW_SEEDS="7" SLOW_EVENTS=20`` and passed.
* After an apply the trigger leaves out the frames whose first word reached the ADC port by the cycle of the COMMIT write, of a CTRL write that cleared TRIG_EN under an open candidate, or of a DROP_DESC that stopped a capture, and the front end switches to the new FILTER, MS_MIN and GAIN values at the first frame that the trigger counts (design description, Trigger and Front end). ``top_apply_trig_en`` clears TRIG_EN at eight words of the frame under a candidate that one channel holds open, with ringing at the P-th frame after each apply and the gains of the other fifteen channels switched from 0, and ``top_apply_gain`` changes GAIN, FILTER and MS_MIN with no boundary to wait for while an impact rings through the switch, so that the first frames of each record ran under both settings. ``top_apply_gain`` passes with every record bit-exact with the model (``make test``), and on a copy of the RTL before this change it failed on all eight records, whose features and payload differ from the frame of the switch. ``top_apply_trig_en``, which checks that the model holds the commit until TRIG_EN is cleared and clears it four frames after the COMMIT write, passes too, and on the copy of the earlier RTL every one of its eight records came one or two frames early (time 2,540 against 2,542 at the first apply) and differed in every payload word. A first form of it, whose candidate hit was too weak to open a candidate at every apply, was replaced. No test puts ringing at the P-th frame after an apply made by a DROP_DESC, whose span of 25 cycles from the drop was set by reading the RTL and the model.
* A boundary made at the trigger's hit stage by a qualification that takes no slot (a retrigger, or a DROP_SLOT while no slot captures) or by the watchdog falls between two words, and the front end has already taken the old settings for a frame whose first word comes up to nine words after the boundary word. That frame runs under the old settings although the interface specification and the model give it the new ones, and the trigger counts it as the first frame of the hold-off. ``front_end_boundary`` fails on it: of the boundary words of channels 0 to 15 and a watchdog close, channels 7 to 15 and the watchdog leave the next frame at the old settings (listed in the known failures). The qualifying word's hit decision comes nine cycles after it leaves the input line, while the high-pass stage needs the settings of a word's frame two cycles after the word leaves it, so no choice of the point where the front end takes the settings can mend it. A mend needs the front end and the trigger to change together, for example by conditioning the words that follow a pending commit with both settings until the hit decision, and was not made. The same holds after a boundary made by a frame start when tag errors leave the frame that starts there shorter than 11 words. After a watchdog that leaves a threshold snapshot to fill, frame starts that reach the hit stage before the fill ends are not counted, so the hold-off then ends late by those frames. These two cases were found by reading. ``top_gain_hit_boundary`` drives the first of them with the qualifying word at channels 8, 11 and 14 and fails on this RTL, and no test drives the others.
* A flip of a data register of the front end (the input line's samples, the frame settings and the pipeline registers of the conditioning and the mean square) reaches the channel's high-pass and mean-square state, as a wrong ADC code does, so later words of that channel and later events can differ until the state has settled. The mean square decays with ``2^MS_SHIFT`` frames. Found by reading the state updates, and no test measures it.
* The timebase's ``time_sync`` synchronizer is a single ``crs_sync2`` and carries no check, so a flip of one of its two registers acts as a one-cycle pulse on the pin and can arm a load of TIME_LOAD at the next frame start. Three voted synchronizers would need the synthesis script to keep them apart, and their disagreement at a real edge could not be told from an upset. The error counts inside each unit's error queue (``crs_err_count``, shared by the units) also have no check, so a flip there changes CE or UE.
* The routed netlist wrapper of the timebase in ``dv/gate`` reads registers of the timebase as it was before its TMR words, and the timebase testbench now flips copies of those words, so the gate-level run of ``timebase_*`` needs the timebase laid out again and the wrapper brought to its names.
* The trigger acts on a CTRL write that clears TRIG_EN two cycles after the write is accepted, at its hit stage, so hits of words that were at the ADC port up to 23 cycles before the write are ignored, while the reference model still takes them. Such a hit can open or qualify a candidate in the model that the DUT never opens. The interface specification does not give the cycle at which TRIG_EN acts on words. ``top_apply_trig_en`` keeps hits away from its CTRL writes. Found by reading, not run.
* ``make traffic`` truncated none of its 530 records with a payload ring of 64 pages (256 KB, about ten events of 24 KB at W = 2,048). The 7 TRUNCATED of 854 records in the earlier run came with the testbench's old ring of 8 pages (32 KB), which held one such event. None was truncated with the larger ring, which points to the testbench's ring and not the block, but the 8-page ring was not run again on this RTL. The memory model stalls AW and W in 30 percent of cycles and answers within 40 cycles, and the run does not report how close the payload FIFO came to an overflow, so truncation by FIFO overflow was not measured.
* The descriptor ring filled only on the slow seed (4 descriptors, a consumer polling every 500,000 cycles, slow seed 7 of ``make traffic EVENTS=28 SEEDS="8 9" SLOW_SEEDS="7" SLOW_EVENTS=20``), with 4 DROP_DESC in 33 triggers. A DROP_DESC frees its slot but is not visible at the ports, so ``tb_dual`` enables only the DROP interrupt, holds the model feed at each rising edge of ``irq``, clears the interrupt and reads DROP_DESC to tell a descriptor drop from a slot drop. The dropped event is the oldest one without a record, or the one after it when a descriptor is reserved but not published at the edge. Two drops behind one edge fail the run, because their release cycles are then unknown. The first slow run (slow seed 7 of the first run) always released the oldest event without a record, which could be the one ahead still holding its reservation, and failed (unit 2, event 13 recorded where the model expected DROP_SLOT, and RETRIGGERS and CAND_EXPIRED differing). The same seed passes with the reservation counted, so that failure was the testbench's. Seeds 1 to 6 ran on the testbench before this change, which alters only DROP_DESC releases, and they had no DROP_DESC. The cycle watchdog on the slow seed is 900,000 cycles, 400,000 beyond the consumer's poll. The other interrupt causes are not enabled in ``tb_dual``, including ``top_dual_sustained``.
* Log2 ratios of bands whose coefficients are a few tenths of an LSB can miss 1/64. On one channel against the float64 9/7, the reference model's arithmetic misses in 0.83 percent of 3-LSB noise windows at W = 256 (worst 0.029) and 0.03 percent at W = 512 (worst 0.019), in 10.6 and 32.8 percent of the positions of a 30- and a 20-LSB spike at W = 256 (worst 0.43, A5 of a spike at the window edge), and in 1.6 to 6.0 percent of noise-free decaying slow waves of 10 to 300 LSB (worst 0.076, D5 at W = 512) (``make model-noise``). Float lifting with the 16-bit constants stays within 0.014 on the same inputs, and the ``fine`` values squared and logged in float64 miss about as often as the entries, so the error comes from the 9 fraction bits of the 26-bit lifting path and the 7 fraction bits of the ``fine`` values, not from the energy sums or the log2 unit. One more ``fine`` bit would need energy lanes wider than 16 bits. ``feature_energy_noise`` passes with little margin (0.0152 against 0.0156, D5 of one 3-LSB noise channel at W = 256), and no test drives a spike or a slow wave on one channel alone. No top-level record had a band of zero energy, so the ``L(0) = 0`` case is exercised in the feature unit tests only.
* Mutant rows M037, M039 and M040 left the table when their lines were rewritten and are back as M042 to M044 on the lines that now hold their logic. Eight rows follow rewritten lines with the same fault, and M033 was rewritten to a different fault of the same comparison (verification plan, Mutants). At slot levels 6 and 7, which only an upset of the schedule's unprotected ``slot_level_reg`` gives, M035's extra loop pass reads two bits past the ends of their vectors. The proof ties those x bits to 0, which gives the result of simulation, where an if on x is skipped, but a synthesis tool may set them to 1, and such a netlist is not covered.
* A word that stays uncorrectable is counted in UE again at every read of it, user or scrubber, until it is rewritten (the interface specification states this). At a short SCRUB_INTERVAL one upset can therefore count many UE and fill the error log (13 double flips gave 124 UE counts at a scrub tick every cycle in ``dwt97_upset_double``).
* A 5/3 context word flipped between its read and its rewrite in the same slot is overwritten before any read finds it, so it is never counted. ``top_error_burst`` flips those words during an ADC gap.
* A frame with a repeated valid word (17 words) starts the next frame early and advances time by one frame, with frame errors counted, as the frame rules state.
* RETRIGGERS counts every qualified coincidence in a hold-off, so the triggering impact's own ringing dominates it and it does not count independent impacts.
* With corrupted tags, a channel that recurs within four words loses the earlier word's mean-square update, which the reference model bounds but cannot predict.
* Control state under upsets (interface specification, Control state). Every unit's control registers are TMR words or carry parity whose failure reports the unit's control-check memory ID (23, 39, 47, 61, 62, 63), counts UE and, between the readout and the record writer, raises an abort that makes the record writer end the events in flight as ABORTED records and clear those units. In this release the front end's watchdog, input line, frame tracking, stage flags and sequence number, the timebase's time and load control, every memory wrapper's init sweep, scrubber and write-back control, the AXI4-Lite slave's valid, started and response bits, the counters' pending and registered increments, the bank window's request bits and staged low words, the error queues' counts, the trigger's count pulses, check result and hit-stage flags, and the report and UE flags of the 5/3 engine, the coder, the 9/7 engine and the band energy pass became TMR words, the trigger's registered settings are compared with a copy, the readout's registered comparisons carry an inverted copy and the AXI writer's W data register carries check bits. Left without a check, each named in the design description: the AXI4-Lite slave's address, data and strobe registers (72 bits), where a flip while a write waits can send it to another register or bank word; the error log's head, tail, count, overflow and valid bits; the carry registers of ``crs_err_count``, where a flip adds or loses up to 31 CE or UE counts, left plain because the paths into them miss 64 MHz; the write-back data registers of the memory wrappers (``wb_data_reg``, ``user_wb_data_reg``), where a flip writes a wrong word back with fresh check bits; the one-cycle report address registers of the 5/3 engine, the coder, the 9/7 engine and the band energy pass; and the ``time_sync`` synchronizer. Each of these breaks the rule that a flip changes no later event. Parity finds an odd number of flipped bits in a group, not an even one. A flip in a checked group between events, including the record writer's planner registers while no event is in flight, makes an event clear and a UE count, so a sound event can come out ABORTED (flagged, never silent).

* The control test's register table (``dv/top/tb_top_control_table.svh``) is generated by ``scripts/gen_control_table.py`` from the design description's protection tables and matched against the flops of the elaborated ``crs_top`` (``scripts/list_flops.py``). It does not name 1,308 flops, which are neither TMR copies nor memory words, and the control tests fail while any is unnamed (``CTL_UNCOVERED``). About 1,100 of them are registers of every ``crs_ram_secded`` and its scrubber, which the description names relative to each instance and the generator cannot expand. The rest are registers of the 5/3 engine's stage 2, the 9/7 data path, the band energy pipeline and its log table, the coder, the planner, the error log, the error counters, the walker and the trigger, which no table of the description names. ``make control-table`` fails only when the committed table is not the generated one. Parity rows check that UE grew, not which memory ID was logged.

* The readout position carries one parity bit, and the 9/7 level state one per level and one over the stored flag and W. Each finds an odd number of flipped bits in its group, and two flips in one group within a cycle pass unseen. A flip of the readout position between readouts is neither found nor counted, and it cannot reach a record because the position is loaded at each start, except ``written_seq_reg``, which the next frame group's write overwrites. A flip of the 9/7 level state between events flags the next event although that event's first slot clears the state. ``dwt97_level_upset`` flips only a queue head or tail after the event's last step, so it checks the flag, the report and the count, and no test flips the state while it steps.
* The readout's bound (``32 * W`` cycles in which the readout is neither paused nor waiting for an unwritten frame) does not run while the readout waits for the writer. A readout held by an upset in that state while the ADC is silent, with WATCHDOG at 0, is not ended until the ADC delivers the frame. A held readout at W = 2,048 (65,536 counted cycles, about 4,096 frames) ends on the age of its next frame at 4,064 frames instead, and an event queued behind it whose first frame is older than that frame has then aged past the limit and ends at its start on the age test, so one upset can flag two records. The most counted cycles beyond ``16 * W`` seen in ordinary traffic were 815 (``capture_s1``, ``capture_hwm``, ``capture_wrap``), and the bound was set from that figure and from reading the readout, not from a proof.
* The record writer's registers formed again every cycle (``desc_addr_reg`` and the planner's page, address and room registers, 205 bits) carry parity by field, formed from the next value and checked every cycle, with ID 63 address 1 and an event clear on failure (``record_guard_check_room``, ``_burst``, ``_desc``). Two flips in one parity field in one cycle pass unseen, and no test shows that the decision hold after a failed room check is needed, because ``record_guard_check_room`` still passed on a copy without it.
* ``make synth UNIT=crs_record`` on the record writer with its bursts decided a cycle ahead and the parity checks of its page, room and descriptor address registers gives 107,534 cells (14,843 registers) and misses 64 MHz by ideal clocks with -0.33 ns of worst setup slack on the burst decision word (``u_plan.u_burst_word``) from the planner's voted word, then the descriptor address parity from ``desc_count`` (+0.36 ns) and the planner's decision parity (+0.71 ns), while the estimate of its layout meets it with +0.17 ns. The run before the parity bits were split by field gave 107,552 cells and +0.43 ns, with the burst parity at +0.53 ns and the decision word at +1.19 ns on the same logic, and the runs with the decision a cycle ahead but without parity checks gave between +0.18 and +0.60 ns, so the decision word's slack moves by about 1.5 ns between runs of slightly different RTL. The run before the decision moved gave 106,835 cells and -0.83 ns (TNS -11.57 ns) from the planner's voted pointers (``u_plan.u_plan_word``) through the available count and the burst decision. In the ``crs_top`` run the decision word missed by -0.36 ns (Timing above), and the parity checks were not run in ``crs_top``. The ``crs_top`` register table of the control upset tests (``dv/top/tb_top_control_table.svh``) was not generated again from the design description, so it still lists the planner's page and room registers and ``desc_addr_reg`` without protection and lacks their parity bits.
* The formal proof ``record_guard`` is bounded (depth 32, ``make formal``) with the planner, the descriptor buffer, the payload FIFO and the error queue as black boxes. It shows that the guard fires exactly at its reference count, clears or drops as specified, and never counts past its limit. That an ended record is then written within the writer's drain is shown by the unit tests ``record_guard_*`` only, not proven. The concurrent assertions of the same properties run in four of those tests in the simulator (``make formal-sim``).
* The top-level tests of the progress guard and the event clear (``top_guard_*``, ``top_clear_*``) cover the review's cases 1 (silent ADC only), 3 and 14 and a held tree result or payload with and without a second event. The review's tests ``top_clear_span``, ``_planned``, ``_axi_pending``, ``_flip``, ``_queue``, ``_desc_fields`` and ``top_guard_streaming``, ``_slot_reuse``, ``_noreserve`` and ``_complete`` cover its cases 4 to 12 and 14 as the design review gives them, with a descriptor held on the bus instead of a fire during its stream (case 7), no drop with the other slot reserved (case 11) and a whole lost vector instead of one cut in its middle (case 12). The legal-wait test runs the silent-ADC case only, at W = 256 with 20 percent ADC gaps. Their state in ``make test`` is given in ``dv/known_failures.list``.
* The coder's end guard acts 255 cycles after the schedule's last slot, or after the coder has become busy outside an event. It relies on the readout waiting for ``rice_idle`` before the next event, so that stray bits are dropped before the next event's first code. The record writer's own wait for an event's end was not examined here.
* The trigger's slot words, the capture's words, the coder's guard, the record writer's words, the schedule's words, the feature unit's words and the tree engine's words each send one ``fix`` line to the register file, so upsets corrected in the same cycle in two words of one of these units count once in TMR_FIX.
* A flip in a staging register that is overwritten before its check, for example a packer lane after its word was written, is neither corrected nor counted, and cannot reach a record. Some upsets count more than once by the counting rules of the design description: a packer lane in error at both ring writes of a watchdog close, a last sample in error at every ring write that holds a fill copied from it, and an uncorrectable readout sample at every padded frame that repeats it.
* A watchdog close writes the lanes that no frame of the group has reached with the previous group's samples, and the ring write checks them, so an upset there is counted and a double flip poisons the word and flags a window that never reads that sample.
* The record writer's error queue keeps one latest address per memory and forwards uncorrectable reports first, so a waiting corrected report of the record registers can be logged after a later uncorrectable report and with that report's address.
* Two poisoned ring words in one macro within 4,104 frames make every read of that macro uncorrectable until the words are rewritten. This is conservative, never silent.
* A flop array's scrub report that comes in the same cycle as a user read's report of the same array is counted and sets OVERFLOW but is not logged, because the array's error port carries one report a cycle. While a walk re-reads one uncorrectable feature word for about 600 cycles, the scrubber's findings in that array are therefore missing from the log. The sweep and its write-backs do not wait (``edac_s1``, ``edac_s2``). No top-level test drives such a run.
* A user read's correction of a macro is dropped when corrections of two other words found by user reads still wait for an idle cycle of the macro's one port, which takes three different flipped words of one macro read back to back. Its word is corrected by its next read or by the sweep. Below that, a user read's correction takes a write-back register of its own or evicts a held scrub correction, whose word the scrubber reads again (design description, Memories and EDAC, ``edac_fix_pair``). The macro's second register was not synthesized, and the top-level tests ran on it only in the build described under ``top_upsets_scale_s1`` below. A flop array keeps both corrections of one cycle in two write-back registers, and its second write-back port adds a data select to every bit of every flop array and an encoder per array, 50,428 cells in all by the difference of two ``make synth`` runs (726,836 against 676,408).
* The queue upset tests take the word to flip from writes seen by a test over two cycles, which looks at every other cycle only. A memory written at a fixed even interval can therefore have whole events whose writes no flip reaches, and which words are flipped is biased. The descriptor buffers, whose feature words are written every fourth cycle, are watched on every cycle, after ``top_queue_upset_s6`` had missed every feature word of slot 1 in events 4, 6 and 8 this way and failed for want of its double flip. The other memories' tests keep the two-cycle test.
* The queue upset tests bound CE and UE instead of giving exact counts, because the scrubber may read a flipped word before or after its user and a word that stays uncorrectable is counted at every read until it is rewritten. Scrub reads are not seen at a wrapper's ports, so the UE bound assumes one scrub read of a word per sweep, at most three intervals early.
* The feature unit's collect state and the lifting schedule still wait for the readout's last sample with no bound of their own. Their end comes from the readout's bound (``32 * W`` working cycles, ``capture_guard``), and the record writer's progress guard ends any event whose record is not written 4,096 frames after its window closed plus 8,192 cycles in which the interconnect does not hold the writer, and clears the units between the readout and the record writer (interface specification, Control state). The 5/3 level schedule now carries parity (``dwt53_ctl_upset``).
* The new TMR words of the schedule, the feature unit and the tree engine are flipped at the top level only as ``top_upset_arrays`` and ``_s1`` to ``_s3`` flip every TMR copy (511 words in 1,533 copies in ``top_upset_arrays``, which now include the record writer's span words, FIFO pointers, skid positions and send sequencer), one bit of one copy at a time at random cycles while ten events pass, with TMR_FIX and every record checked. Those flips are not timed to the phase that uses each word, and no top-level test flips two copies of one of these words. The unit tests flip one bit, or two bits in one copy or in two copies, once per event in the phase that uses the word, and require unchanged outputs and one ``tmr_fix`` pulse per flip. Their run on a copy of the RTL without the vote is given in the verification plan (Unit tests).
* A ``c97_done`` made by a flip in the 9/7 engine's valid or last pipeline (``valid_pipe_reg``, ``last_pipe_reg``) within the 21 cycles after ``slot_last`` still starts the feature unit's energy pass before the event's last coefficients have arrived. It now carries ``c97_ue`` from the pipelines' parity check, so the record is flagged WINDOW_UE (``dwt97_pipe_upset``). The parity check is not counted or logged on the error port, a flip after an event's done flags the next event although its data is sound, and the step and output pipelines (``step_pipe_reg``, ``out_pipe_reg``) have no check. No top-level test flips the pipelines.
* The progress bound of the record path is proved only in part. ``record_guard`` (``make formal``) is a bounded proof of depth 32 with a small limit and with the planner, the descriptor buffer, the payload FIFO and the error queue as black boxes: the guard fires exactly at its reference count, clears or drops as specified and never counts past its limit. Its induction did not hold, so it is not unbounded, and that an ended record is then written within the writer's drain is shown by the unit tests ``record_guard_*`` only. ``make formal`` also proves that the AXI writer never goes three cycles without a step while it holds work, with AWREADY and WREADY low at most one cycle in a row, each response at most two cycles late and the data always ready.
* The trigger proof shows that a taken slot is announced at most once and only while held, not that the announcement comes. It waits for a word of every channel or the watchdog's fill.
* The record and trigger proofs cut submodules to free inputs: the payload FIFO, descriptor buffer, error queue and, in the descriptor proof, the payload planner of ``crs_record``, and the hit stage, hold-off, error history, threshold snapshot and error counter of ``crs_trigger``. The properties therefore hold for any behaviour of those parts and say nothing about them. The descriptor proof fixes DESC_COUNT at 1 to 3 and the payload proof PAY_PAGES at 1 to 3, so a ring register change while RING_EN is 0 is not covered. Their covers reach a descriptor's second half and a first payload burst, not a finished record, a full ring or a wrap, which the bound checkers reach in ``record_descfull`` and ``record_ringfull``.
* The lint, test, coverage and formal figures above come from a run of ``.ci/run`` on a clean clone of this release's RTL with an empty HOME (23 minutes on 8 cores, ``make ci``). Lint, elaboration, the control table check, the model self-tests, every test but the known failures and every proof passed, with 99.8 percent of lines, 99.8 percent of branches and 29 of 29 cover points. Its mutant step failed because the scrubber's only row had left the table with its rewritten line. A second run, with a scrubber row drawn, passed all but the mutants (40 minutes, with layout runs beside it): two rows had lost their lines to a later edit of the coder, M036's proof lacked the TMR word files that the 9/7 error queue now uses, and M010's proof failed from reset. After those rows were re-pointed, given the files or waived, the whole mutant table was run alone on the final tree (``scripts/mutants_run.py``): 21 killed, 9 proved equal, 2 waived, none survived, of 32 rows. No third ``.ci/run`` was made.
* M010 (the reset value of the schedule's voted window length) is waived: since the schedule counts its positions from the window length, the reset value reaches the view that its proof compares in the first cycle after reset, and no test sees a difference because the first readout sample loads the word. Which output differs there was not traced.
* Mutant rows M007, M009, M017, M023, M032 and M041 left the table because their lines were rewritten in this release, and M045 was drawn for the scrubber, whose only row was M041.
* The trigger's own unit test uses a cycle model written with the RTL. The independent checks are ``acquire_*`` and the top-level tests.
* Untested by any run: a hit in the frame just before the first captured frame when two frame starts reach the trigger within four cycles of capture start, and the one-cycle delay of the voted window, coincidence, hold-off and HP_SHIFT settings into the trigger, which the P-frame hold-off after an apply is argued to hide.
* The reference model accepts either record (BANK_UE or NO_BANK) while it cannot tell whether a walk or the scrubber found a bank's uncorrectable word first, bank window reads are not fed to it, and its scrub deadline uses the SCRUB_INTERVAL in force at the flip.
* The event-driven simulator's run of ``dwt97_dense`` (its make target is in ``tools/README.rst``) fails: the 9/7 unit testbench finds no flop array for its upset hooks there. The same test passes in Verilator.
* One file is past the house guide of about 600 lines of logic, counted as lines that are neither blank nor comments: ``crs_top.v`` (759, instance wiring only). The front end's mean-square update is in ``crs_front_end_mean_square.v`` (86) and its error report queue in ``crs_front_end_errq.v``, which leaves ``crs_front_end.v`` at 575.
* ``crs_top.v`` is not split, because every unit connects to the register file and its error and count inputs. A sub-top of related units (the time base, front end and trigger, the feature unit, tree engine and record writer, or the register file and record writer) would take off no more than about 70 of its 752 lines of logic, as counted from the nets that each group keeps inside and the ports of its instance. The groups that would take off 150 lines or more join unrelated units, such as the register file, trigger, tree engine and record writer.
* A flagged record's payload start and length come from the planner's TMR span words through ``u_record.u_plan.span_pick_reg`` and ``span_word_reg``, which carry parity per stage. A stage that fails its check holds word 4 of every record, not only of flagged records, for up to two cycles. No top-level test injects a flip there.
* ``make synth UNIT=crs_record`` on this release gives 85,436 cells (13,521 registers), worst setup slack +0.60 ns on the AXI writer's W data from the descriptor skid buffer's voted head, 14 TMR words in 42 kept copies and 3 kept length copies. A run before the span's vote got its own stage missed by -1.00 ns on ``u_record.u_plan.span_word_reg``. The layout and equivalence figures of ``crs_record`` in the table above are of the RTL before the span words and the new TMR control words, and ``make pnr`` and ``make equiv`` were not run again on it. ``make synth`` of ``crs_top`` was not run again either, so its cell count, TMR copy count and slack predate this change.
* The bound checker's assertion that no energy lane reaches its rail is not gated on an event whose 9/7 reads found an uncorrectable word, so a double flip that drives a 9/7 intermediate far out of range could fire it in an upset run although the event is correctly flagged. No run has fired it.
* The reference model gives a slot to a trigger whose slot is released up to 25 cycles after the qualifying word was at the ADC port, which is the DUT's decision cycle as measured in ``top_scrub_traffic_late`` (event 56 of seed 31, released 25 cycles after its word). Only that one case was measured. The testbench still accepts either outcome when the release comes within 64 cycles, but a DUT that decided otherwise inside that range would leave the model's mean squares unfrozen and show as later record mismatches. A channel whose next word came in the cycles between the trigger and the release had its hit decided on the unfrozen mean square, which the model does not correct.
* Three or more flipped bits in one entry of a staging register can be miscorrected, as in the memories. The staging tests flip at most two bits of one entry, and at most two entries at once. ``top_staging_multi_*`` flip two entries of the packer, the readout buffer, the coder, level-1 5/3, 9/7 and band energy flags, the payload skid buffer, the feature word assembly, the tree scores and the payload start and length, but no pair in the last samples, the staging word, the descriptor skid buffer or the class, flags and margin of the tree result, and the 5/3 flag pairs stay inside level 1 because the design description does not say whether a slot checks the flags of other levels. A payload skid pair is taken as live when the earlier entry's word leaves on the AXI W channel after the flips, which holds because the skid buffer is a queue. ``record_respair`` flips both fields of one held tree result write in the record writer's unit test.
* Features in error in one feature word of the record writer count once for the word, as the design description gives, so two upsets in features of one word give one count, while two upsets in the fields of one held tree result write give two.
* The front-end flips with the ADC running (``+traffic``) tell the model of the flip just before the channel's word reaches the ADC port and flip the state word 12 words later. This relies on the design description's 16-cycle input line and its trigger decision 25 cycles after the port, which put the channel's previous state write before the flip and its next state read after it. A design whose state pipeline differed would show as a record mismatch, not as a wrong restart.
* ``top_scrub_traffic`` scans every 2,048 cycles and on the cycle of each memory's bound, so a memory that clears late fails, but the clear time of each flipped word is not measured exactly. No run has shown the scan at the bound fail, because no memory cleared late.
* ``top_control_s1`` to ``top_control_s3`` fail (known failures) on the 1,308 flops that the register table does not name (above). Their last runs on this RTL, 200 flips each, gave no hang: s1 two unflagged record differences (a record flag after a flip of ``u_capture.u_errq.stage_lost_reg``, which has no check, and the feature words of descriptor word 20 after a parity flip of ``u_trigger.u_holdoff.line_skip_reg``), s2 two (descriptor word 1 of two events after a parity flip of ``u_tree.res_class_reg`` and a flip of ``u_record.u_axi_writer.w_check_desc_reg``), s3 none. TMR_FIX came 5 to 10 above the flipped TMR copies, because a flip of a correction pulse register counts once more. The blame takes the latest unprotected flip among those that could have reached the record, so a named register is a suspect until it is replayed with ``+register``, and none of the four was replayed. ``top_control_data_s1`` gave no hang and no unflagged difference in 200 data flips, and fails because RETRIGGERS, FRAME_ERRORS and CAND_EXPIRED differ from the model at its end, after flips of the front end's data registers, which reach the channel's filter and mean-square state and so the later hits (the front end's data register item above).
* COUNTERS_CLEAR restarts event numbers, so the testbench allows it only with no event in flight and every earlier trigger recorded (``top_error_burst``, ``top_fe_upset``).
* ``make upsets`` and ``make reconfig`` were not run at scale in this release. The figures of use cases 5 and 6 at scale come from the short runs ``top_upsets_scale_s1`` and ``top_reconfig_scale_s1`` only.
* ``top_upsets_scale_s1`` checks CE, UE and TMR_FIX per batch of up to eight flips, not per flip. CE is only bounded from below by the corrected words, because a flipped word that its memory rewrites before any read is never counted, as the interface specification allows, and a word read by a user and by the scrubber before its write-back counts twice. A double flip counts as flagged when its batch gave a flagged record or a BAD bank, so the figure does not tie each flagged record to its flip.
* The upset scale run never flips two bits in the error log, because a read of an uncorrectable entry gets SLVERR and the testbench's log reader takes that as a failure. Double flips outside the front end and the tree banks are not told to the model, which then compares a record that the DUT flagged without its class and feature entries, so a flag that the DUT sets without cause is caught only in a batch of single flips that does not follow a double flip.
* ``top_reconfig_scale_s1`` does not see the thresholds of a record's generation in the record itself. They are checked only through the model, whose features and class depend on them.
* ``top_upsets_scale_s1`` failed in the previous release because a single flipped bit in a payload FIFO word was still in the word 515 cycles after the flip at SCRUB_INTERVAL 16, past the bound of DEPTH x SCRUB_INTERVAL (512) plus the three cycles to the write-back. The cause was that both halves of the payload FIFO had their scrub enable and tick tied to 0, so no scrub read reached them and a flip was corrected only by traffic. The record writer now passes its own to the FIFO, the interface specification's bound stands, and the test passes (``make test``). The ring macro word flipped twice that was once not counted (seed 2, ``+sweep=0 +events=64``) did not fail again in runs of seeds 2 to 9 on a build with this fix: seed 2 drew no ring double flip, and seeds 3, 4 and 8 drew four, all counted. Seeds 5 (bank 1 reload writes after a BAD bank got OKAY where SLVERR was expected) and 9 (events 29 to 38 flagged after front-end flips, and the batch check of single flips failed) failed for causes not traced.
* In one run of the first build of the upset scale test (seed 2, ``+sweep=0 +events=64``), a ring macro word flipped twice (word 1605 of ring macro 2) was still held at its bound of 2048 x 16 + 768 + 3 cycles with no UE counted and no log entry. A later run (seed 4) saw a ring word flipped twice counted within its bound, and the case was not reproduced. The interface's 768 cycles equal three tick intervals at the reset SCRUB_INTERVAL, and the design description loses credits when a macro's port is busy for three tick intervals, so the stated macro bound may not hold at a SCRUB_INTERVAL of 16 under traffic.
* The tests that drive only the block's ports for the cases of the design review's section Cases found at the ports pass on this RTL (``top_queued_age_stall``, ``top_early_end_next_exact``, ``top_one_word_frames``, ``top_frame_err_late_window``, ``top_snapshot_second_trigger``, ``top_clear_same_cycle``), except ``top_gain_hit_boundary``, whose cause is not mended (above). The reference model does not end a readout on the age test, so ``top_early_end_next_exact`` and ``top_one_word_frames`` take the WINDOW_UE flag of such a record from the interface specification and accept any payload for it. A clear accepted one cycle before the cause and a lone late window ended by the progress guard before the age test are not tested at the ports.

* When the readout ends an event before a channel's first sample, the feature unit sends that channel's state word as the previous event left it, so the vector of the ended event, which is flagged WINDOW_UE and unclassified, carries the previous event's peak, arrival and clip values for that channel. No later event is affected. This was found by reading the RTL and no test checks the feature words of an early-ended event.
* The report address registers of the 5/3 engine, the coder, the 9/7 engine and the band energy pass that are held one cycle (``stage_group_reg``, ``flags_group_reg``, ``guard_addr_reg``, ``flag_report_addr_reg``) have no check bits. A flip misaddresses one log entry and changes no count or record.
