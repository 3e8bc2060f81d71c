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
     - Reset value and access of every register against the software header, AW and W in either order, simultaneous read and write, backpressure on all channels, SLVERR cases, RW1C, counter clear racing an increment, interrupts, every single flip, same-bit pair and two-bit flip of every TMR copy, COMMIT held and refused, bank use and BANK_CLEAR, error log order and overflow, reset in mid-transfer, time loads and TIME_LATE
   * - ``front_end_*``
     - Conditioning formulas bit-exact, rails with offset, saturating gain, DC settling, dead channel and 3-LSB noise with no hit, frame rules under corrupted tags at full rate, gaps, watchdog, state-array upsets, reset in stream
   * - ``trigger_*``, ``acquire_*``
     - Coincidence, expiry, hold-off, retriggers with both slots full, drops, window clamp, slot reuse, freeze mask, boundary, threshold snapshot, single flips in random copies of the slot words under random traffic with outputs unchanged and one ``tmr_fix`` pulse per flip. ``acquire_*`` runs the front end and trigger together against the reference model
   * - ``capture_*``
     - Packing, ring writes and fill, sample-major readout, gating on the write position, the pause rule with a queued event, ring wrap, watchdog padding, ring upsets, and flips in the packer, last samples, staging word and readout buffer made while the sample is live, each with its flag, exactly one UE count and its error report (``capture_*``, register phase). ``capture_guard`` holds away the ring responses of the macro of channels 14 and 15 in mid-readout, flips one bit of the readout position, and holds a readout at W = 2,048 with an event queued behind it. Each readout must end with ``rd_last`` and ``rd_ue``, the queued one at its start, each with one report of ID 57 at its address and one UE count, and the next event must be exact. It also flips one copy of a readout TMR word once per event, which must change nothing and give one ``tmr_fix`` pulse
   * - ``dwt53_*``, ``rice_*``
     - Every coefficient against a C implementation of the schedule and transform, every window length, edge and level-boundary impulses, gaps, pauses and backpressure, back-to-back events, reversibility, Rice words bit-exact with a C encoder and rebuilt by a C decoder, every ``k`` and escapes, context upsets, reset in traffic, and one upset per event in a 5/3 or coder flag group or the coder packer entry, check bits included, with its error report. One flipped bit must leave the output bit-exact and count once in CE, and two flipped bits must set the flag and count once in UE (``dwt53_upset_staging``, ``rice_upset_staging``). ``dwt53_upset_regs`` flips one or two bits at random times and bounds the counts by the upsets of each kind. ``dwt53_sched_single`` and ``dwt53_sched_double`` flip one or two bits of one TMR word of the schedule's drain control, window length or slot control in every event, the busy and drain flags also during the readout and every word while the schedule drains, and require every coefficient and payload word exact, one ``tmr_fix`` pulse per flip and no hang. ``rice_guard`` withholds the last coefficient of some events and leaves a stray code in the packer between others, and requires a flagged last word or dropped bits, one report of ID 59 and one UE count each, and exact events between them. The ``dwt53_*`` tests without upsets fail on any report of the coder, and ``dwt53_upset_staging`` on any report it does not expect, so their traffic does not reach the guard. ``dwt53_ctl_upset`` flips one bit of one parity group of the schedule, the 5/3 engine or the coder in every second event, each group in turn, in a cycle that checks it, and requires one report of ID 47 or 63 at its address, one UE count and one ``ctl_abort`` of the right unit per flip. The testbench clears the units in the next cycle, as the record writer does, checks that no unit gives an output until the next event, and compares the event after each clear with the reference model. ``dwt53_clear_mid`` and ``rice_clear_mid`` clear at a random cycle of every second event with the same checks. ``dwt53_tmr_words_single`` and ``dwt53_tmr_words_double`` flip one or two bits of a copy of each TMR word of the 5/3 engine and the coder and of the abort words, and require exact outputs and one ``tmr_fix`` pulse per flip. The bound checkers' assertions are not checked from a control flip until its clear, and the guard test keeps the coder's control parity in step with the stray code it injects, as for a double upset that the check does not see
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

``top_control_s1`` to ``top_control_s3`` flip one bit of one control register in every event, on seeds 101 to 103, with 200 events each (``+events`` sets the count, and ``+events=2000`` is the longer run outside CI). Each line takes about three minutes. Impacts come 340 frames apart at W = 256, P = 128 and a hold-off of 264 frames, with a 16-tree bank and the memory model stalling AW in 55 percent and W in 80 percent of cycles, so the readout pauses on the payload FIFO's high-water mark. The flip falls at a random cycle between the event's onset and the next one. The register is drawn from one table in ``dv/top/tb_top_control.svh``, which holds every control register that the design description names under Register protection and in the unit sections, with its protection, and from the TMR words, whose copies register themselves at time 0. A TMR word is drawn in one event of three and a table row otherwise, because the 503 TMR words outnumber the 158 rows. A TMR copy is flipped through the copy hooks of ``crs_tb_arrays.sv`` and every other register by a hierarchical write from the testbench between clock edges. The trigger's candidate, hold-off and staged record fields are in the table but drawn only with ``+trigger``, because a flip there changes which triggers the model sees, and every later record would then be matched to the wrong trigger.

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

Not done: ``tb_top`` still builds its fast code at -O1. Its largest coroutine holds the staging test, and splitting that test into tasks would not shrink it, because Verilator inlines a testbench's tasks into the calling process (the 10 MB coroutine of ``tb_edac`` holds the inlined tasks of its test). Keeping the tasks out of line was not tried, and no ``tb_top`` build at -O2 was timed.
