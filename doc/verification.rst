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
     - Both RAM backends, every single flip of data and check bits corrected and reported, double flips flagged, never corrected to a wrong value, same-cycle read and write, scrub sweep with planted flips and write-backs, a flop array's sweep and write-backs under a functional write to another word in every cycle and under a user read that finds an error in every cycle, with its dropped scrub reports counted, a functional write racing a pending write-back of a user read or the scrubber, init sweeps, reset in traffic
   * - ``regfile_*``, ``timebase_*``
     - Reset value and access of every register against the software header, AW and W in either order, simultaneous read and write, backpressure on all channels, SLVERR cases, RW1C, counter clear racing an increment, interrupts, every single flip, same-bit pair and two-bit flip of every TMR copy, COMMIT held and refused, bank use and BANK_CLEAR, error log order and overflow, reset in mid-transfer, time loads and TIME_LATE
   * - ``front_end_*``
     - Conditioning formulas bit-exact, rails with offset, saturating gain, DC settling, dead channel and 3-LSB noise with no hit, frame rules under corrupted tags at full rate, gaps, watchdog, state-array upsets, reset in stream
   * - ``trigger_*``, ``acquire_*``
     - Coincidence, expiry, hold-off, retriggers with both slots full, drops, window clamp, slot reuse, freeze mask, boundary, threshold snapshot, single flips in random copies of the slot words under random traffic with outputs unchanged and one ``tmr_fix`` pulse per flip. ``acquire_*`` runs the front end and trigger together against the reference model
   * - ``capture_*``
     - Packing, ring writes and fill, sample-major readout, gating on the write position, the pause rule with a queued event, ring wrap, watchdog padding, ring upsets, and flips in the packer, last samples, staging word and readout buffer made while the sample is live, each with its flag, exactly one UE count and its error report (``capture_*``, register phase)
   * - ``dwt53_*``, ``rice_*``
     - Every coefficient against a C implementation of the schedule and transform, every window length, edge and level-boundary impulses, gaps, pauses and backpressure, back-to-back events, reversibility, Rice words bit-exact with a C encoder and rebuilt by a C decoder, every ``k`` and escapes, context upsets, reset in traffic, and one upset per event in a 5/3 or coder flag group or the coder packer entry, check bits included, with its error report. One flipped bit must leave the output bit-exact and count once in CE, and two flipped bits must set the flag and count once in UE (``dwt53_upset_staging``, ``rice_upset_staging``). ``dwt53_upset_regs`` flips one or two bits at random times and bounds the counts by the upsets of each kind. ``dwt53_sched_single`` and ``dwt53_sched_double`` flip one or two bits of one TMR word of the schedule's drain control in every event, the busy and drain flags also during the readout and every word while the schedule drains, and require every coefficient and payload word exact, one ``tmr_fix`` pulse per flip and no hang
   * - ``dwt97_*``
     - The 9/7 engine behind the real schedule, driven by a readout-like stream. Every coefficient and its fine copy (7 fraction bits, 8 for A5) bit-exact with the reference model's fixed-point transform, per channel and band in index order, and within 2 LSB of a float64 direct convolution computed with NumPy. Every window length from 256 to 2,048, impulses at the window edges and level boundaries, full-scale square, alternating and clipped inputs, full-scale inputs that drive each output band and each lifting neighbour sum to its largest value, gaps and payload pauses, back-to-back events, the last coefficient by schedule frame W + 20, one ``c97_done`` per event, single and double flips in every context and queue array, ``slot_ue``, reset in mid-event and a first event right after reset. ``dwt97_pipe_upset`` flips one bit of the valid or last pipeline per event, in the 21 cycles after ``slot_last`` and at a stage that holds an earlier slot of the event. Every ``c97_done`` must follow the testbench's own copy of both pipelines with the same flip, a done made by the flip must carry ``c97_ue``, and after any other flip the event's done must carry it
   * - ``feature_energy_*``
     - Entries 56 to 62 from driven 9/7 coefficient streams against the model's energy arithmetic and table logarithm, every log2 ratio within 1/64 of the float64 9/7 of the same input, silent and full-scale bands, 3-LSB noise, one (channel, band) every 16 cycles, ``c97_done`` before, with and after ``rd_last``, ``c97_ue``, single and double flips in the accumulators with their counts and error reports, and a ``c97_done`` that never comes, comes after the time-out or comes inside the next event's readout with ``c97_ue``, each with its zero entries, its flag, one UE count and its error report, and the next event exact
   * - ``feature_*``, ``tree_*``
     - Every vector entry against a C model, ties, no arrival, all channels clipping, back-to-back events, random ensembles of 1 to 64 trees of depth 1 to 8, ties, margins at the threshold, malformed trees, empty bank, node upsets, BANK_CLEAR, the 600-cycle budget for 64 trees. ``feature_tmr_*`` flip one or two bits of one TMR word of the feature unit's event, send and sample pipeline control in every event, the send words during the send and the sample words while they carry the last sample, and ``tree_tmr_*`` flip the tree engine's state, rank index, slot fields, tree count, run flag and root index while each is in use. Every vector entry and result must match the model, every flip must give one ``tmr_fix`` pulse, and the watchdog fails a hang. Two bits are two of one copy, the same bit of two copies, or a bit in each of two copies
   * - ``record_*``
     - Every byte written and every descriptor field against a testbench model, random AXI backpressure and B latency, SLVERR and DECERR on payload and descriptor, full descriptor ring, full payload ring, FIFO overflow, 4 KB splits, wrap, reset with bursts outstanding, TMR upsets (the descriptor room, the payload span words, the FIFO pointers, the skid positions and the send sequencer among them, ``record_tmr``) and buffer upsets, and flips in the skid buffers, the feature word, the held tree result and the payload start and length, each with its flag, exactly one UE count and its error report, and with the exact start and length in word 4 after a double flip of the start, end, length or word 4 skid entry (``record_stage``, ``record_holdue``), and both fields of one held result write flipped together, once or twice each, with a count for each field, one report (the uncorrectable one when there is one) and OVERFLOW for the other (``record_respair``)

