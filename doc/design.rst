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
     - AXI4-Lite slave, register decode and read-out, control words, scrub tick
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
   * - ``crs_tmr_counter``
     - One TMR event counter with the vote of ``crs_tmr_word`` and its increment taken from the bitwise majority
   * - ``crs_timebase``
     - 48-bit time counter and ``time_sync`` load
   * - ``crs_sync2``
     - Two-flop synchronizer
   * - ``crs_front_end``
     - Frame tracking, high-pass, gain, clip, mean square, ADC watchdog
   * - ``crs_trigger``
     - Hit test, candidate, coincidence, hold-off, slots, threshold snapshot
   * - ``crs_capture``
     - Packing, ring writes, fill of missing channels, readout, pause rule, padding
   * - ``crs_dwt_sched``
     - Slot schedule for both lifting engines
   * - ``crs_dwt53``
     - Reversible 5/3 lifting datapath and contexts
   * - ``crs_dwt97``
     - Fixed-point 9/7 lifting datapath and contexts
   * - ``crs_rice``
     - Adaptive Rice coder and 64-bit packer
   * - ``crs_feature``
     - Time-domain features, band energies, end-of-event pass, feature vector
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

Streams without a ready signal must be accepted every cycle. A pulse is high for exactly one cycle. Multi-channel or multi-slot values are flattened with channel or slot 0 in the lowest bits. Every unit that owns memories has one error port. Its log reports (``err_valid``, ``err_ue``, ``err_mem[5:0]``, ``err_addr[15:0]``) come at most one per cycle, and a unit with several memories holds simultaneous reports in a small queue. Its counts (``err_ce_count[2:0]``, ``err_ue_count[2:0]``) give the number of corrected and of uncorrectable words that the unit's memories found in the cycle, so every word is counted even when the queue is full, and ``err_lost`` pulses when the queue could not hold a report. Several reports lost together may share one pulse, because the register file only sets OVERFLOW from it. A unit whose memories can find more than seven words in one cycle gives the rest in the next cycles. The register file counts CE and UE from the counts and sets ERRLOG_STATUS.OVERFLOW on ``err_lost``. Every unit has ``clk`` and ``rst_n``.

Memories and EDAC
-----------------

The (64,56) code and all smaller codes are Hsiao codes. For ``DATA_W`` data bits the check width ``R`` is the smallest ``r`` for which there are more ``r``-bit vectors of weight 3 or 5 than ``DATA_W``, which gives the (64,56) code for the macros. The column of data bit ``i`` is the ``i``-th vector in this order: weight 3 in increasing value, then weight 5, then weight 7. The stored word is ``{check, data}``, and the all-zero word is a codeword. A syndrome equal to a data column or to a unit vector is corrected, and any other nonzero syndrome is uncorrectable.

``crs_ram_secded #(DATA_W, DEPTH, ADDR_W, BACKEND, MEM_ID)`` ports: ``init_start``, ``init_busy``, ``rd_valid``, ``rd_addr``, ``wr_valid``, ``wr_addr``, ``wr_data``, ``rsp_valid``, ``rsp_data``, ``rsp_ce``, ``rsp_ue``, ``scrub_en``, ``scrub_tick``, ``scrub_wrap``, ``err_valid``, ``err_ue``, ``err_addr``. Read data arrives exactly two cycles after ``rd_valid``. BACKEND 0 is a flop array with a user read port, a scrub read port and a write port, all usable together (a read of the word being written returns the old word), and must hold no more than 4,096 bits. An address past the last word of a flop array whose depth is not a power of two reads as zero. BACKEND 1 is the 2048x64 macro behind ``crs_ram_sp`` and takes a read or a write per cycle. Users issue nothing while ``init_busy`` is high.

Each ``scrub_tick`` gives the scrubber one credit, and it holds up to three. A credit is spent on one scrub read, which on a flop array goes to the scrub port in the next cycle and on a macro waits for a cycle with no user access and no write-back. The flop backend decodes scrub reads in stages of their own. A scrub report leaves the error port in a cycle without a report from a user read, and while it waits the next scrub read waits too. Corrected words are written back on a later cycle without a functional write (on the macro, without any access), and a write-back is cancelled when a functional write reaches the same word first. A held write-back takes an idle cycle before a pending scrub read of the macro, so that a scrub tick every cycle cannot starve write-backs. ``init_busy`` is high for exactly DEPTH cycles after reset, or from the cycle after ``init_start``, and ``init_start`` during a sweep restarts it and drops a held write-back. ``scrub_wrap`` pulses the cycle after the scrub read of the last word. MEM_ID names the memory to the bound checker and the testbench; the unit's error port adds the memory ID.

