Courser-IEC design description
==============================

This document describes the units inside Courser-IEC, the streams between them and the fixed-point formats. The behaviour seen at the block's ports is in the interface specification, and where the two documents meet the interface specification decides. Shared widths, field positions and codes are in ``rtl/crs_defs.vh``.

Every stage that touches samples moves one sample per cycle and never stalls the ADC. Events pass through the pipeline one at a time in trigger order: trigger, slot, readout, the two lifting engines and the time-domain features, the feature pass, the tree engine, and the record writer, which also takes the coded payload.

.. code-block:: text

    ADC -> front end -> trigger (slots) -----------------------------+
              |             |                                        |
              +-> capture rings (8 macros) -> readout ----+          |
                                              |           |          |
                                    5/3 schedule+engine   feature    |
                                              |           |          |
                                          Rice coder   tree engine   |
                                              |           |          |
                                              +-> record writer <----+ -> AXI4
    AXI4-Lite -> register file (TMR, shadow, counters, log, banks) -> irq
    time_sync -> timebase

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Module
     - Job
   * - ``crs_top``
     - Wiring only
   * - ``crs_regfile``
     - AXI4-Lite slave, address and write decode, write checks
   * - ``crs_reg_control``
     - CTRL, SCRUB_INTERVAL, TIME_LOAD, init done, scrub tick
   * - ``crs_reg_read``
     - Read decode and read data, TIME_HI latch
   * - ``crs_reg_config``
     - Shadow and active configuration, COMMIT and its checks, generation
   * - ``crs_reg_ring``
     - Descriptor and payload ring registers with their write checks, last AXI error
   * - ``crs_reg_banks``
     - Bank use counts, BAD flags, bank IDs and sizes, BANK_CLEAR
   * - ``crs_reg_events``
     - Counters and interrupt
   * - ``crs_err_log``
     - Error log
   * - ``crs_tmr_word``
     - One TMR register: three copies in ``crs_tmr_copy`` instances, parity per copy, vote and refresh
   * - ``crs_copy_reg``
     - One register copy that synthesis keeps as its own instance, for compared copies
   * - ``crs_tmr_counter``
     - One TMR event counter with the vote of ``crs_tmr_word`` and its increment taken from the bitwise majority
   * - ``crs_timebase``
     - 48-bit time counter and ``time_sync`` load
   * - ``crs_sync2``
     - Two-flop synchronizer
   * - ``crs_front_end``
     - Frame tracking, ADC watchdog, state arrays, the votes of the three lanes and error port
   * - ``crs_front_end_lane``
     - One lane of the conditioning: high-pass, gain, clip and the stages that carry the state and settings
   * - ``crs_front_end_mean_square``
     - Mean-square update of one lane with its MS_MIN floor and the freeze mask, as the write of the mean-square array
   * - ``crs_trigger``
     - Hit test, candidate, coincidence, hold-off, slots, threshold snapshot
   * - ``crs_trigger_holdoff``
     - Hold-off after a trigger and after an apply, the front end's settings hold
   * - ``crs_trigger_history``
     - Frame errors and front-end UEs of earlier frames for the flags of a new trigger
   * - ``crs_trigger_slot``
     - One event slot: status, snapshot mask, flags, window and record fields in TMR words
   * - ``crs_capture``
     - Packing, ring writes, fill of missing channels
   * - ``crs_capture_readout``
     - Readout queue, write position, ring reads, readout buffer, pause rule, padding
   * - ``crs_dwt_sched``
     - Slot schedule for both lifting engines
   * - ``crs_dwt53``
     - Reversible 5/3 lifting pipeline, contexts and written flags
   * - ``crs_dwt53_levels``
     - Level schedule of the 5/3 engine and the context words of each step
   * - ``crs_dwt53_lift``
     - 5/3 predict and update step
   * - ``crs_dwt97``
     - Fixed-point 9/7 step rule, lifting pipeline and contexts
   * - ``crs_dwt97_queues``
     - Level-1 sample array and level queues of the 9/7 engine
   * - ``crs_dwt97_flags``
     - Written flags of the 9/7 contexts, with their check and report
   * - ``crs_rice``
     - Adaptive Rice coder and 64-bit packer
   * - ``crs_feature``
     - Time-domain features, band energies, end-of-event pass, feature vector
   * - ``crs_feature_energy``
     - Band energy accumulators, written flags, pass control and bounded wait
   * - ``crs_feature_energy_ratio``
     - Band sums, ``E_total`` and the logarithm pipeline of the pass
   * - ``crs_tree``
     - Two banks, four walkers, score accumulation, argmax
   * - ``crs_record``
     - Descriptor reservation and sequencer, descriptor words, AXI4 write master
   * - ``crs_record_plan``
     - Payload input, burst planner, payload ring offset and producer
   * - ``crs_record_errq``
     - Error report queue of the record writer's memories
   * - ``crs_secded_enc``, ``crs_secded_dec``
     - Hsiao SECDED codec
   * - ``crs_ram_secded``
     - RAM wrapper with codec, init sweep, scrub and error report (``crs_ram_flop`` or ``crs_ram_sp`` backend)
   * - ``crs_scrub``
     - Scrub engine inside each wrapper

Conventions for internal ports
------------------------------

Streams without a ready signal must be accepted every cycle. A pulse is high for exactly one cycle. Multi-channel or multi-slot values are flattened with channel or slot 0 in the lowest bits. Every unit that owns memories has one error port. Its log reports (``err_valid``, ``err_ue``, ``err_mem[5:0]``, ``err_addr[15:0]``) come at most one per cycle, and a unit with several memories holds simultaneous reports in a small queue. Its counts (``err_ce_count[2:0]``, ``err_ue_count[2:0]``) give the number of corrected and of uncorrectable words that the unit's memories found in the cycle, with every check of the unit's registers that finds an error (see Register protection) among them, so every word is counted even when the queue is full, and ``err_lost`` pulses when the queue could not hold a report. A memory's dropped scrub report (``err_drop``, ``err_drop_ue``) is counted in the same cycle and pulses ``err_lost``, and it never enters the queue. Several reports lost together may share one pulse, because the register file only sets OVERFLOW from it. A unit whose memories can find more than seven words in one cycle gives the rest in the next cycles. The counts and the words carried to later cycles are TMR words written every cycle (``crs_err_tally``), and their corrections are counted in the unit's TMR_FIX. The queue entries, the held report contents and the registered error port are TMR words as well, so one flipped copy adds, loses or misaddresses no log entry, OVERFLOW or count. The register file counts CE and UE from the counts and sets ERRLOG_STATUS.OVERFLOW on ``err_lost``. Every unit has ``clk`` and ``rst_n``.

Memories and EDAC
-----------------

The (64,56) code and all smaller codes are Hsiao codes. For ``DATA_W`` data bits the check width ``R`` is the smallest ``r`` for which there are more ``r``-bit vectors of weight 3 or 5 than ``DATA_W``, which gives the (64,56) code for the macros. The column of data bit ``i`` is the ``i``-th vector in this order: weight 3 in increasing value, then weight 5, then weight 7. The stored word is ``{check, data}``, and the all-zero word is a codeword. A syndrome equal to a data column or to a unit vector is corrected, and any other nonzero syndrome is uncorrectable.

``crs_ram_secded #(DATA_W, DEPTH, ADDR_W, BACKEND, RECHECK, MEM_ID)`` ports: ``init_start``, ``init_busy``, ``rd_valid``, ``rd_addr``, ``wr_valid``, ``wr_addr``, ``wr_data``, ``rsp_valid``, ``rsp_data``, ``rsp_ce``, ``rsp_ue``, ``scrub_en``, ``scrub_tick``, ``scrub_wrap``, ``err_valid``, ``err_ue``, ``err_addr``, ``err_drop``, ``err_drop_ue``, ``tmr_fix``. Read data arrives exactly two cycles after ``rd_valid``. BACKEND 0 is a flop array with a user read port, a scrub read port, a write port and two write-back ports, all usable together (a read of the word being written returns the old word), and must hold no more than 4,096 bits. An address past the last word of a flop array whose depth is not a power of two reads as zero. BACKEND 1 is the 2048x64 macro behind ``crs_ram_sp`` and takes a read or a write per cycle. Users issue nothing while ``init_busy`` is high.

Each ``scrub_tick`` gives the scrubber one credit, and it holds up to three. A credit is spent on one scrub read, which on a flop array goes to the scrub port in the next cycle and on a macro waits for a cycle with no user access and no write-back. The scrubber's write-back register holds one word, and both backends have a second write-back register for the corrections of user reads. Each register holds the corrected codeword, that is the decoder's corrected data with the stored check bits, of which a check bit named by a syndrome of weight one is put right, and the storage takes it as it is. A flip in a held codeword is therefore written back as a correctable word, which the next read of it corrects and counts. A correction of a scrub read must never be dropped, because its word would keep the flip for a whole pass. On the macro the scrub read's cycle must therefore also follow a cycle without a read, and no correction may arrive in it, so that the scrubber's register is free when the scrub read's own correction comes two cycles later. A macro's scrubber spends up to four cycles on a corrected word (the read, two cycles of wait and the write-back) and two on a clean word, which matters only at a SCRUB_INTERVAL of a few cycles. The flop backend decodes scrub reads in stages of their own, and a scrub read never waits for its report. The error port carries one report a cycle, so a scrub report that comes in the cycle of a user read's report is dropped from it and given on ``err_drop`` (with ``err_drop_ue`` for an uncorrectable word) instead, which the unit counts and reports as lost. A flop array has a second write-back register and port for the corrections of user reads, so a user read's correction and a scrub correction of the same cycle are both kept. Each register writes its word back in the cycle after it takes it, beside a functional write to any other word, so both registers are free for the next corrections in every cycle and no correction found in a flop array is dropped. A scrub correction is written back three cycles after its scrub read, whether its report is dropped or not. When both corrections are of the same word, both registers write the same corrected word. A functional write to the word itself in any cycle from the read to the write-back supersedes the correction, which is dropped because the word now holds new data. The macro writes a corrected word back on a later cycle without any access, the user read register first, and a functional write that reaches the same word first cancels it. A held write-back takes an idle cycle before a pending scrub read of the macro, so that a scrub tick every cycle cannot starve write-backs. ``init_busy`` is high for exactly DEPTH cycles after reset, or from the cycle after ``init_start``, and ``init_start`` during a sweep restarts it and drops a held write-back. ``scrub_wrap`` pulses the cycle after the scrub read of the last word. MEM_ID names the memory to the bound checker and the testbench; the unit's error port adds the memory ID.

On the macro a user read's correction takes the user read register when it is free. When that register holds another word, the correction goes to the scrubber's register, and when the scrubber's register holds a scrub correction of the word just behind the sweep's address, that correction is evicted and the scrubber reads its word again. No scrub read issues while a correction is held, so a held sweep correction is always of that word, the sweep's last read. The scrubber steps its address back to it and reads it at its next chance without spending a credit, so the rest of the sweep keeps its schedule, and ``scrub_wrap`` does not pulse for such a read. A re-read adds one scrub read and its write-back, a few cycles after the busy stretch, which stays inside the 768 cycles of the bound. A correction of a word that a held correction already covers is not stored.

When both registers hold corrections of other words and the scrubber's register cannot be evicted, the correction marks its word's block for a rescan instead. The macro is divided into 32 blocks of 64 words, and the marks are one bit per block in a TMR word (``u_scrub.g_rescan.u_mark_word``), so any number of corrections found in a busy stretch is kept, and one that finds its block already marked adds nothing. The block of a new mark waits one cycle in a TMR word of its own (``u_scrub.g_rescan.u_pend_word``), so that the decode and the write cancel of the correction stay off the marks. A tree walk can read a flipped word in every cycle for about 600 cycles, so no queue of corrections short of one entry per read would cover it. When no rescan runs, the scrubber takes the lowest marked block, clears its mark and reads its 64 words in order through the read stages, one read in each cycle in which a scrub read could issue and the sweep has neither a credit nor a word to read again, whether ``scrub_en`` is set or not. The rescan's position is another TMR word (``u_scrub.g_rescan.u_rescan_word``). A rescan read is reported and its correction is written back as a scrub read's is. A user read's correction evicts it only when it is of the word just behind the sweep's address, which the sweep then reads again, so eviction is decided by the address alone and no flipped flag of a read in flight can step the sweep back past a word. A mark set during the rescan of its own block stays set, so that block is read once more. Each rescan read takes at most four cycles of the port (the read, two cycles of wait and the write-back), so the rescan of a block ends within 256 cycles in which the users and the sweep leave the port free, and all 32 blocks within 8,192 such cycles. A rescan read can hold back a sweep read by those four cycles once per credit and never takes a cycle that the sweep wants, so the sweep and its bound are unchanged. The capture rings' users take at most 4 of every 64 cycles and a tree bank's users hold its port for one walk of about 600 cycles per event, so a marked word is written back a few thousand cycles after the busy stretch that marked it. A marked word is also read by the sweep within its bound, so the bound holds for it in either case. No correction is dropped on either backend, and the bound checker asserts that every correction is held, covered by a held correction of its word or marked, that a mark stays until the rescan of its block starts and that a rescan moves only with its reads. An init sweep clears the marks and ends a rescan, because it rewrites every word.

The control state of the wrapper and its scrubber is held in TMR words written every cycle, and ``tmr_fix`` pulses for a cycle when one of them was corrected. Every unit ORs it into its own ``tmr_fix``, the error log into the register file's count. ``edac_control`` flips one bit of one copy of these words every 16 cycles, 400 flips in each of the three test memories under reads, writes and corrections, and checks every port operation against its own model and one ``tmr_fix`` pulse per flip, and ``record_tmr`` and ``tree_wrapper_upset`` flip them in the record writer's and the tree engine's memories (``make test``). ``edac_stage`` flips one copy of each control field of the read stages, of the address its lowest and highest bits, in the cycle in which the stage holds a read that finds an error, and checks the same. The names below are relative to each ``crs_ram_secded`` instance.