The control upset tests were also run once on a copy of the RTL in which a TMR word gives copy 0 unvoted and rewrites its copies only when written. All six failed: ``dwt53_sched_*`` on the schedule checker (a drain flag set during the readout) and on wrong coefficients, ``feature_tmr_single`` on a vector entry out of order, ``feature_tmr_double`` on the cycle watchdog, and ``tree_tmr_*`` on the tree checker and on wrong results.

Top-level tests
---------------

The ``top_*`` tests run ``crs_top`` with an ADC model, an AXI4-Lite driver, an AXI4 memory model with random backpressure and error injection, and a software consumer, against the reference model. ``top_dual_sustained`` runs two instances with different instance IDs on one memory model through a testbench interconnect. The test names in ``dv/tests.list`` give the case: one impact, generated events with a 64-tree ensemble, back-to-back events, smallest and largest window and pretrigger, a trigger before the pretrigger has filled, a trigger during the init sweep, a retrigger with both slots full, all channels clipping, a commit during traffic, an impact still ringing when triggering is allowed again after each of eight applies whose COMMIT writes meet the frame at different words, the same after eight applies that wait for the boundary made by clearing TRIG_EN and that give fifteen channels a gain again, eight applies of new GAIN, FILTER and MS_MIN values with an impact ringing through the switch, corrupted tags, ADC gaps and stop, full rings, AXI errors, reset in traffic, bank rules, time loads, tag losses at full rate (lost channel-15 and channel-0 words of consecutive frames, repeated and mistagged words), single and double upsets in rings, TMR words, banks and front-end state, 9/7 contexts and band energy accumulators, an error burst over many words of a ring window, a 5/3 context array and a bank, and the scrub sweep of every memory under back-to-back events with payload backpressure. The test names in ``dv/tests.list`` give the case: one impact, generated events with a 64-tree ensemble, back-to-back events, smallest and largest window and pretrigger, a trigger before the pretrigger has filled, a trigger during the init sweep, a retrigger with both slots full, all channels clipping, a commit during traffic, corrupted tags, ADC gaps and stop, full rings, AXI errors, reset in traffic, bank rules, time loads, tag losses at full rate (lost channel-15 and channel-0 words of consecutive frames, repeated and mistagged words), single and double upsets in rings, TMR words, banks and front-end state (in an ADC gap, and with the ADC running inside an open window in ``top_fe_upset_s2`` and ``s3``), 9/7 contexts and band energy accumulators, an error burst over many words of a ring window, a 5/3 context array and a bank, each burst after the log is emptied and COUNTERS_CLEAR so that CE, UE, OVERFLOW and the log entries are its own, and the scrub sweep of every memory under back-to-back events with payload backpressure. ``top_staging_*`` flip the staging registers with check bits of the capture, the 5/3 and 9/7 engines, the band energies, the coder and the record writer under back-to-back events with payload backpressure: one data bit, one check bit, or two bits of one entry while a register holds an event's data, and one bit while it holds none. A record whose payload start, end or length was flipped twice must be flagged and still carry the exact start and length, with its payload read there and its rebuilt window exact. The coder packer is also flipped between events. After one flipped bit the record must match the model bit for bit, and after two the record must be flagged WINDOW_UE and unclassified with class 15. Every test requires CE and UE to grow by exactly the flips of each kind, and an error log entry with the group's memory identifier, UE bit and word address for every counted flip and for nothing else. ``top_staging_count_*`` wait for each event's record before the next event, so that CE, UE and the log are compared event by event, and a flip where no data is live must leave them unchanged. ``top_staging_s13`` and ``top_staging_count_s7`` flip one bit of one payload length copy, or the same bit of two copies, in the cycle that encodes them, which must leave the record unchanged and count one CE with the start and length address, and a copy between events, which must count nothing. They also hold one copy of the descriptor room flipped from 40 frames before an impact to 120 frames after it, across the capture's start decision, which must leave every record, TRIGGERS, RECORDS and DROPS unchanged and count TMR_FIX once per flipped cycle. ``top_staging_multi_*`` flip two entries at once: two of one group (two packer lanes of one ring word, packer lanes of two channels, two readout buffer channels, two groups of the coder, level-1 5/3, 9/7 or band energy flags, two payload skid entries, two features of one descriptor word, two tree scores checked at one buffer write, the payload start and length), one entry in each of two groups, and a single and a double flip in two entries of one group. A check that covers both entries counts once, in UE when either is uncorrectable. Checks of one group that find errors in the same cycle must all be counted, with one log entry and ERRLOG_STATUS.OVERFLOW set, and checks in different cycles must each be counted and logged. OVERFLOW stays set, so each test has at most one such flip, its last, and the ``+counts`` runs (``top_staging_multi_s11`` to ``s20``) compare OVERFLOW after every event. ``top_generated`` also rebuilds every window from its payload and checks the log2 ratios of the record against the float64 9/7. ``top_energy_lengths`` plays generated events at W of 256, 1,184 and 2,048, on eight channels with the other eight held at code 0 and without noise, and clipped at the rails. ``top_energy_lengths_noise`` plays weak impacts and noise bursts over 3-LSB noise at the same lengths. Both fail on a record that the model compares without its class or any feature entry, and compare entries 56 to 62 of every record with the float64 9/7 by direct convolution of the model's window (``dv/gen/crs_energy_check.py``) against the 1/64 limit. ``top_energy_upset`` flips a 9/7 context word and an accumulator word right after a write to it, because a word flipped between its read and its rewrite is overwritten before any read finds it. Decision latency is measured in every top-level test from window close to the descriptor's last write response, and a record published without a measured latency fails the test. ``make traffic`` runs the same testbench outside CI at W = 2,048, P = 512 and HOLDOFF = 1,024, with Poisson impacts at a mean of 600 per second on each instance, for EVENTS impacts per instance on each seed of SEEDS, two seeds at a time. The memory model stalls AW and W in 30 percent of cycles and answers each burst 1 to 40 cycles late. It prints injected impacts, triggers, retriggers, records, drops by cause and truncated records for each seed and in total, and fails when a seed fails a check or its wall-clock limit, or when 1 percent or more of all triggers were dropped.

