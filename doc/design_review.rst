Design review
=============

The plan was reviewed before design work by reviewers who had no part in it and read only the requirements and the plan. A second review of the plan worked six further cases, a third review took the 9/7 engine, the energy path, the error counts and the staging parity as specified, and a fourth took the register groups' change from parity to SECDED, all with the same rules. Each row gives the failing case, its severity, the fix now in the specification and the test or run that covers it. A row whose test does not exist yet says so, and the verification plan's known issues carry it.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - A new configuration that keeps the same tree bank made the bank both old and new, so it became writable while in use, and a BAD bank could never be rewritten.
     - high
     - Per-bank use count (active configuration plus slots), writes only at zero, sticky BAD, commit of a BAD bank refused, BANK_CLEAR reruns the init sweep.
     - Register-file test (use counts, SLVERR, BANK_CLEAR). Top-level threshold-only commit then bank write, and double flip then reload: in the top-level test set, results in the verification plan. Banks reloaded and selected, thresholds, W and P changed every few records under traffic, every record checked against the set of its generation: ``top_reconfig_scale_s1``, and ``make reconfig`` at scale (not run yet). Double flips in either bank under traffic, each followed by BANK_CLEAR and a reload: ``top_upsets_scale_s1``, and ``make upsets`` at scale (not run yet).
   * - 2
     - An ADC that stops mid-window holds the slot, the readout queue and every COMMIT for ever.
     - high
     - ADC watchdog pads open windows, flags the record and cancels candidates.
     - Front-end test (watchdog fires and re-arms), trigger test (capture ends on the watchdog), top-level ADC stop with a second event queued and a COMMIT pending. The formal proof ``axi_writer`` (``progress``) shows that the AXI writer never stalls three cycles while it holds work under bounded backpressure. No proof bounds the whole readout and record path (known issues).
   * - 3
     - A quiet or dead channel, or a mean square reset to 0, lets every nonzero sample hit, so triggers run continuously.
     - high
     - Freeze only inside a candidate or capturing window, clamp at MS_MIN, reset to MS_MIN.
     - Front-end test with a dead channel and 3-LSB noise after reset.
   * - 4
     - The same bit flipped in two TMR copies outvotes the good copy silently.
     - high
     - One parity bit per copy, and copies failing parity are left out of the vote.
     - Register-file test flips every single bit, same-bit pairs and two bits in one copy of every TMR word. At the top level, random TMR words get one bit, two bits of one copy, the same bit of two copies or a bit in each of two copies under traffic: ``top_upsets_scale_s1``, and ``make upsets`` at scale (not run yet).
   * - 5
     - The flop arrays (contexts, accumulators, coder state, FIFO, about 20 Kbit) had no protection.
     - medium
     - Every addressed array goes through the SECDED wrapper with a flop backend.
     - EDAC test on both backends. One flip in every word of every memory under top-level traffic (``top_scrub_traffic``), and single and double flips at random words of random memories under traffic with their counts, flags and sweep bounds (``top_upsets_scale_s1``, and ``make upsets`` at scale, not run yet).
   * - 6
     - Back-to-back events shared one set of feature registers, so the first event's pass read the second event's data.
     - high
     - The next readout waits until the feature pass has sent the vector.
     - Feature test with back-to-back events, top-level back-to-back test.
   * - 7
     - An impact inside hold-off got neither a record nor a drop and was invisible.
     - medium
     - Retriggers are counted and flag the record of the event whose hold-off they fell in.
     - Trigger test (retrigger with both slots full), top-level traffic report. The formal proof ``trigger`` (``own``) shows that a trigger is counted as DROP_SLOT exactly when both slots are held, that no slot is taken while held and that each held slot is announced once, in trigger order, and ``record`` (``desc``) that every started event ends once, in start order, as a record or a descriptor error drop.
   * - 8
     - A 64-word payload FIFO overflows within microseconds of an AXI stall at impact onset, so capture is lossy under ordinary traffic.
     - high
     - The readout pauses above a high-water mark while the ring-age rule allows, and truncates only after that.
     - Capture test (pause and ring-age limit), top-level payload-ring-full and backpressure tests.
   * - 9
     - The high-pass filter moves a clipped plateau off the rail, so the clip count reads 0.
     - medium
     - A raw code at a rail forces the conditioned sample to that rail.
     - Front-end test (both rails with a DC offset), top-level all-channels-clipping test.
   * - 10
     - Two log2 values each within 1/64 give a ratio off by up to 1.34/64.
     - medium
     - Each log2 within 1/128 (midpoint table, error below 0.005).
     - Reference model self-test of the table. The 9/7 engine and energies are not built, so no RTL test yet.
   * - 11
     - A per-band lane shift was unneeded and made quiet-band energies collapse.
     - medium
     - No shift, bound stated, lane saturation asserted.
     - Not built yet (9/7 engine and energies).
   * - 12
     - Completing a broken ADC frame by inserting words needs cycles a full-rate stream does not have.
     - medium
     - No inserted cycles. Missing channels take their previous sample in place.
     - Front-end test with corrupted tags and lost words at full rate, top-level timestamp check.
   * - 13
     - Flop arrays over the flow's 4,096-bit limit (energy accumulators, 9/7 contexts).
     - medium
     - Sizes stated, arrays split by band and level.
     - EDAC wrapper refuses a larger flop array at elaboration. Whole-design synthesis (``make synth``) refused no array; the largest is 3,552 bits.
   * - 14
     - One Q2.14 format for all 9/7 constants reaches about 3.7 LSB of error at D5.
     - medium
     - Each constant has its own binary point, internal path 17.9.
     - Not built yet (9/7 engine).

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 15
     - A payload pause held by backpressure lets the queued event's window be overwritten while the first event is still read, and the stale words still pass SECDED.
     - high
     - A pause is allowed only while the queued event's first frame, aged by the frames still to read and the drain allowance, stays under the ring-age limit.
     - Capture unit tests (``capture_hwm``) check the pause rule both ways with a queued event, and that no frame is read at an age of 4,080 or more.
   * - 16
     - The descriptor was written before the payload's responses, so a payload error could be published as a good record.
     - high
     - The descriptor is sent only after every payload response of the event, and the producer index moves after the descriptor's own responses.
     - Record-writer tests (``record_errors``) with error responses on payload bursts, including the last, and the descriptor's flag checked. The formal proofs ``record`` (``desc``) and ``record_plan`` (``space_ind``) show that descriptors are written whole, once per event and in order, only into freed descriptors at DESC_PROD, and payload bursts only into freed payload space.
   * - 17
     - Integer 9/7 coefficients put a 3-LSB noise channel's A5 energy about 30 percent high, far outside the 1/64 log2 limit.
     - medium
     - Energies use coefficients carried with 7 fraction bits (8 for A5), split over two 16-bit lanes, squared exactly and rounded per band to the most fraction bits that keep each band's sum exact in 48 bits (8 for D1 to 14 for A5). Four fraction bits in every band still missed 1/64 by up to 0.087 for 3-LSB noise.
     - ``feature_energy_noise`` checks every log2 ratio of 3-LSB noise windows against float64. Some single-channel noise windows at W = 256 and 512 still miss 1/64 (known issues).
   * - 18
     - Synthesis merges the three TMR copies, which are equal registers, and every planned check still passes.
     - high
     - Each copy is its own module instance, kept with register merging off in synthesis.
     - ``make synth`` fails unless all three copies of every TMR word survive (1,509 copies of 503 words kept). ``make gate-top TEST=netlist_upset`` flips one copy of seven TMR words in the synthesized netlist during traffic, and each flipped copy differs from the other two, is voted out, rewritten and counted once in TMR_FIX, with both records bit-exact. The other 496 words were not flipped in the netlist.
   * - 19
     - A double error in front-end filter state enters the ring with fresh check bits and gives a silent wrong class.
     - high
     - The channel's state restarts and every window overlapping the error and its settling time is flagged FE_UE and unclassified.
     - Front-end test (double flip restarts the channel) and ``top_fe_upset`` (flagged windows at the top level).
   * - 20
     - A lost channel-0 word made a whole frame vanish and left the time counter one frame behind.
     - medium
     - The first word after a channel-15 word starts a frame whatever its tag, so only channel 0 is filled and time advances.
     - Front-end test with a lost channel-0 word, reference model self-test of the frame rules.
   * - 21
     - The 9/7 neighbour sum ``a[n-1] + a[n]`` at level 2 reaches 9.24 times full scale (about 75,700) for a matched sign pattern, past the 17 integer bits of the 26-bit path, so a 26-bit sum wraps and the coefficient is wrong.
     - high
     - The sum keeps 27 bits and the lifting product is 27 by 16 bits. Every lifting result stays in 26 bits (at most 4.85 times full scale).
     - The 9/7 bound checker asserts that every lifting result fits 26 bits. ``dwt97_directed`` and ``dwt97_lengths_*`` carry full-scale patterns that drive each neighbour sum of every level to its largest value, at an interior position and at the position of the largest sum (9.24 times full scale at the last level-2 beta step), and compare every coefficient with the reference model.
   * - 22
     - The plan gave the 9/7 contexts about 8.3 Kbit. The five context values per channel and level and the level queues of the lowest-level-first drain (up to 6 lows at levels 3 to 5) need 22,656 bits with check bits, over the budget of about 20 Kbit for all flop arrays.
     - medium
     - None yet. The known-issues list carries the overrun and a drain rule that would save about 3 Kbit.
     - The 9/7 bound checker asserts the queue bounds.