.. list-table::
   :header-rows: 1
   :widths: 24 24 10 42

   * - Memory
     - Organization
     - Backend
     - Worst-case sweep at SCRUB_INTERVAL 256 (cycles)
   * - Capture rings
     - 8 x 2048 x 56
     - macro
     - 524,288 + 40 (writes and readout take at most 4 of every 64 cycles, and a macro with a report in the unit's queue waits at most 32 cycles)
   * - Tree banks
     - 2 x 4 x 2048 x 56
     - macro
     - 524,288 + 768 (a walk of 64 trees of depth 8 holds the bank's port for about 600 cycles, inside the three credits)
   * - Front-end filter state
     - 16 x 38 (``x_prev``, ``acc``)
     - flop
     - 4,096, and rewritten every frame
   * - Front-end mean square
     - 16 x 32
     - flop
     - 4,096, and rewritten every frame
   * - Threshold snapshot
     - 32 x 48
     - flop
     - 8,192
   * - 5/3 contexts
     - 16 x 64 (level 1), 32 x 80 (levels 2 and 4), 32 x 96 (levels 3 and 5)
     - flop
     - 4,096 (level 1), 8,192, and rewritten in every event
   * - 5/3 output queue
     - 32 x 40
     - flop
     - 8,192
   * - 9/7 contexts
     - 16 x 106 (level 1), 4 x 16 x 130 (levels 2 to 5)
     - flop
     - 4,096, and rewritten in every event
   * - 9/7 queues
     - 16 x 14 (level-1 sample), even and odd banks of 32 x 26 (level 2) and 48 x 26 (levels 3 to 5)
     - flop
     - 4,096 (level-1 sample), 8,192 (level 2), 12,288 (levels 3 to 5)
   * - Band energy accumulators
     - 6 x 16 x 48, one array per band
     - flop
     - 4,096, and rewritten in every event
   * - Rice contexts
     - 96 x (k, sum, count)
     - flop
     - 24,576, and rewritten in every event
   * - Payload FIFO
     - 2 x 32 x 64
     - flop
     - 8,192
   * - Descriptor buffer
     - 2 slots x 32 x 64, split to fit
     - flop
     - 8,192
   * - Root tables
     - 2 x 64 x 13
     - flop
     - 16,384
   * - Feature vector (tree engine)
     - 64 x 16
     - flop
     - 16,384
   * - Feature state
     - 16 channels
     - flop
     - 4,096, and reset at event start
   * - Error log
     - 16 x 23
     - flop
     - 4,096

A sweep takes DEPTH x SCRUB_INTERVAL cycles plus the longest stretch in which the port cannot take a credit. Credits are never lost while that stretch stays below three tick intervals. A flop array takes a credit in the cycle after it is given, unless its last scrub report is still waiting behind user read reports, which costs one cycle per consecutive user report. The slowest memories are the macros, at most 525,056 cycles, below the limit of 2,000,000 cycles, which holds for SCRUB_INTERVAL up to 976. A bank's init sweep after BANK_CLEAR rewrites every word and holds the scrubber for its 2,048 cycles. The testbench of ``crs_ram_secded`` checks that a flop array under a user read in every cycle is swept in DEPTH x SCRUB_INTERVAL cycles (``edac_s1``, ``make test``), and ``top_scrub_sweep`` checks every memory of the block against the limit with the ADC stopped.

Register protection
~~~~~~~~~~~~~~~~~~~

Registers that hold event data for more than a pipeline pass carry check bits that travel with the data. A check that fails is not corrected. It makes the samples or coefficients that the register reaches uncorrectable, so the record is flagged WINDOW_UE and unclassified. Such an error is neither counted nor logged. Names are hierarchical below ``crs_top``.

.. list-table::
   :header-rows: 1
   :widths: 34 22 44

   * - Registers
     - Check bits
     - Check and outcome
   * - ``u_capture.pack_reg`` with ``u_capture.pack_par_reg`` (packer, four samples per channel)
     - even parity per sample
     - At the ring write. A word with a failing sample is written as it is and entered in ``u_capture.u_poison``, and every read of it gives ``rd_ue`` until the word is written again with good parity.
   * - ``u_capture.last_reg`` with ``u_capture.last_par_reg`` (last sample per channel, used for fills)
     - even parity per sample
     - Carried into the filled lane and checked at the ring write as above.
   * - ``u_capture.stage_word_reg`` with ``u_capture.stage_par_reg`` (second word of a group closed with missing channels)
     - even parity per sample
     - At the ring write as above.
   * - ``u_capture.buf_data_reg`` with ``u_capture.buf_par_reg`` (readout buffer, one ring word per channel)
     - even parity per sample, formed from the corrected ring word
     - As each sample leaves. A failing sample leaves with ``rd_ue``.
   * - ``u_dwt53.written1_reg``, ``u_dwt53.written24_reg``, ``u_dwt53.written35_reg`` with ``written1_par_reg``, ``written24_par_reg``, ``written35_par_reg`` (written flags of the 5/3 contexts)
     - even parity per group of eight flags
     - In every slot except the first of an event. A failure gives ``coef_ue`` from that slot to the end of the event.
   * - ``u_rice.written_reg`` with ``u_rice.written_par_reg`` (written flags of the coder contexts)
     - even parity per group of eight flags
     - With every coefficient except the first of an event. A failure gives ``pay_ue`` for the event.
   * - ``u_rice.u_pack.buffer_reg`` and ``u_rice.u_pack.fill_reg`` with ``u_rice.u_pack.held_par_reg`` (bits the packer holds)
     - one even parity bit over both
     - Every cycle. A failure gives ``pay_ue`` for the event in the packer, or for the next event when the packer is idle.

A second poisoned ring word in one macro while the first is still held makes every ring read uncorrectable until 4,104 frames after the latest such word, when every ring word has been written again. This flags more windows than needed and needs two register upsets in one macro pair within about 1 ms.

Pure pipeline registers hold a value for a fixed number of cycles and carry no check bits: ``u_capture.out_*_reg``, the read stages of every ``crs_ram_secded`` (``s1_*``, ``s2_*``, ``sc1_*``, ``sc2_*``), the stage registers ``s1_*`` to ``s3_*`` of ``u_dwt53`` and ``s1_*`` to ``s5_*`` of ``u_rice``, ``u_dwt53.u_outq.stage0_reg`` to ``stage2_reg`` and ``u_dwt53.u_outq.coef_*_reg`` (at most three entries, one leaving every cycle), and ``u_rice.u_pack.pay_data_reg``.

Control state of these units has no check bits yet: in ``u_capture`` the frame and group positions (``cur_seq_reg``, ``present_reg``, ``pend_reg``, ``pend_group_reg``, ``stage_addr_reg``, ``closed_seq_reg``, ``written_seq_reg``), the readout position (``fseq_reg``, ``fseq_next_reg``, ``frame_reg``, ``chan_reg``, ``remain_reg``), the queue, the pad registers, the error report queue (``hold_reg``) and the entries of ``u_capture.u_poison``; in ``u_dwt53`` the level schedule (``avail_reg``, ``pairs_reg``, ``done_reg``), ``ue_event_reg`` and the output queue pointers; in ``u_rice`` ``epoch_reg`` and ``u_pack.flush_reg``. An upset there can corrupt a record without a flag.

Memory identifiers for the error log are in ``crs_defs.vh`` (``CRS_MEM_*``). A unit with several memories of one kind numbers them upward from its base.

Register file
-------------

``crs_regfile`` implements the register map of the interface specification. Reads and writes have independent paths. AW and W are accepted in either order, and every channel can be held off by its ready.

``crs_tmr_word #(WIDTH, RESET)`` has ports ``wr_en``, ``wr_data``, ``value`` (voted), ``fix`` (pulse when a correction is written back). Each copy sits in its own ``crs_tmr_copy`` instance with ``WIDTH + 1`` bits (data and even parity). The vote takes the bitwise majority of the copies whose parity holds. With only two good copies that disagree, or one good copy, the good copies decide. The voted value is written back to all three copies in the next cycle whenever a copy differs. Synthesis must keep ``crs_tmr_copy`` as a separate instance with register merging off, because the three copies are otherwise equal registers that synthesis merges. The synthesis script does this, and the gate-level upset run checks it.

Outputs to the units: ``cfg_*`` active configuration (flattened as in the register map), ``ctrl_trig_en``, ``ctrl_ring_en``, ring registers, ``scrub_en``, ``scrub_tick`` (a pulse every SCRUB_INTERVAL cycles), ``cfg_generation[7:0]``, ``cfg_apply`` (pulse in the cycle a configuration is applied), bank sizes and IDs, ``bank_clear[1:0]`` pulses, and the bank window request port. Inputs: ``boundary`` from the trigger, slot information for the use counts, count pulses from every unit, error report ports, interrupt cause pulses, ``bank_bad_set[1:0]``, ``bank_init_busy[1:0]``, ``init_busy`` of the capture rings, DESC_PROD and PAY_PROD from the record writer.

Bank window port (register file to tree engine): ``bank_req_valid``, ``bank_req_ready``, ``bank_req_write``, ``bank_req_bank``, ``bank_req_root`` (1 for the root table), ``bank_req_addr[12:0]``, ``bank_req_data[55:0]``, ``bank_rsp_valid``, ``bank_rsp_data[55:0]``, ``bank_rsp_ue``. Every request gets one response, writes included. The register file checks use counts and BAD before it issues a request.

Count pulse inputs: ``cnt_trigger``, ``cnt_record``, ``cnt_drop_slot``, ``cnt_drop_desc``, ``cnt_drop_desc_err``, ``cnt_retrigger``, ``cnt_frame_error``, ``cnt_watchdog``, ``cnt_truncated``, ``cnt_payload_err``, ``cnt_cand_expired``. CE and UE are counted from the error ports, TMR_FIX from the register file's own words and the ``tmr_fix`` pulses of other units. ``cfg_apply`` is high in the boundary cycle that applies, depends combinationally on ``boundary``, and ``cfg_*`` show the new set from the next cycle.

Each counter is a ``crs_tmr_counter``. Its increment is added to the bitwise majority of the copies, which equals the vote unless exactly one copy passes parity. In that case the increment is held for one cycle, the refresh rewrites the copies, and the held increment is added with the next one. COUNTERS_CLEAR drops a held increment, because its event came before the clear. Every count pulse except ``cnt_trigger`` is registered before its counter, so that a late pulse is not on the carry chain. A clear drops the registered count too, and the count of the clear's own cycle is added after it.

Timebase
--------

``crs_timebase`` inputs ``frame_start`` (from the front end output), ``time_sync``, ``load_value[47:0]``. Outputs ``time_frame[47:0]``, the time of the frame whose words the front end is emitting (in the cycle of ``frame_start`` it already shows the new frame's time), ``time_now[47:0]`` for TIME_LO, and ``time_late`` (pulse).

Front end
---------

``crs_front_end`` inputs: the ADC port, ``cfg_hp_shift[3:0]``, ``cfg_ms_shift[3:0]``, ``cfg_ms_min[31:0]``, ``cfg_gain[16*12-1:0]``, ``cfg_watchdog[23:0]``, ``freeze_mask[15:0]``, ``scrub_en``, ``scrub_tick``. Outputs, one word per cycle after a fixed pipeline delay:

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

``cnt_frame_error`` and ``cnt_watchdog`` pulses go to the register file. Words pass a 16-cycle input line so that the state arrays finish their init sweep before the first read. The settings (HP_SHIFT, MS_SHIFT, MS_MIN, GAIN) are taken when a frame's first word leaves that line and travel with the frame's words, so a frame whose first word reached the port up to 16 cycles before an apply already uses the new settings. A frame closed by the watchdog gives its ``fe_end_mask`` and ``cnt_frame_error`` together with ``wd_fire``. Discarded words (bad tags) produce no output. Per-channel state is read and written every cycle, a different channel each cycle, so the pipeline has no read-after-write hazard until 16 stages deep. The hit test is not done here.

Trigger
-------

``crs_trigger`` inputs: the ``fe_*`` stream, ``time_frame``, ``cfg_thresh[16*8-1:0]``, ``cfg_coinc_count``, ``cfg_coinc_window``, ``cfg_holdoff``, ``cfg_w``, ``cfg_p``, ``cfg_generation``, ``cfg_bank_sel``, ``cfg_lowconf``, ``cfg_apply``, bank ID and size of both banks, ``ctrl_trig_en``, ``cap_ready``, ``cap_first_seq[31:0]``, ``wd_fire``, ``fe_ue_valid``, ``fe_ue_channel``, ``cfg_hp_shift``, ``slot_free[1:0]`` (pulses from the record writer or the capture's drop), ``time_late``. Outputs:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Signal
     - Meaning
   * - ``freeze_mask[15:0]``
     - Channels whose mean square is frozen
   * - ``boundary``
     - No open candidate and no slot capturing
   * - ``trig_valid``, ``trig_slot``
     - A trigger took slot ``trig_slot`` (pulse)
   * - ``slot_info[2*CRS_SLOT_W-1:0]``
     - Both slots' fields, layout in ``crs_defs.vh``. VALID, CAPTURING, BANK, GEN, WS and W change in the cycle after the take, the other fields a cycle later, and all are final by ``trig_valid``
   * - ``thr_rd_valid``, ``thr_rd_slot``, ``thr_rd_channel``, ``thr_rsp_data[47:0]``, ``thr_rsp_ue``
     - Read port of the threshold snapshot, data two cycles after the request
   * - ``cnt_trigger``, ``cnt_drop_slot``, ``cnt_retrigger``, ``cnt_cand_expired``
     - Count pulses

The hit test multiplies ``T*T`` (16 bits) by ``ms`` (32 bits) in two stages and compares with ``z*z << 12``. The count pulses come one cycle after the decision, and the event number adds a count still in flight. Hold-off, coincidence window and P are counted in frames of ``fe_seq``, never in time, so a time load does not disturb them. The slot's window start ``ws`` is a frame sequence number, ``max(t0_seq - P, cap_first_seq)``. A slot is capturing while the current frame is at or before ``ws + W - 1``, and stops capturing on ``wd_fire``. ``freeze_mask`` is for the word in the hit stage, four cycles after ``fe_valid``, whose mean square the front end writes in that same cycle. It shows the candidate and the slots after every earlier word, and a frame start that ends a capture or expires the candidate already clears their part of it. Flags RETRIGGER, WATCHDOG, FRAME_ERR and FE_UE are set in the slot while it is held. TIME_LATE is set on the next trigger after a ``time_late`` pulse. FE_UE is set when the window overlaps the interval from a front-end UE to ``2^(HP_SHIFT+3)`` frames after it. The slot also keeps the bank's ID, class count and tree count taken at the trigger.

Capture buffer
--------------

``crs_capture`` owns the eight ring macros. Each ring word holds four consecutive frames of one channel: sample of frame ``4a + i`` in bits ``14i + 13 : 14i``. Channel ``c`` uses macro ``c >> 1``, word address ``{c[0], a[9:0]}`` with ``a`` the frame sequence number divided by 4, modulo 1,024. Missing channels are filled with their previous sample when a frame closes (``fe_frame_start`` with ``fe_end_mask``). Words are written when their fourth frame is complete. Capture starts with the first frame that starts at the unit's input 21 cycles or more after the rings' init sweep has ended. Words reach the unit 21 cycles after the ADC port, so that frame is the first one whose first word reached the port after the sweep. ``cap_first_seq`` gives that frame.

Inputs: ``fe_valid``, ``fe_channel``, ``fe_sample``, ``fe_frame_start``, ``fe_end_mask``, ``fe_seq``, ``wd_fire``, ``trig_valid``, ``trig_slot``, ``slot_info``, ``pay_hwm`` (payload FIFO above high-water), ``sched_idle`` (the lifting schedule has drained), ``feat_ready`` (the feature unit can take a new event), ``dwt_init_busy`` and ``rice_init_busy`` (context init sweeps after reset), ``rice_idle``, ``desc_avail`` (record writer has a free descriptor and RING_EN is set), ``scrub_en``, ``scrub_tick``. A readout starts only when ``sched_idle``, ``feat_ready`` and ``rice_idle`` are high and neither init sweep runs. ``ev_start``, ``ev_drop``, ``drop_free`` and ``cnt_drop_desc`` are combinational from those inputs and ``desc_avail``. The drop is decided in the first cycle with a queued slot, downstream ready, the slot's first frame written, no readout active and no sample left in the output register. Padded frames repeat the closed frame's sample and count their age by their nominal frame number, and a window padded once stays padded through a second watchdog firing. Outputs (besides the unit error port ``err_valid``, ``err_ue``, ``err_mem``, ``err_addr``):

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
     - One-hot slot freed by ``ev_drop``, ORed with the record writer's ``slot_free`` at the trigger's input
   * - ``cnt_drop_desc``
     - Count pulse, same cycle as ``ev_drop``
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

The readout reads each channel's word once per four frames and may read ahead, so that a sample is never delayed by the port. It never reads a word that has not been written, and waits while the writer is behind (an ADC gap). It pauses on ``pay_hwm`` while the pause rule allows: for the event being read, the age of its next unread frame is below ``CRS_AGE_LIMIT`` minus one; for the queued event, the age of its first frame plus the frames still to read in the current event plus ``CRS_DRAIN_MAX`` is below ``CRS_AGE_LIMIT``. Age is the current ``fe_seq`` minus the frame's sequence number. After ``wd_fire`` the frames of an open window that were never written are read as each channel's last written sample.

Lifting schedule and 5/3 engine
-------------------------------

``crs_dwt_sched`` turns the readout stream into the slot sequence of the interface specification's coefficient order. A real frame's slot ``(f, c)`` happens when the readout delivers frame ``f`` of channel ``c``. After the last frame the schedule runs frames ``W`` to ``W + 80`` itself, 16 cycles each, and stops while ``pay_hwm`` is high. Successive slots of one channel are therefore at least 16 cycles apart, and a level never reads a value that its lower level wrote in the same frame, so a datapath latency under 16 cycles needs no bypass. The schedule is drained after ``W + 81`` frames, about 1,300 cycles after the last input.

Schedule output (to both engines): ``slot_valid``, ``slot_channel[3:0]``, ``slot_level[2:0]`` (0 none, 1 to 5), ``slot_sample[13:0]`` and ``slot_has_sample`` (frame below W), ``slot_first`` (first slot of the event), ``slot_last`` (slot ``(W + 80, 15)``), ``slot_w[11:0]``, ``slot_ue``. ``sched_idle`` is high when no event is in the schedule.

``crs_dwt53`` output to the coder, one coefficient per cycle at most, no ready: ``coef_valid``, ``coef_channel[3:0]``, ``coef_band[2:0]``, ``coef_data[15:0]``, ``coef_first``, ``coef_last``, ``coef_ue``. A level-5 step yields two coefficients. At the full readout rate every slot of the 15 frames after a level-5 frame yields one more, so the surplus of up to 16 coefficients drains only in the frame that has no level, and the engine holds its output in a 32-entry queue. Each channel and level keeps its last even and odd input, its last detail and the inputs not yet consumed (one at level 1, two at levels 2, 4 and 5, three at level 3), all 16-bit, in three arrays (level 1, levels 2 and 4, levels 3 and 5), read and rewritten in the slot. A written flag per word, cleared at ``slot_first``, makes a word not yet written in the event read as zero, so the clear takes no cycle.

9/7 engine
----------

``crs_dwt97`` takes the schedule output of ``crs_dwt_sched`` beside ``crs_dwt53``, so both transforms see every readout sample in the same cycle, and it never stalls the schedule. It also takes ``scrub_en`` and ``scrub_tick`` and gives ``init_busy`` and the unit error port. The arithmetic is given under Fixed-point formats.

Steps. Each level of each channel keeps a queue of its inputs, as for the 5/3 (level 1 receives ``x[f]`` in slot ``(f, c)`` for ``f < W``, level ``j + 1`` receives the lows of level ``j``). A step of level ``j`` does exactly one of:

* if two inputs are queued, consume them as pair ``m`` (``x[2m]``, ``x[2m+1]``). This completes output pair ``m - 2`` when ``m >= 2``;
* otherwise, once all ``N_j / 2`` pairs are consumed, output the oldest pair not yet output, with the edge rules;
* otherwise nothing.

Output pair ``n`` needs inputs up to ``x[2n+4]``, so the 9/7 lags the 5/3 by one pair per level. In frames below W a slot's step is that of the slot's level. From frame W on, a slot's step is that of the lowest level of its channel that has a step to do, which drains the edge pairs of every window length by frame W + 20, inside the schedule's W + 80. Because every channel gets the same slots, the queue counts, pair counts and edge state of each level are kept once for all channels and updated on the slot of channel 15.

Pipeline. A slot reads the context word of the stepping level and, for a consume step, the level's queue pair (for level 1 the waiting sample and the slot's own sample). The words arrive two cycles after the slot. Each of the four lifting steps then takes four stages: the neighbour sum, the 27 by 16 product in two stages, and the rounding with the add. So ``a``, ``b``, ``d`` and ``s`` are ready 6, 10, 14 and 18 cycles after the slot. The new context word (the consumed pair as ``x_even`` and ``x_odd``, and ``a``, ``b``, ``d``) is written 14 cycles after the slot. The K and 1/K scaling has three stages of its own (the product in two, the roundings in one), and the coefficients, A5 and the low leave 21 cycles after the slot, in the cycle the low is written to the next level's queue. ``c97_done`` leaves 21 cycles after ``slot_last``.

Hazards. A channel's slots are at least 16 cycles apart, so a context write 14 cycles after one slot is seen by the read of the channel's next slot, and no bypass is needed. A low is written 21 cycles after its slot, after the channel's next slot has read, but the step rule never consumes a low in the frame after the one that made it: the first use is two frames later, at least 32 cycles. Each queue is sized so that a push never overwrites a value not yet consumed, so a queue needs no bypass either. The bound checker asserts the slot spacing, the queue bounds and this rule. A level-1 sample is written in its own slot and read by the next frame's slot.

Memories. Each level has a context array of 16 words (IDs ``CRS_MEM_DWT97`` to ``CRS_MEM_DWT97 + 4`` for levels 1 to 5), with the level-1 inputs kept as 14-bit samples. A word not yet written in the event reads as zero through its written flag. The queue memory (``CRS_MEM_DWT97 + 5``) is made of the level-1 sample array and, for levels 2 to 5, an even and an odd bank of 26-bit lows, so that a pair is read in one cycle. The lows of a level form a ring of pair slots, 2 at level 2 and 3 at levels 3 to 5, because the step rule queues at most 4 and 6 values there (found by running the rule for every W from 256 to 2048 in steps of 32). A bank word is at ``slot * 16 + channel``. The error log gives a queue word the address ``level * 128 + bank * 64 + word`` (bank 1 for odd) and a sample word its channel. A queue word is read only after it was written in the event. With check bits the engine holds 22,656 flop bits.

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
   * - ``c97_fine[19:0]``
     - The coefficient with 4 fraction bits, signed
   * - ``a5_valid``, ``a5_data[15:0]``, ``a5_fine[19:0]``
     - The A5 coefficient of the same channel, in the cycle of its D5 coefficient
   * - ``c97_done``
     - Pulse after the last coefficient of the event
   * - ``c97_ue``
     - With ``c97_done``, the event's slots carried ``slot_ue`` or a context word was uncorrectable

The coefficients of one (channel, band) come in index order. The interleaving of channels and bands follows the steps and is not part of the interface. ``c97_done`` of an event comes before the first coefficient of the next event. Memory identifiers are ``CRS_MEM_DWT97`` upward.

Rice coder
----------

``crs_rice`` takes the coefficient stream and codes it as the interface specification gives. The 96 contexts hold ``k`` (4 bits), the block sum (21 bits) and the block count (5 bits), and are reset at ``coef_first``. Codes are up to 32 bits, so the packer emits at most one 64-bit word every two cycles. Output to the record writer: ``pay_valid``, ``pay_data[63:0]``, ``pay_last`` (last word of the event, zero-padded), ``pay_ue``, and ``rice_idle``. The first coefficient of an event must come at least three cycles after the last coefficient of the previous event, so that the zero-padded last word keeps the two-cycle spacing. The 5/3 engine meets this, because an event's first coefficient comes three frames after its ``slot_first``. ``crs_dwt53`` and ``crs_rice`` also take ``scrub_en`` and ``scrub_tick`` and give ``init_busy``.

Feature unit
------------

``crs_feature`` reads the readout stream, the slot's threshold products through the trigger's read port, and the slot information. Per channel it keeps peak, peak frame, first and last frame over threshold, and counts clips. At ``rd_last`` it runs the end-of-event pass, which forms order, spread, hits, rise time and the peak channel and sends the vector. ``feat_ready`` is low from the first sample of an event until the vector has been sent. The vector is sent as 64 consecutive entries in index order, started only when ``tree_ready`` is high, and ``fv_ue`` is cumulative over the event and final on the entry with ``fv_last``. Output (to the tree engine and the record writer): ``fv_valid``, ``fv_index[5:0]``, ``fv_data[15:0]``, ``fv_slot``, ``fv_last``, ``fv_ue``.

Band energies. The unit also takes the 9/7 output (``c97_*``, ``a5_*``, ``c97_done``, ``c97_ue``). Each ``fine`` value is split into its energy lanes (see Fixed-point formats) and added into the accumulator of its (channel, band), 96 accumulators of 48 bits in one SECDED array per band (``CRS_MEM_ENERGY`` plus the band). An accumulator not yet written in the event reads as zero. The end-of-event pass starts when both ``rd_last`` and ``c97_done`` of the event have been seen. It sums each band over the 16 channels, forms ``E_total``, the table logarithms and entries 56 to 62, and an uncorrectable accumulator word or ``c97_ue`` makes ``fv_ue`` high.

Tree engine
-----------

``crs_tree`` holds the feature vector (64 x 16, written from the ``fv_*`` stream), two banks of four macros (node ``n`` in macro ``n[12:11]`` of its bank, address ``n[10:0]``), and two root tables. Four walkers take trees in turn and share the bank's read port, one node read per cycle. Each leaf's score is added to its class in one adder, so all scores are exact. At ``fv_last`` the engine reads the slot's bank, tree count and class count from ``slot_info``. Outputs: ``tree_ready`` (can take a vector), ``res_valid`` (pulse), ``res_slot``, ``res_class[3:0]``, ``res_margin[23:0]``, ``res_scores[8*24-1:0]``, ``res_flags[7:0]`` (descriptor flag bits 0 to 7 that the engine decides), ``bank_bad_set[1:0]``, ``bank_init_busy[1:0]``. Inputs include ``bank_clear[1:0]``, ``bank_bad[1:0]`` (the register file's BAD flags, sampled for the slot's bank at ``fv_last``) and the bank window port. 64 trees of depth 8 take about 600 cycles.

Record writer
-------------

``crs_record`` inputs: ``ev_start``, ``ev_slot``, ``slot_info``, the ``pay_*`` stream, the ``fv_*`` stream (indices 0 to 63 in order), the tree result (``res_flags`` bits 1:0 are ignored), ``instance_id``, ``ctrl_ring_en``, ``desc_base[31:0]``, ``desc_count[3:0]``, ``desc_cons[15:0]``, ``pay_base[31:0]``, ``pay_pages[15:0]``, ``pay_cons[31:0]``, ``scrub_en``, ``scrub_tick``, the AXI4 write response. Outputs: ``desc_avail``, ``pay_hwm``, ``slot_free[1:0]`` (pulse when a slot's record is written or dropped for a descriptor error), ``desc_prod[15:0]``, ``pay_prod[31:0]``, ``ring_busy`` (a descriptor is reserved), ``cnt_record``, ``cnt_drop_desc_err``, ``cnt_truncated``, ``cnt_payload_err``, ``axi_err_valid``, ``axi_err_addr``, ``axi_err_info``, and the AXI4 write master. The unit owns DESC_PROD, PAY_PROD, the payload write pointer, the event's payload start and the reservation count, each in a ``crs_tmr_word``, and ORs their ``fix`` pulses into ``tmr_fix``, which the register file counts in TMR_FIX. It sets UNCLASSIFIED and class 15 when ``pay_ue`` was seen. Its error queue keeps a count of waiting reports per memory (up to 63 of each kind) and forwards them uncorrectable first, each with the memory's latest address. Errors in descriptor buffer words that never reach memory (1, 2, 5, 26 to 31) are reported but do not flag a record. A descriptor buffer per slot collects the fields as they arrive. The payload FIFO holds 64 words and raises ``pay_hwm`` above 40. A descriptor is sent only when the event is classified and every payload response of the event has arrived. A ``pay_*`` word that finds the FIFO full truncates the event.

``crs_record_plan`` holds the payload side: the FIFO input, the burst planner, the ring offset and the TMR words PAY_PROD, payload offset and payload start. When the last burst of an event has been planned it registers the event's payload start and end, and a cycle later the length, each with one parity bit, and the descriptor buffer writes start and length from there. The page limit, the next page and the burst address are registered from the ring offset, so the planner makes no request in the cycle after a payload burst. ``crs_record_errq`` is the error queue. The sequencer, the reservation and DESC_PROD stay in ``crs_record``.

Registers that hold event data for longer than one pipeline step carry check bits, and a failed check flags the event's record WINDOW_UE as an uncorrectable word would. The check is made where the word is used.

.. list-table::
   :header-rows: 1
   :widths: 34 22 44

   * - Register
     - Protection
     - Checked
   * - Payload FIFO skid buffer (4 x 64)
     - parity per word
     - when the word leaves for the AXI writer, as ``pay_ue``
   * - Descriptor buffer skid buffer (4 x (64 + 5 index bits))
     - parity per word and index
     - when the word leaves, as an uncorrectable word while streaming
   * - Feature word assembly (3 x 16)
     - parity per feature
     - when the fourth feature writes the word
   * - Held tree result (class, flags, margin, 8 scores)
     - parity per field
     - at each of the six buffer writes, on the fields written
   * - Payload start and length
     - parity per word
     - when they are written to the descriptor buffer
   * - DESC_PROD, PAY_PROD, payload offset, payload start, reservation
     - TMR
     - every cycle

The rest are pipeline registers that data passes once: the FIFO and descriptor buffer read stages inside ``crs_ram_secded``, the AXI writer's W data register (held only while WREADY is low) and its address and response queues, which hold addresses and burst lengths but no event data.

The capture's ``ev_drop`` frees its slot through the trigger's ``slot_free`` input as well, and counts DROP_DESC in the register file.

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
     - signed 16-bit integer, and a signed 20-bit copy with 4 fraction bits for the energies
   * - Band energy per channel
     - unsigned 48-bit, 8 fraction bits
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

The detail coefficient of band ``D_j`` is ``P(d[n], K, 9 + 14)`` and its energy copy ``P(d[n], K, 5 + 14)``. The next level's input is ``P(s[n], 1/K, 15)``, unrounded to the integer. At level 5 the A5 coefficient is ``P(s[n], 1/K, 9 + 15)`` and its copy ``P(s[n], 1/K, 5 + 15)``. Every intermediate is kept in the 26-bit path. The L1 norms of the maps from the input to every intermediate value, computed from the lifting steps and edge rules over five levels, are at most 4.85 (``a`` at level 2), so every intermediate stays below 39,700 for full-scale input and the 17 integer bits hold it. A neighbour sum is larger, up to 9.24 times full scale (``a[n-1] + a[n]`` at level 2, about 75,700), so ``v`` keeps one more bit and the product is 27 by 16 bits. The largest output band norm is 2.625 (D2), about 21,500 for full scale, inside 16 bits. The energy copy holds 21,500 times 16 in 20 bits. A D1 sum of 1,024 such squares stays below 2^47. The error of each step is half an internal LSB plus the constant's quantization, under 0.01 LSB of output per level, far inside the 2-LSB limit.

Energy lanes. The energy copy ``c`` is split into a high lane (the signed integer part, ``h = c >>> 4``) and a low lane (the 4 fraction bits, ``l``, unsigned), so ``c*c = 256*h*h + 16*(2*h*l) + l*l``. The two lanes of one coefficient are packed in 16-bit saturating lanes and multiplied in one stage (``h*h``, ``2*h*l``, ``l*l``). The next stage sums the cross and low products into 32 bits beside ``h*h``, and a third adds ``256*h*h`` and that sum to the 48-bit accumulator, so the energy is exact. No lane ever saturates, which a bound checker asserts. Carrying the 4 fraction bits keeps a 3-LSB noise channel's A5 energy within 0.2 percent of the float value, where integer coefficients would be 30 percent off.

Log2. ``L(E)`` for ``E > 0``: ``n`` is the position of the leading one, ``i`` the next 8 bits below it (zero-filled when ``n < 8``), and ``L = 256 * n + TABLE[i]`` with ``TABLE[i] = round(256 * log2(1 + (i + 0.5) / 256))``. ``E_total`` summed over 16 channels and six bands stays below 2^55, so ``n`` is at most 54 and ``L`` fits Q8.8. Its error is below 0.005, inside 1/128, so a ratio of two is inside 1/64.

Tree result. Scores are at most 64 x 32,767 in magnitude, inside 24 bits, so no saturation is needed.