``top_queue_upset_s1`` to ``top_queue_upset_s6`` flip the event-data queues, one memory each: the 5/3 output queue, the 9/7 queues, the two payload FIFO halves and the descriptor buffers of slot 0 and slot 1. Events come in pairs 420 frames apart under payload backpressure, and 300 frames apart for the slot 1 buffer, so that the second event of a pair may trigger while the first still holds slot 0. The testbench watches the write and read ports of the memory's wrappers and flips a word at the negedge after its write, one bit in an event from the third on and two bits in an event at least two later. A transform, coder or FIFO word is taken while its event is read out past frame 160, so that it holds that event's data, and a descriptor buffer word from the feature words 10 to 25 after the event's readout, owned by the event that the capture last started in that slot. The descriptor buffers' writes are watched on every cycle, and the test requires at least three readouts in the buffer's slot. The flipped word must be read by its user before it is rewritten, which the design description states for the FIFOs and for the 9/7 queues (a push never overwrites a value not yet consumed). A flip that fails this fails a check and is made again on another word, up to four times. The test fails when its single or its double flip was never made and read, and its bounds on CE, UE, flagged records and log entries count only the flips made. The double flip's record must be flagged WINDOW_UE and unclassified with class 15, and every other record must match the model bit for bit. The interface specification lets the scrubber read a flipped word before or after its user, so the counts are bounded, not exact. CE must be 1 or 2, because a scrub read and a user read before the write-back both count. UE must be the user reads seen at the port plus between ``T / ((DEPTH + 3) x SCRUB_INTERVAL)`` and ``T / ((DEPTH - 3) x SCRUB_INTERVAL) + 1`` scrub reads, ``T`` being the cycles from the flip until the word is rewritten (three saved credits can bring two scrub reads of one word closer by three intervals). Every log entry must name the memory and a flipped word's address with the UE bit of its flip, and without overflow the entries must add up to CE and UE. The specification does not say whether an uncorrectable word that the scrubber finds after its event stopped using it, and that is rewritten unread, flags a record, so a double flip that is rewritten unread may add one flagged record, and the test reports it as a failed check.. Decision latency is measured in every top-level test from window close to the descriptor's last write response, and a record published without a measured latency fails the test.