Third review
------------

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 23
     - The 9/7 output flag ``c97_ue`` was specified for context words only. A double flip in a level-5 low that waits in its queue for up to 24 frames would then reach the energies and the ratios with no flag.
     - high
     - ``c97_ue`` covers every context, sample and queue word read in the event, which is what the engine does.
     - ``dwt97_upset_double`` flips words of every 9/7 array, queues included, and fails on changed outputs without ``c97_ue``. ``top_energy_upset`` flips a 9/7 context word at the top level.
   * - 24
     - The 9/7 and energy written flags, the 9/7 shared step state and the event UE registers carry no check bits and were not listed. A cleared energy written flag at frame 1,000 of a 2,048 window restarts that band's sum from one square, with no flag.
     - medium
     - The 9/7 and energy written flags carry SECDED check bits per group of eight (Register protection). The step state and the event UE registers stay unprotected, and the design description and the known-issues list carry them.
     - ``dwt97_flag_single``, ``dwt97_flag_double``, ``feature_energy_flags`` and ``feature_energy_flags_s2`` flip one bit, or two bits of one group, of the written flags while an event runs. The step state and the event UE registers are not covered.
   * - 25
     - A double flip that corrupts a 9/7 intermediate in an event that is already flagged can drive a lifting result past 26 bits or an energy lane to its rail, so bound assertions could fire in a legal upset run.
     - medium
     - The 9/7 checker ignores results of an event that has read an uncorrectable word. The energy lane assertion has no such gate yet.
     - ``dwt97_upset_double`` runs with the 9/7 assertions on. The energy lane case is in the known-issues list.
   * - 26
     - The 1/64 log2 limit also fails for small bands that are not noise, such as the few coefficients of D4 and A5 under a 20-LSB spike at W = 256 (about 0.048), and more fraction bits do not remove it.
     - medium
     - Rounding the squares instead of the coefficients brings noise-free ringing of 30 to 100 LSB within the limit. Single spikes and slow waves on one channel still miss it, because the 9 fraction bits of the lifting path and the 7 of the ``fine`` values put bands of coefficients of a few tenths of an LSB off. The known-issues list gives the measured misses.
     - ``top_energy_lengths`` and ``feature_energy_noise`` measure the error against float64, and ``make model-noise`` measures spikes and slow waves on the reference model only.
   * - 27
     - The design gave the 9/7 error as under 0.01 LSB per level, but the quantized constants alone move D5 and A5 by about 0.5 LSB at full scale.
     - low
     - The fixed-point section states the budget as about 0.5 LSB from the constants plus the roundings, below about 1 LSB.
     - ``dwt97_directed`` and ``dwt97_lengths_*`` measure the error against float64 (0.92 LSB worst).
   * - 28
     - When all fourteen 9/7 arrays report in one cycle, seven words are counted a cycle later than the counter latency states, and the ERRLOG_OVERFLOW cause named only a full log.
     - low
     - The interface states the carry of a larger burst and defines the cause as any error that sets OVERFLOW.
     - ``dwt97_upset_burst`` checks the counts, ``top_error_burst`` the log overflow.