.. list-table::
   :header-rows: 1
   :widths: 40 16 44

   * - Registers (below each ``crs_ram_secded``)
     - Protection
     - Reason and effect of an upset
   * - ``u_init_word`` (``init_busy_reg``, ``init_addr_reg``)
     - TMR word, written every cycle
     - A flipped busy bit would write the all-zero codeword over the memory and drop the users' writes, and a flipped address would leave words out of the sweep
   * - ``u_scrub.u_sweep_word`` (``credit_reg``, ``addr_reg``, ``wrap_reg``, ``revisit_reg``)
     - TMR word, written every cycle
     - The sweep position lives for ever. A flip would leave part of the memory out of a sweep or read a word again
   * - ``u_scrub.u_wb_word`` (``wb_valid_reg``, ``wb_scrub_reg``, ``wb_addr_reg``), ``g_flop.u_user_wb_word`` or ``g_macro.u_user_wb_word`` (``user_wb_valid_reg``, ``user_wb_addr_reg``)
     - TMR word, written every cycle
     - A flipped valid bit or address would write a stale word, or a word to the wrong address, with good check bits
   * - ``u_scrub.g_rescan.u_pend_word`` (``pend_reg``, ``pend_block_reg``), ``u_scrub.g_rescan.u_mark_word`` (``mark_reg``), ``u_scrub.g_rescan.u_rescan_word`` (``rescan_reg``, ``rescan_block_reg``, ``rescan_offset_reg``), macro only
     - TMR word, written every cycle
     - A lost mark would leave a flipped word to the sweep, and a flipped position would leave words of a block out of its rescan or read them twice
   * - ``g_flop.u_ram.rd_data``, ``g_flop.u_ram.scrub_rd_data`` (read registers of the flop array)
     - SECDED check, the memory's own code
     - Each holds a stored word with its check bits until the next read of its port, and the decoder after it corrects a flip, counts it in CE and writes the word back corrected
   * - ``g_flop.user_wb_code_reg`` or ``g_macro.user_wb_code_reg``, ``u_scrub.wb_code_reg``
     - SECDED codeword, data register
     - The corrected codeword held for its write-back and written as it is. A flip is written back as a correctable word, which the next read corrects and counts
   * - ``u_s1_word`` (``s1_valid_reg``, ``s1_user_reg``, ``s1_fresh_reg``, ``s1_addr_reg``), ``u_s2_word`` (``s2_user_reg``, ``s2_fresh_reg``, ``s2_addr_reg``), ``u_s2_ce_word`` (``s2_ce_reg``), ``u_s2_ue_word`` (``s2_ue_reg``)
     - TMR word, written every cycle
     - Each field is held for one cycle of its read. A flipped valid or user bit would add or lose a response, which can leave a user waiting for good. A flipped CE or UE flag would add or lose a report and its count, drop a correction or write a clean word back. A flipped address or fresh bit would write the corrected word to another word, or over a newer functional write, with good check bits. The stage 2 valid bit is not kept, because the CE flag is set only for a read in the stage
   * - ``g_flop.u_sc1_word`` (``sc1_valid_reg``, ``sc1_fresh_reg``, ``sc1_addr_reg``), ``g_flop.u_sc2_word`` (``sc2_fresh_reg``, ``sc2_addr_reg``), ``g_flop.u_sc2_ce_word`` (``sc2_ce_reg``), ``g_flop.u_sc2_ue_word`` (``sc2_ue_reg``), flop array only
     - TMR word, written every cycle
     - The scrub read port's stages, with the same effects on scrub reports and scrub corrections. A scrub report is sent when the CE or UE flag is set, so no stage 2 valid bit is kept
   * - ``s2_data_reg``, ``s2_check_reg``, ``g_flop.sc2_data_reg``, ``g_flop.sc2_check_reg``
     - SECDED codeword, data register
     - The decoded word of a read, held for one cycle. A flip in ``s2_data_reg`` changes one bit of the one response that holds it, unless ``RECHECK`` is set. In the cycle of a correction either register is taken into a write-back register and written back as a correctable word, which the next read corrects and counts
   * - ``g_recheck.g_rsp_copy[*].u_word.word_reg`` (three copies of the decoded word, state arrays only)
     - Data register in three kept copies, compared by a bitwise majority vote at ``rsp_data``
     - ``RECHECK`` is set for a memory whose user writes back what it reads (the front end's two state arrays), where a flipped response would live on in the memory with good check bits. The decoder loads the copies in the same cycle as ``s2_data_reg``, and the response is their vote, so no second decoder lies on the response path. A flip in one copy is outvoted and not counted, as in the front end's lanes. ``s2_data_reg`` then reaches only the write-back registers

.. list-table::
   :header-rows: 1
   :widths: 20 22 8 30 20

   * - Memory
     - Organization
     - Backend
     - Worst-case sweep at SCRUB_INTERVAL 256 (cycles)
     - Measured, ``top_scrub_traffic`` (cycles)
   * - Capture rings
     - 8 x 2048 x 56
     - macro
     - 524,288 + 40 (writes and readout take at most 4 of every 64 cycles, and a macro with a report in the unit's queue waits at most 32 cycles)
     - 63,488, by their own writes
   * - Tree banks
     - 2 x 4 x 2048 x 56
     - macro
     - 524,288 + 768 (a walk of 64 trees of depth 8 holds the bank's port for about 600 cycles, inside the three credits)
     - 524,288
   * - Front-end filter state
     - 16 x 38 (``x_prev``, ``acc``)
     - flop
     - 4,096, and rewritten every frame
     - 2,048
   * - Front-end mean square
     - 16 x 32
     - flop
     - 4,096, and rewritten every frame
     - 2,048
   * - Threshold snapshot
     - 2 x 16 x 48
     - flop
     - 4,096
     - Not measured
   * - 5/3 contexts
     - 16 x 64 (level 1), 32 x 80 (levels 2 and 4), 32 x 96 (levels 3 and 5)
     - flop
     - 4,096 (level 1), 8,192, and rewritten in every event
     - 2,048
   * - 5/3 output queue
     - 32 x 40
     - flop
     - 8,192
     - 2,048
   * - 9/7 contexts
     - 16 x 106 (level 1), 4 x 16 x 130 (levels 2 to 5)
     - flop
     - 4,096, and rewritten in every event
     - 2,048
   * - 9/7 queues
     - 16 x 14 (level-1 sample), even and odd banks of 32 x 26 (level 2) and 48 x 26 (levels 3 to 5)
     - flop
     - 4,096 (level-1 sample), 8,192 (level 2), 12,288 (levels 3 to 5)
     - 2,048
   * - Band energy accumulators
     - 6 x 16 x 48, one array per band
     - flop
     - 4,096, and rewritten in every event
     - 2,048
   * - Rice contexts
     - 96 x (k, sum, count)
     - flop
     - 24,576, and rewritten in every event
     - 2,048
   * - Payload FIFO
     - 2 x 32 x 64
     - flop
     - 8,192
     - 2,048
   * - Descriptor buffer
     - 2 slots x 32 x 64, split to fit
     - flop
     - 8,192
     - 6,144 and 8,192
   * - Root tables
     - 2 x 64 x 13
     - flop
     - 16,384
     - 6,144 and 16,384
   * - Feature vector (tree engine)
     - 64 x 16
     - flop
     - 16,384
     - 6,144
   * - Feature state
     - 16 channels
     - flop
     - 4,096, and reset at event start
     - 2,048
   * - Error log
     - 16 x 23
     - flop
     - 4,096
     - 2,048

A sweep takes DEPTH x SCRUB_INTERVAL cycles plus the longest stretch in which the port cannot take a credit. Credits are never lost while that stretch stays below three tick intervals. A flop array takes a credit in the cycle after it is given whatever its users do, so a flipped word is read within DEPTH x SCRUB_INTERVAL cycles of the flip and written back at most DEPTH x SCRUB_INTERVAL + 3 cycles after it (4,099 cycles for a 16-word array at the reset SCRUB_INTERVAL). The slowest memories are the macros, at most 525,056 cycles, below the limit of 2,000,000 cycles, which holds for SCRUB_INTERVAL up to 976. A bank's init sweep after BANK_CLEAR rewrites every word and holds the scrubber for its 2,048 cycles. The testbench of ``crs_ram_secded`` checks that a flop array under a user read in every cycle is swept in DEPTH x SCRUB_INTERVAL cycles, and that under a functional write to another word and an error-free user read in every cycle, for four sweeps at SCRUB_INTERVAL 4 and 9, every word flipped at a random time is written back within DEPTH x SCRUB_INTERVAL + 3 cycles of its flip (the worst seen was the bound itself), with one scrub report and one write-back per flip and one scrub read per tick. It also writes a word in each cycle from its scrub read to the cycle after its write-back and checks that the correction is dropped up to the write-back and that the word keeps the written data. Under a user read that finds an error in every cycle, of an uncorrectable word and in a second run in turn of it and of a correctable word flipped again after each write-back, for four sweeps at SCRUB_INTERVAL 4 and 9, it checks the same bound for words flipped at random times, that every scrub report of those runs is dropped with ``err_drop``, and that the reports and dropped reports together equal the error-finding reads of its own model (``edac_s1`` and ``edac_s2``, ``make test``). A user read and a scrub read that find a correctable word in the same cycle, of two words or of one, must both be written back corrected in the next cycle and both counted, the scrub report as a dropped one (64 rounds in ``edac_fix_pair`` and 8 in each of ``edac_s1`` and ``edac_s2``, ``make test``). On the macro, user reads back to back follow a scrub read of a flipped word, and the test checks against its own model that the correction of one flipped word read by a user is kept beside the held scrub correction, that a second evicts the scrub correction and the scrubber reads its word again without a credit, that a third marks its block and the 64 reads of the rescan write it back, and that a user read of the scrubbed word itself is covered by the held correction, with every corrected read counted (32 rounds in ``edac_fix_pair`` and 8 in each of ``edac_s1`` and ``edac_s2``). Under a user read in every cycle, 3 to 10 flipped words of the macro are read back to back, all in one block or spread over the macro, with and without a held scrub correction before them, and every flipped word must be written back without a further user read, with no correction dropped and every corrected read counted (48 rounds in ``edac_fix_burst``, 16 in ``edac_fix_pair`` and 8 in each of ``edac_s1`` and ``edac_s2``). ``top_scrub_sweep`` checks every memory of the block against the limit with the ADC stopped. ``top_scrub_traffic`` flips one bit in every word of every memory under back-to-back events with payload backpressure and checks each memory against the bound of the interface specification (Errors), DEPTH x SCRUB_INTERVAL cycles plus 768 on a macro, scanning every 2,048 cycles. The table gives its figures at the reset SCRUB_INTERVAL, each the first scan that found no flipped word, and every memory was inside its bound.

Register protection
~~~~~~~~~~~~~~~~~~~

Registers that hold event data for more than a pipeline pass carry SECDED check bits that travel with the data, in the code of the memories (``crs_secded_enc`` and ``crs_secded_dec`` at the entry's data width). A check that finds a single-bit error uses the corrected value, so the outputs are unchanged, and counts the entry in CE. A check that finds an uncorrectable syndrome makes the data that the register reaches uncorrectable, so the record of the event is flagged WINDOW_UE and UNCLASSIFIED with class 15, and counts it in UE. Both are logged like a memory word, with the group's own memory identifier. An entry that stays in its register after a check that corrected it takes the corrected value and new check bits in the next cycle, so one upset is counted once. The capture packer and last samples are the exception, because their ring write corrects only the word it writes, and the group table gives their counts. A write to the register in the cycle of that check, such as a written flag set in the group that was corrected, is applied to the corrected value, and the result is encoded once. Encoding the uncorrected value instead would give the flipped bit valid check bits. All uses of one register in one cycle make one check, so a D5 and an A5 update in the same cycle, or the six reads of one cycle of the end-of-event pass, find an upset once. Names are hierarchical below ``crs_top``. Widths are data bits plus check bits, and the check bits of entry ``i`` are bits ``C * i + C - 1`` to ``C * i`` of the check register, ``C`` being the entry's check width, with entries in the order of the data.

.. list-table::
   :header-rows: 1
   :widths: 36 14 18 32

   * - Registers
     - Width
     - Entry and check bits
     - Live data
   * - ``u_capture.pack_reg``, ``u_capture.pack_check_reg`` (packer, four samples per channel)
     - 16 x 4 x 14 + 16 x 4 x 6
     - sample, 6
     - A sample from its arrival until the ring write of its frame group
   * - ``u_capture.last_reg``, ``u_capture.last_check_reg`` (last sample per channel)
     - 16 x 14 + 16 x 6
     - sample, 6
     - From the channel's latest sample until its next one. It reaches the ring only through the fill of a missing channel, which copies it with its check bits
   * - ``u_capture.stage_word_reg``, ``u_capture.stage_check_reg`` (second word of a macro whose two channels close a group in one cycle)
     - 8 x 56 + 8 x 4 x 6
     - sample, 6
     - One cycle, up to the ring write in the cycle after the close
   * - ``u_capture.u_readout.buf_data_reg``, ``u_capture.u_readout.buf_check_reg`` (readout buffer, one ring word per channel)
     - 16 x 56 + 16 x 4 x 6
     - sample, 6, formed from the corrected ring word
     - A sample from its ring read until it leaves in the readout stream
   * - ``u_dwt53.written1_reg``, ``u_dwt53.written1_check_reg`` (written flags of the level-1 contexts)
     - 16 + 2 x 5
     - group of eight flags, 5
     - From the event's first slot until its last slot
   * - ``u_dwt53.written24_reg``, ``u_dwt53.written24_check_reg`` (levels 2 and 4)
     - 32 + 4 x 5
     - group of eight flags, 5
     - As above
   * - ``u_dwt53.written35_reg``, ``u_dwt53.written35_check_reg`` (levels 3 and 5)
     - 32 + 4 x 5
     - group of eight flags, 5
     - As above
   * - ``u_dwt97.u_flags.written_reg``, ``u_dwt97.u_flags.written_check_reg`` (written flags of the 9/7 contexts, flag ``16 * level + channel`` with level 0 for level 1)
     - 80 + 10 x 5
     - group of eight flags, 5
     - From the event's first slot until its last slot
   * - ``u_feature.u_energy.written_reg``, ``u_feature.u_energy.written_check_reg`` (accumulator written flags, flag ``16 * band + channel``)
     - 96 + 12 x 5
     - group of eight flags, 5
     - From the event's first sample until the end-of-event pass has read the accumulators
   * - ``u_rice.written_reg``, ``u_rice.written_check_reg`` (written flags of the coder contexts, flag ``16 * band + channel``)
     - 128 + 16 x 5
     - group of eight flags, 5
     - From the event's first coefficient until its last coefficient
   * - ``u_rice.u_pack.buffer_reg``, ``u_rice.u_pack.fill_reg``, ``u_rice.u_pack.held_check_reg`` (bits the packer holds and their count)
     - 64 + 6 + 8
     - buffer and fill as one 70-bit entry (fill in the high bits), 8
     - Every cycle. Both are reloaded every cycle, with new check bits, from the value just checked and corrected
   * - ``u_record.u_pay_fifo.skid_data``, ``u_record.u_pay_fifo.skid_check`` (payload FIFO skid buffer)
     - 4 x 64 + 4 x 8
     - entry, 8
     - An entry from its FIFO read response until it leaves for the AXI writer
   * - ``u_record.u_desc_buf.skid_data``, ``u_record.u_desc_buf.skid_index``, ``u_record.u_desc_buf.skid_check`` (descriptor buffer skid buffer)
     - 4 x (64 + 5) + 4 x 8
     - entry of word and index (index in the high bits), 8
     - An entry from its buffer read response until it leaves for the AXI writer
   * - ``u_record.u_desc_buf.fv_word_reg``, ``u_record.u_desc_buf.fv_check_reg`` (feature word assembly)
     - 3 x 16 + 3 x 6
     - feature, 6
     - Feature ``4i + j`` (``j`` below 3) from its arrival until feature ``4i + 3`` writes the word
   * - ``u_record.u_desc_buf.res_hold_class_reg``, ``res_hold_flags_reg``, ``res_hold_margin_reg``, ``res_hold_scores_reg``, ``res_hold_check_reg``, ``res_hold_score_check_reg`` (held tree result)
     - 4 + 8 + 24 + 8 x 24 + 2 x 6 + 8 x 6
     - class and flags as one entry (flags in the high bits), then the margin, in ``res_hold_check_reg``, 6 each. Each score, 6, in ``res_hold_score_check_reg``
     - From the result's acceptance until the last buffer write that takes the field: class and flags until the second of the six writes, the margin until the second, scores ``2p`` and ``2p + 1`` until write ``p + 3``
   * - ``u_record.u_plan.info_start_reg``, ``info_end_reg``, ``info_length_reg``, ``info_check_reg`` (payload start, end and length)
     - 3 x 32 + 3 x 7
     - word, 7, in the order start, end, length
     - The start from the end of the event's burst plan and the length from its encode two cycles later, until both are written to the descriptor buffer. The end until the length copies are formed from it a cycle later
   * - ``u_record.u_plan.g_length_copy[0]`` to ``[2]``, ``.u_copy.word_reg`` (payload length copies)
     - 3 x 32
     - three equal copies, no check bits, compared with each other
     - One cycle, from the subtraction of start from end to their encode into ``info_length_reg``
   * - ``u_record.u_axi_writer.wdata_reg``, ``wdata_desc_reg``, ``wdata_slot_reg``, ``wdata_check_reg`` (W data register, one payload or descriptor word)
     - 64 + 2 + 8
     - word, descriptor bit and slot as one 66-bit entry (slot, then the descriptor bit, in the high bits), 8
     - One beat, from its load until WREADY takes it. WDATA is the corrected word, so it does not change while WREADY is low

A check that finds an error is counted when it is made, once per case in the table below, in CE when every entry it found in error was corrected and in UE otherwise. Its report joins the unit's error queue with the group's memory identifier, the UE bit set for an uncorrectable case, and the word address that the interface specification gives for it (Errors). The count does not depend on the report, so a report that the queue cannot hold is still counted, is not logged and sets ERRLOG_STATUS.OVERFLOW, as for a memory word. The log's order and overflow rules are unchanged.

.. list-table::
   :header-rows: 1
   :widths: 18 22 30 30

   * - Group, memory ID
     - Checked
     - Counted once per
     - Effect
   * - Capture ring write (packer, last samples, staging word), 48
     - At every ring write, each of the four samples
     - Ring write whose word holds a sample found in error, in any lane. A group closed by the watchdog is written twice (partly, then complete), so a sample in error in its first lanes counts at both writes, because the ring write corrects the word it writes but not the packer lane. A last sample in error counts at every ring write that holds a fill copied from it
     - Corrected samples are written corrected. A word with an uncorrectable sample is written as it is and entered in ``u_capture.u_poison``, and every read of it gives ``rd_ue`` until the word is written again with good check bits. These reads are not counted
   * - Capture readout buffer, 49
     - As each sample leaves
     - Sample that leaves found in error
     - A corrected sample leaves corrected. An uncorrectable one leaves with ``rd_ue``
   * - 5/3 written flags, 50
     - Every group, in every slot except the first of an event
     - Corrected group, once, because it is written back corrected in the next cycle. Uncorrectable: event, in its first slot that finds an uncorrectable group
     - Uncorrectable: ``coef_ue`` from that slot to the end of the event
   * - 9/7 written flags, 54
     - Every group, in every slot except the first of an event
     - As for the 5/3 written flags
     - Uncorrectable: ``c97_ue`` for the event
   * - Band energy written flags, 55
     - Every group, with every accumulator update, the first of an event included, and at every read of the end-of-event pass
     - As for the 5/3 written flags
     - Uncorrectable: ``energy_ue`` for the event
   * - Coder written flags, 51
     - Every group, with every coefficient except the first of an event
     - Corrected group, once, as above. Uncorrectable: event, at its first coefficient that finds an uncorrectable group
     - Uncorrectable: ``pay_ue`` for the event
   * - Coder packer, 52
     - Every cycle
     - Cycle in which the check finds an error, which is once per upset because the held bits and their check bits are rewritten every cycle
     - Corrected: the held bits are reloaded corrected. Uncorrectable: ``pay_ue`` for the event in the packer, or for the next event when no event is in the packer, and then the held bits are cleared
   * - Record writer, 53
     - Payload skid: as each entry leaves. Descriptor skid: as each entry leaves. Feature assembly: when the fourth feature writes the word. Tree result: at each of the six buffer writes, on the fields written. Start and end: in the cycle that forms the length copies. Length copies: in the cycle that encodes them. Start and length: when they are written to the descriptor buffer. W data register: as each beat is taken
     - Payload or descriptor skid entry that leaves found in error. Descriptor buffer word written with a feature in error. Tree result: each field of the write found in error, which counts each upset once because a corrected field is written back. The fields of an uncorrectable result count only at the first of its writes that finds one. Write of start and length that finds any of the three words in error, or that follows a correction of the start or end or a disagreement of the length copies. Beat taken from a W data register found in error
     - Corrected entries leave or are written corrected. Uncorrectable: the record is flagged, and word 4 of a flagged record is taken from the payload span words (Record writer). A payload word of a truncated event that is discarded instead of written is counted and flags nothing. Length copies that disagree are formed again once from the start and end, which costs two cycles, and the disagreement counts as a correction. Copies that disagree again are voted bit by bit. An uncorrectable payload beat flags its record. An uncorrectable descriptor beat is counted and logged only, because the descriptor is already on the bus

In the capture and the coder each staging group has one waiting place of its own, and its report leaves in a cycle in which no memory report of the unit leaves. In the 5/3 and 9/7 engines, the feature unit and the record writer the staging group is one more source of the unit's error queue. When several checks of one group find errors in the same cycle, which takes more than one upset, all are counted, one report is logged (the uncorrectable one with the lowest address, or the corrected one with the lowest address when none is uncorrectable), and the others set OVERFLOW. The record writer's W data check shares its place in the count with the payload skid for a payload beat and with the descriptor skid for a descriptor beat, so that the error count keeps its width. When both find an error in the same cycle, which takes two upsets, one of the two is counted and logged. A check finds nothing when the upset is overwritten before it, for example a packer lane after its word has been written, a flag between the last slot of an event and the first slot of the next, or a skid entry that is empty. Such an upset cannot reach a record and is not counted. Two flipped bits in one entry are always found. Three or more in one entry can be miscorrected, as in the memories.

A second poisoned ring word in one macro while the first is still held makes every ring read uncorrectable until 4,104 frames after the latest such word, when every ring word has been written again. This flags more windows than needed. It needs two register upsets in one macro pair within about 1 ms, or one double upset in a last sample that is copied into two ring words of its channel, because the channel was missing in two frames on either side of a word boundary. The table takes each ring write a cycle after the ring, with the write's frame, because the write's check comes late from the decoders. A read is compared with the value the table takes next, so its flag is the one it would have with the write taken at once.

Pure pipeline registers hold a value for a fixed number of cycles and carry no check bits: the readout's output fields (``u_capture.u_readout.out_channel_reg``, ``out_sample_reg``, ``out_frame_reg``, ``out_slot_reg``, ``out_ue_reg``), and in the record writer the FIFO and descriptor buffer read stages, the AXI writer's address and response queues, which hold addresses and burst lengths but no event data.

Control state of these units has no check bits: in ``u_record`` the check results and report flags that the record writer's table below gives. The control state of the 9/7 engine, the feature unit and the tree engine is otherwise listed with its protection in their sections. An upset there can corrupt a record without a flag, except in the check and report flags, where it can flag a good event or lose one report. The readout position and the 9/7 level state carry parity instead (below), the control state of the capture and the trigger is covered by their own checks (Capture buffer, Trigger), and the schedule, the 5/3 engine and the coder are protected as their sections give.

The control words whose loss would stop a unit for ever are TMR words: the capture readout's run state, bound count and stream control, the drain control, window length, slot control and slot level of the lifting schedule, the 9/7 engine's control pipeline, the 5/3 engine's output queue control, the coder's end guard and packer control, the event, send and sample pipeline control of the feature unit, the state, rank index, slot fields, tree count, run flag, root index, bank window stages and bad-bank pulses of the tree engine, and the watchdog, frame tracking, frame settings, stage flags, mean-square valid bits and sequence number of the front end and the time of the timebase (sections above and below). One or two flipped bits in one of these words change no output and count once in TMR_FIX. An upset among the registers of these units that have no check bits can give a wrong record. A flipped walker context ends at the depth limit as a malformed tree.

Every wait for an event's end between units has a bound. The feature unit's collect state and the lifting schedule wait for the readout's last sample, which the readout's bound gives within ``32 * W`` working cycles (Capture buffer), and the stream control that carries it is voted. The feature unit waits for the band energies at most 256 cycles after the schedule's last slot (Feature unit), and the schedule's drain and its last slot are voted. The 5/3 engine and the coder carry the event's end through pipeline registers (``u_dwt53.s1_last_reg`` to ``s3_last_reg``, the output queue's stages, the coder's stage registers and the packer's flush flag), which are checked or voted (Lifting schedule and 5/3 engine, Rice coder), and the coder's guard bounds them (Rice coder), so a lost end still gives ``pay_last`` to the record writer and ``rice_idle`` to the readout. Other hold-ups were looked for by reading the capture, the schedule, the 9/7 engine and the feature unit, and the registers of the other units were not all read for this.

The readout position (``u_capture.u_readout.slot_reg``, ``frame_reg``, ``last_frame_reg``, ``chan_reg``, ``remain_reg``, ``fseq_reg``, ``fseq_next_reg``, ``fseq_after_reg``, ``fseq_after_step_reg``, ``buf_valid_reg``, ``req_reg`` and ``written_seq_reg``) and the 9/7 level state (``u_dwt97.stored_reg``, ``pairs_reg``, ``finish_reg``, ``count_reg``, ``head_reg``, ``tail_reg``, ``landed_reg``, ``half_w_reg``) carry parity, one bit over the readout position and one per 9/7 level plus one over the stored flag and W, formed every cycle from the value that the registers take next, so that the check holds through every update. A readout whose position fails the check ends flagged (Capture buffer), and a failed 9/7 check flags the event at its next ``c97_done`` (9/7 engine). Both are counted in UE and logged, with memory IDs 57 and 58. An odd number of flipped bits in one parity group is found, an even number is not. The readout's parity is formed from registers for each outcome of emit, step and a finished word, and those signals only select among the few bits, which keeps the parity tree out of the cycle of the voted run bit. For the same reason ``fseq_after_step_reg`` is loaded with ``fseq_after_reg + 1`` in every cycle and a step only selects it. It lags a cycle after each start and step, and the next step comes at least 16 cycles later.

The registers of the capture and the 9/7 engine are listed below with their protection, and those of the lifting schedule, the 5/3 engine and the coder in their own sections. Names of the capture are below ``u_capture`` and the others below ``crs_top``. The combinational ``*_next`` values of the position and level state are not registers.

.. list-table::
   :header-rows: 1
   :widths: 40 16 44

   * - Registers
     - Protection
     - Reason
   * - ``pack_reg``, ``last_reg``, ``stage_word_reg``, ``u_readout.buf_data_reg`` and their check registers
     - SECDED check
     - Event data (table above)
   * - ``u_readout.u_state`` (run state, first sample due), ``u_readout.u_guard`` (bound count and its end), ``u_readout.u_out`` (valid, first and last of the readout stream)
     - TMR
     - A flip would stop the readout, lose the window's first or last sample and hold every unit after it, or end a good readout
   * - ``u_readout.u_pause`` (verdict of the pause rule, rewritten every cycle)
     - TMR
     - A flip would hold the readout or the drain for a cycle that the rule forbids, or send a sample or a drain slot while ``pay_hwm`` is high
   * - ``u_readout.slot_reg``, ``frame_reg``, ``last_frame_reg``, ``chan_reg``, ``remain_reg``, ``fseq_reg``, ``fseq_next_reg``, ``fseq_after_reg``, ``fseq_after_step_reg``, ``buf_valid_reg``, ``req_reg``, ``written_seq_reg``
     - Parity that ends the readout flagged, checked every cycle of a readout (the parity pair below)
     - The position is loaded at each start, so a flip spoils one event, and 231 bits in TMR would add three copies of wide adders. A flip between readouts is not counted
   * - ``u_readout.slot_ws_reg``, ``slot_ws_next_reg``, ``slot_w_reg``
     - Compared with the voted slot fields in every cycle (``field_bad_reg``). A difference in the cycle of a start ends that readout (check, address 1 of ID 57), and one while the slot is queued or read fails the slot's pad check, so its readout is ended by the clear (control check, address 1)
     - Loaded every cycle from the voted fields, so a flip lasts one cycle, but in that cycle it can decide a start, a pad or the pause. The comparison is left out for two cycles after the slot's push, when the copies take the new fields
   * - ``u_readout.g_queue`` (count, first and second slot of the queue, a queued bit per slot and the rebuild of the next cycle), ``u_readout.u_settle`` (cycles left before a start after ``event_clear``), ``u_readout.u_abort`` (failed readout check, which raises ``ctl_abort`` and gives its report)
     - TMR, the queue one bit to a word
     - The queue lives from one event to the next, and a flip could start the wrong slot or lose a queued one. The start tests the window of both slots and only picks one with the voted head, so the vote stays off the subtraction
   * - ``u_readout.pad_valid_reg``, ``pad_seq_reg`` with ``pad_parity_reg`` and ``pad_parity_inv_reg`` (one pair per slot)
     - Parity kept in a pair with an inverted twin, checked in every cycle of the slot's readout. The check fails where both registers of the pair disagree with the pad, and the failure ends the readout (control check, address 1)
     - Loaded when the slot is queued and when a watchdog close pads it, so a flip spoils only that slot's event. A flip while the slot is queued is found when its readout runs. Where only one register of the pair disagrees, that register flipped: the pair is written again from the pad in the next cycle and counts once in TMR_FIX
   * - ``u_readout.close_seq_reg`` with ``close_parity_reg`` and ``close_parity_inv_reg``
     - Parity kept in a pair with an inverted twin, carried into the pad parity of a slot padded at its push, and checked as that pad (control check, address 1)
     - The frame of the latest watchdog close, loaded at each close and read only by a push after it. A flip of the frame before such a push spoils only that slot's event. Where the pair disagrees, the frame's own parity is carried instead, and the pair is written again from the frame in the next cycle and counts once in TMR_FIX
   * - ``u_readout.u_close_open`` (each slot's window still open at the latest watchdog close), ``u_readout.u_close_pad`` (a slot pushed after the close to be padded in the next cycle)
     - TMR
     - A flip would pad a window that needs no padding, or leave one unpadded while its record is flagged WATCHDOG
   * - ``u_readout.buf_ue_reg`` with ``buf_ue_parity_reg`` and ``buf_ue_parity_inv_reg``, ``lane_s1_reg``, ``lane_s2_reg`` with ``lane_s1_parity_reg``, ``lane_s1_parity_inv_reg``, ``lane_s2_parity_reg`` and ``lane_s2_parity_inv_reg``
     - Parity formed from the next value and kept in a pair with an inverted twin, checked in every cycle of a readout. The check fails where both registers of the pair disagree with the data, and the failure ends the readout (control check, address 1)
     - A flipped ring word flag would lose or add ``rd_ue`` for up to four samples, and a flipped lane would send a ring word to the other channel of its macro. A flip of the data between readouts is not counted. A flip of one register of a pair lasts one cycle and counts once in TMR_FIX. The second lane stage takes the first stage's parity from its pair, or from the lanes where the pair disagrees, so that such a flip is not counted again a stage later
   * - ``u_readout.started_reg``, ``stepped_reg``, ``pad_loaded_reg``, ``group_start_reg``, ``group_start_next_reg``, ``group_fseq_reg``, ``group_fseq_next_reg``, ``group_fseq_after_reg``, ``ready_start_held_reg``, ``ready_run_held_reg``, ``ready_load_reg``, ``position_start_held_reg``, ``position_start_load_reg``, ``position_held_reg``, ``position_held_next_reg``, ``position_load_reg``, ``position_load_next_reg`` with ``ahead_inv_reg`` and ``u_readout.u_ahead_copy.word_reg``
     - Compared with two inverted copies in every cycle (``ahead_bad_reg``). A bit that differs from both copies while a readout runs ends the readout in the next cycle (check, address 1 of ID 57)
     - Formed again every cycle, but each value picks the ring reads, the lanes and the pads of its cycle, so a flip could read a word before it is written or send a sample from the wrong lane without a flag. Where the two copies disagree, one of them flipped, which acts on nothing and counts once in TMR_FIX. The first copy resets to the comparisons' own value and not to their inverse, and the second is a ``crs_copy_reg`` cleared in reset, so that synthesis keeps all three apart, which ``make synth`` checks
   * - ``u_readout.u_counted`` (a cycle of the bound's count, added a cycle late), ``u_readout.g_report[i].u_word`` (the guard's report and the CE and UE of the sample that left, one bit to a word)
     - TMR
     - A flip would add or drop a cycle of the bound, or add or lose a report and its count
   * - ``u_readout.out_channel_reg``, ``out_sample_reg``, ``out_frame_reg``, ``out_slot_reg``, ``out_ue_reg``, ``read_addr_reg``, ``guard_addr_reg``
     - None
     - Pipeline registers, each value held one cycle. A flip changes one sample or one comparison of the event being read, or the address of one report (data registers, below)
   * - ``u_readout.track_parity_reg``, ``track_parity_inv_reg``, ``field_bad_reg``, ``field_bad_inv_reg``, ``ahead_bad_reg``, ``ahead_bad_inv_reg``, ``late_start_reg``, ``late_start_inv_reg``, ``aged_reg``, ``aged_inv_reg``, ``pushed_reg``, ``pushed_inv_reg``, ``pushed_late_reg``, ``pushed_late_inv_reg``
     - Pairs, each register compared with its inverted twin in every cycle (20 bits)
     - The position's parity bit, the check results and the push marks are formed again every cycle and live one cycle, and each is kept twice, once inverted, from the same next value. A parity failure, a field or comparison failure and an age test act only where both registers of the pair show them, and a push mark skips the copies' comparison where either register shows it. A flip of one register therefore acts on nothing. It leaves the pair equal for one cycle, which counts once in TMR_FIX
   * - ``u_readout.u_armed``
     - TMR
     - Low only in the first cycle after reset, when every pair above and every parity pair of the readout still holds its reset value and is equal, so that cycle counts nothing in TMR_FIX. The pad and closed-frame pairs are written again from their data in that cycle. Both registers of a pair reset to zero, because synthesis merges a register with a twin that is its inverse from reset, which ``make synth`` checks
   * - ``cur_seq_reg``, ``present_reg``, ``pend_reg``, ``pend_group_reg``, ``stage_valid_reg``, ``stage_addr_reg``, ``closed_seq_reg``, ``frame_open_reg`` with ``writer_parity_reg`` and ``writer_parity_inv_reg``
     - Parity formed from the next value, kept twice, the second bit inverted, and checked every cycle (control check, address 0). The check fails only where both bits disagree with the registers, and a failure flags every sample the readout sends until 4,104 frames later
     - A flip of one parity bit alone fails nothing and leaves the pair equal for one cycle, which counts once in TMR_FIX. Loaded again at every word, frame or frame group, so a flip can misplace, lose or delay ring writes of a few frames, or let the readout read a frame before it is written. These registers are not between the readout and the record writer, so the event clear cannot repair them. Every ring word is written again within 4,096 frames, and every word a flip could reach has then been rewritten
   * - ``g_decide[*].u_flags`` (valid, frame start, watchdog, capture start, capture ready, channel and the lane bits of the sequence number of each word on its way to the packer), ``g_decide[*].u_mask`` (its end mask), ``g_decide[*].u_group`` (the rest of its sequence number)
     - TMR. The channel and end mask are loaded as zero while ``fe_valid`` is low, because the front end drives them from unreset registers, and their unknown values after reset would otherwise reach the vote's correction pulse and the compare of the packer's copy
     - A flip would add, lose or misplace a word or a frame in the rings
   * - ``pk_flags_reg``, ``pk_mask_reg``, ``pk_group_reg`` (the packer's copy of the last delay stage)
     - Compared with the voted stage in every cycle, and a difference fails the writer's check (control check, address 0)
     - Loaded every cycle beside the last stage, because its vote leaves the packer's lanes no time. A flip lasts one cycle and can add, lose or misplace one word of the rings, so every window read in the next 4,104 frames is flagged
   * - ``g_decide[*].main_reg``, ``g_decide[*].g_alt.alt_reg`` (both samples of each word on its way to the packer, one in the last stage)
     - None
     - Data: event data in pipeline registers, each value held one cycle. A flip changes one sample of the rings
   * - ``u_cap_ready``, ``u_ready_wait``, ``u_rings_ready``, ``u_cap_first_seq``
     - TMR
     - Set once after reset and held across events. ``u_rings_ready`` is the end of the wait, written every cycle from the count's next value, so that the count's vote stays off the capture start
   * - ``cap_first_seq_reg``
     - Compared with ``u_cap_first_seq`` in every cycle, and a difference fails the writer's check (control check, address 0)
     - A copy loaded every cycle from ``u_cap_first_seq``, which the trigger reads because its window start has no time for a vote. A flip lasts one cycle and can move the clamp of a window start, so every window read in the next 4,104 frames is flagged
   * - ``u_poison`` (``entry_valid_reg``, ``entry_addr_reg``, ``overflow_reg``, ``overflow_seq_reg``, ``write_seq_reg``) with ``table_parity_reg`` and ``table_parity_inv_reg``
     - Parity kept twice as for the writer's positions and checked every cycle (control check, address 2), failure as for the writer's positions
     - Held for up to 4,104 frames. A flip could lose the flag of a poisoned ring word, so the flagged span covers every word the table could have named
   * - ``u_poison.write_valid_reg``, ``write_addr_reg`` with ``write_parity_reg`` and ``write_parity_inv_reg``, and ``write_addr_reg`` alone with ``write_addr_parity_reg`` and ``write_addr_parity_inv_reg`` (one of each per macro)
     - Two parity bits, one over the valid and the address and one over the address, each kept twice as for the writer's positions (control check, address 2), failure as for the writer's positions. The first pair is checked every cycle, except that a failure of both pairs, which only an address flip gives, is taken only in a cycle with a write
     - Each ring write waits here one cycle before the table takes it, because the write's check comes from the decoders too late for the table's update and parity. A flip of the valid or of the address of a write could lose or misplace the flag of a poisoned ring word. The address of a cycle without a write is read by nothing, so a flip there changes nothing and is not counted. A flip of one parity bit alone fails nothing and counts once in TMR_FIX
   * - ``u_poison.write_poisoned_reg`` (the write's check) with ``write_clean_reg``
     - Compared with an inverted copy in every cycle with a write. Where the two hold the same value, the write is taken as poisoned
     - The difference counts once in TMR_FIX. A parity bit behind the decoders does not fit 64 MHz. Neither copy can be told to be the true one, so a flip of either one enters the word in the table. It then flags only the windows that read that word before it is written again, within 4,096 frames, which are the events that hold its data. While the macro already holds a poisoned word the entry overflows the table (above), which takes a second upset. The copy resets to zero like the check, so that synthesis keeps the two apart, and a flip without a write changes nothing and is not counted
   * - ``u_check_armed``
     - TMR
     - Low only in the first cycle after reset, when the writer's, the table's and the ring writes' check pairs still hold their reset values and are equal, so that cycle counts nothing in TMR_FIX
   * - ``u_poison.u_suspect`` (flagged span after a failed writer or table check, in frames)
     - TMR
     - A flip could end the span early
   * - ``u_writer_fail``, ``u_poison.u_table_fail`` (results of the writer's and the table's checks)
     - TMR, one bit to a word
     - A flip of a plain result would act as a failed check, so every window read in the next 4,104 frames would be flagged, UE counted and the entry logged
   * - ``u_poison.hit_s1_reg``, ``hit_s2_reg``
     - None
     - Pipeline registers of the poison flag of each macro's ring read, each value held one cycle (data registers, below)
   * - ``u_errq.g_report[m].u_count`` (reports waiting for macro ``m``)
     - TMR
     - The count gates the macro's scrubber and decides which waiting reports leave, so a flip would repeat stale reports or lose waiting ones
   * - ``u_errq.g_report[m].u_tick_wait`` (a scrub tick of macro ``m`` kept while its reports wait)
     - TMR
     - The tick waits for as long as the macro's reports do, and a flip would give a scrub read early or late
   * - ``u_errq.u_stage_wait`` (a waiting report of the ring write checks, the readout buffer, the readout guard and the control checks)
     - TMR
     - A wait lives until its report leaves, which can be after the event, so a flip would lose a report or log one that never happened
   * - ``g_write_check[m].u_ce``, ``g_write_check[m].u_ue`` (a ring write check of macro ``m`` that found an error), ``u_errq.u_stage_lost`` (a staging report lost to OVERFLOW), ``u_errq.u_err_valid`` (valid of the report port)
     - TMR, one bit to a word
     - A flip would add or lose a count, a log entry or an OVERFLOW
   * - ``u_errq.u_err_count`` (``u_ce_rest``, ``u_ue_rest``, ``u_ce_count``, ``u_ue_count``)
     - TMR words written every cycle
     - The count port and the words carried over when more than seven are found in one cycle. A flip would add or lose up to 31 CE or UE counts
   * - ``u_errq.g_report[m].u_hold`` (the four waiting reports of macro ``m``), ``u_errq.u_stage_hold`` (the waiting reports of the ring write checks, the readout buffer, the readout guard and the control checks), ``u_errq.u_port`` (UE bit, memory ID and address of the report port)
     - TMR words written every cycle
     - A report can wait for many cycles behind the reports of lower macros, and a flip would misaddress a logged report or change its UE bit or memory ID
   * - ``write_addr_reg``
     - None
     - The macro addresses of the ring write checks, each value held one cycle before its report waits in ``u_stage_hold`` (data registers, below)
   * - ``u_dwt97.u_flags.written_reg`` and ``written_check_reg``
     - SECDED check
     - Event state (table above)
   * - ``u_dwt97.stored_reg``, ``pairs_reg``, ``finish_reg``, ``count_reg``, ``head_reg``, ``tail_reg``, ``landed_reg``, ``half_w_reg``
     - Parity that flags the event and is counted (``level_parity_reg``)
     - Cleared at each event's first slot, so a flip spoils one event
   * - ``u_dwt97.g_pipe`` (one word per stage over its valid, step, output and last bits)
     - TMR
     - A flip would add or drop a context write, a queue write, a coefficient or a done, and a done can reach the next event. It is corrected and changes no output
   * - ``u_dwt97.s1_index_reg``, ``s1_channel_reg``, ``s1_mode_reg``, ``s1_push_reg``, ``s1_first_reg``, ``s1_ue_reg``, ``s1_fetch_reg``, ``s1_context_reg`` (19 bits)
     - Parity formed from the next value (``s1_check_reg``), carried to stage 2 and checked there, control check with abort
     - A flip steps the wrong level or channel, with the wrong edge rule, or with a read word taken as zero or an unread one taken. It is found in the next cycle, when the fields reach stage 2
   * - ``u_dwt97.s2_index_reg``, ``s2_channel_reg``, ``s2_mode_reg``, ``s2_push_reg``, ``s2_first_reg``, ``s2_ue_reg``, ``s2_fetch_reg``, ``s2_context_reg``
     - The parity of stage 1, moved with the fields (``s2_check_reg``), control check with abort
     - A flip steps the wrong level or channel, with the wrong edge rule, or with a read word taken as zero or an unread one taken
   * - Index, channel, queue slot and event flag fields of ``u_dwt97.u_to_write`` and ``u_dwt97.u_to_out``, and ``u_dwt97.o_index_reg``, ``o_channel_reg``, ``o_slot_reg``, ``o_event_ue_reg``
     - One parity bit carried through the stages (``o_check_reg`` at the output), checked where the fields are used while their stage is valid, control check with abort
     - A flip writes a context or a queue word of the wrong level, channel or slot, or labels a coefficient wrongly
   * - ``u_dwt97.event_ue_reg``, ``level_error_reg``, ``queue_write_reg``
     - Parity formed from the next value (``flags_check_reg``), control check with abort
     - Event flags that live until the next ``c97_done``, and the queue write enables
   * - ``u_dwt97.u_flags.flag_ue_counted_reg``
     - Inverted copy (``counted_check_reg``), control check with abort
     - A flip counts an uncorrectable flag group twice or not at all
   * - ``u_dwt97.u_level_fail`` (failed level check), ``u_dwt97.u_flags.u_report`` (found and UE flags of the written-flag checks), ``u_dwt97.u_flags.u_unlogged`` (groups counted and not logged)
     - TMR
     - A flip would add, lose or reclassify a count or a report
   * - ``u_dwt97.u_flags.flag_report_addr_reg``
     - None, report data
     - A flip misaddresses one log entry
   * - ``u_dwt97.s1_sample_reg``, ``s2_sample_reg``, the sample and context fields (x_odd, x_even) of the context write stages, and ``u_dwt97.u_path`` (every delay stage, lifting step, product and output)
     - None, data registers (3,306 bits: 28 in the sample stages, 624 in the context write stages, 2,654 in ``u_path``)
     - A flip changes coefficients, context words or lows of the event in flight. The contexts and queues are read only after they were written in the same event, so no later event is changed, and the control pipeline does not depend on them, so no flip there holds the engine
   * - ``u_dwt97.u_errq.u_count_word`` (the queue count and the lost tally carried to later cycles), ``u_dwt97.u_errq.u_tally_word`` (the CE and UE tallies carried to later cycles)
     - TMR words, written every cycle
     - A flipped count would send stale entries or hold real ones, and a flipped tally would add counts that no error made
   * - ``u_dwt97.u_errq.g_place[*].u_entry`` (``queue_reg``, one word per entry), ``u_dwt97.u_errq.u_port`` (``err_entry_reg``, ``err_valid_reg``), ``u_dwt97.u_errq.u_out`` (``ce_count_reg``, ``ue_count_reg``, ``err_lost_reg``)
     - TMR words, written every cycle
     - A flip would misaddress, add or lose one log entry, set OVERFLOW without cause, or add or lose up to seven CE or UE counts of one cycle

The trigger's registers are listed below with their protection. Names are below ``u_trigger``.

.. list-table::
   :header-rows: 1
   :widths: 40 16 44

   * - Registers
     - Protection
     - Reason
   * - ``g_slot[0].u_slot``, ``g_slot[1].u_slot`` (every field of both slots)
     - TMR
     - Held from the take to the slot's free (Trigger)
   * - ``g_state`` (``trig_valid``, ``trig_slot``, ``latest_valid_reg``, ``latest_slot_reg``, ``time_late_reg``, ``older_reg``, ``fill_busy_reg``, ``wd_fill_reg``, ``fill_held_reg``, ``capture_seen_reg``, ``load_reg``, ``count_trigger_reg``, ``count_drop_reg``, ``count_retrigger_reg``, ``count_expired_reg``, ``check_fail_reg``)
     - TMR, one bit to a word
     - The announcement, the slot load, the count pulses, the check result and the bits that live from one trigger to the next. A flipped ``fill_busy_reg`` would stop the watchdog fill of a snapshot for good and keep its slot held, a flipped ``fill_held_reg`` would give one word the fill's settings or its own, a flipped announcement would queue a slot twice or never, a flipped load would write a new trigger's record fields into a held slot, a flipped count of TRIGGERS would shift the event number of every later event, and a flipped check result would cancel a candidate and hold triggers off for P frames
   * - ``u_hit.g_stage`` (valid, fill, frame start, frame error, watchdog and UE bits of stages 1 to 3 and of the hit stage outputs ``hit_valid``, ``hit_fill``, ``hit_frame_start``, ``hit_frame_error``, ``hit_wd``, ``hit_ue``)
     - TMR, one bit to a word
     - They sequence the word stream, and a flip would add or lose a word, a frame start, a frame error or a watchdog close, which ends captures and counts frames for every slot and for the count after an apply
   * - ``cand_ws_reg``, ``cand_ws_high_next_reg``, ``cand_ws_prev_reg``, ``cand_ws_prev2_reg``, ``cand_ws_next_reg``, ``cand_p_reg``, ``cand_clamped_reg``, ``cand_t0_reg``, ``cand_t0_high_next_reg``, ``cand_t0_prev_reg``, ``cand_t0_prev_high_next_reg``, ``cand_time_reg``, ``cand_retrig_reg`` with ``cand_fields_parity_reg``
     - Parity formed from the next value, checked every cycle (control check)
     - Loaded by the candidate's first hit, so a flip spoils at most the trigger that the candidate makes. The moved starts repeat bit 0 of the start and hold bit 32 as the complement of bit 16, and they are kept as registers of their own, because synthesis would otherwise join each such pair into one register whose two terms cancel in the parity
   * - ``cand_open_reg``, ``cand_mask_reg``, ``cand_count_reg``, ``cand_due_reg``, ``join_capture_same_reg``, ``join_capture_next_reg``, ``join_end_same_reg``, ``join_end_next_reg`` with ``cand_state_parity_reg``
     - Parity formed from the next value, checked every cycle (control check)
     - The candidate's state and the window comparisons made a word ahead
   * - ``u_holdoff.drop_reg``, ``lag_reg``, ``skip_reg``, ``line_skip_reg``, ``settle_reg`` with ``count_parity_reg``
     - Parity formed from the next value, checked every cycle (control check)
     - The counts after an apply, which decide whether a hit may trigger and which frames keep the old front-end settings
   * - ``u_holdoff.hold_valid_reg``, ``hold_t0_reg``, ``hold_t0_high_next_reg``, ``hold_t0_prev_reg``, ``hold_t0_prev_high_next_reg``, ``hold_len_reg``, ``hold_same_reg``, ``hold_next_reg`` with ``hold_parity_reg``
     - Parity formed from the next value, checked every cycle (control check)
     - The hold-off of the latest trigger, which decides whether a candidate retriggers
   * - ``u_history.frame_error_valid_reg``, ``frame_error_seq_reg``, ``ue_valid_reg``, ``ue_until_reg``, ``window_error_reg``, ``window_ue_reg`` with ``history_parity_reg``
     - Parity formed from the next value, checked every cycle (control check)
     - The earlier errors and the open candidate's window bits that set FRAME_ERR and FE_UE in a new trigger's flags
   * - ``u_history.ue_span_reg``
     - Parity, a one-hot word checked every cycle (control check)
     - Loaded every cycle from the voted HP_SHIFT. A flip in the cycle of a UE would shorten or lengthen the span that flags later windows
   * - ``window_w_reg``, ``window_p_reg``, ``coinc_window_reg``, ``coinc_count_reg``, ``holdoff_reg`` and ``settings_copy_reg``
     - Compared with each other every cycle (control check)
     - Loaded every cycle from the voted configuration. A flip lasts one cycle, in which it could move a window, take a trigger with the wrong count or start a hold-off of the wrong length. The failed check flags a slot taken in that cycle FE_UE, ends the hold-off and holds triggers off for P frames
   * - ``u_report_wait`` (the control check's report waiting for a cycle without a snapshot report), ``u_report_hold`` (a snapshot report waiting for the other array's)
     - TMR
     - A flip would lose a report or log one that never happened
   * - ``mem_hold_ue_reg``, ``mem_hold_addr_reg``
     - None
     - The contents of a snapshot report that waits one cycle for the other array's (data registers, below)
   * - ``u_err_count`` (``u_ce_rest``, ``u_ue_rest``, ``u_ce_count``, ``u_ue_count``)
     - TMR words written every cycle
     - Counts of found errors on their way to the register file and the words carried to later cycles. A flip would add or lose up to 31 CE or UE counts
   * - ``new_time_reg``, ``new_p_reg``, ``new_mask_reg``, ``new_event_reg``, ``new_step_reg``, ``new_lowconf_reg``, ``new_bank_id_reg``, ``new_classes_reg``, ``new_trees_reg``
     - None
     - Event data of the trigger being taken, each value held one cycle (data registers, below)
   * - ``u_hit.g_lane[*].u_s1.word_reg``, ``u_hit.g_lane[*].u_s2.word_reg``, ``u_hit.g_lane[*].u_s3.word_reg`` (channel, square, threshold factors and product, sequence number of stages 1 to 3 in each lane, and in stage 3 the first captured frame and the word's age against it), ``u_hit.g_lane[*].u_out.word_reg`` (channel, hit bit, sequence number, first window start, P, clamp, capture and end bits of the hit stage in each lane)
     - Three lanes, compared by a bitwise majority vote at the hit stage outputs
     - They decide whether a word hits, which channel and frame it counts for, and the window of a first hit. A flip would add, lose or move a trigger and the hold-off after it. A flip in one lane is outvoted and not counted
   * - ``u_hit.s1_time_reg``, ``s2_time_reg``, ``s3_time_reg``, ``hit_time``, ``hit_thr``
     - None
     - Frame time and snapshot product of the word, each value held one cycle (data registers, below)
   * - ``fill_thresh_reg``, ``fill_ms_min_reg``
     - None
     - THRESH and MS_MIN of the watchdog fill, copied every cycle without a fill and held while it runs (data registers, below)

The trigger's control check fails when a parity group of the candidate, the hold-off or the error history disagrees, when the one-hot ``ue_span_reg`` has even parity, or when the registered settings differ from their copy. A failed check is counted in UE and logged with memory ID 23, address 0, one report per failure, which waits for a cycle without a snapshot report. The failure cancels the open candidate in the next cycle, as a watchdog does, so no trigger is taken from its fields after that cycle. The cancelled candidate is not counted in CAND_EXPIRED and holds no mean square from that cycle on. In that cycle the failure also restarts the count of frames after an apply, so the word then at the hit stage opens no candidate and no trigger is taken before the P-th frame start after that word (the word is let through when P is 0). It also ends the hold-off from that word on and marks an FE_UE span in the error history from the current frame, as a front-end UE does, so every trigger whose window reaches back to the failure is flagged FE_UE and unclassified. A slot taken in the cycle of the failure is flagged FE_UE directly. A setting that differs from its copy already acts in the cycle of the upset, a cycle before the check result is registered, so the compare also turns away the word then at the hit stage: it opens, joins and expires no candidate, also when P is 0, and the candidate holds no mean square for it. A settings upset therefore turns away the words at the hit stage in the cycle of the upset and in the cycle after it, and an upset of the other groups only the word in the cycle after it. The check takes or holds no slot, so it can leave no slot held, and the slots already held go on as before, because their fields are voted. The state is clean by the next trigger: the candidate's fields are all loaded again by its next first hit, the hold-off is off, and each parity bit is formed again from the values the registers hold in the cycle after the failure. A candidate lost this way, and triggers not taken in the P frames, are counted only through the UE count and the log entry.

A slot has no WINDOW_UE flag and the trigger does not know which window a lost candidate would have opened, so the failure shows on the record as after a front-end UE, which is what the interface specification gives for it (Errors): FE_UE and UNCLASSIFIED with class 15, on every record whose window overlaps the span from the failure's frame to ``2^(HP_SHIFT+3)`` frames after it and on a trigger taken in the failure's cycle. No record is flagged ABORTED, because no event in flight is ended. ``trigger_check_take`` plants the failure in the cycle that takes a slot while the other slot is held and capturing, and checks every cycle against its model that the new slot alone is flagged FE_UE, that no trigger is taken in the next P frames, that a window reaching into the span is flagged and a later one is not, and that one report with ID 23 and one UE are given while two copies of the report's wait are flipped. ``trigger_seed1`` and ``trigger_seed2`` plant failures in twelve registers with a candidate open, among them a settings copy, the one-hot span and a window bit of the candidate.

The data registers of the capture and the trigger and the contents of their error reports are outside the control-state rule, except the reports that wait in the capture's error queue, which are TMR words. They are the residual exposure of these units. Each value is held for one cycle.

.. list-table::
   :header-rows: 1
   :widths: 44 10 46

   * - Registers
     - Bits
     - What a flip can do
   * - ``u_capture.u_readout.out_sample_reg``, ``out_channel_reg``, ``out_frame_reg``, ``out_slot_reg``, ``out_ue_reg``
     - 31
     - Change one sample of the readout stream, its channel, frame or slot tag, or its ``rd_ue``, in the event being read
   * - ``u_capture.g_decide[*].main_reg``, ``u_capture.g_decide[*].g_alt.alt_reg``
     - 126
     - Change one sample of the rings
   * - ``u_capture.u_poison.hit_s1_reg``, ``hit_s2_reg``
     - 16
     - Add or lose the ``rd_ue`` of one ring read, so up to four samples of the event being read are flagged without cause or leave a poisoned word unflagged
   * - ``u_capture.u_readout.read_addr_reg``, ``guard_addr_reg``
     - 8
     - Misaddress the log entry of one readout buffer check or one guard report. No record changes
   * - ``u_trigger.mem_hold_ue_reg``, ``mem_hold_addr_reg``
     - 6
     - Misaddress one snapshot log entry or change its UE bit. No record changes
   * - ``u_capture.write_addr_reg``
     - 88
     - Misaddress the log entry of one ring write check. No record changes
   * - ``u_trigger.u_hit.s1_time_reg``, ``s2_time_reg``, ``s3_time_reg``, ``hit_time``
     - 192
     - Change the time of the trigger that the word makes
   * - ``u_trigger.u_hit.hit_thr``
     - 48
     - Change one threshold in the snapshot of a slot that waits for the word's channel
   * - ``u_trigger.fill_thresh_reg``, ``fill_ms_min_reg``
     - 160
     - Change the thresholds that the watchdog fill writes into the snapshots of the slots it completes. While no fill runs they are loaded again in the next cycle
   * - ``u_trigger.new_*_reg`` (time, P, hit mask, event number and its step, LOWCONF, bank ID, class and tree counts of a new trigger)
     - 160
     - Change one record field of the trigger being taken

No flip of these registers can hold a unit, because each value is replaced in the next cycle or leaves with its report, and every wait that follows it has a bound.

Memory identifiers for the error log are in ``crs_defs.vh`` (``CRS_MEM_*``) and listed in the interface specification. A unit with several memories of one kind numbers them upward from its base.

Every unit's error port takes its counts from a ``crs_err_tally``, except the 9/7 engine's, which keeps its own tally words. These words are listed with each unit, and the register file keeps the log in a ``crs_err_log``, whose registers are listed with those of the register file.

Register file
-------------

``crs_regfile`` implements the register map of the interface specification. Reads and writes have independent paths. AW and W are accepted in either order, and every channel can be held off by its ready. A request executes in the cycle after its last handshake. The valid, started and response bits of both paths are TMR words written every cycle, so a flip never answers a request that was not taken, never loses one that was and never gives a response code other than OKAY or SLVERR. The held write address, data and strobes and the held read address are TMR words written at their handshakes, so a flip while a request waits never sends it to another register or with other data. The read data is held in TMR words from the cycle the read executes until RREADY takes it.

``crs_tmr_word #(WIDTH, RESET)`` has ports ``wr_en``, ``wr_data``, ``value`` (voted), ``fix`` (pulse when a correction is written back). Each copy sits in its own ``crs_tmr_copy`` instance with ``WIDTH + 1`` bits (data and even parity, or odd parity in a one-bit word, whose even parity register would equal its data register and be merged with it). The vote takes the bitwise majority of the copies whose parity holds. With only two good copies that disagree, or one good copy, the good copies decide. The voted value is written back to all three copies in the next cycle whenever a copy differs. Synthesis must keep ``crs_tmr_copy`` as a separate instance with register merging off, because the three copies are otherwise equal registers that synthesis merges. The synthesis script does this and counts the kept copies in the netlist.

Outputs to the units: ``cfg_*`` active configuration (flattened as in the register map), ``ctrl_trig_en``, ``ctrl_ring_en``, ring registers, ``scrub_en``, ``scrub_tick`` (a pulse every SCRUB_INTERVAL cycles), ``cfg_generation[7:0]``, ``cfg_apply`` (pulse in the cycle a configuration is applied), ``cfg_commit`` (pulse in the cycle after a COMMIT write that requests a commit is accepted), the FILTER, MS_MIN and GAIN fields that the next apply takes, for the front end (``shadow_hp_shift``, ``shadow_ms_shift``, ``shadow_ms_min``, ``shadow_gain``), with ``shadow_write`` (pulse in the cycle before these outputs change, which is the cycle a changing write lands or, for writes held by a pending commit, the cycle of its apply or refusal), bank sizes and IDs, ``bank_clear[1:0]`` pulses, and the bank window request port. Inputs: ``boundary`` from the trigger, slot information for the use counts, count pulses from every unit, error report ports, interrupt cause pulses, ``bank_bad_set[1:0]``, ``bank_init_busy[1:0]``, ``init_busy`` of the capture rings, DESC_PROD and PAY_PROD from the record writer.

Bank window port (register file to tree engine): ``bank_req_valid``, ``bank_req_ready``, ``bank_req_write``, ``bank_req_bank``, ``bank_req_root`` (1 for the root table), ``bank_req_addr[12:0]``, ``bank_req_data[55:0]``, ``bank_rsp_valid``, ``bank_rsp_data[55:0]``, ``bank_rsp_ue``. Every request gets one response, writes included. The register file checks use counts and BAD before it issues a request.

Count pulse inputs: ``cnt_trigger``, ``cnt_record``, ``cnt_drop_slot``, ``cnt_drop_desc``, ``cnt_drop_desc_err``, ``cnt_retrigger``, ``cnt_frame_error``, ``cnt_watchdog``, ``cnt_truncated``, ``cnt_payload_err``, ``cnt_cand_expired``. CE and UE are counted from the error ports, TMR_FIX from the register file's own words and the ``tmr_fix`` pulses of other units. ``cfg_apply`` is high in the boundary cycle that applies, depends combinationally on ``boundary``, and ``cfg_*`` show the new set from the next cycle. The limits that a commit checks in the shadow set (W, P, COINC_COUNT, COINC_WINDOW, HP_SHIFT and MS_SHIFT) are checked a cycle ahead, from the value that each shadow word takes next (for HP_SHIFT and MS_SHIFT the held copy described below), and held for the bank that the set selects in a two-bit TMR word (``u_config.u_set_valid``, counted with the commit word in TMR_FIX), because the votes and comparisons leave no time for the apply that the trigger acts on in the same cycle. Only the selected bank's BAD is taken as it is.

The front-end fields of the shadow set (HP_SHIFT, MS_SHIFT, MS_MIN and the 16 gains) have a second copy, one TMR word for FILTER, MS_MIN and each GAIN word (``u_config.g_cfg[N].g_word.g_held.u_held``), which is what the ``shadow_*`` outputs, the apply and the shift checks read. It loads the value that the shadow word takes next in every cycle except while a commit is pending, from the cycle after its COMMIT write executes to the cycle before it is applied or refused. In the cycle of the apply or refusal it loads again, and the apply still takes the held value, so writes accepted while the commit was pending reach the front end together with ``shadow_write`` in that cycle. ``shadow_write`` compares the copy with the shadow words' next values, and the hold enters after the comparison to keep ``boundary`` off it. A correction of the copy is counted with its shadow word's, since one upset reaches only one of them.

Each counter is a ``crs_tmr_counter``. Its increment is added to the bitwise majority of the copies, which equals the vote unless exactly one copy passes parity. In that case the increment is held for one cycle in a TMR word written every cycle (``u_pending``, corrections on ``fix_held``), the refresh rewrites the copies, and the held increment is added with the next one. Every count pulse except ``cnt_trigger`` is registered before its counter, so that a late pulse is not on the carry chain, in a TMR word written every cycle (``g_registered.u_inc``).

A write is given the cycle it is accepted in (interface specification, Simultaneous requests), and it executes in the next cycle, so a clear splits the events at its accepting cycle. COUNTERS_CLEAR loads each counter with its registered count, which holds the events of the accepting cycle, and drops a held increment, whose events came before. The trigger gives ``cnt_trigger`` a cycle after it takes a trigger, so TRIGGERS is loaded with the pulse of the executing cycle. An RW1C write of IRQ_STATUS spares the causes of the accepting cycle, which a TMR word written every cycle holds (``u_set_held``), and a cause of the executing cycle sets its bit as usual. ``irq`` is a one-bit TMR word written from the values that IRQ_STATUS and IRQ_ENABLE take at the same edge, so it is high exactly while an enabled cause reads as set.

The error log (``u_err_log``) holds its entries in a 16-word flop array with SECDED. Its pointers and count, each source's held-entry flags and the OVERFLOW state are TMR words. OVERFLOW is formed from the causes registered in the cycle before, so the log's pick is not in front of it, and a COUNTERS_CLEAR, which executes in the cycle after its acceptance, keeps the causes of the accepting cycle.

The register file's registers are listed below with their protection.

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - Registers (below ``u_regfile``)
     - Protection
     - Reason and effect of an upset
   * - ``u_axil.u_aw_valid``, ``u_w_valid``, ``u_wr_started``, ``u_write_response`` (B valid and BRESP), ``u_ar_valid``, ``u_rd_started``, ``u_read_response`` (R valid and RRESP)
     - TMR words written every cycle, the valid and started bits one to a word
     - A flip would answer a request that was not taken, lose or repeat one that was, or give EXOKAY, which AXI4-Lite does not allow. One bit to a word keeps the votes in front of the register decode and the bank request one gate deep
   * - ``u_axil.g_aw_addr``, ``u_axil.g_ar_addr`` (write and read address, three 6-bit words each), ``u_axil.g_w_lane`` (write data and strobe, one word per byte lane), ``u_axil.g_r_lane`` (read data, one 8-bit word per byte lane)
     - TMR words, the addresses and write lanes written at the handshake, the read lanes when the read executes
     - The addresses and write lanes are loaded at each handshake and used until the access finishes. A flip while a write waits would send it to another register or bank word, or with other data or strobes, and one while a read waits would read another register. The read lanes hold a read's data until RREADY, and a flip there would give software a wrong value (a DESC_PROD, status or count) with an OKAY response. The words are narrow to keep their votes short in front of the address decode, the write enables and RDATA. Their corrections share one bit of the TMR_FIX count
   * - ``u_err_log.u_head``, ``u_err_log.u_tail``, ``u_err_log.u_count``
     - TMR words
     - A flip would read or overwrite the wrong entry, or lose or repeat entries
   * - ``u_err_log.g_source`` (first and second entry held, oldest batch, and a collision of the cycle, one word per source)
     - TMR words written every cycle
     - A flip would lose a held report, log a stale one, change the order of batches or set OVERFLOW without cause
   * - ``u_err_log.u_cause`` (full log and lost report of the cycle), ``u_err_log.u_overflow`` (OVERFLOW)
     - TMR words written every cycle
     - A flip would set or clear OVERFLOW, or raise or lose its interrupt cause
   * - ``u_err_log.u_ce_count``, ``u_err_log.u_ue_count`` (CE and UE of the cycle)
     - TMR words written every cycle
     - A flip would add up to 31 CE or UE counts that no error made
   * - ``u_err_log.g_held[*].u_first_mem``, ``u_first_rest`` (``first_entry_reg``, its memory field apart) and ``u_second`` (``second_entry_reg``), one set per source
     - TMR words, written when the entry is loaded
     - A flip would misaddress one log entry, change its UE bit or move it within its batch. The memory field is a word of its own because it also sets the pick order, and a short vote keeps the pick within the cycle
   * - ``u_bank_window.g_state`` (write wait, read wait, request busy, its owner, the request lock and the locked grant)
     - TMR, one bit to a word, written every cycle
     - A flip would issue a request nobody asked for, finish an access with another access's response, or hold the window, and the AXI4-Lite access waiting on it, until reset. One bit to a word keeps each vote in front of the request one gate deep
   * - ``u_bank_window.g_node_low`` (staged node low word of each bank)
     - TMR word
     - Held from the low-word write to the high-word write of a node, so a flip would change the node that is stored
   * - ``u_events.g_counter`` (``u_counter`` with its held increment ``u_pending``, and ``g_registered.u_inc``), ``u_events.u_irq_status``, ``u_irq_enable``, ``u_set_held``, ``u_fix_count``, ``u_irq``
     - TMR words, those of the increments, the held causes, the fix count and ``irq`` written every cycle
     - A flip of a held or registered increment would add up to 511 to a counter with good parity. A flip of a count copy is outvoted as in every TMR word. A flip of the held causes would keep or clear one interrupt bit against its clear, and a flip of ``irq`` would raise a spurious interrupt
   * - ``u_control.u_scrub_count``, ``u_control.u_scrub_tick``
     - TMR words written every cycle
     - A flip would move one scrub tick by up to 65,536 cycles. The tick is decided a cycle ahead in a one-bit word, so that the count's vote, increment and compare stay out of the cycle of the tick's fan-out. A new SCRUB_INTERVAL is therefore seen a cycle later
   * - ``u_read.u_log_wait`` (error log read in flight)
     - TMR word written every cycle
     - A lost wait would drop the log's response and hold the read path until reset
   * - ``u_banks.g_check`` (use and free checks of each bank), ``u_banks.u_bank_clear`` (clear pulses), ``u_banks.g_bank`` (``u_clear_hold``, cycles until the sweep shows)
     - TMR, the checks one bit to a word, written every cycle
     - A flipped check would let a bank write or BANK_CLEAR reach a bank in use, a flipped pulse would sweep a bank that nobody cleared, and a shortened hold would let an access reach a bank before its sweep starts
   * - ``u_config.g_cfg`` (``g_held.u_held``, the front-end fields held by a pending commit)
     - TMR words, written every cycle while no commit is pending
     - A flip would change the alternative that the front end conditions and the settings that the pending commit applies
   * - Every word of ``u_config``, ``u_ring``, ``u_control`` and ``u_banks`` not named above
     - TMR word
     - Configuration, commit, ring, time load, control and bank state
   * - Data: ``u_read.time_hi_reg`` (16 bits)
     - None
     - TIME_HI latched by a TIME_LO read. A flip changes the next TIME_HI read only
   * - The correction pulse register of every TMR word and counter (1 bit each)
     - None, report pulses
     - A flip adds one to TMR_FIX and sets its IRQ_STATUS bit, and changes nothing else

With these words ``make synth UNIT=crs_regfile`` meets 64 MHz with 1.00 ns to spare by ideal clocks before layout, on a path from a GAIN shadow word through its vote and the comparison with the held copy to ``shadow_write``. No path into the error log is among the 200 worst endpoints of that run.

Timebase
--------

``crs_timebase`` inputs ``frame_start`` (from the front end output), ``time_sync``, ``load_value[47:0]``. Outputs ``time_frame[47:0]``, the time of the frame whose words the front end is emitting (in the cycle of ``frame_start`` it already shows the new frame's time), ``time_now[47:0]`` for TIME_LO, ``time_late`` (pulse) and ``tmr_fix``.

The time and the edge and load bits are TMR words, and their corrections are counted in TMR_FIX together with those of the front end. ``time_sync`` passes three two-flop synchronizers whose outputs are voted two of three, so the voted level rises two or three cycles after the pin, as one synchronizer's does.

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - Registers (below ``u_timebase``)
     - Protection
     - Reason and effect of an upset
   * - ``u_time`` (time and the all-ones flags of its 16-bit parts)
     - TMR word
     - A flip would shift the timestamp of every later frame
   * - ``u_flags`` (``time_sync`` level of the last cycle, pending load, late pulse)
     - TMR word
     - A flip would load TIME_LOAD unasked, lose a load or raise TIME_LATE on the next trigger
   * - ``u_sync.g_sync[*].u_sync.meta_reg``, ``u_sync.g_sync[*].u_sync.sync_reg``
     - Three synchronizers, compared and voted two of three (``crs_sync_vote``)
     - A flip in one synchronizer is outvoted, so it neither arms a load of TIME_LOAD nor delays a rise. At a real edge the three can resolve a cycle apart, which a single synchronizer does as well, so a disagreement is never counted and a flip is not counted in TMR_FIX. Synthesis keeps each ``crs_sync2`` as its own instance

Front end
---------

``crs_front_end`` inputs: the ADC port, ``cfg_hp_shift[3:0]``, ``cfg_ms_shift[3:0]``, ``cfg_ms_min[31:0]``, ``cfg_gain[16*12-1:0]``, ``cfg_apply``, the shadow set's ``shadow_hp_shift[3:0]``, ``shadow_ms_shift[3:0]``, ``shadow_ms_min[31:0]`` and ``shadow_gain[16*12-1:0]``, ``shadow_write`` (a write to FILTER, MS_MIN or a GAIN register changes the shadow set), ``cfg_watchdog[23:0]``, ``freeze_mask[15:0]``, ``settings_hold``, ``settings_lag[4:0]``, ``scrub_en``, ``scrub_tick``. Outputs, one word per cycle after a fixed pipeline delay:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Signal
     - Meaning
   * - ``fe_valid``
     - A conditioned sample
   * - ``fe_channel[3:0]``
     - Its channel
   * - ``fe_sample[13:0]``
     - ``z``, signed
   * - ``fe_sample_alt[13:0]``
     - ``z`` of the word under the shadow settings, which differs from ``fe_sample`` only while an apply is undecided
   * - ``fe_take_main[3:0]``, ``fe_take_alt[4:0]``
     - Bit ``d`` decides the word that left the front end ``d`` cycles before for ``fe_sample`` or ``fe_sample_alt`` as its sample (bit 0 is the word leaving now)
   * - ``fe_take_alt_now``
     - The word that left 4 cycles before is decided for its alternative by an apply in this cycle
   * - ``fe_clip``
     - The raw code was at a rail
   * - ``fe_ms[31:0]``
     - The channel's mean square before this sample's update
   * - ``fe_frame_start``
     - This word is the first of a new frame. The previous frame closed with the channels in ``fe_end_mask``
   * - ``fe_end_mask[15:0]``
     - Channels present in the frame that just closed, valid with ``fe_frame_start``
   * - ``fe_seq[31:0]``
     - Frame sequence number of this word's frame, 0 for the first frame after reset
   * - ``fe_ue_valid``, ``fe_ue_channel[3:0]``
     - Uncorrectable error in the channel's state, the channel was restarted
   * - ``wd_fire``
     - ADC watchdog fired (pulse)
   * - ``fe_ready``
     - The front end's arrays have finished their init sweep
   * - ``tmr_fix``
     - A TMR word of the front end was corrected (pulse)

``cnt_frame_error`` and ``cnt_watchdog`` pulses go to the register file. Words pass a 16-cycle input line so that the state arrays finish their init sweep before the first read. The settings (HP_SHIFT, MS_SHIFT, MS_MIN, GAIN) are taken when a frame's first word leaves that line and travel with the frame's words. A frame that starts while ``settings_hold`` from the trigger is high keeps the settings of the frame before it, because after an apply the frames then leaving the line reached the port before the COMMIT write or the boundary (Trigger). The settings registers are reset to the reset values of FILTER, MS_MIN and GAIN, which a frame held in the first cycles after reset keeps. A frame closed by the watchdog gives its ``fe_end_mask`` and ``cnt_frame_error`` together with ``wd_fire``. Discarded words (bad tags) produce no output. Per-channel state is read and written every cycle, a different channel each cycle, so the pipeline has no read-after-write hazard until 16 stages deep. The hit test is not done here.

The latencies that the settings decision relies on are these. A word leaves the input line 16 cycles after it was at the ADC port and is at the trigger's hit stage 9 cycles later. A boundary made by a word at the hit stage (a qualification, an expired candidate, an ended capture or a watchdog close) applies in the next cycle, so ``cfg_apply`` comes 10 cycles after the boundary word left the line and the new active set holds from the cycle after that. The trigger counts a frame whose first word is at the hit stage in the apply cycle when ``settings_lag`` is 0 in that cycle and in the one before, and otherwise only frames that reach the hit stage ``settings_lag`` + 1 cycles or more after the apply (Trigger). Counted in cycles since a frame's first word left the line (its age), a frame is therefore counted by an apply when its age in the apply cycle is at most 9 with no lag open, or at most 8 - ``settings_lag`` otherwise. A frame counted by an apply must be conditioned under the applied set, and every earlier frame under the set it took.

The high-pass stage needs a word's settings 2 cycles after it leaves the line, before the apply can be known. Every word of a frame that an apply could still count (age at most 9, ``settings_hold`` low) is therefore conditioned twice: a main version under the settings that its frame took and an alternative under the shadow set, taken from the shadow outputs as the word leaves the line. The open frame's state (``u_frame_pick``: has an alternative, age, counted by the last apply) and the words in flight at stages 1 to 9 (``u_flight``: undecided, age) are TMR words. Each word is decided on its own in the cycle of an apply, for the alternative when the apply counts its frame and for the main version when it does not. It is also decided for the main version when its frame reaches age 9 without an apply, because no later apply can count it, and in the cycle after a FILTER, MS_MIN or GAIN write changes the shadow set, because its alternative is then stale. Only stages 1 to 8 need their decision a cycle ahead. The lanes register every stage's decision from its next value, and the decisions of stages 5 to 9 are also kept in ``u_take`` for the capture. A frame counted by an apply loads the new active set into ``u_frame_settings`` and ``u_frame_gain`` in the next cycle, so its later words carry that version only.

A word at stage 9 in the apply cycle has age 9 and is the first word of the frame right behind the boundary word. It writes its mean square and enters the capture's last open stage in that cycle, so its alternative is taken from the apply directly, without a register. The lanes give the voted mean-square write in both versions, and the front end picks after the vote, so that the apply stays off the lanes. The capture takes the same pick from ``fe_take_alt_now``.

The filter state array holds both accumulators of a channel (62 data bits). A state written by an undecided word is marked pending in ``u_pair`` together with the age of the word's frame, and the pair is decided per channel by the same rule as the word. A later read then takes the right half, and a write of a decided word clears both marks. Each lane registers the marks of its stage 1 channel from the next value of ``u_pair`` (``u_marks``, one of the lane's kept copies), so they are those of the cycle in which the response is used, and their vote stays off the filter path. The mean square is written at stage 9, when every word is decided, so its array holds one value. The words of stages 5 to 9 are in the capture's decide stages, which take the per-stage decisions (Capture buffer). The trigger takes ``fe_sample`` and ``fe_ms``, the main versions of undecided words, because no hit is taken in the P frames after an apply.

An alternative is formed from the alternative of the channel's previous word while that word is undecided, so it assumes that the previous word's frame is counted as well. Where a channel repeats within 9 cycles across the boundary, in frames of fewer than eight words, the first counted frame therefore continues the high-pass and mean-square state of the channel under the applied FILTER and MS_MIN from one frame too early. GAIN does not enter that state before the mean square, which is decided at stage 9, so a GAIN change is exact for every frame length.

The frame sequence number is counted where a frame start leaves the front end, so ``fe_seq`` is the voted value of a TMR word and no copy of it travels down the pipeline. Each entry of the input line carries six SECDED check bits over its tag and sample, formed at the port and checked at the end of the line. A single flipped bit is corrected there and is not counted. A word with an uncorrectable entry is dropped, as a word lost at the port would be, so its frame misses that channel and is counted in FRAME_ERROR. Corrections of all TMR words of the front end and the timebase in one cycle count once in TMR_FIX (``tmr_fix``).

The conditioning and the mean-square update run in three lanes (``g_lane[0]`` to ``g_lane[2]``, each a ``crs_front_end_lane`` with its own ``crs_front_end_mean_square``). Every lane holds all fields of stages 1 to 5 and of the four mean-square stages in kept register copies (``crs_copy_reg``), which are loaded every cycle and never written back, and computes the filter, gain and mean-square results from its own registers, for both versions of a word. The settings-dependent fields of each stage sit in a main and an alternative group of one layout, and the decision selects the chosen group for both wherever a stage is read in the deciding cycle. Each lane takes the decisions of its stages from its own copy (``u_take`` of the lane), loaded with their next value as formed from the inputs of ``u_flight`` and ``u_frame_pick`` and cleared by reset, so that their vote is not on the path from the lane's output stage through ``fe_sample`` to the trigger's square or on the high-pass loop. The copy equals the decision of the voted words in every cycle, and a flip of it changes one lane for one cycle and is outvoted. The lanes meet only at a bitwise majority vote: at the write of the filter state (address and data), at the write of the mean square (address and data), and at ``fe_channel``, ``fe_sample``, ``fe_clip`` and ``fe_ms``. A flip in one lane therefore changes no value that reaches the state arrays, the trigger or the mean-square snoops, and every later word is exact. The snoops inside a lane use that lane's own stage 3 values, so the high-pass loop has no vote in it. A lane that disagrees is outvoted without a count, because the lanes are reloaded every cycle and no copy needs a write-back. The valid bits of the stages stay in the TMR stage flags, and the valid bits of the mean-square stages are a TMR word (``u_ms_valid``), both shared by the three lanes.

Each lane finds the source of a word's previous filter state one stage before the high-pass step: a write of the same channel then in stage 3, a write picked up on the way since stage 1, or the array's response. The choice is held one-hot in two kept copies (``u_snoop`` for the main version and the previous sample, ``u_snoop_alt`` for the alternative), which pick the operands in front of one high-pass step per version, so that the select is short and lightly loaded where it enters the high-pass loop. The mean-square update shifts the difference in two parts, by the low two bits of MS_SHIFT in stage 2 and by the high two bits in stage 3, which gives the same floor as one shift.

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - Registers (below ``u_front_end``)
     - Protection
     - Reason and effect of an upset
   * - ``u_watch_port`` (ADC valid taken at the port, watchdog limit), ``u_watch_gap_low``, ``u_watch_gap_high`` (gap count in a 12-bit and a 13-bit word), ``u_watch_armed``
     - TMR word
     - A flip would fire the watchdog early or never, which closes the frame, pads every open window and cancels the candidate
   * - ``u_line`` (valid and watchdog bits of the input line)
     - TMR word
     - A flip would add or lose a word or a watchdog close
   * - ``u_frame`` (frame open and closed, last tag, channels present, word count)
     - TMR word
     - A flip would add or lose a frame start, which moves the sequence number and time of every later frame
   * - ``u_r1_flags``, ``u_r2_flags``, ``u_r3_flags``, ``u_r4_flags``, ``u_out_flags`` (valid, watchdog, frame start, frame error and restart of each stage)
     - TMR word
     - As above, and a flipped restart or frame error would raise FE_UE or FRAME_ERR for a window
   * - ``u_seq_low``, ``u_seq_high`` (frame sequence number in 16-bit halves, the all-ones flag of the lower half, and whether a frame has started since reset)
     - TMR word
     - A flip would write every later frame's ring word to the wrong group
   * - ``u_errq.u_queue_valid`` (the two waiting error reports)
     - TMR word
     - A flip would log a report twice or lose it
   * - ``u_frame_settings`` (HP_SHIFT, MS_SHIFT and MS_MIN of the current frame), ``u_frame_gain`` (GAIN of every channel for the current frame)
     - TMR word
     - A flip would condition the rest of the frame with a wrong setting, and the filter and mean-square state would carry it into later events
   * - ``u_ms_valid`` (valid of the four mean-square stages)
     - TMR word
     - A flip would add or lose a mean-square update
   * - ``u_pick`` (shadow write and the previous cycle's ``settings_lag``, registered), ``u_frame_pick`` (the open frame's alternative, age and apply), ``u_flight`` (undecided flag and frame age of the words of stages 1 to 9), ``u_take`` (decisions of stages 5 to 9 for the capture)
     - TMR word
     - A flip would decide a window for the wrong version, or leave a frame under the wrong settings, and the filter and mean-square state would carry it into later events
   * - ``u_pair`` (pending and alternative marks of each channel's filter state)
     - TMR word
     - A flip would take the wrong accumulator of a channel's state, which the filter carries into later events
   * - ``line_word_reg`` (tag and sample of each input line entry), ``line_check_reg``
     - SECDED check bits per entry, corrected at the end of the line
     - Event data that reaches the filter state. One flipped bit is corrected and not counted. Two flipped bits in one entry drop the word, which is counted as a frame error
   * - ``g_lane[*].u_lane.u_*.word_reg`` (stages 1 to 5 of each lane), ``g_lane[*].u_lane.u_mean_square.u_m*.word_reg`` (mean-square stages of each lane)
     - Three lanes, compared by a bitwise majority vote where they write the state arrays and leave the front end
     - Event data and the values written back to the filter and mean-square state. A flip in one lane is outvoted and not counted
   * - ``r1_end_mask_reg`` to ``r4_end_mask_reg``, ``out_end_mask_reg``
     - None
     - Event data in pipeline registers, each value held one cycle. A flip changes the end mask of one frame, which decides only which channels the capture fills in that frame
   * - ``u_errq.u_port`` (the two waiting entries and the registered error port)
     - TMR word, written every cycle
     - A flip would add, lose or misaddress one log entry or one OVERFLOW
   * - ``u_errq.u_err_count`` (``u_ce_rest``, ``u_ue_rest``, ``u_ce_count``, ``u_ue_count``)
     - TMR words written every cycle
     - A flip would add or lose up to 31 CE or UE counts

The end masks are the only data registers of the front end's own pipeline, and every other register is a TMR word, carries check bits or lies in the three lanes. The read stages of the state arrays are those of every memory wrapper (Register protection). The lanes write back what they read, so a flip of a read stage would live on in the channel's filter or mean-square state with good check bits and move the hits of later events. Both arrays are therefore built with ``RECHECK`` set (Memories and EDAC). ``top_control_data_ms`` and ``top_control_data_filter`` flip one bit of the read stage's data register (``s2_data_reg``) of one array in each of 100 events, ``top_control_data_ms_copy`` and ``top_control_data_filter_copy`` one bit of one of its response copies, and each requires every record and the counters to equal the reference model.

.. list-table::
   :header-rows: 1
   :widths: 70 30

   * - Registers
     - Bits
   * - ``u_front_end.r1_end_mask_reg``, ``r2_end_mask_reg``, ``r3_end_mask_reg``, ``r4_end_mask_reg``, ``out_end_mask_reg``
     - 80

Trigger
-------

``crs_trigger`` inputs: the ``fe_*`` stream, ``time_frame``, ``cfg_thresh[16*8-1:0]``, ``cfg_coinc_count``, ``cfg_coinc_window``, ``cfg_holdoff``, ``cfg_w``, ``cfg_p``, ``cfg_generation``, ``cfg_bank_sel``, ``cfg_lowconf``, ``cfg_apply``, ``cfg_commit``, bank ID and size of both banks, ``ctrl_trig_en``, ``cap_ready``, ``cap_first_seq[31:0]``, ``wd_fire``, ``fe_ue_valid``, ``fe_ue_channel``, ``cfg_hp_shift``, ``slot_free[1:0]`` (pulses from the record writer or the capture's drop), ``time_late``. Outputs:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Signal
     - Meaning
   * - ``freeze_mask[15:0]``
     - Channels whose mean square is frozen
   * - ``boundary``
     - No open candidate, no slot capturing and no threshold snapshot pending, except one that the watchdog fill completes
   * - ``settings_hold``
     - A frame that starts at the end of the front end's input line keeps the settings in force before the last apply
   * - ``settings_lag[4:0]``
     - The lag counter's next value (below), which the front end compares with 8 at a frame start and at the apply
   * - ``trig_valid``, ``trig_slot``
     - A trigger took slot ``trig_slot`` (pulse)
   * - ``slot_info[2*CRS_SLOT_W-1:0]``
     - Both slots' fields, layout in ``crs_defs.vh``. VALID, CAPTURING, BANK, GEN, WS and W change in the cycle after the take, the other fields a cycle later, and all are final by ``trig_valid``
   * - ``thr_rd_valid``, ``thr_rd_slot``, ``thr_rd_channel``, ``thr_rsp_data[47:0]``, ``thr_rsp_ue``
     - Read port of the threshold snapshot, data two cycles after the request
   * - ``cnt_trigger``, ``cnt_drop_slot``, ``cnt_retrigger``, ``cnt_cand_expired``
     - Count pulses

The hit test multiplies ``T*T`` (16 bits) by ``ms`` (32 bits) in two stages and compares with ``z*z << 12``. Its stages run in three lanes (``u_hit.g_lane[0]`` to ``g_lane[2]``). Every lane holds the channel, square, threshold factors and product, and sequence number of stages 1 to 3, and the channel, hit bit, sequence number and first-hit window fields of the hit stage, in kept register copies (``crs_copy_reg``) that are loaded every cycle and never written back. Each lane computes its products, its compare and its window fields from its own registers (stage 3 takes the first captured frame and the word's age against it a stage early, for timing), and the lanes meet only at a bitwise majority of the hit stage outputs and of the stage 3 product written to the snapshot. A flip in one lane is therefore outvoted and not counted, and the next word is exact. The frame time of stages 1 to 3 and of the hit stage, and the registered snapshot product ``hit_thr``, reach only the record of the trigger that takes them, so they are single. The count pulses come one cycle after the decision, and the event number adds a count still in flight. Hold-off, coincidence window and P are counted in frames of ``fe_seq``, never in time, so a time load does not disturb them. The P frames after an apply are counted in ``crs_trigger_holdoff`` as their starts reach the hit stage, 25 cycles after the ADC port. A frame whose first word was at the port by the cycle in which the COMMIT write was accepted, or by the cycle of the event that made the boundary, is not counted. Its start reaches the hit stage up to 24 cycles after ``cfg_commit`` (the register file's pulse in the cycle after the COMMIT write is accepted), up to 23 cycles after a CTRL write that clears TRIG_EN cancels the open candidate (two cycles after the write is accepted), and up to 25 cycles after ``slot_free`` stops a capturing slot (a DROP_DESC). A lag counter keeps the latest end of these spans, and at the apply the frame starts up to that end are set to be skipped. A boundary made at the hit stage (an expired candidate, an ended capture, a qualification that takes no slot, the watchdog) comes from a word that was at the port 25 cycles earlier, so a frame start in the apply cycle itself is counted when no span is open. ``settings_hold`` is high for the same span less the 9 cycles from the end of the front end's input line to the hit stage. The slot's window start ``ws`` is a frame sequence number, ``max(t0_seq - P, cap_first_seq)``. A slot is capturing while the current frame is at or before ``ws + W - 1``, and stops capturing on ``wd_fire``. ``freeze_mask`` is for the word in the hit stage, four cycles after ``fe_valid``, whose mean square the front end writes in that same cycle. It shows the candidate and the slots after every earlier word, and a frame start that ends a capture or expires the candidate already clears their part of it. Flags RETRIGGER, WATCHDOG, FRAME_ERR and FE_UE are set in the slot while it is held. TIME_LATE is set on the next trigger after a ``time_late`` pulse. FE_UE is set when the window overlaps the interval from a front-end UE to ``2^(HP_SHIFT+3)`` frames after it. The slot also keeps the bank's ID, class count and tree count taken at the trigger.

Each slot is a ``crs_trigger_slot`` and holds all of its state in ``crs_tmr_word`` instances: the status bits (VALID, CAPTURING, announced, window end, the cycle after the take), the snapshot's pending mask, the flags, the window fields (``ws`` and the moved starts of the age tests, W, GEN, BANK), the record fields (time, P, hit mask, event number, LOWCONF, bank ID, class and tree counts) and the earlier errors found at the take. The status bits, the pending mask and the flags are written every cycle with their next value, the window fields at the take and the record fields a cycle later, so the cycle timing above is unchanged. The vote of a wide word takes about a third of the cycle, and the capture and the flags read ``ws`` through subtractions, so the status bits, the earlier errors and the window fields are voted one bit to a word, and the capture tests the queued event's age in two parts instead of by a full-width subtraction. The pending mask is voted in 4-bit words, the flags in one word and the record fields in 8-bit words. The ``fix`` pulses of both slots and of every other TMR word of the trigger are ORed into ``tmr_fix``, which the register file counts in TMR_FIX.

Frame errors and front-end UEs of frames before the take are kept in ``crs_trigger_history``: the frame of the latest frame error, the end of the latest FE_UE span (``2^(HP_SHIFT+3)`` frames after the UE), and two bits of the open candidate (``window_error_reg``, ``window_ue_reg``) that say whether a frame error or an FE_UE span has met the candidate's window so far. Because P is less than W, the window of a first hit holds the hit's own frame, so every earlier error in it lies at or after the window start and the latest error and span decide. The candidate's bits are set from them at its first hit, and then by every frame error or UE whose frame falls in the candidate's window. A candidate that qualifies after its window has ended (COINC_WINDOW above W - P) is therefore flagged exactly, whatever errors follow its window. At the take the errors are found for both possible window starts, the first hit's and the open candidate's, and the slot sets them in its flags in the next cycle.

The threshold snapshot is one flop array of 16 words of 48 bits per slot (``g_snapshot[0].u_snapshot``, ``g_snapshot[1].u_snapshot``). A taken slot waits for the next word of every channel (its pending mask) and writes that word's threshold product into its own array, so two slots that wait for one channel, after two triggers in one frame, both take the same word. The next word of a channel carries the mean square that the channel's latest update before it left, which is the value in force at the trigger. A watchdog close that leaves a snapshot pending starts the fill: every cycle without a word of the stream, one pending channel (the lowest) is sent down the hit stages with MS_MIN as its mean square, one at a time, until no snapshot is pending. THRESH and MS_MIN are copied from the active set in every cycle without a fill (``fill_thresh_reg``, ``fill_ms_min_reg``) and held while it runs, so the fill uses the settings in force at the close. A slot stops capturing at the close, and a snapshot pending for the fill holds no event boundary, so a commit that waited for the capture is applied in the cycle after the close and the frames after the silence are counted after the apply. Words of the stream still complete pending snapshots during the fill until an apply lands in it. From the apply to the end of the fill (``fill_held_reg``) a word of the stream is sent down the hit stages with the held THRESH and MS_MIN in place of its own, because it is conditioned under the new set, so it writes the fill's product into its channel's pending snapshot and the fill ends even when the stream leaves it no idle cycle. Such a word makes no hit, which costs nothing because triggering waits P frames after the apply. The read port reads the array of ``thr_rd_slot``. A snapshot report is logged with the slot times 16 plus the channel as its address. Reports of the two arrays leave one per cycle, slot 0's first, and a report that cannot leave waits in ``u_report_hold``, one place deep. A report that finds the place taken is counted and pulses ``err_lost``, and the report of a failed control check waits for a cycle without a snapshot report.

Capture buffer
--------------

``crs_capture`` owns the eight ring macros. Each ring word holds four consecutive frames of one channel: sample of frame ``4a + i`` in bits ``14i + 13 : 14i``. Channel ``c`` uses macro ``c >> 1``, word address ``{c[0], a[9:0]}`` with ``a`` the frame sequence number divided by 4, modulo 1,024. Missing channels are filled with their previous sample when a frame closes (``fe_frame_start`` with ``fe_end_mask``). Words are written when their fourth frame is complete. Capture starts with the first frame that starts at the unit's input 21 cycles or more after the rings' init sweep has ended. Words reach the unit 21 cycles after the ADC port, so that frame is the first one whose first word reached the port after the sweep. ``cap_first_seq`` gives that frame. The packer takes the stream five cycles later than the capture start, through the five stages of ``g_decide``, because a word can leave the front end up to four cycles before it is decided (Front end). The first four stages hold both samples of a word. Bit ``d`` of ``fe_take_main`` and ``fe_take_alt`` decides the word that stage ``d`` loads from, and ``fe_take_alt_now`` the one that the last stage loads, so the last stage holds the decided sample and no select sits at the packer's input. The packer reads the last stage's flags, end mask and sequence number from a copy loaded beside it (``pk_flags_reg``, ``pk_mask_reg``, ``pk_group_reg``), which is compared with the voted stage, as ``cap_first_seq_reg`` is. ``cap_ready`` and ``cap_first_seq`` stay on the front end's timing, which the trigger's first window needs, and the packer, the ring writes and the readout's write position follow five cycles behind.

Inputs: ``fe_valid``, ``fe_channel``, ``fe_sample``, ``fe_sample_alt``, ``fe_take_main``, ``fe_take_alt``, ``fe_frame_start``, ``fe_end_mask``, ``fe_seq``, ``wd_fire``, ``trig_valid``, ``trig_slot``, ``slot_info``, ``pay_hwm`` (payload FIFO above high-water), ``sched_idle`` (the lifting schedule has drained), ``feat_ready`` (the feature unit can take a new event), ``dwt_init_busy`` and ``rice_init_busy`` (context init sweeps after reset), ``rice_idle``, ``desc_avail`` (record writer has a free descriptor and RING_EN is set), ``scrub_en``, ``scrub_tick``, ``event_clear``, ``guard_drop``, ``guard_drop_slot`` and ``slot_reserved[1:0]`` (record writer), ``slot_held[1:0]`` and ``slot_oldest`` (trigger). A readout starts only when ``sched_idle``, ``feat_ready`` and ``rice_idle`` are high and neither init sweep runs. ``ev_start``, ``ev_drop``, ``drop_free`` and ``cnt_drop_desc`` are combinational from those inputs and ``desc_avail``. The drop is decided in the first cycle with a queued slot, downstream ready, the slot's first frame written, no readout active and no sample left in the output register. Padded frames repeat the closed frame's sample and count their age by their nominal frame number, and a window padded once stays padded through a second watchdog firing. A slot taken before a watchdog close is pushed only when its threshold snapshot is complete, which the trigger's fill can leave until after the close. The closed frame and whether each slot's window was open at the close are therefore kept, and a slot pushed after the close with its WATCHDOG flag set in ``slot_info`` is padded from that frame in the cycle after its push, so that the push stays off the registered pad comparisons. Outputs (besides the unit error port ``err_valid``, ``err_ue``, ``err_mem``, ``err_addr``):

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Signal
     - Meaning
   * - ``cap_ready``, ``cap_first_seq[31:0]``
     - Rings are being written, from this frame on
   * - ``ring_init_busy``
     - Ring init sweep running
   * - ``ev_start``, ``ev_slot``
     - Readout of the slot starts (pulse, a descriptor is reserved)
   * - ``ev_drop``, ``ev_slot``
     - The slot was dropped for want of a descriptor (pulse)
   * - ``drop_free[1:0]``
     - Slot freed by ``ev_drop`` or by a guard drop, ORed with the record writer's ``slot_free`` at the trigger's input
   * - ``cnt_drop_desc``
     - Count pulse, same cycle as ``ev_drop`` or a guard drop
   * - ``ctl_abort``
     - A readout control check failed (pulse)
   * - ``rd_valid``, ``rd_channel[3:0]``, ``rd_sample[13:0]``, ``rd_frame[10:0]``
     - Readout stream, sample-major, ``rd_frame`` counts from the window's first frame
   * - ``rd_first``, ``rd_last``
     - First and last sample of the window
   * - ``rd_slot``
     - Slot being read
   * - ``rd_ue``
     - The sample's ring word was uncorrectable
   * - ``rd_active``
     - A readout is in progress
   * - ``rd_pause``
     - ``pay_hwm`` under the pause rule, which holds the readout and the lifting schedule's drain

The readout reads each channel's word once per four frames and may read ahead, so that a sample is never delayed by the port. It never reads a word that has not been written, and waits while the writer is behind (an ADC gap). It pauses on ``pay_hwm`` while the pause rule allows: for the event being read, the age of its next unread frame is below ``CRS_AGE_LIMIT`` minus one; for the queued event, the age of its first frame plus the frames still to read in the current event plus ``CRS_DRAIN_MAX`` is below ``CRS_AGE_LIMIT``. Age is the current ``fe_seq`` minus the frame's sequence number. Between two readouts the same rule decides ``rd_pause``, which stops the lifting schedule's drain: the first queued event's age plus ``CRS_DRAIN_MAX`` must stay below ``CRS_AGE_LIMIT``, and with two events queued, also the second one's age plus the first one's W plus ``CRS_DRAIN_MAX``. Past that point the drain runs on and the payload FIFO truncates the event being drained. The drain is the only stage after the readout that pauses on the payload. The feature pass and the coder never wait for it, so ``CRS_DRAIN_MAX`` (128 frames) is left for the drain's 81 frames and for their own cycles after it. The rule is formed for both slots and registered in a TMR word (``u_pause``) every cycle, and the voted queue only picks the slot's result, so the vote stays off the subtractions. After ``wd_fire`` the frames of an open window that were never written are read as each channel's last written sample. For timing, the readout registers its comparisons of the frame being read, the padded frame and the write position a cycle ahead, once for every value that their operands can take next, each beside two inverted copies, and reads the window fields of queued slots from registers loaded every cycle, so no cycle is added. The window fields of a slot must therefore not change while it is queued, and the push reads them as they are.

Readout bound. The readout's run state and the bit that marks its first sample are a TMR word (``u_state``), and so are the valid, first and last bits of the output stage (``u_out``), so a flip cannot lose the start or the end of a window. A count in a TMR word (``u_guard``) starts at ``ev_start`` and counts every cycle in which the readout runs, is not paused by the pause rule and is not waiting for a frame that has not been written (the current channel has no buffered word and its next group is neither written nor padded). When it reaches ``32 * W`` of them, W taken from the slot, the readout ends: it sends one sample with ``rd_last`` and ``rd_ue`` at once, frees its place in the queue and clears its run state. The readout also ends this way in the cycle after its position fails its parity check (Register protection), in the cycle after a start whose registered window fields differ from the slot's voted fields, two cycles after a start whose first frame is already ``CRS_AGE_LIMIT - 1`` frames old, which the pause rule never lets happen and a readout held ahead of it can cause, or two cycles after its next frame has become ``CRS_RING_FRAMES - 32`` (4,064) frames old. Frames shorter than 16 words, such as a run of one-word frames, age the window faster than a running readout reads it, and the ring overwrites a frame about 4,100 frames after it was written. The tests are registered in every cycle for timing, and a padded frame beyond the closed one, whose nominal age is negative, passes the last one. The ending is reported as uncorrectable with memory ID 57, address 0 for the bound, 1 for either check and 2 for either age. Every unit after the readout then ends the event as usual: the schedule drains from the sample with ``rd_last``, the feature unit closes its collect state and flags the vector, and ``rd_ue`` reaches ``coef_ue`` and the record. The sample with ``rd_last`` carries ``rd_first`` too when no sample of the window has left. A readout that pauses and waits only as the rules allow counts ``16 * W`` cycles for its samples and a few hundred more for its ring reads (at most 815 beyond ``16 * W`` in ``capture_s1``, ``capture_hwm`` and ``capture_wrap``), so the bound leaves ``16 * W`` cycles to spare. Paused cycles are not counted, because the pause rule limits them by the frames' age (``CRS_AGE_LIMIT``), and cycles waiting for the writer are not counted, because the ADC may be slow or silent for as long as the watchdog allows, or for ever with WATCHDOG at 0. A readout held by an upset while the ADC is silent and its next frame unwritten is therefore not ended until the ADC or the watchdog writes that frame. At W = 2,048 the bound (65,536 cycles, about 4,096 frames at the nominal rate) is longer than the ring, so a readout held that long ends on the age of its next frame instead. The window of an event queued behind it ages as well, and that event ends at its start on the age test when its first frame is then ``CRS_AGE_LIMIT - 1`` frames old.

Event clear and guard drop. In the cycle after ``event_clear`` the readout is idle: its run state, its first-sample bit, the bound's count and the output stage are cleared in the clear cycle, so no sample of the ended readout leaves after it, and the ended readout's slot leaves the queue. The record writer writes that event's record and frees the slot. Queued slots stay queued, and no readout starts or is dropped in the clear cycle or in the 32 cycles after it (``u_settle``), so that the ring reads of the ended readout have returned. ``guard_drop`` drops slot ``guard_drop_slot`` through the DROP_DESC path: ``drop_free`` frees it and ``cnt_drop_desc`` counts it, and it leaves the queue if it is there. A slot that the queue does not hold is freed all the same, so a slot lost from the queue cannot stay held. A guard drop for a slot whose readout starts in that cycle or runs is ignored, and no other slot starts in a cycle with a guard drop, so that one drop at most is counted per cycle. In the cycle after every clear and every guard drop the queue is formed again, and no readout starts in that cycle: the queue then holds the slots that the trigger holds (``slot_held``), that the record writer has not reserved (``slot_reserved``) and that have been queued and neither started nor dropped, in trigger order (``slot_oldest``), behind the slot being read. The rebuild is a cycle late so that the start decision stays off it. Whether a slot has been queued is kept in a voted bit per slot, set by its ``trig_valid`` and cleared by its start or drop, so the queue is formed again even after a flip of all three copies of one of its words.

Control check (memory ID 39). The capture's control state is voted or carries parity as the register table gives (Register protection). A failed parity check, or the trigger's copy of the first frame that differs from its voted word, is counted in UE and logged with ID 39, one report per failure, at address 0 for the writer's frame and group positions and the trigger's copy of the first frame, 1 for the readout's pads, ring word flags and response lanes, and 2 for the poison table. A readout check fails only while a readout runs. It raises ``ctl_abort`` for one cycle, and the record writer's ``event_clear`` then ends the readout as above, so the event's record is written ABORTED. Further failures are not reported until the clear has come. The writer's positions and the poison table lie before the readout, so the event clear cannot repair them, and their failure raises no ``ctl_abort``. Their check bits and those of the ring writes are kept twice, the second one inverted, so a flip of one check bit alone fails nothing and counts once in TMR_FIX. It flags instead every sample that the readout sends, with ``rd_ue``, from the cycle after the failure until 4,104 frames later (``u_poison.u_suspect``, counted at frame starts). A flip there can misplace, lose or delay only ring writes whose words are written again within 4,096 frames, or make the readout read a frame before it is written. A misplaced write can land in a word of any earlier frame group, so every window read in the span is flagged, not only the windows that overlap the failure. The state is clean again without a clear: the positions are loaded again within four frames, the parity is formed again from them and the copy of the first frame is loaded again in the cycle after the failure, and no ring word holds a misplaced sample after the span.

Lifting schedule and 5/3 engine
-------------------------------

``crs_dwt_sched`` turns the readout stream into the slot sequence of the interface specification's coefficient order. A real frame's slot ``(f, c)`` happens when the readout delivers frame ``f`` of channel ``c``. After the last frame the schedule runs frames ``W`` to ``W + 80`` itself, 16 cycles each, and stops while the capture's ``rd_pause`` is high, which ``crs_top`` connects to the schedule's ``pay_hwm`` input (Capture buffer). Successive slots of one channel are therefore at least 16 cycles apart, and a level never reads a value that its lower level wrote in the same frame, so a datapath latency under 16 cycles needs no bypass. The schedule is drained after ``W + 81`` frames, about 1,300 cycles after the last input.

The drain frame and channel also count the readout's samples, so the schedule takes the frame and channel of every slot from its own count and not from ``rd_frame`` and ``rd_channel``. A readout that ends early sends its last sample with ``rd_last`` and ``rd_ue`` on any channel (Capture buffer). The schedule then cuts the event's window to W', the end of the 32-frame group that holds that sample but at least 256 frames, runs the remaining slots of frames below W' with zero samples, and drains frames W' to W' + 80 as for any event. Both engines therefore end on their usual last coefficients, the last sample's UE flag reaches the event's ``coef_ue`` and ``c97_ue``, and the coder and the feature unit end the event as usual. The zero samples take at most 4,095 slots (a readout ended at its first sample), so the event's last slot comes at most 5,391 slots after its last sample, which keeps it inside the record writer's progress guard.

Schedule output (to both engines): ``slot_valid``, ``slot_channel[3:0]``, ``slot_level[2:0]`` (0 none, 1 to 5), ``slot_sample[13:0]`` and ``slot_has_sample`` (frame below W), ``slot_first`` (first slot of the event), ``slot_last`` (slot ``(W + 80, 15)``), ``slot_w[11:0]``, ``slot_ue``. ``sched_idle`` is high when no event is in the schedule. After an early end W stands for W' in these fields, from the slot of the last sample on.

The drain control (busy and drain flags, drain channel and drain frame) is held in TMR words that are written with their next value every cycle, the frame in three 4-bit words. So are the valid, first and last bits of the slot output (``u_slot_control``), and the window length (``u_w``) is a TMR word written at every readout sample, with W' at the last one. A flipped copy is outvoted and rewritten in the next cycle, and its correction leaves the schedule as ``tmr_fix``, which the register file counts in TMR_FIX. Without the vote, a flipped drain flag would end the drain without ``slot_last`` and leave the schedule busy, which holds the readout, a lost ``slot_last`` would leave both engines in the event, and a flipped window length would move the drain's end and every coefficient of the edge pairs.

``crs_dwt53`` output to the coder, one coefficient per cycle at most, no ready: ``coef_valid``, ``coef_channel[3:0]``, ``coef_band[2:0]``, ``coef_data[15:0]``, ``coef_first``, ``coef_last``, ``coef_ue``. A level-5 step yields two coefficients. At the full readout rate every slot of the 15 frames after a level-5 frame yields one more, so the surplus of up to 16 coefficients drains only in the frame that has no level, and the engine holds its output in a 32-entry queue. Each channel and level keeps its last even and odd input, its last detail and the inputs not yet consumed (one at level 1, two at levels 2, 4 and 5, three at level 3), all 16-bit, in three arrays (level 1, levels 2 and 4, levels 3 and 5), read and rewritten in the slot. A written flag per word, cleared at ``slot_first``, makes a word not yet written in the event read as zero, so the clear takes no cycle.

The words arrive two cycles after the slot. Each word is taken where the engine's own read flag of stage 2 (``s2_read_reg``) shows that it was read, and is zero elsewhere. The arrays' response bits are not used, because their vote in front of the lifting step misses the clock. The predict, the update and the new words are formed in that cycle and written in the next, three cycles after the slot. Each lifting step is one carry-save row and one carry-propagate adder, and the predict is formed doubled (``2 * odd - even - right`` plus the parity of ``even + right``) so that its halving needs no adder of its own. The cycle holds two adders in series.

Control check. The slot level is a TMR word (``u_dwt_sched.u_slot_level``). The other slot fields that steer the level state of both engines (channel, sample flag, W and UE) carry one parity bit (``u_dwt_sched.slot_parity_reg``), formed from their next value and checked in every slot. In the 5/3 engine the level state carries one parity bit per level over that level's ``avail``, ``pairs`` and ``done`` fields (``u_levels.parity_reg``), written with the state at every frame end and first slot and checked in every slot but the first. The parity of a pair count is taken from the stored count and from its increment, which are both ready early, so only the step decision lies in front of the parity bit. The valid bits of the three stages have one parity bit between them (``valid_parity_reg``), checked in every cycle, and the control fields of each stage have one more (``s1_parity_reg`` to ``s3_parity_reg``), checked while the stage is valid. Each staged entry of the output queue has a parity bit over its band, first, last and UE bits (``u_outq.stage_parity_reg``), checked while the entry is at the head. Every parity bit is formed from the value that its registers take next, so a flip fails the check in the cycle that uses it. With these checks ``make synth UNIT=crs_dwt53`` meets 64 MHz with 1.87 ns to spare by its layout estimate, on a path from ``slot_level`` to the stage 1 parity (``s1_parity_reg``), and ``make synth UNIT=crs_dwt_sched`` with 4.86 ns, from ``rd_valid`` through the drain position to the drain frame's TMR copies.

A failed check is reported on the 5/3 engine's error port as uncorrectable with memory ID 47, address 0 for the slot fields and 1 for the engine, so UE is counted and the entry logged, and the unit that found it (``u_dwt_sched`` or ``u_dwt53``) raises ``ctl_abort`` for one cycle. The abort is a TMR word of its unit (``u_abort``), and the report and the UE count take the same voted pulse, so an abort never comes without a count. The schedule has no error port, so its abort also goes to the 5/3 engine (``sched_abort``), which reports and counts it. The engine reports its own failures once per event, because a flipped level bit fails in every slot until the next frame end. An odd number of flipped bits in one parity group is found, an even number is not. The record writer then ends the event and clears the units (Record writer).

The epoch (``u_levels.u_epoch``), the event flags (``u_event``), the UE flags of the three stages (``u_ue_stages``), the report flags of the written-flag checks (``u_stage_report`` and ``u_stage_ce``), the output queue control (``u_outq.u_control``), the UE flag of the coefficient output (``u_outq.u_coef_ue``) and the error queue count (``u_errq.u_count``) are TMR words written every cycle, and their corrections leave the engine as ``tmr_fix``.

Event clear. Both units take ``event_clear``. In the cycle after it the schedule is idle and gives no slot, the 5/3 stages are empty, the level state, the written flags and the event flags are cleared and the output queue is empty. A queue read issued before the clear is dropped when its word returns. The context arrays, the output queue array and the error queue keep their contents, and the written flags make every context read as zero in the next event.

.. list-table::
   :header-rows: 1
   :widths: 38 20 42

   * - Registers
     - Protection
     - Reason and effect of an upset
   * - ``u_dwt_sched.u_busy``, ``u_drain``, ``u_drain_channel``, ``g_drain_frame``, ``u_w``, ``u_slot_control``, ``u_slot_level``
     - TMR
     - A flip would hold the readout, lose the event's first or last slot, move the drain's end or step the wrong level of both engines. It is corrected and changes no output
   * - ``u_dwt53.u_err_count`` (``u_ce_rest``, ``u_ue_rest``, ``u_ce_count``, ``u_ue_count``)
     - TMR words written every cycle
     - A flip would add or lose up to 31 CE or UE counts
   * - ``u_dwt_sched.slot_channel_reg``, ``slot_has_sample_reg``, ``slot_w_reg``, ``slot_ue_reg``
     - Parity with abort (``slot_parity_reg``)
     - A flip would step the wrong channel of both engines for one slot. The event ends flagged
   * - ``u_dwt53.u_levels.avail_reg``, ``pairs_reg``, ``done_reg``
     - Parity per level with abort (``parity_reg``)
     - Wide state of one event, cleared at its first slot. A flip would give wrong or missing coefficients or a burst beyond the output queue. The event ends flagged, and a flip between events is cleared unseen at the next first slot
   * - ``u_dwt53.s1_valid_reg``, ``s2_valid_reg``, ``s3_valid_reg``, ``s3_out_reg``
     - Parity with abort (``valid_parity_reg``)
     - A flip would add or drop a step or an output entry. The event ends flagged. A flip while the stages are empty adds a step, so the clear that follows ends the events that the record writer holds at that time
   * - ``u_dwt53.s1_*_reg``, ``s2_*_reg``, ``s3_*_reg`` except the samples, words, results and UE flags (level and its decodes, channel, finish, out, first pair, push position, first, last, epoch, write enables, context addresses, read flags, band)
     - Parity per stage with abort (``s1_parity_reg`` to ``s3_parity_reg``)
     - A flip would step the wrong level or context, or tag a coefficient with the wrong band, for one slot. The event ends flagged
   * - ``u_dwt53.u_outq.stage0_reg``, ``stage1_reg``, ``stage2_reg`` (band, first, last and UE bits)
     - Parity per entry with abort (``stage_parity_reg``)
     - A flip would add or drop an A5 coefficient, move the event's first or last coefficient or flag or unflag the event. The event ends flagged
   * - ``u_dwt53.u_outq.u_coef_ue`` (UE flag of the coefficient output)
     - TMR
     - A flip would flag a sound event or lose the flag of the event's last coefficient
   * - ``u_dwt53.u_levels.u_epoch``
     - TMR
     - Lives across events. A flip would let a slot of the previous event still in flight mark a context of the new event written, or lose a write
   * - ``u_dwt53.u_event`` (event UE flag, first entry pending, staging failure counted, control failure reported)
     - TMR
     - A flip would drop or invent the event's UE flag or its first coefficient, or repeat or lose a count
   * - ``u_dwt53.u_outq.u_control`` (write and read pointers, first and last positions and flags, read pipeline, staging count, A5 half, response drop, output valid, first and last)
     - TMR
     - Lives across events. A flip would lose an event's framing, replay old entries or hold the queue
   * - ``u_dwt53.u_errq.u_count``
     - TMR
     - A flip would send stale reports or hold real ones
   * - ``u_dwt_sched.u_abort``, ``u_dwt53.u_abort``
     - TMR
     - A flip would end a sound event or lose the abort and count of a failed check
   * - ``u_dwt53.written1_reg`` to ``written35_check_reg``
     - SECDED check
     - Event state (Register protection)
   * - ``u_dwt53.u_ue_stages`` (UE flags of stages 1 to 3)
     - TMR
     - A flip would flag a sound event or lose the flag of an event that read an uncorrectable word
   * - ``u_dwt53.u_stage_report`` (found, UE, extra and lost flags of the written-flag checks), ``u_dwt53.u_stage_ce`` (groups corrected)
     - TMR
     - A flip would add, lose or reclassify a count or a report
   * - ``u_dwt53.u_errq.g_place[*].u_entry`` (``queue_reg``, one word per entry), ``u_dwt53.u_errq.u_port`` (``err_entry_reg``, ``err_valid_reg``, ``err_lost_reg``)
     - TMR words, written every cycle
     - A flip would lose, add or misaddress one log entry or set OVERFLOW without cause
   * - ``u_dwt53.stage_group_reg``
     - None, report data
     - A flip misaddresses one log entry
   * - The parity registers above
     - Part of their group
     - A flip fails the check and ends one event flagged without cause

Data registers are outside the rule. They hold 445 bits, the residual exposure of the two units:

.. list-table::
   :header-rows: 1
   :widths: 70 30

   * - Registers
     - Bits
   * - ``u_dwt_sched.slot_sample_reg``
     - 14
   * - ``u_dwt53.s1_sample_reg``, ``s2_sample_reg``
     - 28
   * - ``u_dwt53.s3_word1_reg``, ``s3_word24_reg``, ``s3_word35_reg`` (context words being written)
     - 240
   * - ``u_dwt53.s3_detail_reg``, ``s3_low_reg``
     - 32
   * - ``u_dwt53.u_outq.stage0_reg`` to ``stage2_reg``, channel, detail and low bits
     - 3 x 36
   * - ``u_dwt53.u_outq.coef_channel_reg``, ``coef_band_reg``, ``coef_data_reg``
     - 23

A flip there changes one sample, one context word or one coefficient, its channel or its band, and with them the coefficients and payload of the event that holds it. Contexts read as zero until they are written in each event, so no later event is affected, and no data register takes part in the slot sequence or in an event's first and last coefficient, so none can hold a unit. ``make test`` runs ``dwt53_ctl_upset`` (a flip in every second event, in each parity group in turn, each at a cycle that checks it, with every report, UE count, abort and clear checked and every event after a clear compared with the reference model), ``dwt53_clear_mid`` (a clear at a random cycle of every second event), and ``dwt53_tmr_words_single`` and ``dwt53_tmr_words_double`` (one or two flipped bits of a copy of each new TMR word).

9/7 engine
----------

``crs_dwt97`` takes the schedule output of ``crs_dwt_sched`` beside ``crs_dwt53``, so both transforms see every readout sample in the same cycle, and it never stalls the schedule. It also takes ``scrub_en``, ``scrub_tick`` and ``event_clear`` and gives ``init_busy``, the unit error port, ``ctl_abort`` and ``tmr_fix``, which ``crs_top`` ORs with the schedule's. The arithmetic is given under Fixed-point formats.

Steps. Each level of each channel keeps a queue of its inputs, as for the 5/3 (level 1 receives ``x[f]`` in slot ``(f, c)`` for ``f < W``, level ``j + 1`` receives the lows of level ``j``). A step of level ``j`` does exactly one of:

* if two inputs are queued, consume them as pair ``m`` (``x[2m]``, ``x[2m+1]``). This completes output pair ``m - 2`` when ``m >= 2``;
* otherwise, once all ``N_j / 2`` pairs are consumed, output the oldest pair not yet output, with the edge rules;
* otherwise nothing.

Output pair ``n`` needs inputs up to ``x[2n+4]``, so the 9/7 lags the 5/3 by one pair per level. In frames below W a slot's step is that of the slot's level. From frame W on, a slot's step is that of the lowest level of its channel that has a step to do, which drains the edge pairs of every window length by frame W + 20, inside the schedule's W + 80. Because every channel gets the same slots, the queue counts, pair counts and edge state of each level are kept once for all channels and updated on the slot of channel 15.

Pipeline. A slot reads the context word of the stepping level and, for a consume step, the level's queue pair (for level 1 the waiting sample and the slot's own sample). The words arrive two cycles after the slot. Each of the four lifting steps then takes four stages: the neighbour sum, the 27 by 16 product in two stages, and the rounding with the add. So ``a``, ``b``, ``d`` and ``s`` are ready 6, 10, 14 and 18 cycles after the slot. The new context word (the consumed pair as ``x_even`` and ``x_odd``, and ``a``, ``b``, ``d``) is written 14 cycles after the slot. The K and 1/K scaling has three stages of its own (the product in two, the roundings in one), and the coefficients, A5 and the low leave 21 cycles after the slot, in the cycle the low is written to the next level's queue. ``c97_done`` leaves 21 cycles after ``slot_last``.

Control pipeline. The valid, step, output and last bits of each of the 21 stages form one four-bit TMR word (``g_pipe[1]`` to ``g_pipe[21]``, ``u_stage``), written every cycle with the stage before it and with zero after ``event_clear``. One or two flipped bits of a word are outvoted in the cycle they appear and corrected in the next, which leaves as ``tmr_fix``, so a flip adds or drops no context write, queue write, coefficient or ``c97_done``, and flags no event.

Control checks. Four groups carry a check bit. The fields of stage 1 get a parity bit formed from their next value (``s1_check_reg``), which moves with them to stage 2 and is checked there, so no check lies behind the step decision, only the parity register. The index, channel, queue slot and event flag fields that ``u_to_write`` and ``u_to_out`` carry to the context write, the queue write and the output keep that parity with them, and are checked where they are used while their stage holds a slot. The event flags and the queue write enables have one parity bit formed from their next value (``flags_check_reg``), and the written flags' counted flag keeps an inverted copy. A failure of any of these checks is reported as uncorrectable with memory ID 47 (``CRS_MEM_CTL_LIFT``) and address 2, and ``ctl_abort`` pulses in the cycle after the flipped register was checked, so the record writer ends the events in flight. The failure is held in a one-bit TMR word (``u_fail``) whose voted value gives both the report and ``ctl_abort``. The report of a failed level check (``u_level_fail``) and the found, UE and unlogged flags of the written-flag checks (``u_flags.u_report`` and ``u_flags.u_unlogged``) are TMR words too, and the corrections of all of them and of the pipeline words leave the engine as ``tmr_fix``. Each flip is found once, because every check bit is formed again from the value the register takes next, or leaves with its stage. With these checks ``make synth UNIT=crs_dwt97`` meets 64 MHz with 0.48 ns to spare by its layout estimate (1.37 ns by ideal clocks), on a path from ``slot_channel`` to a context array read.

Event clear. In the cycle after ``event_clear`` the level state, the four pipelines, the queue write enables, the event flags, the written flags and the counted flag hold their reset values. The contexts, queues and error queue keep their contents, and reports already queued still leave. The level check's report pulse is not cleared.

Level state check. The level state (``stored_reg``, ``pairs_reg``, ``finish_reg``, ``count_reg``, ``head_reg``, ``tail_reg``, ``landed_reg`` and ``half_w_reg``) is formed as a next value in every cycle and registered with one parity bit per level over that level's pairs, finish count, queue count, head, tail and landed flag, and one over ``stored_reg`` and ``half_w_reg`` (``level_parity_reg``, six bits). The registers are checked against them in every cycle. The bits are split by level to keep each parity tree short behind the step decision. A failure is reported on the error port as uncorrectable with memory ID 58 and address 0, through a one-bit TMR word (``u_level_fail``), and a flag held until the next ``c97_done`` (``level_error_reg``) sets ``c97_ue`` there, so the feature unit flags the record. A flip between events therefore flags the next event, although the state is cleared at that event's first slot.

Hazards. A channel's slots are at least 16 cycles apart, so a context write 14 cycles after one slot is seen by the read of the channel's next slot, and no bypass is needed. A low is written 21 cycles after its slot, after the channel's next slot has read, but the step rule never consumes a low in the frame after the one that made it: the first use is two frames later, at least 32 cycles. Each queue is sized so that a push never overwrites a value not yet consumed, so a queue needs no bypass either. Every low that is pushed is also read by a consume step before its word is written again and before the next event's first slot, so no queue write is dead. The bound checker asserts the slot spacing, the queue bounds, this rule and, word by word, that every queue write is read. A level-1 sample is written in its own slot and read by the next frame's slot.

Memories. Each level has a context array of 16 words (IDs ``CRS_MEM_DWT97`` to ``CRS_MEM_DWT97 + 4`` for levels 1 to 5), with the level-1 inputs kept as 14-bit samples. A word not yet written in the event reads as zero through its written flag. The operand stage takes a response where the engine's own read flags of stage 2 show a read, ``s2_context_reg`` for the context arrays and ``s2_fetch_reg`` for the sample array and the queue banks, and not the arrays' response bits, whose vote in front of the first lifting sum misses the clock. The queue memory (``CRS_MEM_DWT97 + 5``) is made of the level-1 sample array and, for levels 2 to 5, an even and an odd bank of 26-bit lows, so that a pair is read in one cycle. The lows of a level form a ring of pair slots, 2 at level 2 and 3 at levels 3 to 5, because the step rule queues at most 4 and 6 values there (found by running the rule for every W from 256 to 2048 in steps of 32). A bank word is at ``slot * 16 + channel``. The error log gives a queue word the address ``level * 128 + bank * 64 + word`` (bank 1 for odd) and a sample word its channel. A queue word is read only after it was written in the event. With check bits the engine holds 22,656 flop bits.

Error port. Reports of one cycle join the port's queue in memory order and at most two wait. A report that finds no place is dropped, and ``err_lost`` pulses once for it, in the next cycle or, after a burst, in one of the following cycles. The counts give at most seven words a cycle and carry a larger burst (all fourteen arrays found by their scrubbers at once) into the following cycles, so that every word is counted.

Output, no ready:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Signal
     - Meaning
   * - ``c97_valid``
     - A detail coefficient of band ``c97_band`` (0 to 4 for D1 to D5)
   * - ``c97_channel[3:0]``, ``c97_band[2:0]``
     - Its channel and band
   * - ``c97_data[15:0]``
     - The coefficient rounded to an integer, signed
   * - ``c97_fine[22:0]``
     - The coefficient with 7 fraction bits, signed
   * - ``a5_valid``, ``a5_data[15:0]``, ``a5_fine[22:0]``
     - The A5 coefficient of the same channel, in the cycle of its D5 coefficient (``a5_fine`` with 8 fraction bits)
   * - ``c97_done``
     - Pulse after the last coefficient of the event
   * - ``c97_ue``
     - With ``c97_done``, the event's slots carried ``slot_ue``, a context, sample or queue word read in the event was uncorrectable, or the control pipelines failed their parity check since the previous ``c97_done``

The coefficients of one (channel, band) come in index order. The interleaving of channels and bands follows the steps and is not part of the interface. ``c97_done`` of an event comes before the first coefficient of the next event. Memory identifiers are ``CRS_MEM_DWT97`` upward.

Rice coder
----------

``crs_rice`` takes the coefficient stream and codes it as the interface specification gives. The 96 contexts hold ``k`` (4 bits), the block sum (21 bits) and the block count (5 bits), and are reset at ``coef_first``. A context read from the array is taken where the coder's own read flag of stage 2 (``s2_read_reg``) shows a read, and not by the array's response bit, whose vote in front of the context update misses the clock. Codes are up to 32 bits, so the packer emits at most one 64-bit word every two cycles. Output to the record writer: ``pay_valid``, ``pay_data[63:0]``, ``pay_last`` (last word of the event, zero-padded), ``pay_ue``, and ``rice_idle``. The first coefficient of an event must come at least three cycles after the last coefficient of the previous event, so that the zero-padded last word keeps the two-cycle spacing. The 5/3 engine meets this, because an event's first coefficient comes three frames after its ``slot_first``. ``crs_dwt53`` and ``crs_rice`` also take ``scrub_en`` and ``scrub_tick`` and give ``init_busy``.

End guard. The coder also takes the schedule's ``slot_first`` and ``slot_last``, and holds in one TMR word (``u_guard``) whether the schedule is between them, whether an event is open (from ``slot_first`` until its ``pay_last`` leaves) and a count of the cycles in which the schedule is outside an event while the coder is not idle. After the last slot the 5/3 engine's pipeline and output queue and the coder's own stages empty within about 50 cycles. When the count reaches 255, because an upset lost the event's last coefficient or left stray bits in the packer, the packer ends the open event with a zero-padded last word and ``pay_ue``, or drops its held bits when no event is open. Either is reported as uncorrectable with memory ID 59, address 0 for an ended event and 1 for dropped bits, and the guard's corrections leave the coder as ``tmr_fix``. The readout starts the next event only once the coder is idle, so stray bits are dropped before they can reach the next event's payload.

Control check. The valid bits of the coder's stages (``s1_valid_reg`` to ``s4_valid_reg`` and ``s4_code_valid_reg``) have one parity bit between them (``valid_parity_reg``), checked in every cycle. The control fields of each stage (context address, first, last, band check, epoch and, in stages 1 and 2, the context read flag) have one parity bit per stage (``s1_parity_reg`` to ``s4_parity_reg``), checked while the stage is valid, and the bypass matches one more (``hit_parity_reg``), checked with stage 2. Each is formed from the value that its registers take next. A failed check is reported as uncorrectable with memory ID 63, address 0, through a waiting place of its own that leaves after the guard's, so UE is counted and the entry logged, and the coder raises ``ctl_abort`` for one cycle, from a TMR word (``u_abort``) whose voted pulse the report and the count take too. The epoch, the staging-counted flag and the waiting places of the flag, packer, guard and control reports (``u_state``), the packer control (``u_pack.u_control``: flush, event open, UE, idle-bad, word valid and last), the UE flags of the four stages (``u_ue_stages``), the report flags (``u_flags_report``, ``u_flags_ce`` and ``u_report``) and the addresses of the waiting reports (``u_hold_addr``) are TMR words written every cycle. ``pay_ue`` is the packer control's voted UE bit. Their corrections are ORed with the guard's into ``tmr_fix``. With these checks ``make synth UNIT=crs_rice`` meets 64 MHz with 2.60 ns to spare by its layout estimate, on a path from the packer's held bits to ``rice_idle``.

Event clear. In the cycle after ``event_clear`` the stages are empty, the written flags are cleared, so every context starts the next event from its reset value, the packer holds no bits and no event, and the guard word is cleared. The context array and the waiting reports are kept.

.. list-table::
   :header-rows: 1
   :widths: 38 20 42

   * - Registers
     - Protection
     - Reason and effect of an upset
   * - ``u_rice.u_guard`` (between the schedule's first and last slot, event open, guard count)
     - TMR
     - A flip would end a sound event or keep a lost end from being ended
   * - ``u_rice.u_err_count`` (``u_ce_rest``, ``u_ue_rest``, ``u_ce_count``, ``u_ue_count``)
     - TMR words written every cycle
     - A flip would add or lose up to 31 CE or UE counts
   * - ``u_rice.u_state`` (epoch, staging failure counted, waiting flag, packer, guard and control reports)
     - TMR
     - The epoch lives across events, and a flip would mix the contexts of two events. A flipped place or flag would lose, repeat or invent a report
   * - ``u_rice.u_pack.u_control`` (flush, event open, UE, idle-bad, word valid and last)
     - TMR
     - A flip would end an event early or late, drop or invent its UE flag, or add, lose or misframe a payload word
   * - ``u_rice.u_abort``
     - TMR
     - A flip would end a sound event or lose the abort and count of a failed check
   * - ``u_rice.s1_valid_reg``, ``s2_valid_reg``, ``s3_valid_reg``, ``s4_valid_reg``, ``s4_code_valid_reg``
     - Parity with abort (``valid_parity_reg``)
     - A flip would add or drop a code or a context write. The event ends flagged. A flip while the stages are empty adds a code, so the clear that follows ends the events that the record writer holds at that time
   * - ``u_rice.s1_addr_reg`` to ``s4_addr_reg``, ``s1_first_reg`` to ``s4_first_reg``, ``s1_last_reg`` to ``s4_last_reg``, ``s1_ok_reg`` to ``s3_ok_reg``, ``s1_epoch_reg`` to ``s4_epoch_reg``, ``s1_read_reg``, ``s2_read_reg``, ``hit3_reg`` to ``hit5_reg``
     - Parity per stage and over the matches (``s1_parity_reg``, ``s2_parity_reg``, ``s3_parity_reg``, ``s4_parity_reg``, ``hit_parity_reg``), with abort
     - A flip would code a coefficient in the wrong context, move the event's end or take a stale context. The event ends flagged
   * - ``u_rice.written_reg``, ``written_check_reg``, ``u_pack.buffer_reg``, ``fill_reg``, ``held_check_reg``
     - SECDED check
     - Event state (Register protection)
   * - ``u_rice.u_ue_stages`` (UE flags of stages 1 to 4)
     - TMR
     - A flip would flag a sound event or lose the flag of an event that read an uncorrectable word
   * - ``u_rice.u_flags_report`` (found, UE and extra flags of the written-flag checks), ``u_flags_ce`` (groups corrected), ``u_report`` (packer and guard found flags, packer UE, the UE bits of the waiting flag and packer reports, lost), ``u_hold_addr`` (addresses of the waiting flag and guard reports)
     - TMR
     - A flip would add, lose or reclassify a count or a report, or misaddress a report that can wait past its event
   * - ``u_rice.flags_group_reg``, ``guard_addr_reg``
     - None, report data
     - Held one cycle. A flip misaddresses one log entry
   * - The parity registers above
     - Part of their group
     - A flip fails the check and ends one event flagged without cause

Data registers are outside the rule. They hold 252 bits:

.. list-table::
   :header-rows: 1
   :widths: 70 30

   * - Registers (below ``u_rice``)
     - Bits
   * - ``s1_value_reg``, ``s2_value_reg``
     - 32
   * - ``s3_ctx_reg``, ``s4_ctx_reg``, ``s5_ctx_reg`` (contexts in the bypass stages)
     - 90
   * - ``s3_escape_reg``, ``s3_value_reg``, ``s3_quotient_reg``, ``s3_length_reg``
     - 28
   * - ``s4_code_reg``, ``s4_length_reg``
     - 38
   * - ``u_pack.pay_data_reg``
     - 64

A flip there changes one code or its length, or a context value and with it the codes of that context, so the payload of the event that holds it decodes wrongly from that point. The event still ends at its own last word, and its contexts read as their reset value in the next event, so no later event is affected, and none can hold the coder. The tests of the 5/3 engine above run the coder behind it, and ``rice_clear_mid`` clears the coder at a random coefficient of every second event.

Feature unit
------------

``crs_feature`` reads the readout stream, the slot's threshold products through the trigger's read port, and the slot information. Per channel it keeps peak, peak frame, first and last frame over threshold, and counts clips. At ``rd_last`` it runs the end-of-event pass, which forms order, spread, hits, rise time and the peak channel and sends the vector once the band energies are final. ``feat_ready`` is low from the first sample of an event until the vector has been sent. The vector is sent as 64 consecutive entries in index order, started only when ``tree_ready`` is high, and ``fv_ue`` is cumulative over the event and final on the entry with ``fv_last``. Output (to the tree engine and the record writer): ``fv_valid``, ``fv_index[5:0]``, ``fv_data[15:0]``, ``fv_slot``, ``fv_last``, ``fv_ue``.

The event state and slot (``u_control``), the send index with its done flag (``u_emit``), the valid bit and index of each of the three send stages (``g_send``), and the valid and last-sample bits of the three sample stages (``g_sample``) are TMR words written every cycle. ``fv_valid``, ``fv_index``, ``fv_slot`` and ``fv_last`` come from the voted values. Their corrections are ORed with those of the band energy wait into ``tmr_fix``. A flipped done flag or an index that skips 63 would otherwise hold this unit and the tree engine's vector load for ever, and a flipped index would write an entry to the wrong place of the tree engine's vector. A lost last-sample bit would hold the collect state.

Band energies. The unit also takes the 9/7 output (``c97_*``, ``a5_*``, ``c97_done``, ``c97_ue``) in ``crs_feature_energy``. Each ``fine`` value is split into its energy lanes, squared exactly, rounded to its band's accumulator format (see Fixed-point formats) and added into the accumulator of its (channel, band), 96 accumulators of 48 bits in one SECDED array per band (``CRS_MEM_ENERGY`` plus the band). Detail and A5 coefficients have a pipeline each, so the A5 coefficient that comes beside D5 is taken in the same cycle and the unit never holds the engine back. A pipeline has six stages: the ``fine`` value in packed lanes, lane products, the rounded 32-bit sum, the registered accumulator word, the low half of the 48-bit add, and its high half with the registered carry. The accumulator is read in the cycle after the coefficient arrives and written five cycles later, so two updates of one accumulator must be at least six cycles apart. The schedule spaces them 16 cycles apart, and the bound checker asserts that no update meets an update of the same accumulator in the pipeline. A written flag per accumulator, cleared at the first sample of the event, makes an accumulator not yet written read as zero, and such a word is not read at all.

The end-of-event pass starts when both ``rd_last`` and ``c97_done`` of the event have been seen and the pipelines are empty. It reads channel ``k`` of all six arrays in its ``k``-th cycle, registers each response and sums each band over the 16 channels, registers each band sum in turn, shifted left by its alignment, and adds the six into ``E_total`` one per cycle, and sends ``E_total`` and the six band sums through a five-stage logarithm pipeline (operand, leading one within each byte, leading byte, the 8 bits below the leading one, table). Entries 56 to 62 are final 41 cycles after the pass starts. The vector is sent only after that, and an uncorrectable accumulator word or ``c97_ue`` makes ``fv_ue`` high. Each of these sums adds a low half and, a cycle later, the high half with the registered carry, so the pass reads for 20 cycles and totals for 8. The band sums, the total and the logarithm pipeline are placed in ``crs_feature_energy_ratio`` (instance ``u_ratio``), which takes the array responses and the pass state and returns the entries. ``rtl/crs_log2_table.v`` is generated by ``scripts/gen_log2_table.py``.

Bounded wait. The unit also takes ``slot_last`` from the schedule. ``c97_done`` is that slot delayed through the 9/7 engine's control pipeline, 21 cycles, and the energies are final about 70 cycles after ``slot_last``. A wait counter starts at ``slot_last`` and counts every cycle until the energies are final. When they are not final 256 cycles after ``slot_last``, the unit ends the pass: the energies are marked final, entries 56 to 62 are cleared, ``energy_ue`` is set, and one uncorrectable report is counted and logged with ID ``CRS_MEM_FEATURE_TIMEOUT`` (56) and address 0. The vector is then sent as usual, so the record is flagged WINDOW_UE and unclassified, and the readout goes on to the next event. ``c97_done`` and ``c97_ue`` are taken only between the event's ``slot_last`` and its time-out, and the next event's first sample clears the wait, so a late ``c97_done`` of an abandoned event is ignored unless it comes after the next event's own ``slot_last``, at least one window and the drain later. The 9/7 engine needs no change, because it clears its level state, written flags and event flag at the next event's first slot, and its coefficients of an event end with ``c97_done``, so none is left in it 256 cycles after ``slot_last``. The wait flag and counter are one TMR word (``u_wait``), whose corrections the unit gives as ``tmr_fix`` to TMR_FIX, so one flip cannot stop the wait. The bound covers a ``c97_done`` lost in the engine's output pipeline, a flip of ``done_seen_reg``, ``samples_seen_reg`` or the pass state (the unused encodings included), and a log pipeline index that never reaches the last entry. An upset of the engine's step state shifts coefficients but cannot hold back ``c97_done``. The bound is well above the 70 cycles, so a retimed engine output stays inside it.

The unit's seven arrays (channel state and the six accumulators), the check of the written flags and the time-out report through one queue of two entries, in that order, which raises ``err_lost`` for a report it cannot hold. The counts take every word that the seven arrays and the check of the written flags find, and the time-out. These are up to nine in one cycle, so the rest is carried into the next cycles, as in the 9/7 engine.

Control checks. The sample pipeline's channel, fresh-frame and error fields, the event's error flag and ``fv_ue`` share one parity bit (``u_feature.check_reg``). The band energy's pass state and counter, its seen, error and counted flags, and the valid, read, error, channel and band fields of both accumulate pipelines share another (``u_energy.check_reg``), and the valid, read, error and index bits of the ratio pipeline a third (``u_energy.u_ratio.check_reg``). Each is formed every cycle from the values the registers take next and checked in every cycle, so a flip is found once. The readout's error bit, and the 9/7 output's channel and band with the written flag they select, enter the first stage only with their valid and are 0 otherwise. Those inputs are undefined between samples, and after a reset from unknown values a check over them would abort at once. A failure is reported as uncorrectable with memory ID 61 (``CRS_MEM_CTL_FEATURE``), address 0 for the feature unit and 1 for the band energy, and ``ctl_abort`` pulses in the next cycle. Both take the failure flags from one TMR word (``u_fail``), so an abort never comes without its count. In the cycle after ``event_clear`` the event, send and sample control words, the error flags, ``fv_ue``, the written flags, the pass state, the wait and every pipeline valid bit hold their reset values, so the unit is idle and ``feat_ready`` is high once the arrays' init sweep is over. The arrays and the error queue keep their contents.

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - Registers (below ``u_feature``)
     - Protection
     - Reason and effect of an upset
   * - ``u_control``, ``u_emit``, ``g_send``, ``g_sample``, ``u_energy.u_wait``, ``u_fail`` (failures of the checks)
     - TMR word
     - A flip could hold this unit and the tree engine's vector load, or the collect state, for ever
   * - ``u_err_count`` (``u_ce_rest``, ``u_ue_rest``, ``u_ce_count``, ``u_ue_count``)
     - TMR words written every cycle
     - A flip would add or lose up to 31 CE or UE counts
   * - ``s1_channel_reg``, ``s1_fresh_reg``, ``s1_ue_reg``, ``s2_channel_reg``, ``s2_fresh_reg``, ``s2_ue_reg``, ``s3_channel_reg``, ``event_ue_reg``, ``fv_ue_reg``
     - Parity (``check_reg``), control check with abort
     - A flip updates the wrong channel's state word, restarts or keeps a channel's state, or loses or raises the event's ``fv_ue``
   * - ``u_energy.pass_state_reg``, ``pass_count_reg``, ``samples_seen_reg``, ``done_seen_reg``, ``event_ue_reg``, ``flag_ue_counted_reg``, ``s1_valid_reg`` to ``s6_valid_reg``, ``s1_read_reg`` to ``s3_read_reg``, ``s4_ue_reg``, ``s1_channel_reg`` to ``s6_channel_reg``, ``s1_band_reg`` to ``s6_band_reg``
     - Parity (``check_reg``), control check with abort
     - A flip skips or repeats pass reads, ends the pass early, or adds, drops or misplaces an accumulator update
   * - ``u_energy.u_ratio.q1_read_reg``, ``q2_read_reg``, ``p3_read_reg``, ``p4_read_reg``, ``p3_ue_reg``, ``t1_valid_reg``, ``t2_valid_reg``, ``g0_valid_reg`` to ``g4_valid_reg``, ``g0_index_reg`` to ``g4_index_reg``
     - Parity (``check_reg``), control check with abort
     - A flip adds or drops a band response or a total step, or writes a logarithm to the wrong entry
   * - ``u_energy.written_reg``, ``written_check_reg``
     - SECDED check
     - Event state (Register protection)
   * - ``u_energy.u_timeout`` (time-out report), ``u_energy.u_flag_report`` (found and UE flags of the written-flag checks), ``u_energy.u_flag_unlogged`` (groups counted and not logged)
     - TMR word
     - A flip would add, lose or reclassify a count or a report
   * - ``u_energy.flag_report_addr_reg``
     - None
     - Reports and counts only. A flip can misaddress one report
   * - ``u_errq.u_count`` (reports waiting in the unit's error queue)
     - TMR word, written every cycle
     - A flipped count would send stale entries or hold real ones
   * - ``u_errq.g_place[*].u_entry`` (``queue_reg``, one word per entry), ``u_errq.u_port`` (``err_entry_reg``, ``err_valid_reg``)
     - TMR words, written every cycle
     - A flip would misaddress, add or lose one log entry. The lost pulse is formed from the voted count in its own cycle
   * - Data: ``s1_sample_reg``, ``s1_frame_reg``, ``s2_magnitude_reg``, ``s2_square_reg``, ``s2_frame_reg``, ``s2_rail_reg``, ``s3_state_reg``, ``fv_data_reg`` (155 bits), the aggregates over channels (``hits_reg``, ``arrival_min_reg``, ``arrival_max_reg``, ``clip_sum_reg``, ``best_*_reg``, ``order_*_reg``, 148 bits), the accumulate pipelines' lanes, products, sums and words (``u_energy.s1_lanes_reg``, ``s2_cross_reg``, ``s2_low_square_reg``, ``s2_high_square_reg``, ``s3_high_square_reg``, ``s3_sum_reg``, ``s4_high_square_reg``, ``s4_old_reg``, ``s4_sum_reg``, ``s5_carry_reg``, ``s5_low_reg``, ``s5_old_high_reg``, ``s5_square_high_reg``, ``s5_sum_high_reg``, ``s6_acc_reg``, 850 bits) and the ratio pipeline's responses, band sums, total, logarithm stages and entries (``u_energy.u_ratio.p3_data_reg``, ``band_low_reg``, ``band_high_reg``, ``band_high_addend_reg``, ``band_carry_reg``, ``total_low_reg``, ``total_high_reg``, ``total_carry_reg``, ``t1_addend_reg``, ``t2_addend_high_reg``, ``g0_value_reg``, ``g1_value_reg``, ``g1_any_reg``, ``g1_position_reg``, ``g2_value_reg``, ``g2_lead_reg``, ``g2_zero_reg``, ``g3_lead_reg``, ``g3_fraction_reg``, ``g3_zero_reg``, ``g4_log_reg``, ``entries_reg``, 1,258 bits)
     - None
     - A flip changes feature values of the event in flight. The channel state starts from an empty word at each event's first frame, the aggregates restart at every wait state, the accumulators are read only after they were written in the event and the entries are all written again by every pass, so no later event is changed. None of them decides a state, so no flip there holds the unit

Tree engine
-----------

``crs_tree`` holds the feature vector (64 x 16, written from the ``fv_*`` stream), two banks of four macros (node ``n`` in macro ``n[12:11]`` of its bank, address ``n[10:0]``), and two root tables. Four walkers take trees in turn and share the bank's read port, one node read per cycle. Each leaf's score is added to its class in one adder, so all scores are exact. At ``fv_last`` the engine reads the slot's bank, tree count and class count from ``slot_info``. Outputs: ``tree_ready`` (can take a vector), ``res_valid`` (pulse), ``res_slot``, ``res_class[3:0]``, ``res_margin[23:0]``, ``res_scores[8*24-1:0]``, ``res_flags[7:0]`` (descriptor flag bits 0 to 7 that the engine decides), ``bank_bad_set[1:0]``, ``bank_init_busy[1:0]``. Inputs include ``bank_clear[1:0]``, ``bank_bad[1:0]`` (the register file's BAD flags, sampled for the slot's bank at ``fv_last``) and the bank window port. 64 trees of depth 8 take about 600 cycles.

The engine's state and rank index, and the walker's run flag and root index, are TMR words written every cycle, or at each root read for the root index. The slot, bank, class count and tree count taken at ``fv_last`` are TMR words written there. A root index flipped above the tree count would never finish the walk, and a class count flipped to 0 or above 8 would never finish the ranking, so both would hold ``tree_ready`` low. Corrections leave the engine as ``tmr_fix`` to TMR_FIX. The class count is kept in 2 to 8 as it is taken from the slot information, so with the vote no range check is needed.

The two stages that time a bank window response (valid, bank, root table and write bits, ``u_window_first`` and ``u_window_second``), the bad-bank pulses (``u_bad_set``) and the waits of the error reports (``u_report_wait``) are TMR words too, each written every cycle. A lost response would hold the register file's bank window until reset, and a lost bad-bank pulse would leave a bank with an uncorrectable word selectable, so parity with an abort could not repair them. The response data and UE are selected by the voted second stage. With these words ``make synth UNIT=crs_tree`` meets 64 MHz with 0.24 ns to spare by its layout estimate, on a path from ``bank_req_bank`` to a node macro's write-back address that the words do not touch. The same unit had 0.15 ns before. ``tree_window_single`` and ``tree_window_double`` flip one bit, or two bits in one or two copies, of these words every few cycles through a whole run with window traffic, also while a request is in a stage, a bad-bank pulse leaves or a report waits, and check every window response against the model, BAD against the uncorrectable words that the test planted, and one TMR_FIX pulse per flip.

Control checks. The event flags (``fe_ue_reg``, ``no_bank_reg``, ``malformed_reg``, ``bank_ue_reg``, ``window_ue_reg``) with the LOWCONF value, the ranking's best and second scores with the best class, and the result registers each have one parity bit (``check_reg``). In the walkers every context has one, every root FIFO entry has one, and the phase, continuation bits, root FIFO pointers and count, the root and node read pipelines and the leaf and error pulses share one. Each bit is formed every cycle from the value the registers take next, or for an entry or a context that is not loaded from its own value, and the registers are checked in every cycle, a walker context only while its walker continues. A failure is reported as uncorrectable with memory ID 62 (``CRS_MEM_CTL_TREE``), address 0 for the engine and 1 for the walkers, and ``ctl_abort`` pulses in the next cycle. In the cycle after ``event_clear`` the state, rank index, slot fields, tree count, run flag, root index, phase, pipelines, root FIFO pointers, event flags, scores, ranking and result hold their reset values, so ``tree_ready`` is high unless a sweep runs. Vector entries that come in the cycle of ``event_clear`` or the next one belong to the cleared event and are not taken (``clear_hold_reg``). The feature vector, banks, root tables and error holding places keep their contents. The check failures are held in one TMR word (``u_fail``), and the report and ``ctl_abort`` both take its voted value.

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - Registers (below ``u_tree``)
     - Protection
     - Reason and effect of an upset
   * - ``u_state``, ``u_rank_index``, ``u_slot_fields``, ``u_trees``, ``u_walker.u_active``, ``u_walker.u_root_index``
     - TMR word
     - A flip could stop the walk or the ranking and hold ``tree_ready`` low for ever
   * - ``u_fail`` (failures of the engine's and the walkers' checks)
     - TMR word
     - The report and ``ctl_abort`` take the voted flags, so an abort never comes without its count
   * - ``u_err_count`` (``u_ce_rest``, ``u_ue_rest``, ``u_ce_count``, ``u_ue_count``)
     - TMR words written every cycle
     - A flip would add or lose up to 31 CE or UE counts
   * - ``lowconf_reg``, ``fe_ue_reg``, ``no_bank_reg``, ``malformed_reg``, ``bank_ue_reg``, ``window_ue_reg``, ``best_reg``, ``second_reg``, ``best_class_reg``, ``res_valid_reg``, ``res_class_reg``, ``res_margin_reg``, ``res_flags_reg``, ``clear_hold_reg``
     - Parity (``check_reg``, one bit each for the flags, the ranking and the result), control check with abort. ``res_valid`` is held low in a cycle whose result parity fails and in the cycle of ``ctl_abort``
     - A flip loses or raises a flag, changes the class or margin, or adds or drops a result. The record writer takes a result in the cycle it is given and clears two cycles after the failure is found, so a flipped result given before the clear would make its event complete and be written unflagged. Holding it back leaves the event to the clear, which ends it ABORTED
   * - ``u_walker.phase_reg``, ``cont_reg``, ``r1_valid_reg``, ``r2_valid_reg``, ``root_head_reg``, ``root_tail_reg``, ``root_count_reg``, ``root_fifo_reg``, ``a1_*_reg``, ``a2_*_reg``, ``leaf_valid_reg``, ``leaf_class_reg``, ``malformed_reg``, ``bank_ue_reg``, ``window_ue_reg``, ``depth_reg``, ``threshold_reg``, ``left_reg``, ``right_reg``
     - Parity (``context_parity_reg`` per walker, ``root_parity_reg`` per root FIFO entry, ``pipe_parity_reg`` over the rest), control check with abort
     - A flip walks the wrong path, takes a root twice or never, or adds, drops or misplaces a leaf score
   * - ``u_window_first``, ``u_window_second`` (bank window stages), ``u_bad_set`` (bad-bank pulses), ``u_report_wait`` (error reports waiting)
     - TMR word
     - A flip could lose or add a window response, which holds the register file's bank window until reset, lose or add a bad-bank pulse, which leaves a bank with an uncorrectable word usable or marks a sound bank bad, or lose or repeat a report
   * - ``g_hold[*].u_report`` (``hold_ue_reg``, ``hold_addr_reg``, one 12-bit word per source)
     - TMR words, written when a report arrives
     - A report waits in its place until the port takes it. A flip would misaddress it or change its UE bit
   * - ``u_port`` (``err_valid_reg``, ``err_lost_reg``, ``err_ue_reg``, ``err_mem_reg``, ``err_addr_reg``, 20 bits)
     - TMR word, written every cycle
     - A flip would add, lose or misaddress one log entry or set OVERFLOW without cause
   * - Data: ``score_reg`` (192 bits) and ``u_walker.leaf_score_reg`` (16 bits)
     - None
     - A flip changes the class scores, and so the class, margin and LOW_CONF of the event in flight. The scores are cleared at every vector end and the record writer takes its own copy with the result, so a flipped score changes only its own event, and it decides no state, so it holds nothing

Record writer
-------------

``crs_record`` inputs: ``ev_start``, ``ev_slot``, ``slot_info``, the ``pay_*`` stream, the ``fv_*`` stream (indices 0 to 63 in order), the tree result (``res_flags`` bits 1:0 are ignored), ``instance_id``, ``ctrl_ring_en``, ``desc_base[31:0]``, ``desc_count[3:0]``, ``desc_cons[15:0]``, ``pay_base[31:0]``, ``pay_pages[15:0]``, ``pay_cons[31:0]``, ``scrub_en``, ``scrub_tick``, the guard inputs of the table below, the AXI4 write response. Outputs: ``desc_avail``, ``pay_hwm``, ``slot_free[1:0]`` (pulse when a slot's record is written or dropped for a descriptor error), ``desc_prod[15:0]``, ``pay_prod[31:0]``, ``ring_busy`` (a descriptor is reserved), ``cnt_record``, ``cnt_drop_desc_err``, ``cnt_truncated``, ``cnt_payload_err``, ``axi_err_valid``, ``axi_err_addr``, ``axi_err_info``, and the AXI4 write master. The unit owns DESC_PROD, PAY_PROD, the payload write pointer, the event's payload start, each slot's payload start and end, the reservation count and the registered descriptor room, each in a ``crs_tmr_word``, and ORs their ``fix`` pulses into ``tmr_fix``, which the register file counts in TMR_FIX. It sets UNCLASSIFIED and class 15 when ``pay_ue`` was seen. Its error queue keeps a count of waiting reports per memory (up to 63 of each kind) and forwards them uncorrectable first, each with the memory's latest address. Reports of its registers with check bits wait behind the memory reports in the same way, with the latest address of each kind. Errors in descriptor buffer words that never reach memory (1, 2, 5, 26 to 31) are reported but do not flag a record. A descriptor skid entry found uncorrectable flags the record whatever its index, because the index may hold the flipped bits, and its report gives the index as stored. The descriptor skid selects its head entry by a one-hot copy of the next head position (``skid_pick_reg``), because the vote of the head position, the entry select, the decoder, the descriptor word and the W check bits do not fit one cycle at 64 MHz. The copy is compared with the voted head position in every cycle, and a cycle in which they differ offers no descriptor word to the AXI writer. A descriptor buffer per slot collects the fields as they arrive. The payload FIFO holds 64 words and raises ``pay_hwm`` above 40. A descriptor is sent only when the event is classified and every payload response of the event has arrived. A ``pay_*`` word that finds the FIFO full truncates the event.

The descriptor room is registered before it reaches ``desc_avail``, because the votes of DESC_PROD and DESC_CONS, the room sum and the capture's drop decision do not fit one cycle at 64 MHz. Its register is a one-bit TMR word (``u_record.u_desc_room``) written every cycle, because a flipped room could start an event without a free descriptor, so that the record would overwrite one that software has not consumed. A flipped copy is outvoted and counted in TMR_FIX. RING_EN and the init sweeps still act in their own cycle. The registered room is that of the previous cycle. A DESC_PROD step frees a reservation at the same edge and leaves the room unchanged, and a DESC_CONS write only adds room, so the previous cycle's room is never larger than the present one except by a reservation made in that cycle. The capture never starts two events in consecutive cycles, because ``ev_start`` sets its readout active until the last sample of the window has left, so no descriptor is overbooked. The record checker asserts this spacing. A DESC_CONS write reaches ``desc_avail`` in the second cycle after the write.

``crs_record_plan`` holds the payload side: the FIFO input, the burst planner, the ring offset and the TMR words PAY_PROD, payload offset and payload start. When the last burst of an event has been planned it registers the event's payload start and end with their check bits. A cycle later it forms the length into three copies, and in the next cycle it encodes them into the length register with its check bits. The length is formed from the start and end as stored, because a decoder before the subtraction leaves no margin at 64 MHz, and the subtraction and the encoder do not fit one cycle either. When the check corrects the start or end, it is written back and the length is formed again in the next cycle, so a correction there costs one cycle. When the three copies disagree in the encode cycle, the length is formed again from the start and end, and the correction is counted at the write of start and length. This also undoes the same bit flipped in two copies, which a vote would take. When the copies disagree again, the bitwise majority is encoded, so that a stuck copy cannot hold the planner. The copies are ``crs_copy_reg`` instances, whose hierarchy synthesis keeps so that the equal registers are not merged into one. The same bit flipped in all three copies within one cycle, or in two copies at both encodes, passes unseen. The descriptor buffer writes the corrected start and length from there.

The planner also keeps each slot's payload start and end in TMR words (``u_record.u_plan.g_span[0]`` and ``[1]``, ``u_start`` and ``u_end``), written from the voted payload start and PAY_PROD in the cycle the plan ends and held until the slot's next plan ends. PAY_PROD cannot move between the event's last burst and that cycle, so these are the exact start and end. ``span_pick_reg`` registers the head slot's voted start and end every cycle, and ``span_word_reg`` registers the start and the end minus the start from it, because the vote and the subtraction do not fit one cycle. Word 4 of the head leaves at least 32 cycles after the head moves or its span words are written, because the check pass reads every word first. When the descriptor streams, the word that leaves at stream position 4 of a full descriptor is always replaced by ``span_word_reg``, so that the skid entry's decoder stays off the W data path. The position is the sequencer's own count, because the index of an uncorrectable skid entry may hold the flipped bits. An uncorrectable start, end or length in the planner, an uncorrectable word 4 in the descriptor buffer at the check pass or while it streams, and an uncorrectable word 4 skid entry are thus all written as exact values in a flagged record, which the interface specification promises to software (Records). The stored word 4 is still checked on its way, so a single flip there is counted in CE and logged with memory ID 53, and an uncorrectable one flags the record. Each burst is decided a cycle before it is requested, because the planner's vote, the available count, the room check and the request's fan-out do not fit one cycle at 64 MHz. The decision is one TMR word written every cycle (``u_plan.u_burst_word``: payload burst, discard, failed room check, page end, beats, and the plan's end per slot), and it is dropped when a burst is taken in the cycle it is made, since only a taken burst shrinks the available count or the room. The room check of a payload burst is therefore made with PAY_CONS of the cycle before its request. The plan's end is also taken a cycle after it is found, because its enables reach every span and payload length register. The page limit, the next page and the burst address are registered from the ring offset, so no burst is decided in the cycle after a payload burst. The free ring space is registered from PAY_PROD and PAY_CONS in two steps, so no payload burst is decided in the two cycles after a payload burst or after PAY_CONS moves, and a payload burst is requested four cycles after the previous one at the earliest. The offset rebuild writes its registered remainder in a step of its own after the 20 restoring steps, which divide by a copy of the voted ring size. ``crs_record_errq`` is the error queue. The sequencer, the reservation and DESC_PROD stay in ``crs_record``.

Every register of the record writer is listed below with its protection. Names are below ``u_record``. The registers with check bits and the length copies are described under Register protection. "None" means that an upset there is neither corrected nor counted, with the effect given.

.. list-table::
   :header-rows: 1
   :widths: 34 16 50

   * - Registers
     - Protection
     - Reason and effect of an upset
   * - ``u_reservation`` (reserved slots and head), ``u_desc_prod``, ``u_desc_room``, ``u_plan.u_pay_prod``, ``u_plan.u_pay_offset``, ``u_plan.u_plan_start``, ``u_plan.g_span[*].u_start``, ``u_plan.g_span[*].u_end``
     - TMR word
     - Live across events, and software's ring indices and every record's start and length follow from them
   * - ``u_pay_fifo.u_ring_word`` (FIFO write and read pointers and count), ``u_pay_fifo.u_skid_word`` (reads in flight, skid count, head and tail)
     - TMR word
     - Live across events. A lost step would misplace every later payload word or stop the stream
   * - ``u_pay_fifo.u_skid_ue_word`` (the uncorrectable mark of each skid entry)
     - TMR word
     - Written with each read response and read as the entry leaves. A flip would flag a payload word that its check bits leave exact, or clear the flag of an uncorrectable one
   * - ``u_desc_buf.u_send_word`` (send state, slot, issue and response counts, last word, check pass result), ``u_desc_buf.u_skid_word`` (reads in flight, skid count, head, tail and stream index)
     - TMR word
     - The send state could stop the writer, and the skid positions live across descriptors. The response count also places word 4 of a flagged record
   * - ``u_desc_buf.skid_pick_reg`` (the descriptor skid's next head position, one-hot)
     - Compared with the voted head position
     - Formed again every cycle from the skid word. A flip that selects another entry holds the descriptor word for that cycle
   * - ``u_plan.info_start_reg``, ``info_end_reg``, ``info_length_reg``, ``info_check_reg``, ``u_pay_fifo.skid_data``, ``skid_check``, ``u_desc_buf.skid_data``, ``skid_index``, ``skid_check``, ``fv_word_reg``, ``fv_check_reg``, ``res_hold_*`` fields and checks
     - SECDED
     - Event data (Register protection)
   * - ``u_plan.g_length_copy[*]``
     - Three compared copies
     - One cycle of the length (Register protection)
   * - ``u_plan.u_plan_word`` (``push_ptr_reg``, ``end_ptr_reg``, ``end_head_reg``, ``end_tail_reg``, ``plan_state_reg``, ``plan_slot_reg``, ``plan_ptr_reg``, and the counting flags ``info_fixed_reg``, ``info_end_ue_reg``, ``length_again_reg``), ``u_plan.u_slot_word`` (``in_done_reg``, ``in_trunc_reg``, ``trunc_reg``, ``plan_done_reg``, ``bursts_reg``), ``u_plan.u_offset_word`` (the offset rebuild's ``offset_valid_reg``, ``offset_busy_reg``, ``offset_pages_reg``, ``offset_step_reg``), ``u_plan.u_burst_word`` (the burst decided for the next cycle and the plan's end)
     - TMR word, written every cycle
     - Live across events or sequence the slot's record, and no clear could rebuild them. The burst counts hold an ended record until every payload response is in
   * - ``u_plan.offset_quotient_reg``, ``offset_rem_reg``
     - Parity (``offset_parity_reg``), formed from the next value
     - A vote in front of the restoring step does not fit 64 MHz. A failed check during a rebuild starts the rebuild again from PAY_PROD before the offset is written, and is counted in TMR_FIX
   * - ``u_plan.offset_divisor_reg`` (the ring size that the restoring step divides by)
     - Compared with the voted ring size in every cycle of a rebuild, and a difference starts the rebuild again as a failed check of the remainder does
     - A copy loaded every cycle with the value that ``u_plan.u_offset_word`` takes, because a vote in front of the restoring step does not fit 64 MHz. A flip outside a rebuild is overwritten in the next cycle and is not counted
   * - ``u_flag_word`` (``res_done_reg``, ``fv_done_reg``, ``payload_err_reg``, ``window_ue_reg``, the ended flags ``aborted_reg`` and the feature word counts ``fv_words_reg``), ``u_desc_word`` (``desc_state_reg``, ``desc_resp_count_reg``, ``desc_error_reg``, ``desc_flagged_reg``), ``u_desc_buf.u_hold_word`` (``res_hold_valid_reg``, ``res_hold_slot_reg``, ``res_hold_step_reg``, ``res_counted_reg``)
     - TMR word, written every cycle
     - Sequence the record, decide what an ended record carries, and are all a clear would rely on, so parity with an abort would not leave them clean
   * - ``u_guard_word``, ``u_clear_word``
     - TMR word, written every cycle
     - A flipped clear would end events without a count, and a flipped guard could fire early or never
   * - ``u_axi_writer.u_aw_word`` (``awvalid_reg``, ``awaddr_reg``, ``awlen_reg``), ``u_queue_word`` (``outstanding_reg``, W queue head, tail and count, B queue head and tail), ``u_w_word`` (``w_active_reg``, ``w_kind_reg``, ``w_left_reg``, ``w_slot_reg``, ``wvalid_reg``, ``wlast_reg``), each W queue entry ``g_wq[*].u_entry`` (kind, beats, slot) and each B queue entry ``g_bq[*].u_entry`` (descriptor bit, slot)
     - TMR word
     - Live across bursts and events. A lost beat or response would stop the interconnect or the writer. The address is voted because a flip while AWREADY is low would write outside the rings
   * - ``u_plan.span_pick_reg``, ``u_plan.span_word_reg``
     - Parity per stage (``span_pick_parity_reg``, ``span_word_parity_reg``), formed from the next value
     - Formed again every cycle from the span words. A stage that fails its check holds word 4 until both stages are clean (at most two cycles) and is counted in TMR_FIX, so a flagged record's start and length stay exact. Two flips in one stage in one cycle pass unseen
   * - ``u_plan.settle_reg``, ``room_settle_reg``, ``burst_cap_reg``, ``page_fill_reg``, ``used_low_reg``, ``used_high_reg``, ``cons_used_reg``, ``room_left_reg``, ``cons_room_reg`` (132 bits)
     - Parity (``u_plan.decide_parity_reg``, four bits), formed from the next value, control check with abort while a plan runs
     - Formed again every cycle from PAY_PROD, PAY_CONS and the ring offset, and read only by the burst decision. A flip could decide a burst past the page end or the freed space, or too soon after a burst. A failed check drops that cycle's decision and the next two, because a flipped used space reaches the registered room a cycle later
   * - ``u_plan.plan_addr_reg``, ``page_next_reg``, ``last_page_reg``, ``prod_high_next_reg`` (73 bits)
     - Parity (``u_plan.burst_parity_reg``, three bits), formed from the next value, control check with abort while a plan runs
     - Formed again every cycle from the ring offset and PAY_PROD, and read only by a payload burst's request. A flip could write the burst to the wrong address or step PAY_PROD or the ring offset wrongly. A failed check holds the request for that cycle, so the burst leaves with the values formed again
   * - ``desc_entry_reg`` (16 bits), ``desc_base_reg`` (24 bits), ``desc_addr_reg`` (32 bits)
     - Parity per register (``desc_entry_parity_reg``, ``desc_base_parity_reg``, ``desc_addr_parity_reg``), formed from the next value, control check without abort
     - Formed again every cycle, the ring entry from DESC_COUNT and DESC_PROD, the base from DESC_BASE bits 31 to 8, and the address from the base and the entry a cycle later, because the vote, the sum and the parity do not fit one cycle at 64 MHz. These do not change while a descriptor is written. A flip could send the descriptor to the wrong ring entry. A failed address check holds the descriptor request for that cycle, and a failed entry or base check for that cycle and the next, because the flipped value reaches the address with fresh parity. Only the descriptor being requested reads them, and the clear leaves that event alone, so a failure makes no clear
   * - ``u_entry_check`` (``desc_entry_bad_reg``)
     - TMR word, written every cycle
     - The entry check of the previous cycle. A flip would hold a sound descriptor request for one cycle
   * - ``u_plan.u_check_word`` (``span_pick_ok_reg``, ``span_fix_reg``, ``offset_fix_reg``)
     - TMR word, written every cycle
     - The span and offset check results. A flip would hold a sound word 4 for one cycle, or add or lose one count of TMR_FIX
   * - ``u_stage_word`` (``stage_found_reg``, ``stage_ue_reg``, ``stage_addr_reg``)
     - TMR word, written every cycle
     - The register check reports of one cycle. A flip would add, lose or misaddress one report and its count
   * - ``u_errq.u_wait_word`` (the waiting counts of each memory and of the register checks, by kind, and the waiting places of the guard's report, with its slot, and of the control check's report)
     - TMR word, written every cycle
     - A report waits until it leaves, which can be events later, so a flip would repeat stale reports or lose waiting ones
   * - ``u_errq.u_stage_word`` (``stage_ce_addr_reg``, ``stage_ue_addr_reg``, ``stage_lost_reg``)
     - TMR word, written every cycle
     - The addresses wait with the register check reports, which can be events later. A flip would misaddress a waiting report or add or lose one OVERFLOW
   * - ``u_errq.u_last_word`` (``err_last_addr_reg`` of the four memories)
     - TMR word, written every cycle
     - The latest address of each memory waits with its reports, which can be events later. A flip would misaddress a waiting report
   * - ``u_errq.u_port`` (``err_valid_reg``, ``err_lost_reg``, ``guard_lost_reg``, ``control_lost_reg``, ``err_ue_reg``, ``err_mem_reg``, ``err_addr_reg``)
     - TMR word, written every cycle
     - A flip would add, lose or misaddress one log entry or set OVERFLOW without cause
   * - ``u_errq.u_err_count`` (``u_ce_rest``, ``u_ue_rest``, ``u_ce_count``, ``u_ue_count``)
     - TMR words written every cycle
     - The count port and the words carried over when more than seven are found in one cycle. A flip would add or lose up to 31 counts of CE or UE
   * - ``u_axi_writer.wdata_reg``, ``wdata_desc_reg``, ``wdata_slot_reg``, ``wdata_check_reg``
     - SECDED
     - Event data (Register protection). The check is made in the cycle WREADY takes the beat and reported a cycle later
   * - ``u_axi_writer.u_w_check`` (4 bits)
     - TMR word written every cycle
     - The W data check's result, kind and slot for one cycle. A flip would add, lose or misaddress one report of the check and its count, or flag the record of the slot named as WINDOW_UE
   * - ``u_axi_writer.g_bq[*].u_addr`` (``bq_addr``, one 32-bit word per B queue entry)
     - TMR words, written when the burst's address is accepted
     - Held until the burst's response. A flip would report a wrong AXI_ERR_ADDR. The address is kept out of the entry's own word to keep the vote in front of the response short

Control check. The parity bits of the table are checked in every cycle, and each check holds the use that its registers feed in the cycle it fails, so a flipped value never reaches the bus, PAY_PROD or the ring offset. Every failure is reported as uncorrectable with memory ID 63 and address 1 through a waiting place of its own in ``crs_record_errq``, which leaves after the register checks' reports, so UE is counted and the entry logged, and a second failure while one waits is counted and sets OVERFLOW. The registers are rewritten in the next cycle, so one flip fails one check and is reported once.

A failure drives the event clear through ``u_clear_word``, in the same way as ``ctl_abort``, only when the planned event may have read the flipped value and the clear would end that event. The conditions are listed below, and each is taken from voted words (``u_plan.u_plan_word``, ``u_plan.u_slot_word``, ``u_flag_word`` and ``u_desc_buf.u_hold_word``). The events in flight then end as the interface specification gives (Control state). In every other cycle the failed registers feed nothing before they are formed again, so the failure is reported and ends no event.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Group
     - Failure makes the clear when
   * - Decide group (``decide_parity_reg``) and burst group (``burst_parity_reg``)
     - The planner runs (``plan_state_reg`` is PLAN_RUN), and the planned slot is neither complete nor ended
   * - Descriptor entry, base and address
     - Never

A flip of the decide group outside a plan reaches the registered room a cycle later, where the two held decisions that follow every failure keep it from a burst, so the plan that starts next reads only values formed again. The burst group feeds only a payload request, which comes from a plan. The span stages and the offset rebuild's quotient and remainder are also formed again from voted words, and their failures hold word 4 or restart the rebuild and count in TMR_FIX, so they make no clear and no UE count at any time.

``record_guard_check_room``, ``record_guard_check_burst``, ``record_guard_check_desc`` and ``record_guard_check_base`` flip ``room_left_reg`` while a burst is decided, ``plan_addr_reg`` while a payload burst is requested, and ``desc_addr_reg`` or ``desc_base_reg`` while the descriptor is requested. ``record_guard_check_between`` flips one bit of each of the 18 registers of the decide, burst, descriptor address and span groups in the cycle before an event starts, and again while an event waits for its vector with its plan ended. It also flips two decide registers while a burst is decided and two burst registers while a payload burst is requested, each of which must end its event, and the descriptor entry while the descriptor is requested. Each test checks the log entries, the UE and TMR_FIX counts, the clears and every record against the testbench's model (``make test``).

The capture's ``ev_drop`` frees its slot through the trigger's ``slot_free`` input as well, and counts DROP_DESC in the register file.

Progress guard and event clear
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The record writer holds the progress guard and drives the event clear that the interface specification describes (Errors, Control state). Its ports for them are below. Every unit from the capture readout to the coder and the tree engine takes ``event_clear`` and gives ``ctl_abort``, and ``crs_top`` ORs the units' ``ctl_abort`` into the record writer's input.

.. list-table::
   :header-rows: 1
   :widths: 26 10 64

   * - Port
     - Direction
     - Meaning
   * - ``slot_held[1:0]``, ``slot_capturing[1:0]``, ``slot_oldest``
     - in
     - The trigger's taken slots, the slots whose window is still open, and the older taken slot (the only one when one is taken, 0 when none is)
   * - ``fe_frame_start``
     - in
     - Frame start from the front end, the guard's tick until the readout ends
   * - ``rd_last``, ``rd_slot``
     - in
     - Last sample of a readout and its slot, from the capture
   * - ``ctl_abort``
     - in
     - OR of the units' abort requests, each a one-cycle pulse from the voted failure flag that also makes the unit's UE report
   * - ``event_clear``
     - out
     - One-cycle pulse, from one TMR register, seen by every unit in the same cycle
   * - ``slot_reserved[1:0]``
     - out
     - Slots that hold a descriptor reservation, from which the capture rebuilds its readout queue at a clear or a drop
   * - ``guard_drop``, ``guard_drop_slot``
     - out
     - The guard drops a held slot without a reservation through the capture's DROP_DESC path. It is never given for a slot already reserved, and the capture refuses it for a slot whose readout starts in that cycle

The guard word ``u_guard_word`` is one TMR word written every cycle with the count (14 bits), the stage (frames before the readout's end, free bus cycles after it), the fired bit, the short-count bit, the watched slot and one readout-ended bit per slot, set by ``rd_last`` or by the clear that ends the slot's event and cleared by ``ev_start``. The stage is the readout-ended bit of a reserved slot. A bus cycle counts when neither AWVALID nor WVALID waits for its ready and no burst waits for its response (``m_axi_bready`` low). The count starts again when the watched slot changes, is freed, is still capturing, or when its drop is refused, and it is held while the slot's descriptor is on its way (the sequencer has left DESC_IDLE or starts in that cycle). The guard fires at most once per event and stops counting after its fire. GUARD_FRAMES (4,096), GUARD_CYCLES (8,192) and GUARD_REARM (96) are parameters of ``crs_record``, smaller only in the unit tests and the formal harness. A fire is reported to ``crs_record_errq``, which holds one guard report beside its memory reports and serves it before the register checks, and a second fire while one waits is counted and lost.

``u_clear_word`` is a TMR word of four bits written every cycle: the clear, the clear of the previous cycle, the drop request and its slot. A clear ends every reserved slot that is neither on its way to memory nor complete nor already ended (``ev_abort``), in the clear cycle itself, so a reservation made in the cycle before is ended too. The capture starts no readout in the clear cycle. Inputs of the ``pay_*``, ``fv_*`` and ``res_*`` streams are dropped in the clear cycle and the next, because the cleared units may still send in those cycles. A slot is complete when its payload stream has ended (``u_plan.in_done_reg``), its vector has ended, and its result is stored or being written by the result hold, which always finishes its six writes.

An ended slot gets its ended flag and WINDOW_UE. In the planner its input is closed at the write position of the clear cycle, in which no word is pushed, and a slot whose payload stream had not ended is marked truncated, so that the planner's discard bursts pop its words that were not yet planned. Every planned burst is issued and answered, PAY_PROD never steps back, and the plan ends as usual, which writes the slot's span words with the exact start and end. No clear or reset of a pointer is needed, and the payload FIFO has no flush. The descriptor of an ended slot needs neither vector nor result, but waits for its plan, for its payload responses and for the result hold to finish. Its word 4 comes from the span words because the record is flagged. The result words (flags in word 0, margin in word 3, words 6 to 9) are sent as 0 when no result was stored, and feature word ``10 + i`` is sent as 0 when fewer than ``i + 1`` feature words were written. Both come from the slot flags word, which counts the feature words written per slot, because features arrive in order.

Fixed-point formats
-------------------

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Quantity
     - Format
   * - ADC code, conditioned sample
     - signed 14-bit integer
   * - High-pass accumulator
     - signed 24-bit, 8 fraction bits
   * - Gain
     - unsigned 12-bit, 10 fraction bits
   * - Mean square
     - unsigned 32-bit, 4 fraction bits (LSB squared)
   * - Threshold multiple
     - unsigned 8-bit, 4 fraction bits
   * - Threshold product
     - unsigned 48-bit, ``T*T*ms``
   * - 5/3 coefficient
     - signed 16-bit integer
   * - 9/7 internal path
     - signed 26-bit, 17 integer and 9 fraction bits
   * - 9/7 output coefficient
     - signed 16-bit integer, and a signed 23-bit ``fine`` value for the energies with 7 fraction bits (D1 to D5) or 8 (A5)
   * - Energy square
     - unsigned, ``2 * f_b`` fraction bits (``f_b`` is 4 for D1, 5 for D2 and D3, 6 for D4 and D5, 7 for A5)
   * - Band energy per channel
     - unsigned 48-bit, ``2 * f_b`` fraction bits
   * - Band energy ``E_b`` and total ``E_total``
     - unsigned 58-bit, 14 fraction bits
   * - Log energy
     - signed 16-bit, Q8.8
   * - Class score
     - signed 24-bit

5/3 range. The level-1 detail is bounded by ``2 * 8192`` plus rounding, and the worst case over five levels stays below 23,100 in magnitude, so 16 bits signed hold every coefficient and every context value.

9/7 lifting. The steps are the CDF 9/7 lifting steps (alpha -1.586134342059924, beta -0.052980118572961, gamma 0.882911075530934, delta 0.443506852043971) followed by scaling, low band by 1/K and high band by K, K = 1.230174104914001. That is the JPEG 2000 irreversible normalization, low-pass DC gain 1 and high-pass Nyquist gain 2. Each constant is a 16-bit signed mantissa with its own binary point:

.. list-table::
   :header-rows: 1
   :widths: 20 20 20 40

   * - Constant
     - Shift
     - Mantissa
     - Quantized value
   * - alpha
     - 14
     - -25987
     - -1.58612060
   * - beta
     - 19
     - -27777
     - -0.05298042
   * - gamma
     - 15
     - 28931
     - 0.88290405
   * - delta
     - 16
     - 29066
     - 0.44351196
   * - K
     - 14
     - 20155
     - 1.23016357
   * - 1/K
     - 15
     - 26637
     - 0.81289673

A lifting product ``P(v, m, shift)`` is ``(v * m + 2^(shift-1)) >>> shift``, with ``v`` the sum of the two neighbours, which takes 27 bits. Samples enter level 1 as ``x << 9``. For one level with input ``x`` of even length ``N``::

   a[n] = x[2n+1] + P(x[2n] + x[2n+2], alpha)      with x[N] = x[N-2]
   b[n] = x[2n]   + P(a[n-1] + a[n], beta)         with a[-1] = a[0]
   d[n] = a[n]    + P(b[n] + b[n+1], gamma)        with b[N/2] = b[N/2-1]
   s[n] = b[n]    + P(d[n-1] + d[n], delta)        with d[-1] = d[0]

The detail coefficient of band ``D_j`` is ``P(d[n], K, 9 + 14)`` and its ``fine`` output ``P(d[n], K, 2 + 14)``. The next level's input is ``P(s[n], 1/K, 15)``, unrounded to the integer. At level 5 the A5 coefficient is ``P(s[n], 1/K, 9 + 15)`` and its ``fine`` output ``P(s[n], 1/K, 1 + 15)``. Every intermediate is kept in the 26-bit path. The L1 norms of the maps from the input to every intermediate value, computed from the lifting steps and edge rules over five levels, are at most 4.85 (``a`` at level 2), so every intermediate stays below 39,700 for full-scale input and the 17 integer bits hold it. A neighbour sum is larger, up to 9.24 times full scale (``a[n-1] + a[n]`` at level 2, about 75,700), so ``v`` keeps one more bit and the product is 27 by 16 bits. The largest output band norm is 2.625 (D2), about 21,500 for full scale, inside 16 bits. The ``fine`` outputs hold 21,500 times 128 and the A5 bound times 256 in 23 bits. The 16-bit constants alone move D5 and A5 by up to about 0.5 LSB for full-scale input of the worst sign pattern, and the internal roundings add far less, so with the final rounding the error stays below about 1 LSB, inside the 2-LSB limit (0.92 LSB worst in the unit tests).

Energy squares. The energy unit squares a ``fine`` value ``v`` exactly and rounds the square to ``2 * f_b`` fraction bits, ``(v*v + 2^(r-1)) >> r`` with ``r`` = 6 for D1, 4 for D2 and D3, and 2 for D4, D5 and A5. Each ``f_b`` is the largest that keeps the band's sum per channel exact in 48 bits at W = 2048. The table gives each band's largest coefficient magnitude for full-scale input (8,192 times the band's L1 norm, with the edge rules), its coefficient count and the bound ``N * (M * 2^f_b)^2``.

.. list-table::
   :header-rows: 1
   :widths: 12 18 12 12 20 26

   * - Band
     - Largest ``M``
     - ``N``
     - ``f_b``
     - Bound
     - With ``f_b + 1``
   * - D1
     - 21,261
     - 1,024
     - 4
     - 1.19e14 (below 2^47)
     - 4.74e14
   * - D2
     - 21,507
     - 512
     - 5
     - 2.43e14
     - 9.70e14
   * - D3
     - 20,902
     - 256
     - 5
     - 1.15e14 (below 2^47)
     - 4.58e14
   * - D4
     - 20,237
     - 128
     - 6
     - 2.15e14
     - 8.59e14
   * - D5
     - 20,173
     - 64
     - 6
     - 1.07e14 (below 2^47)
     - 4.27e14
   * - A5
     - 10,651
     - 64
     - 7
     - 1.19e14 (below 2^47)
     - 4.76e14

Every bound is below 2^48 (2.81e14), and every bound with one more fraction bit is above it. A shorter window has fewer coefficients and stays inside the same bound. The arithmetic adds at most a few hundredths of an LSB to ``M`` and the rounding of a square at most half a unit, which the margin covers. ``E_b`` is the band's sum over the 16 channels shifted left by ``2 * (7 - f_b)`` (6 for D1, 4 for D2 and D3, 2 for D4 and D5, 0 for A5), so that every band and ``E_total`` count in units of 2^-14 LSB squared. The shifted sums are below 2^56.75 (D1), 2^55.8, 2^54.7, 2^53.6, 2^52.6 and 2^50.8, and ``E_total`` is below 2^58.

Energy lanes. A ``fine`` value ``c`` is split at bit 7 into a high lane (``h = c >>> 7``, its upper 16 bits, signed) and a low lane (``l``, the 7 bits below, unsigned), so ``c*c = 16384*h*h + 128*(2*h*l) + l*l``. The split does not depend on the band. The two lanes of one coefficient are packed in 16-bit saturating lanes and multiplied in one stage (``h*h``, ``2*h*l``, and ``l*l`` plus the rounding constant ``2^(r-1)``, below 2^14). The next stage sums ``128*(2*h*l)`` and the low term into 32 bits beside ``h*h`` (below 2^31 for any ``h`` inside the lane) and shifts that sum right by ``r``, and a third adds ``h*h`` shifted left by ``14 - r`` and the shifted sum to the 48-bit accumulator. Because the low 14 bits of ``16384*h*h`` are zero, this is the rounded square exactly, and the sum of the rounded squares is exact. A ``fine`` value stays below 2,760,000 in magnitude (D2), so ``h`` stays below 21,600 and the pack never has to clamp. The bound checker asserts that no lane holds a rail value (-32768 or 32767), which is what a clamped lane would show.

Small bands. The log2 ratio of a band whose coefficients are a fraction of an LSB moves with any error in them. A noise-free window is a staircase of integer steps, so such a band takes a few distinct values, each many times (the steps of a slow wave give D1 values of 0.0337, 0.0575, 0.0913 and 0.5575 LSB), and the rounding error of each value adds up over the band instead of averaging out. Rounded to 4 fraction bits, 0.5575 LSB becomes 0.5625 and its square is 1.8 percent high, 0.026 in log2. The ``fine`` values therefore keep 7 fraction bits (8 for A5), and the energy unit rounds only their squares, each by at most 2^-9 LSB squared in D1. The 16-bit constants add at most 0.014 to a ratio in the inputs below, and the log2 unit at most 0.009. The 9 fraction bits of the 26-bit lifting path and the 7 of the ``fine`` values set the floor. Against the float64 9/7 of the same input, the table gives the worst ratio error and the share of inputs that miss 1/64, first for the ``fine`` values squared and logged in float64 (the lifting path and its output rounding alone) and then for the entries (``make model-noise``).

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - One channel of
     - ``fine`` values
     - Entries
   * - 3-LSB noise, W = 256 (10,000 windows)
     - 0.033, 0.52 percent
     - 0.029, 0.83 percent
   * - 3-LSB noise, W = 512
     - 0.016, 0.01 percent
     - 0.019, 0.03 percent
   * - 3-LSB noise, W = 1024 and 2048
     - 0.009, none
     - 0.012, none
   * - Spike of 20 LSB, each position of W = 256
     - 0.096, 27 percent
     - 0.097, 33 percent
   * - Spike of 30 LSB
     - 0.457, 5.1 percent
     - 0.429, 10.6 percent
   * - Spike of 100 LSB
     - 0.035, 1.2 percent
     - 0.035, 1.2 percent
   * - Decaying slow wave of 10 to 300 LSB, W = 256 (1,000 waves)
     - 0.054, 4.8 percent
     - 0.049, 6.0 percent
   * - Decaying slow wave, W = 512
     - 0.070, 4.3 percent
     - 0.076, 5.3 percent
   * - Decaying slow wave, W = 2048
     - 0.023, 1.2 percent
     - 0.026, 1.6 percent

A miss needs a band whose coefficients are a few tenths of an LSB or less beside a much larger total, such as D4 to A5 of a spike near a window edge (down to 0.001 LSB squared in the whole band) or D3 to D5 of a slow wave. Wider lanes or more lifting bits would be needed to meet 1/64 there, and neither fits the 16-bit lanes and the 26-bit path.

Log2. ``L(E)`` for ``E > 0``: ``n`` is the position of the leading one, ``i`` the next 8 bits below it (zero-filled when ``n < 8``), and ``L = 256 * n + TABLE[i]`` with ``TABLE[i] = round(256 * log2(1 + (i + 0.5) / 256))``. ``E_total`` stays below 2^58, so ``n`` is at most 57 and ``L`` fits Q8.8. Its error is below 0.005, inside 1/128, so a ratio of two is inside 1/64.

Tree result. Scores are at most 64 x 32,767 in magnitude, inside 24 bits, so no saturation is needed.