Formal proofs and coverage
--------------------------

``make formal`` proves with SymbiYosys that a TMR word survives any two flipped bits (unbounded), that the SECDED codec corrects every single and flags every double flip, and, bounded at depth 12, that the AXI4 writer keeps burst order, beat counts, WLAST and at most four outstanding bursts. Each property also runs as concurrent SVA in the event-driven simulator, and ``make formal`` runs in CI. ``make coverage`` measures line and branch coverage of the RTL over every test against the 90 percent target, with the cover points of the bound checkers. It fails when either figure is under the target, when a cover point is not hit or missing from the data, and when a test leaves no data or the data cannot be read. Code that cannot run in simulation, such as constant functions evaluated at elaboration, is excluded in ``dv/coverage_exclusions.vlt`` with its reason. It is not in CI.

Mutants
-------

``dv/mutants.tsv`` holds deliberate test bugs, one-line faults drawn with ``shuf`` across the units and applied to copies of ``rtl/``. Each row names the test that must fail. A survivor is proved equal to the design, or, at most twice, waived with its reason. An eqy proof reads the files that the fault leaves alone as black boxes and proves the rest partition by partition. Where a unit is equal to its mutant only under its input protocol, a view module drives it as its producer does, and an eqy rule file beside the view flattens the two and leaves the signals that carry the protocol's range unmatched, so that the induction carries the range through them. The 9/7 engine's view gives the slot level from frame bits, as the schedule does, so it never exceeds 5. A bounded proof from reset, through a view where the unit needs one, states its depth. A row leaves the table only when its mutant no longer builds or its old text is gone from the line, and ``dv/mutants_active.list`` names the units whose rows run in CI.