Fourth review
-------------

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 29
     - A written flag set in the cycle in which a check corrects its group. Slot (0, 3) stores channel 3's first sample in its level-1 word and sets that word's flag, and in the same cycle its check finds the flag of channel 1, set two slots earlier, flipped to 0. The specification did not say which value the set starts from. Set on the uncorrected group, the flip gets valid check bits, and slot (1, 1) reads channel 1's level-1 word as zero and loses ``x[0]``, so one upset gives a wrong payload with only a CE count. The 9/7, band energy and coder flags meet the same case.
     - high
     - Register protection now applies a write in the cycle of a correcting check to the corrected value and encodes the result once.
     - Not covered. A case for ``dwt53_upset_staging``, ``rice_upset_staging`` and the 9/7 and feature unit staging tests.
   * - 30
     - A D5 and an A5 coefficient update their accumulators in one cycle, and each update checks every group of the band energy flags, so one flip is found by two checks in one cycle. The rule for several checks of one group counted it twice and sent the second report to OVERFLOW, though it takes one upset. Each cycle of the end-of-event pass makes six such checks with its six reads.
     - low
     - Register protection now makes all uses of one register in one cycle a single check.
     - Not covered. A case for the feature unit staging test.
   * - 31
     - A group closed by the watchdog is written twice. The group table counted a corrected sample of its first lanes at both writes, while the general rule writes the corrected lane back, so the second write finds nothing. A testbench built on one rule fails a design built on the other.
     - low
     - The rule is settled for the design as built. The ring write corrects the word it writes but not the packer lane, so a sample in error in the first lanes counts at both writes, and the general rule names the packer and last samples as its exception.
     - Not covered. A case for ``top_staging_*`` with the capture group and a watchdog close.
   * - 32
     - At the partial ring write of a watchdog close, the lanes that no frame of the group has reached still hold the previous group's samples, which are dead once their own word was written. The write checks all four lanes, so a flip there is counted though it cannot reach a record, and a double flip there poisons the word. The window is then flagged WINDOW_UE and unclassified for a sample that the padding never reads.
     - low
     - None yet. The partial write should check only the lanes that frames of the group have reached, which needs RTL.
     - Not covered.
   * - 33
     - One upset counted several times where the interface said once. A flipped last sample of a channel that is missing from frames 4a + 3 and 4a + 4 is copied into two ring words and counted at both writes. An uncorrectable readout buffer sample that padded frames repeat is counted at every padded frame, 1,747 times for a watchdog after frame 300 at W = 2,048.
     - low
     - The interface's Errors rows now count each check that finds the upset and name these cases.
     - Not covered.
   * - 34
     - A double flip in a last sample while its channel is missing from frames 4a + 3 and 4a + 4 poisons two ring words of one macro, and every read of that macro is then uncorrectable for 4,104 frames. The specification said this takes two register upsets.
     - low
     - The sentence now names this case. The extra flagged windows are accepted, because none is silent.
     - Not covered.
   * - 35
     - The band energy flags are cleared at the first sample of an event but not checked at its first accumulator update, about 100 cycles later. A flip in that update's group in between, for example flag (D1, channel 5) set to 1, gets valid check bits from the update's flag set, and accumulator (D1, 5) then adds to the previous event's sum instead of zero. The energies and ratios are wrong with no flag and no count.
     - medium
     - Every accumulator update checks the flags, the first of an event included, because the clear at the first sample leaves clean flags.
     - ``feature_energy_flags`` and ``feature_energy_flags_s2`` flip flags before checks. No test flips a flag between the clear and the first update.
   * - 36
     - The payload length is formed from the start and end a cycle after they are registered, but they are checked only when start and length are written to the descriptor buffer. A flip in the end in that cycle gives a length formed from the flipped end with valid check bits of its own. The later check corrects the end and counts CE, so the record is published unflagged with a wrong payload length. Under parity the same record was flagged.
     - high
     - The cycle that forms the length checks the start and the end. A correction writes them back and forms the length again in the next cycle, and is counted at the descriptor buffer write (Record writer).
     - ``record_stage`` flips the start, the end and the length while they are held, single and double.
   * - 37
     - One check of the 5/3 flags finds group 2 corrected and group 5 uncorrectable. The report carries the UE bit, but the interface gave the lowest group found in error as its address, so the log named the corrected group 2 as uncorrectable, while the design's rule for one report picks the uncorrectable group.
     - low
     - The interface now gives the lowest uncorrectable group as the address of IDs 50, 51, 54 and 55, and the lowest group in error only when none is uncorrectable.
     - Not covered.
   * - 38
     - The interface said a unit's port holds two waiting reports and a third sets OVERFLOW. The capture holds two memory reports and one report each of groups 48 and 49, so a readout ring read of one macro and a scrub read of another, both in error, in the cycle of a packer sample and a readout sample in error give four reports, all logged, with OVERFLOW clear. The coder and the record writer hold more in the same way.
     - low
     - The interface's Errors text now gives the extra places of the capture and the coder and the record writer's counts.
     - Not covered.
   * - 39
     - The record writer's queue keeps one latest address per memory and forwards uncorrectable reports first. Now that ID 53 also gives CE, a corrected descriptor skid entry that waits behind a payload FIFO report, followed a cycle later by an uncorrectable tree result write, is logged after the younger UE entry and with the tree result's address. Both break the interface's oldest-first order and word addresses.
     - low
     - None yet. The queue needs an address per kind and oldest-first forwarding, which needs RTL.
     - Not covered.
   * - 40
     - The seven arrays of the feature unit take a scrub credit in the same cycle, so their scrubbers can find seven words at once, and the check of the band energy flags in that cycle makes an eighth. The unit's text gave only the seven arrays, and a 3-bit count of eight reads 0.
     - low
     - The feature unit text now gives the eighth word and its carry into the next cycle.
     - Not covered.
   * - 41
     - The record writer text still gave the payload start, end and length one parity bit each, and said that a skid entry failing its parity flags the record. A single flip in a skid index was then a flagged record by that text and a corrected one by Register protection.
     - low
     - Both sentences now speak of check bits and of an uncorrectable entry.
     - Not covered.

Cases found after the reviews
-----------------------------

These cases were not found by a review. They come from the known issues of earlier releases, which listed the waits without a bound and the control registers without check bits, from the staging and control-state tests, and from reading the capture, the schedule, the coder, the 9/7 engine and the record writer. They are kept here with the same columns.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 42
     - The feature unit's collect state and the lifting schedule wait for the readout's last sample without a bound, and one upset in the readout can stop the readout, so the feature unit, the tree engine and every later event stop for ever.
     - high
     - The readout's run state, bound count and stream control are TMR words, and a readout that runs past ``32 * W`` working cycles ends with a flagged last sample, reported with ID 57 (design description, Capture buffer).
     - ``capture_guard``: four readouts whose ring responses of one macro are held away end flagged on the bound, each with one report and one UE count, and the next event is exact. ``top_upset_arrays`` flips every copy of the new TMR words.
   * - 43
     - The readout position had no check bits, so a flip could misplace the window or stop the readout without a flag.
     - high
     - One parity bit formed from the position's next value, and a readout that fails it ends flagged.
     - ``capture_guard``: four flips of one bit in frame, channel, sequence, count, request or buffer registers end the readout in the next cycle, flagged and counted.
   * - 44
     - A readout held by an upset lets the window queued behind it age past the ring, which then reads overwritten frames without a flag.
     - medium
     - A readout whose first frame is already ``CRS_AGE_LIMIT - 1`` frames old at its start ends flagged, reported with ID 57 address 2.
     - ``capture_guard``: four held readouts at W = 2,048 with an event queued behind them, whose queued events end at their start with address 2.
   * - 45
     - A flipped copy of a queued slot's window fields in the cycle of its start starts the readout at the wrong frame.
     - medium
     - The copies are compared with the voted fields at the start, and a difference ends the readout flagged.
     - ``capture_field_copies`` flips a copy of the slot queued behind a running readout, and requires the running readout exact and the queued one ended by the clear at its start with one report (ID 39, address 1) and one UE. No test flips a copy in the cycle of a start.
   * - 46
     - The schedule's window length and the valid, first and last bits of its slot output were single registers. A lost last slot leaves both engines in the event, which holds the coder and the readout.
     - high
     - All four are TMR words.
     - ``dwt53_sched_single`` and ``dwt53_sched_double`` flip one or two bits in them among the schedule's other words.
   * - 47
     - The 9/7 level state had no check bits, so a flip shifted the coefficients of a level without a flag.
     - medium
     - One parity bit formed from the state's next value, a failure flags the event at its ``c97_done`` and is reported with ID 58.
     - ``dwt97_level_upset`` flips one head or tail bit per event after the event's last step, so that only the flag, the report and the count are checked. No test flips the state while it steps.
   * - 48
     - A lost last coefficient, or a stray code between events, holds the coder busy, so ``rice_idle`` stays low and the record writer waits for ``pay_last`` for ever.
     - high
     - The coder's end guard ends the open event flagged, or drops the stray bits, 255 cycles after the schedule's last slot, reported with ID 59.
     - ``rice_guard``: events whose last coefficient is withheld and stray codes between events. ``dwt53_*`` check that it never acts on ordinary traffic.
   * - 49
     - The readout queue, the pad registers, the poisoned-word table and the capture's start registers (``cap_ready_reg``, ``cap_first_seq_reg``) still have no check bits and live across events.
     - medium
     - The readout queue and the capture's start state (``u_cap_ready``, ``u_ready_wait``, ``u_cap_first_seq``) are TMR words, the pad registers and the poisoned-word table carry parity, and the trigger reads a copy of the first frame that is compared with its TMR word in every cycle (design description, Capture buffer).
     - ``capture_control`` flips the start words, the poisoned-word table and the first-frame copy, and clears a queue whose count was flipped in all three copies. The pad registers are flipped only as rows that ``top_control_s1`` to ``top_control_s3`` draw from.
   * - 50
     - One flipped bit in a control register that has no check bits, at a random cycle of an event under back-to-back traffic with payload backpressure, gives a record that differs from the reference model with no flag, or stops records for good. Seen cases: the 9/7 engine's step state (``u_dwt97.head_reg``, ``count_reg``) and the band energies' pass state (``u_feature.u_energy.pass_state_reg``) give wrong energy ratios (descriptor word 24), the capture's pending mask (``u_capture.pend_reg``) a wrong feature word, the tree walker's continuation, root FIFO and its pointers and count (``u_tree.u_walker.cont_reg``, ``root_count_reg``) a wrong class and margin, the payload FIFO's skid pointers (``u_record.u_pay_fifo.skid_head_reg``, ``skid_tail_reg``) a wrong payload in that record and every later one, and four of nine hangs, where no record came for 100,000 cycles, are put down to the 5/3 level schedule (``u_dwt53.u_levels.avail_reg``, ``pairs_reg``). The design description names these registers as unprotected and says that an upset there can corrupt a record without a flag, and that none of them can hold a unit for ever.
     - high
     - The registers named here carry parity, and the payload FIFO's skid positions are in a TMR word (design description, Register protection and the units' sections).
     - ``top_control_s1`` to ``top_control_s3``, which pass.
   * - 51
     - Two flipped bits in the payload start held by the planner flag the record, but its word 4 carries the flipped start and a length formed from it (start 2148111048 and length 2146969048 for a record at 103112 of 9688 bytes). Software that writes start plus length to PAY_CONS frees the wrong space or gets SLVERR, and the interface gave it no other rule. A double flip in word 4 of the descriptor buffer or in its skid entry does the same.
     - high
     - The planner keeps each slot's payload start and end in TMR words, and a flagged record, or a word 4 whose skid entry leaves uncorrectable, takes word 4 from them at its stream position. The interface specification now states that start and length are exact in every record and that software frees payload to start plus length (Records).
     - ``top_staging_s4`` and ``top_staging_s9`` (double flips in the planner's start, end or length, with the record's start, length, payload and rebuilt window checked), ``record_stage`` (the same, and double flips in the word 4 skid entry), ``record_sendue`` (word 4 turned uncorrectable after the check pass), ``record_tmr`` (flips of the span words).
   * - 52
     - One flipped bit of the payload FIFO's read pointer, of a skid buffer's head or of the descriptor send state has no check, and it stays. The FIFO then hands every later event's words out of place, or the descriptor stream stops and the writer never frees a slot.
     - high
     - The FIFO pointers and count, both skid buffers' positions and the descriptor send sequencer are TMR words voted every cycle, and the planner's pointers and state, the per-slot flags, the descriptor sequencer in ``crs_record`` and the AXI writer's queues are TMR words too (design description, Record writer).
     - ``record_tmr`` flips one or two bits of every TMR word of the writer, the new ones included, and requires every record unchanged and one ``tmr_fix`` pulse per flip.
   * - 53
     - A scrub correction of a macro was dropped while a walker's correction waited in the macro's one write-back register, so the word waited a whole pass (tree bank 1's first macro swept in 729,088 cycles against its bound of 525,056). A flop array lost a user read's correction that came in the same cycle as a scrub correction in the same way.
     - medium
     - A macro's scrub read waits behind a held write-back, and a flop array has a second write-back register and port for user-read corrections, so both corrections of one cycle are written back in the next. A macro's user-read correction that finds both write-back registers held and cannot evict the scrubber's correction marks its block for a rescan (case 87).
     - ``top_scrub_traffic`` (every memory inside its own bound), ``edac_s1``, ``edac_s2`` and ``edac_fix_pair`` with the bound checker's write-back assertions.
   * - 54
     - ``top_scrub_traffic`` with its flips 12 cycles later gave records that differ from the reference model from its 43rd event on, in the trigger, retrigger and expired-candidate counts among other fields.
     - medium
     - The reference model released a slot later than the trigger decides on it. The model now gives a slot to a trigger whose slot is released up to 25 cycles after its qualifying word was at the ADC port, and the testbench accepts either outcome within 64 cycles (verification plan, Known issues).
     - ``top_scrub_traffic_late``.

Progress guard and event clear
------------------------------

The progress guard, the event clear and their races with a second event in flight were reviewed before their RTL by a reviewer who had no part in them, from the interface specification and the design description alone. The rows give the record writer's side. Finding 13 of that review (the trigger's and the capture writer side's control checks) belongs to those units and is not repeated here.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - G1
     - The guard fired on events with no upset: a silent ADC with WATCHDOG at 0, a frame period of 18 cycles at the pause limit, or an AXI stall of 6,000 cycles before the descriptor, because a count in cycles from the window close does not follow the pause and age rules, which are in frames.
     - high
     - The guard counts frame starts until the readout's last sample (GUARD_FRAMES 4,096) and then cycles in which the interconnect holds nothing back (GUARD_CYCLES 8,192). The 80,000-cycle figure is stated for the nominal ADC rate and an interconnect without waits (interface specification, Errors, Control state).
     - ``record_guard_backpressure`` (stage 1 in frames under a slow bus), ``record_guard_one`` (stage 2). Top level ``top_guard_legal_wait`` (ADC stopped, slow frames, AW stall, no fire).
   * - G2
     - A start in the cycle of the clear reserved a descriptor after the writer had picked the events to end, and a drop and a start of the same slot in one cycle made an event both a record and a drop.
     - high
     - The clear ends every slot reserved after the edge of the clear cycle, a start of that cycle included. The capture gates ``ev_start`` in the clear cycle and for 32 cycles after it. ``guard_drop`` is given only for a slot without a registered reservation, the capture refuses it for a slot whose readout starts, and a refused drop restarts the guard for the slot.
     - ``record_guard_noreserve``, ``record_guard_noreserve_other`` and the formal proof ``record_guard`` (``guard`` task, the drop race included). No top-level test starts a readout in the cycle of a clear.
   * - G3
     - Outputs of the cleared units may still carry the cleared event in the clear cycle and the next, so a payload word or a result could land on the next event.
     - high
     - The record writer drops ``pay_*``, ``fv_*`` and ``res_*`` in the clear cycle and the next (``u_clear_word`` keeps the previous clear).
     - ``record_guard_two`` and ``record_guard_abort``, whose model takes nothing in those two cycles. ``top_clear_skew``.
   * - G4
     - A cleared event's span words were never written, so its flagged record carried an older event's start and length.
     - high
     - The ended event's plan runs to its end with discard bursts for the words not yet planned, which writes its span words with the exact start and end.
     - ``record_guard_one``, ``record_guard_two``, ``record_guard_abort`` (start equal to the previous start plus length, length equal to the bytes on the bus). ``top_clear_span`` cuts the coder's payload after 1, 37 and 200 words so that the guard fires, and requires each ABORTED record to be TRUNCATED, to start at the previous record's end and to end where the next one starts, with the records ending at the bytes on the bus (passes).
   * - G5
     - A burst planned but not yet issued at the clear left PAY_PROD or the length inexact.
     - medium
     - The cut is the last planned burst. Every planned burst is issued, PAY_PROD never steps back, and only unplanned words are discarded.
     - ``record_guard_backpressure`` (bursts outstanding at the clear, every byte on the bus accounted for by the records). ``top_clear_planned`` clears four events through a unit's abort while the interconnect holds a payload address back (AW stalled 85 percent), with the same span checks (passes).
   * - G6
     - The clear relied on counts that it would clear or that parity could not restore: the AXI writer's queues and counts, the per-slot burst counts, the sequencer and the reservation.
     - high
     - All of them are TMR words and none is cleared. An ended record waits for its payload responses as any record.
     - ``record_tmr`` (every new TMR word flipped, records unchanged, one ``tmr_fix`` pulse per flip), ``record_guard_backpressure``. ``top_clear_axi_pending`` clears an event with payload responses 300 to 400 cycles late, one of them SLVERR, which must flag the ABORTED record PAYLOAD_ERR, and then an event whose descriptor gets SLVERR, which must count DROP_DESC_ERR (passes).
   * - G7
     - A fire while the oldest descriptor streamed ended a healthy second event, and the count had no defined behaviour after a fire.
     - medium
     - The count holds while the watched slot's descriptor is on its way, fires once per event and saturates.
     - The formal proof ``record_guard`` (hold, once per event). ``top_guard_streaming`` holds the oldest event's descriptor on the bus for 12,192 cycles, by a W stall and then by late responses, while the next event is read out, and requires no clear and both records equal to the model (passes). It does not reach a fire that falls while the descriptor streams.
   * - G8
     - One flip of the clear, the fire or first-fire bits or the drop ended events without a count.
     - medium
     - The clear, its previous-cycle copy, the drop request and its slot are one TMR word, and the guard's count, stage, fired and short-count bits another.
     - ``record_tmr`` flips both words. ``top_clear_flip`` flips every bit of both words in one copy during events, and the guard word every 700 cycles while it counts to a fire, and requires TMR_FIX to count each flip, no clear or drop from a flip, and the one fire at its time (passes).
   * - G9
     - The count and the first-fire bit were keyed on the slot number and carried over to the next event in the same slot.
     - medium
     - Both restart when the watched slot is freed, taken again (its window open) or changes, and ``slot_oldest`` is 0 when no slot is taken.
     - The formal proof ``record_guard``. ``top_guard_slot_reuse`` fires the guard in slot 0, runs a normal event in slot 0 and fires it again there, and requires the normal event exact and two fires with two log entries (passes).
   * - G10
     - The readout queue kept a stale entry after a clear or a drop.
     - high
     - The record writer exports ``slot_reserved`` so that the capture rebuilds its queue at every clear and drop (capture change, not in this unit).
     - ``top_clear_queue`` fires the guard with a second event queued behind a held schedule, once with slot 0 ended and once with slot 1, and requires the queued event started once, 32 cycles or more after the clear, and every trigger started exactly once (passes).
   * - G11
     - The path without a reservation took a second full count and cleared a healthy event.
     - medium
     - With the other slot reserved the slot is dropped at the first fire without a clear. Otherwise the clear is made and a short count of 96 cycles gives the readout its chance before the drop.
     - ``record_guard_noreserve`` (clear, short count, drop, two log entries), ``record_guard_noreserve_other`` (drop at once, the other event exact). ``top_guard_noreserve`` holds the schedule busy from before a trigger, so that neither slot is reserved at the fire, and requires one clear, the drop 96 cycles or more after it, DROP_DESC counted, two log entries and the later events exact (passes). The path with the other slot reserved is not driven at the top level.
   * - G12
     - An ended record carried an older event's features and scores from the descriptor buffer.
     - medium
     - The slot flags word counts the feature words written and keeps the result's stored bit, and an ended record sends the rest as 0.
     - ``record_guard_one`` (features up to the stall, no result), ``record_guard_two``. ``top_clear_desc_fields`` ends an event whose vector is lost and one whose result is lost, each in slot 0 after a complete event there, and requires 0 in every field that had not arrived (passes). A vector cut in its middle is not driven, because the feature unit's checker fails on the held entries.
   * - G13
     - Two clears in consecutive cycles wrote an ended event twice.
     - low
     - Each slot has an ended flag in the slot flags word, and a later clear leaves an ended event alone. One record per reservation is written in any case.
     - ``top_clear_double``.
   * - G14
     - A complete event was ended for nothing when the guard fired for the oldest one.
     - low
     - An event whose payload stream, vector and result are in at the clear is written as it is.
     - ``record_guard_complete``. ``top_guard_complete`` loses the oldest event's result while the next event completes, and requires only the oldest ended, the complete one written equal to the model after it, and the fire timed from the oldest event's last sample (passes).

Directed tests of the progress guard and the event clear
--------------------------------------------------------

These rows give the directed cases that the guard and clear review asked for and the control-state tests as they now stand. The expected values come from the reference model, which accepts an ABORTED record only in these tests and only as the interface specification fixes it: ABORTED, WINDOW_UE and UNCLASSIFIED with class 15, every other field the model's value or 0, word 0 and word 4 exact, the start at the previous record's start plus length, the payload an exact prefix of the stream and TRUNCATED when it is shorter. The testbench also fails any cleared unit that gives a valid in the cycle after ``event_clear``.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 55
     - The tree result of the oldest event is lost (held away by a force), so its record can never be completed and the block would wait for it for ever.
     - high
     - The record writer's progress guard fires GUARD_CYCLES cycles not held by the interconnect after the event's last readout sample, counts UE, logs ID 60 with the slot as address and ends the event as an ABORTED record. The testbench checks the fire time, the record, UE, the log entry and the exact records after it.
     - ``top_guard_result``, passes on the merged RTL
   * - 56
     - The coder's payload is lost from the tenth word of an event on, or from its first word, so ``pay_last`` never arrives.
     - high
     - As above. The ABORTED record carries the exact start and length of the words written (length 0 and the previous record's end as start when none was), is TRUNCATED, and a PAY_CONS write of start plus length is accepted.
     - ``top_guard_payload``, ``top_guard_no_payload``, both pass on the merged RTL
   * - 57
     - A second event is queued (the schedule held busy) when the guard ends the oldest one.
     - high
     - The queued event is kept, its readout starts no earlier than CLEAR_SETTLE cycles after the clear, and its record equals the model.
     - ``top_guard_queued``, passes
   * - 58
     - A second event is being read out when the guard ends the oldest one.
     - high
     - Both events end as ABORTED records, one each, and TRIGGERS equals RECORDS plus DROPS at rest.
     - ``top_guard_reading``, passes
   * - 59
     - A silent ADC with WATCHDOG 0 for 100,000 cycles right after the window closes, then a slow frame rate, must not make the guard fire.
     - high
     - The guard counts frames until the readout's last sample. The test runs at W = 256 with a 20 % ADC gap rate. The review's runs with W = 2,048, a readout held at the pause limit and a 6,000-cycle AW stall are not written.
     - ``top_guard_legal_wait``, passes on the merged RTL
   * - 60
     - Two clear sources one cycle apart, or in the same cycle, during an event.
     - low
     - Each event ends once, as one ABORTED record, with RECORDS and DESC_PROD advanced once. The sources are forced on the units' ``ctl_abort`` ports, so no UE is expected.
     - ``top_clear_double``, passes
   * - 61
     - Clears placed from two cycles before to two cycles after a vector end, a coder word and a tree result (from the result on only, because the result has no earlier sign).
     - high
     - Each such event is ABORTED or exact, the next three events equal the model, and no cleared unit gives a valid in the cycle after the clear.
     - ``top_clear_skew``, passes
   * - 62
     - One flip per event in the control state that the design description lists, every unit and the trigger included.
     - high
     - The table is generated from the description (``scripts/gen_control_table.py``). A TMR row must give an exact record and TMR_FIX, a parity row an exact record or a flagged one with UE counted, and no row may give an unflagged difference or a hang. Registers that the description covers without a name are listed beside it in ``dv/top/control_extra.txt``. The memory ID of each parity row's log entry is not checked.
     - ``top_control_s1`` to ``top_control_s3``
   * - 63
     - One flip per event in a data register (samples, codes, coefficients, sums, feature values) over 200 events.
     - medium
     - No hang and every later record equal to the model. Differences in the flipped event's own record are counted and printed. The rows are the data registers of the description's tables, until it lists them by unit.
     - ``top_control_data_s1``
   * - 64
     - A unit whose registers the design description names in no table (front end, timebase, memory wrappers, scrubber, AXI4-Lite slave, counters, error queues) is never flipped by the control test, and nothing shows that it is missing.
     - high
     - The table generator matches every name, wildcard and instance of the description against the flops of the elaborated ``crs_top`` (``scripts/list_flops.py``) and lists each flop that is neither a TMR copy nor a memory word and that no row names. The control tests fail while any is listed, and ``make control-table`` fails when the committed table is not the generated one. A protection given as "As above" is that of the row above.
     - ``top_control_s1`` to ``top_control_s3``, which pass with no flop unnamed, and ``make control-table``, which fails when a register is taken out of the description's tables
   * - 65
     - A flip that fails the trigger's control check cancels the candidate, ends the hold-off, takes no trigger for P frames and flags the following windows FE_UE, but the testbench's model was not told, so RETRIGGER flags and later records differed from it.
     - medium
     - The testbench tells the model of the failure with the port cycle of the word then in the hit stage. The model flags only triggers taken from that cycle on, because slots already held are not affected, and its check of an ABORTED record leaves out the flags that the test takes from the block.
     - ``top_control_s1`` to ``top_control_s3`` (with ``+trigger``), which pass
   * - 66
     - A slot freed by an ABORTED record while its window is still open: the specification did not say which words it stops freezing, nor whether it keeps capturing, and the model lifted the freeze 24 cycles later than the block.
     - high
     - Such a slot stops capturing at once and freezes no mean square from the word that was at the ADC port 24 cycles before its last descriptor write response, as for a drop (interface specification, Events). The model replays those words unfrozen.
     - ``top_clear_skew``, passes
   * - 67
     - A clear while payload bursts planned before it are still outstanding on the bus.
     - medium
     - Planned bursts are written in full and the record carries their exact length. The test aborts in the cycle after a payload address handshake, with responses 20 to 80 cycles late, and requires every clear to meet an outstanding payload burst.
     - ``top_clear_planned``, passes
   * - 68
     - A parity flip in the feature unit ends the event through a clear, and the feature and band energy checkers fired on the cut sequence before it.
     - low
     - The checkers are suspended from the flip to the cycle after the next event clear, and a flip that brings no clear within 16 cycles fails. In the data test they are suspended from a data flip until the vector of the next readout has been sent, because a flipped channel tag breaks their order.
     - ``top_control_s1`` to ``top_control_s3``, ``top_control_data_s1``
   * - 69
     - A flip of the AXI writer's W data register while WVALID is high and WREADY low changes WDATA during the handshake, which AXI4 forbids.
     - medium
     - The register carries check bits.
     - ``top_control_data_s1`` (the bound checker's ``axi_w_stable``)

Cases found at the ports
------------------------

These cases come from top-level tests that drive only the block's ports. The records are compared with the reference model, and each case's own rule from the interface specification is checked directly. Most of them pin the front end at its floor (HP_SHIFT 2, MS_SHIFT 4, MS_MIN 2^30 and every threshold multiple 4), so that a sample hits when ``|z|`` exceeds 2,048 and freezing changes nothing.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 70
     - Two triggers 10 frames apart at W = 2,048 and P = 1,024 with the write-address channel held for 70,000 cycles. The first readout runs on at the pause limit and ends, then the lifting schedule's drain waits above the FIFO's high-water mark with no age rule, so the queued window starts 5,491 frames old. It is ended by the age test and then by the progress guard, and its record comes out ABORTED with UE 2.
     - high
     - Every stage that can hold the next readout's start (the drain, the feature pass and the coder) pauses only while the waiting window can still be read before it is 4,032 frames old.
     - ``top_queued_age_stall``, ``capture_drain_hold``, which fail on the RTL before the mend and pass after it. ``top_queued_age_drain``, ``top_queued_age_coder`` and ``top_queued_age_bursts`` move the second trigger and the stall and add one-word bursts, and were written after the mend
   * - 71
     - A window whose first frame is 4,100 frames old when its readout starts. The readout sends one sample, the schedule drains from frame W, the 5/3 engine gives no coefficient and the coder never ends the stream, so the next event's coded window becomes this record's payload and the next record is ended by the progress guard.
     - high
     - Every early end of a readout (age, bound, position or field check) ends the event in the schedule, both engines, the feature pass and the coder, with its last coefficient marked uncorrectable. The schedule counts the slot position itself, cuts the window to the 32-frame group of the last sample (at least 256 frames), pads it with zero samples and drains it as usual (design description, Lifting schedule and 5/3 engine).
     - ``top_early_end_next_exact``, ``dwt53_early_end`` and ``dwt97_early_end``, which fail on the RTL before the mend and pass after it. ``top_one_word_next_exact`` ends a readout by one-word frames with an event queued behind it, and was written after the mend
   * - 72
     - 3,500 one-word frames (tag 15 stuck) right after a W = 2,048 window is captured. The ring overwrites frames that the readout has not yet read, and the record is published unflagged with a wrong window from its frame 1,235 on.
     - high
     - A running readout whose next frame has aged past what the ring still holds ends with a sample marked uncorrectable, so the record is flagged WINDOW_UE and unclassified.
     - ``top_one_word_frames``, ``capture_short_frames``, which fail on the RTL before the mend and pass after it. ``top_one_word_inside`` starts the one-word frames inside the window and ``top_one_word_next_exact`` with an event queued behind the readout, and both were written after the mend
   * - 73
     - A candidate qualifies after its window has ended (COINC_WINDOW 65,535, W = 256), with a lost word inside the window and a later frame error before the qualification. The record has no FRAME_ERR.
     - medium
     - The trigger keeps the frame errors of every frame that a window taken at the qualification can still reach, not only the latest one.
     - ``top_frame_err_late_window``, fails on the RTL before its mend and passes after it. ``top_frame_err_window_edges``, ``top_frame_err_queued`` and ``top_frame_err_watchdog`` place the lost word at the window's edges, in a queued window and in a window padded by the watchdog, and were written after the mend
   * - 74
     - Two triggers qualify in one frame, the second at channel 10 to 15, and a large sample of a channel that both snapshots still wait for follows in the next frame after both captures end. The second slot takes that channel's mean square after the large sample, so its record loses the channel's first arrival.
     - medium
     - Each slot's threshold snapshot holds the mean squares as they stand at its own qualifying word, also when both slots wait for the same channel.
     - ``top_snapshot_second_trigger``, fails on the RTL before its mend and passes after it
   * - 75
     - An IRQ_STATUS clear or a COUNTERS_CLEAR accepted in the cycle of the RECORD, DESC_ERR or WATCHDOG cause. The bit is cleared and RECORDS, DROP_DESC_ERR, DROPS and WATCHDOG read 0, because the write is executed a cycle after its acceptance and the increment held for that cycle is dropped.
     - medium
     - Every interrupt bit and counter is split against a clear at the port cycle in which the write is accepted.
     - ``top_clear_same_cycle``, and the clear race of ``regfile_s1`` for every cause and counter, both fail on the RTL before the mend and pass. ``top_clear_before_cause`` and ``top_counters_clear_trigger`` accept the write a cycle before the cause and around a trigger's decision, and were written after the mend
   * - 76
     - A retrigger that qualifies at channel 8 makes the boundary of a pending commit that changes GAIN. The next frame's first word comes 8 cycles after the qualifying word and is conditioned at the old gain, so the first trigger after the hold-off has a wrong payload and features.
     - medium
     - The register file passes the shadow FILTER, MS_MIN and GAIN to the front end and the trigger its lag counter. Frames that start in the 9 cycles before the apply can reach the front end carry a second version of every settings-dependent field under the shadow set, the filter state array holds both accumulators until the decision, and the registered apply takes one version in every word in flight. The capture's packer takes the stream five cycles late, so that the up to four words that left before the decision are stored with the version it picked. The interface specification (Events) requires the applied settings from the first frame counted after the apply, at every word position and frame length and whatever is written to the shadow set after the COMMIT, and the reference model follows it.
     - ``top_gain_hit_boundary`` and ``front_end_boundary`` (with frames of three to six words for the grouping rule), both fail on the RTL before the mend and pass. The reference model's self-tests ``front_end_shadow_write`` and ``front_end_qualification`` check the rule at a watchdog boundary and at a qualification. ``top_fe_qualify_last``, ``top_fe_qualify_sweep``, ``top_fe_same_write``, ``top_fe_cut_frame``, ``top_fe_changed_write`` and ``top_gain_shadow_write`` fail on the RTL of commit 1655a67 (verification plan, known issues)
   * - 77
     - A flip of the front end's frame sequence number (``seq_reg``), frame tracking or watchdog registers moves every later frame's ring word or frame count with valid check bits, and the capture forms its own parity from the incoming sequence number.
     - high
     - The watchdog, input line valid and watchdog bits, frame tracking, stage flags, sequence number and error queue valid bits are TMR words, the sequence number is counted where the frame start leaves the front end, and each input line entry carries SECDED check bits over its tag and sample.
     - ``front_end_seed1``, ``front_end_seed2`` (one flip, two flips in one copy, one flip in each of two copies of every word)
   * - 78
     - A flip of the timebase's time, all-ones flags, pending load, sync edge or late pulse shifts every later timestamp or loads TIME_LOAD unasked.
     - high
     - These registers are two TMR words with a correction output counted in TMR_FIX.
     - ``timebase_s1``, ``timebase_s2``
   * - 79
     - A 0-to-1 flip of a memory wrapper's init-busy bit writes zero codewords over the memory while its users' writes are dropped, and a flipped write-back valid bit writes stale data back with fresh check bits.
     - high
     - The init sweep, the scrubber's credit, address, wrap and revisit bits and both write-back registers' valid, kind and address are TMR words in every ``crs_ram_secded``, counted in the unit's TMR_FIX.
     - ``edac_control``, ``tree_wrapper_upset``
   * - 80
     - A 0-to-1 flip of the AXI4-Lite slave's write address valid bit makes the next W beat write the previous write's address and answer before its AW is taken. A flip of a counter's pending increment adds 256 with good parity and no TMR_FIX.
     - high
     - The valid, started and response bits of both slave paths, their held address, data and strobe registers, the counters' pending increments, the registered increments, the bank window's request bits and staged low words are TMR words.
     - ``regfile_s1`` to ``regfile_s3`` (single-copy flips of every word under register and bank traffic)
   * - 81
     - A flip of the AXI writer's W data register while WVALID is high and WREADY low changes WDATA during the handshake.
     - medium
     - The W register holds the word with its kind and slot under eight check bits, WDATA is the corrected word and the check counts as a record writer check.
     - ``record_wdata``
   * - 82
     - A flip of a front-end pipeline register, frame setting or input line sample reaches the channel's filter or mean-square state, or the trigger's hit test through ``fe_sample``, ``fe_ms`` or ``fe_clip``, and so changes later words and hits.
     - high
     - The conditioning and the mean-square update run in three lanes that meet only at a bitwise vote at the state writes and the outputs. The frame settings and the mean-square valid bits are TMR words, and the input line carries SECDED check bits. A lane that is outvoted and a line entry that is corrected are not counted.
     - ``front_end_seed1``, ``front_end_seed2`` (a flip in every lane register, one and two flips in line entries), ``top_control_data_s1``
   * - 83
     - A window whose first frame is 4,033 to 4,400 frames old when its readout starts, alone or before a window 4,029 frames old. The record is flagged WINDOW_UE and unclassified but not TRUNCATED, and carries a payload for a window that was never read.
     - medium
     - A readout that ends at its first sample cuts the event's payload whole, so the record is flagged TRUNCATED with its exact start and length (interface specification, Errors).
     - ``top_late_window_alone``, ``top_early_end_next_exact``, which fail on the RTL before the mend and pass after it
   * - 84
     - Synthesis merges the parity register of a one-bit TMR copy into its data register, inverted, in 21 of the trigger's 392 one-bit words, and all 60 bits of the trigger's compared settings copy into the settings registers. A flip of the same bit in two copies of such a word is then outvoted to the wrong value, and the settings check is absent from the netlist.
     - high
     - The register of every TMR copy and both sets of the trigger's compared settings carry the ``keep`` attribute, and ``make synth`` fails when any register of a TMR copy is merged or removed.
     - ``make synth`` (register record of the netlist)
   * - 85
     - The event-driven simulation of ``top_smoke`` from X: the readout's inverted copies of its registered comparisons are checked in every cycle, and before the first start the comparisons that the start does not select are unknown, so the event comes out ABORTED and ``irq`` stays unknown. Synthesis also merged each comparison into its inverted copy, so the check could never fire in the netlist.
     - medium
     - The readout position, its window-field copies, the registered comparisons and their inverted copy are reset, the copy to the comparisons' own value, and ``make synth`` fails when a bit of the copy is merged or the check removed.
     - ``top_smoke`` and ``top_back_to_back`` from X in the event-driven simulator (run target in ``tools/``), ``make synth``
   * - 86
     - A flip of the tree engine's result registers in the cycle of ``res_valid``. The record writer takes the flipped result two cycles before the event clear that the failed check brings, and writes a complete, unflagged record.
     - high
     - The engine holds ``res_valid`` low in a cycle whose result parity fails and in the cycle of ``ctl_abort``, so the event is left to the clear and ends ABORTED.
     - ``tree_result_upset``, fails on the RTL before the mend and passes after it
   * - 87
     - Three different flipped words of one macro read back to back. Both write-back registers hold the first two corrections, and the third is dropped, so its word keeps the flip until its next read or the sweep.
     - medium
     - A correction that finds both registers busy marks its 64-word block in a TMR word, and the scrubber rescans marked blocks in cycles the sweep does not want. The write-back registers hold the corrected codeword, so a flip there is written back as a correctable word.
     - ``edac_fix_burst`` (3 to 10 flipped words under a read in every cycle), fails on the RTL before the mend and passes after it, with the bound checker's ``a_fix_never_dropped``
   * - 88
     - A flip of the error log's pointers, count, valid or OVERFLOW bits, of an error counter's count or carry, or of a ``time_sync`` synchronizer register loses or repeats log entries, adds up to 31 counts, or loads TIME_LOAD unasked. A COUNTERS_CLEAR accepted in the cycle of an OVERFLOW cause cleared OVERFLOW.
     - high
     - The error log's registers and the error counters of every unit are TMR words, ``time_sync`` passes three synchronizers voted two of three, and OVERFLOW stays set against a clear of its own cycle.
     - ``regfile_s1`` to ``regfile_s3``, ``edac_s1``, ``edac_s2`` (count probe), ``timebase_s1``, ``timebase_s2``. ``capture_tally``, ``trigger_seed1`` and ``trigger_seed2`` flip one and two copies of the capture's and the trigger's counter words, and they do not elaborate on the RTL before the mend
   * - 89
     - A flip of a register that holds a check result for one cycle. The capture writer's or poison table's result flags every window read in the next 4,104 frames, and one of the readout's results (window field copies, registered comparisons, age tests, push marks) ends a good readout flagged or skips one comparison.
     - medium
     - The writer's and the table's results are TMR words, one bit to a word. The readout's results and push marks are not, because with their votes the unit's worst setup slack in synthesis fell from -0.64 to -1.28 ns, so a flip there still ends one good readout flagged or skips one comparison (verification plan, Known issues). The report contents of the capture and the trigger and the poison flags of the ring reads are data registers, listed with their bit counts.
     - ``capture_control`` flips one and two copies of the writer's and the table's result words during a readout, and it does not elaborate on the RTL before the mend
   * - 90
     - A flip of the readout's registered pause verdict (``pause_ok_reg``) holds the readout or the drain for a cycle that the pause rule forbids, or sends a sample or a drain slot while ``pay_hwm`` is high.
     - medium
     - The verdict is a TMR word rewritten every cycle (``u_capture.u_readout.u_pause``).
     - ``capture_field_copies`` flips one copy of the verdict in each of its twelve rounds and requires one TMR_FIX count per flip
   * - 91
     - A flip of the AXI4-Lite slave's held read data while a read waits for RREADY. A DESC_PROD read of 91 returned 123 with OKAY and no count, so software would take 32 descriptors that were never published.
     - high
     - The read data is held in four 8-bit TMR words (``u_regfile.u_axil.g_r_lane``) written when the read executes, and their corrections are counted in TMR_FIX.
     - ``regfile_read_upsets`` flips every bit of every copy of each lane while a read is held and checks RDATA at every edge and TMR_FIX, and it does not elaborate on the RTL before the mend
   * - 92
     - A flip of one of the trigger's compared settings (window length, pretrigger, coincidence window and count, hold-off, their copy) acts on the word at the hit stage in the cycle before the compare reports it, so the word can open a candidate or take or miss a trigger, and a due bit formed from a wrong coincidence window can count a false CAND_EXPIRED.
     - high
     - A settings mismatch turns away the word at the hit stage in the cycle of the flip and the next, and the candidate is neither expired nor frozen in those cycles (design description, Trigger). The control test tells the model of the failed check.
     - ``top_control_trig_w``, ``_p``, ``_coinc_window``, ``_coinc_count`` and ``_holdoff``, 30 flips each. ``top_control_trig_w_s121``, ``top_control_trig_copy`` and ``top_control_trigger_check`` also pass, with the model told of the failure in the port cycle after the flip
   * - 93
     - A trigger taken in the last frames before an ADC silence, whose threshold snapshot still waits for a word at the watchdog close (a qualification at a frame's last word, or in mid-frame, with one or two slots). The trigger pushes the slot to the capture only once the watchdog's fill has completed the snapshot, after the close, and the capture marked pads only at the close. The window's later frames were read from the frames after the silence while the record was flagged WATCHDOG.
     - high
     - The capture keeps the frame of the latest watchdog close and whether each slot's window was open then, and a slot pushed after the close with its WATCHDOG flag set is padded from that frame in the cycle after its push (design description, Capture buffer). The trigger's slot already stops capturing at the close, which ends its freezing of mean squares, and the event boundary comes back once the fill completes the snapshot, so the trigger is unchanged.
     - ``capture_late_push`` (16 cases of one or two slots pushed in the silence or at a word of the next frame, samples against the testbench's own padding model), fails on the RTL before the mend and passes after it. At the ports ``top_wd_snapshot_pad``, ``_mid`` and ``_both`` (qualification at the frame's last word, in mid-frame, and with both slots capturing, words resuming 2 to 47 cycles after the watchdog) fail on the RTL before the mend and pass after it
   * - 94
     - A flip of one of the payload FIFO's skid UE marks, which had no check, marks a good payload word uncorrectable, so the record is flagged WINDOW_UE and unclassified where a control flip must leave it exact (seed 4103, trigger 160).
     - medium
     - The four marks are a TMR word (``u_record.u_pay_fifo.u_skid_ue_word``) written with each read response, and its corrections are counted in TMR_FIX.
     - ``top_control_s4`` fails on the RTL before the mend, as ``top_control_s2`` did with an earlier register table, and both pass after it. ``record_tmr`` flips the word's copies and requires every record exact and one TMR_FIX count per flip
