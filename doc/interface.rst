Courser-IEC interface specification
===================================

Courser-IEC is one instance of a 16-channel impact-event classifier. It takes a multiplexed stream of 14-bit ADC words, conditions every channel, triggers on coincident hits, captures a window of every channel around each trigger, classifies the event with a boosted tree ensemble, codes the window losslessly and writes one record per event into a descriptor ring in system memory. This document gives everything that can be seen at the block's ports and registers. Internal unit boundaries are in the design description.

The block runs on one clock (``clk``, 64 MHz) with one synchronous active-low reset (``rst_n``). A frame is one sample of each of the 16 channels, so a frame of whole words takes at least 16 cycles (tag faults can give frames of one word) and the nominal sample rate is 4 MS/s per channel. Times in frames are called frames, times in clock cycles are called cycles.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 22 6 8 64

   * - Port
     - Dir
     - Width
     - Function
   * - ``clk``
     - in
     - 1
     - Clock, 64 MHz. Every register is clocked on its rising edge.
   * - ``rst_n``
     - in
     - 1
     - Synchronous reset, active low. Sampled on every rising edge of ``clk``.
   * - ``instance_id``
     - in
     - 2
     - Strapped instance number, static. Copied into every record and the INSTANCE register.
   * - ``time_sync``
     - in
     - 1
     - Time load request, asynchronous, active high. Any pulse of at least two cycles is seen once.
   * - ``s_adc_valid``
     - in
     - 1
     - ADC word valid. There is no ready, so the ADC is never stalled.
   * - ``s_adc_channel``
     - in
     - 4
     - Channel tag of the word.
   * - ``s_adc_data``
     - in
     - 14
     - Sample, signed two's complement. Codes -8192 and +8191 are the rails.
   * - ``s_axil_aw*``
     - in/out
     -
     - AXI4-Lite write address: ``awvalid``, ``awready``, ``awaddr[17:0]``, ``awprot[2:0]`` (ignored).
   * - ``s_axil_w*``
     - in/out
     -
     - AXI4-Lite write data: ``wvalid``, ``wready``, ``wdata[31:0]``, ``wstrb[3:0]``.
   * - ``s_axil_b*``
     - in/out
     -
     - AXI4-Lite write response: ``bvalid``, ``bready``, ``bresp[1:0]``.
   * - ``s_axil_ar*``
     - in/out
     -
     - AXI4-Lite read address: ``arvalid``, ``arready``, ``araddr[17:0]``, ``arprot[2:0]`` (ignored).
   * - ``s_axil_r*``
     - in/out
     -
     - AXI4-Lite read data: ``rvalid``, ``rready``, ``rdata[31:0]``, ``rresp[1:0]``.
   * - ``m_axi_aw*``
     - out/in
     -
     - AXI4 write address: ``awvalid``, ``awready``, ``awaddr[31:0]``, ``awlen[7:0]``, ``awsize[2:0]`` (always 3), ``awburst[1:0]`` (always INCR), ``awcache[3:0]`` (always 0011), ``awprot[2:0]`` (always 000).
   * - ``m_axi_w*``
     - out/in
     -
     - AXI4 write data: ``wvalid``, ``wready``, ``wdata[63:0]``, ``wstrb[7:0]`` (always all ones), ``wlast``.
   * - ``m_axi_b*``
     - in/out
     -
     - AXI4 write response: ``bvalid``, ``bready``, ``bresp[1:0]``.
   * - ``irq``
     - out
     - 1
     - Interrupt, level, active high.

The AXI4 master has no ID signals. It uses one ID, so the interconnect must return write responses in the order of the write addresses. It never reads.

ADC stream
----------

Each cycle with ``s_adc_valid`` high delivers one word. Words are expected in channel order 0 to 15, one frame after another, and ``s_adc_valid`` may be low for any number of cycles, also inside a frame.

Frame rules:

* A word tagged 0 starts a new frame.
* A word that follows a word tagged 15 starts a new frame whatever its tag. So does the first word after reset and the first word after the watchdog has fired.
* Inside a frame, a word whose tag is not greater than the tag of the previous kept word of the frame is discarded.
* A frame ends after 16 words, discarded words included, so the 17th word starts a new frame whatever its tag.
* When a frame ends (because the next one starts) with any channel missing, each missing channel takes its previous conditioned sample for that frame (its filter and mean-square state do not step), and one frame error is counted.

So a lost channel-0 word (tags 14, 15, 1, 2, ...) starts the next frame at the tag-1 word, fills channel 0 and keeps time. Losing both the channel-15 and the channel-0 word of consecutive frames (tags 13, 14, 1, 2, ..., 15, 0) discards the tag-1 word as the 16th word of the first frame, starts the next frame at the tag-2 word and counts two frame errors (channel 15 of the first frame, channels 0 and 1 of the second), so time is kept. A word too many in a frame (a repeated valid word) starts a frame early and advances time by one frame, with frame errors counted. Every frame is counted by the time counter, and every frame has a sample of every channel in the capture rings, so channels never slip against each other. A channel that has never had a word since reset takes 0.

ADC watchdog. When WATCHDOG cycles pass with ``s_adc_valid`` low (and WATCHDOG is not 0), the watchdog fires once. It fires, for its counter and IRQ_STATUS, 21 cycles after the WATCHDOG-th silent cycle at the port. The count runs from reset too. The frame in progress is then closed as if the next frame had started (its missing channels filled, and counted as a frame error when any is missing), every open capture window is completed by padding its remaining frames with each channel's sample of that closed frame, the record is flagged WATCHDOG, open candidates are cancelled (not counted as expired), and WATCHDOG is counted. The watchdog re-arms with the next valid word, which starts a new frame. The padded frames do not advance the time counter.

Signal conditioning
-------------------

Each channel is conditioned by the same arithmetic, with state held per channel. All shifts of signed values are arithmetic (floor).

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Step
     - Definition
   * - Input
     - ``x`` = signed 14-bit code, ``x_prev`` = the channel's previous code (0 after reset).
   * - High-pass
     - ``acc' = sat24(acc - (acc >>> HP_SHIFT) + ((x - x_prev) << 8))``, ``acc`` signed 24-bit (0 after reset), ``y = acc' >>> 8``.
   * - Gain
     - ``z = sat14((y * GAIN + 512) >>> 10)``, GAIN unsigned 12-bit with 1.0 = 1024.
   * - Clip
     - When ``x`` is -8192 or +8191 the sample is forced to ``z = x`` and counted as a clip. Filter state still takes the true value.
   * - Mean square
     - ``ms`` unsigned 32-bit in units of 1/16 LSB squared. ``ms' = max(MS_MIN, ms + (((z*z) << 4) - ms) >>> MS_SHIFT)`` with the difference taken as a signed 34-bit value. A channel with no update since reset uses the MS_MIN in force as its ``ms``, and ``ms`` is MS_MIN after an uncorrectable error in the channel's state.
   * - Freeze
     - ``ms' = ms`` when the channel has hit in an open candidate or any slot is capturing, as these stand after all earlier samples and the start of the sample's own frame. So the first sample of the frame that ends a capture or expires a candidate is no longer frozen by it, and a sample that opens or qualifies a candidate is not frozen by that candidate or its slot. (With corrupted tags, a channel that recurs within four words can lose the earlier word's update.)
   * - Hit
     - The channel hits when ``(z*z) << 12 > T*T * ms``, both sides 48-bit unsigned, with ``T`` the channel's 8-bit threshold multiple (1.0 = 16) and ``ms`` the value before this sample's update.

``sat14`` saturates to -8192 and +8191 and ``sat24`` to the signed 24-bit range. Saturation after the gain lands on a rail too, so a rail value in a window always means a clipped or saturated sample. The conditioned sample ``z`` is what the capture rings hold, what the transforms see and what a decoded payload gives back.

Events
------

Candidate and trigger. The first hit while triggering is allowed opens a candidate at the frame of that hit (its first-hit frame, time ``t0``). Every channel that hits in the first COINC_WINDOW frames of the candidate (frames ``t0`` to ``t0 + COINC_WINDOW - 1``) joins its hit mask. The candidate qualifies in the cycle its mask reaches COINC_COUNT channels, and a qualified candidate is a trigger. A candidate that has not qualified after COINC_WINDOW frames is cancelled when frame ``t0 + COINC_WINDOW`` starts, and counted as expired. Only one candidate is open at a time.

Triggering is allowed when CTRL.TRIG_EN is 1, from the first frame that is written to the capture rings after the init sweep (the first frame whose first word arrives at the ADC port 2,048 or more cycles after reset ends, or the frame before it when that one's first word arrived fewer than 32 cycles earlier, so the order is free inside that window), and only from the P-th frame counted after a configuration is applied (after reset, from the frame with sequence number P - 1, the first frame after reset being number 0). Hits in earlier frames are ignored. Frames are counted where their first word arrives at the ADC port. The first frame counted after an apply is the first one whose first word arrives after the cycle in which the COMMIT write was accepted and that starts after the event boundary the commit waited for (with no boundary awaited, the first condition alone). A boundary made by a frame start (a candidate that expires, a capture that ends) is placed at that frame's first word, so the next frame is the first counted. Clearing TRIG_EN cancels an open candidate (not counted as expired). A CTRL write changes TRIG_EN for the words that reach the ADC port from 22 cycles before the write is accepted on, and the word 23 cycles before may take either value. New front-end settings (FILTER, MS_MIN, GAIN) take effect from the first frame that starts after the apply, that is from the first frame counted after it.

Hold-off. A trigger with first-hit frame ``t0`` holds off frames ``t0`` to ``t0 + HOLDOFF - 1``, with the HOLDOFF in force at the trigger, so a later apply does not change a hold-off that is running. A candidate whose first hit falls inside the hold-off of the latest trigger is a retrigger candidate. When it qualifies it is counted as a retrigger, the event whose hold-off it fell in gets the RETRIGGER flag if that event's descriptor write has not started (either outcome when the retrigger is decided in the cycle of its first descriptor address handshake or the next), and it gets no slot or record of its own. Hold-off applies to dropped triggers too.

Slots. There are two slots. A trigger takes a free slot (slot 0 first) or, when both are busy, is counted as dropped (DROP_SLOT). The slot captures the configuration the event needs: timestamp, window start, W, P, generation, tree bank, and the per-channel threshold products ``T*T*ms`` with each channel's mean square as it stands after the qualifying word's own update. Later configuration changes never reach it. A slot is held until its record has been written or the event has been dropped. The slot is chosen when the trigger's qualifying word has passed the front end and the hit test, 25 cycles after the word was at the ADC port, so a trigger takes a slot whose last descriptor response arrives up to 25 cycles after that word. Such a slot freezes the mean squares from the word after the qualifying word on, like any other capturing slot.

Window. The window of a trigger starts P frames before its first-hit frame and is W frames long. When fewer than P frames have been written to the capture rings since reset, the window start is the first written frame, the window keeps its length W, the record reports the pretrigger actually captured, and the record is flagged PRETRIG_SHORT. A slot is capturing from its trigger until the frame after the last frame of its window starts (or the watchdog has padded the window), or until it is freed, whichever comes first. A slot can be freed while its window is still open, by a drop for want of a descriptor or by the record of an event that an event clear ended (ABORTED, Control state). It then stops capturing at once: its later frames are captured for no event, it no longer holds the event boundary, and it freezes no mean square from the word that was at the ADC port 24 cycles before the cycle it is freed in. For a record that cycle is the one of its last descriptor write response.

Readout. Slots are read out in trigger order, one at a time, at one sample per cycle in sample-major order (frame k of channels 0 to 15, then frame k + 1). A readout starts once its window's first frame has been written and the previous event's transform drain and feature pass are done. When it starts, one descriptor is reserved. If no descriptor is free, or CTRL.RING_EN is 0, the event is dropped (DROP_DESC) and its slot is freed before any payload is written.

Payload backpressure. The readout pauses while the payload FIFO is above its high-water mark, as long as every unread sample of the event being read and of the queued event can still be read before it is 4,032 frames old assuming no further pause. Past that point the readout runs on and the payload is truncated instead (see Record writer). Between two readouts the transform drain of the event read last pauses by the same rule, so the queued events stay readable in time. Frames shorter than 16 words can age a window faster than a running readout reads it, and such a readout ends early when its next frame is 4,064 frames old (Errors). So a window is never read after its ring has overwritten it.

Retriggers. Every qualified coincidence inside a hold-off counts, so the ringing of the triggering impact itself usually adds several retriggers and sets RETRIGGER on most records. The counter therefore shows hold-off activity, not independent impacts.

Counters. TRIGGERS counts qualified candidates that were not retriggers. Each trigger ends as exactly one record (RECORDS) or one drop (DROPS, which is DROP_SLOT + DROP_DESC + DROP_DESC_ERR). With no event in flight, ``TRIGGERS = RECORDS + DROPS``. Each record and each trigger carries its event number, the value of TRIGGERS after the trigger's increment. TRIGGERS reads the new value from the cycle after its trigger, every other counter from the second cycle after its event. CE and UE take up to seven words of one unit's memories in a cycle, and a larger burst of one unit is added seven words a cycle over the following cycles.

Configuration generations. Software writes the shadow copy of the configuration registers and then writes COMMIT. The shadow set is applied at the next event boundary, a cycle with no open candidate and no slot capturing. The applied set gets the next generation number (8 bits, wrapping from 255 to 1, so that generation 0 only ever names the reset configuration), triggering is held off for P frames under the new settings, and COMMIT_DONE is raised. If the shadow set is invalid when it is due (a value out of range, or BANK_SEL naming a bank that is BAD), nothing is applied, COMMIT.REFUSED is set and COMMIT_REFUSED is raised. A commit applies the FILTER, MS_MIN and GAIN values that were held when its COMMIT write was accepted, and checks FILTER as held then. A write to one of these registers while a commit is pending reads back at once and is applied by the next commit. Clearing TRIG_EN makes a boundary within W + COINC_WINDOW frames, so a commit under continuous triggering completes by clearing TRIG_EN.

Classification
--------------

Feature vector. At the end of each readout the block forms a vector of 64 signed 16-bit features. Frame numbers ``k`` count from the first frame of the window (0 to W - 1). A sample is over threshold when ``(z*z) << 12`` exceeds the channel's threshold product stored in the slot.

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Index
     - Feature
   * - 0 to 15
     - Peak of channel c: largest ``|z|`` in the window (0 to 8192).
   * - 16 to 31
     - First arrival of channel c: first ``k`` over threshold, or -1.
   * - 32 to 35
     - Arrival order: channel number of the first, second, third and fourth channel to arrive, sorted by first arrival with ties to the lower channel, -1 where fewer channels arrived.
   * - 36
     - Arrival spread: latest minus earliest first arrival over the channels that arrived, 0 when none did.
   * - 37
     - Channels hit: number of channels with a first arrival.
   * - 38
     - Clip count: samples of the window at a rail, all channels, saturating at 32767.
   * - 39
     - Rise time: for the channel with the largest peak (ties to the lower channel), the frame of its first peak sample minus its first arrival, or -1 when it has no arrival.
   * - 40 to 55
     - Duration of channel c: last ``k`` over threshold minus first arrival plus 1, or 0.
   * - 56 to 61
     - Band energy ratios for D1, D2, D3, D4, D5 and A5: ``L(E_b) - L(E_total)``, Q8.8.
   * - 62
     - Total energy ``L(E_total)``, Q8.8.
   * - 63
     - Channel with the largest peak, ties to the lower channel.

Band energies come from the 9/7 transform of the window. ``E_b`` is the exact sum over all 16 channels of the band's energy squares. Each coefficient is carried with 7 fraction bits (8 for A5), and its square is rounded half up to 8 fraction bits for D1, 10 for D2 and D3, 12 for D4 and D5 and 14 for A5. Each band is scaled to units of 2^-14 LSB squared as given under Fixed-point formats. ``E_total`` is the sum of the six bands, and ``L(E)`` the table logarithm given under Fixed-point formats, with ``L(0) = 0``.

Trees. A bank holds up to 8,192 nodes, a root table of 64 entries, a tree count (0 to 64), a class count (2 to 8) and a software ID. Each tree is walked from its root. At an internal node, the walk goes to the left child when ``feature[index] < threshold`` (signed) and to the right child otherwise. A leaf adds its signed score to its class. A walk that reads 8 nodes without reaching a leaf is malformed. The result is the class with the largest score (ties to the lower class) among classes 0 to class count - 1, and the margin, best score minus second-best score. A margin below LOWCONF_MARGIN sets LOW_CONF. Scores are exact (64 leaves of 16 bits fit in 24 bits). A leaf whose class is at or above the class count still adds to that class's reported score, but that class takes no part in the argmax. Margin and LOW_CONF are formed the same way for an unclassified event.

A tree whose walk meets an uncorrectable node word or root entry adds no score, and the other trees are still walked. An uncorrectable word found in a bank's nodes or root table, by a walk, a window read or the scrubber, marks the bank BAD. The event is unclassified (class 15) when the bank has a tree count of 0 (NO_BANK), when its bank is BAD at the start of the walk (NO_BANK), when a tree is malformed (MALFORMED), when a node read is uncorrectable (BANK_UE, and the bank is marked BAD), or when the window had an uncorrectable error (WINDOW_UE or FE_UE). Scores are still reported as accumulated.

Node word, 56 bits:

.. list-table::
   :header-rows: 1
   :widths: 20 20 60

   * - Bits
     - Internal node
     - Leaf
   * - 55
     - 0
     - 1
   * - 54:49
     - feature index
     - 54:52 class, 51:16 zero
   * - 48:33
     - threshold, signed
     -
   * - 32:26
     - zero
     -
   * - 25:13
     - left child index
     -
   * - 12:0
     - right child index
     - 15:0 score, signed

Bank use and loading. Each bank has a use count: one if the active configuration selects it, plus one for each slot whose configuration selects it. The configuration in force after reset (generation 0) holds no bank, so both banks can be loaded before the first COMMIT. Events triggered under generation 0 are classified with bank 0 as it is then. A slot of generation 0 holds bank 0. A bank is writable (nodes, root table, BANKn_ID, BANKn_SIZE) only while its use count is 0 and it is not BAD. Any other write to it gets SLVERR and changes nothing. Reselecting the same bank in a new generation keeps it in use. An uncorrectable node word marks the bank BAD (sticky), and a commit that selects a BAD bank is refused. CMD.BANKn_CLEAR on a bank not in use reruns the bank's init sweep (all nodes and roots zero, 2,048 cycles), clears BAD, sets BANKn_SIZE to its reset value, keeps BANKn_ID and leaves the bank empty for reloading. BANK_CLEAR on a bank in use gets SLVERR. A bank write that arrives during the bank's init sweep is held (its response is delayed) until the sweep ends. For bank writes, an apply made by a frame start falls 24 to 26 cycles after that frame's first word was at the ADC port, and a bank write accepted in that span may go either way.

Records
-------

Rings. Software provides a descriptor ring of ``2^DESC_COUNT`` descriptors of 256 bytes at DESC_BASE, and a payload ring of ``PAY_PAGES * 4096`` bytes at PAY_BASE. DESC_PROD and DESC_CONS are 16-bit free-running indices, descriptor ``i`` lives at ``DESC_BASE + 256 * (i mod 2^DESC_COUNT)``, and the ring is full when ``DESC_PROD - DESC_CONS`` (mod 2^16) equals the count. PAY_PROD and PAY_CONS are 32-bit free-running byte counts, always multiples of 8, and byte count ``b`` lives at ``PAY_BASE + (b mod (PAY_PAGES * 4096))``. Software frees space by advancing DESC_CONS and PAY_CONS (normally to the end of the last payload it has consumed). The writer never writes a descriptor or payload byte that software has not freed.

Order of writes for one event:

1. At readout start one descriptor is reserved (or the event dropped).
2. Payload words stream to the payload ring from PAY_PROD on, in INCR bursts of 1 to 16 beats that never cross a 4 KB boundary. Before each burst the writer checks that the ring has room for it. If it has not, or if the payload FIFO has overflowed during the event, that burst and every later word of the event are discarded (including words already in the FIFO) and the record is flagged TRUNCATED. A truncated payload is therefore a prefix of the event's stream in whole 64-bit words.
3. When the event is classified and every payload write response of the event has arrived, the descriptor is written as two 16-beat bursts to the descriptor at DESC_PROD, with the payload error flag already known.
4. If a descriptor word turns out uncorrectable while it is sent, and words 0 and 3 have already left, words 0 to 3 are written again as one 4-beat burst with WINDOW_UE, UNCLASSIFIED and class 15 before DESC_PROD advances. When every descriptor response is OKAY, DESC_PROD is advanced, RECORDS is counted and the RECORD interrupt is raised. If either is an error, the event counts as dropped (DROP_DESC_ERR), DESC_PROD is not advanced (the next record reuses the descriptor), the address is logged in AXI_ERR_ADDR and DESC_ERR is raised.

A payload write response that is not OKAY flags the record PAYLOAD_ERR, logs the address and raises PAYLOAD_ERR. PAY_PROD advances by 8 for every payload word written, when its burst passes the room check, also for events that are later dropped, so a dropped event's payload space is skipped. Records leave in trigger order. At most four bursts are outstanding.

Freeing space. The payload start and length of word 4 are exact in every published record, whatever its flags. A record's payload occupies byte counts ``start`` to ``start + length - 1``, and software that has consumed the record frees its payload by writing ``start + length`` to PAY_CONS, a write that PAY_CONS accepts as long as records are freed in order. A record's start equals the previous record's start plus length, except after a DROP_DESC_ERR, whose skipped payload lies between the two records and is freed with the later one. The writer forms start and length from its own producer count. When an uncorrectable error hits either of them on the way to memory, in the writer's registers, its descriptor buffer or its skid buffer, the record is flagged WINDOW_UE and UNCLASSIFIED with class 15, and word 4 is written from that count instead of the stored word, so the flagged record still carries the exact start and length. That error leaves the payload itself unchanged. Software frees descriptors by advancing DESC_CONS towards DESC_PROD and needs no descriptor field for it.

Descriptor layout (256 bytes, 32 little-endian 64-bit words; fields not listed are 0):

.. list-table::
   :header-rows: 1
   :widths: 10 18 72

   * - Word
     - Bits
     - Field
   * - 0
     - 7:0
     - Magic 0xC5
   * - 0
     - 9:8
     - Instance ID
   * - 0
     - 31:16
     - Flags (table below)
   * - 0
     - 63:32
     - Event number
   * - 1
     - 47:0
     - Timestamp: time of the first-hit frame
   * - 1
     - 55:48
     - Configuration generation
   * - 2
     - 11:0
     - Window length W in frames
   * - 2
     - 26:16
     - Pretrigger captured in frames
   * - 2
     - 32
     - Tree bank index
   * - 2
     - 63:48
     - Tree bank software ID
   * - 3
     - 15:0
     - Hit mask of the trigger's coincidence
   * - 3
     - 19:16
     - Class, 15 when unclassified
   * - 3
     - 47:24
     - Margin
   * - 4
     - 31:0
     - Payload start, payload ring byte count (PAY_PROD when the event's first word was due, or when its payload was discarded whole), exact in a flagged record too
   * - 4
     - 63:32
     - Payload length in bytes (multiple of 8)
   * - 5
     - 31:0
     - Coefficients in the full stream (16 * W)
   * - 6 to 9
     - 
     - Class scores, two per word, class ``2i`` in bits 31:0 and ``2i + 1`` in bits 63:32 of word ``6 + i``, sign-extended from 24 bits
   * - 10 to 25
     - 
     - Feature vector, four per word, feature ``4i + j`` in bits ``16j + 15 : 16j`` of word ``10 + i``

Descriptor flags (word 0, bit 16 + n):

.. list-table::
   :header-rows: 1
   :widths: 8 20 72

   * - n
     - Flag
     - Meaning
   * - 0
     - TRUNCATED
     - Payload shorter than the stream (ring full or FIFO overflow)
   * - 1
     - PAYLOAD_ERR
     - A payload write got an error response
   * - 2
     - WINDOW_UE
     - An uncorrectable error in a capture ring word of the window
   * - 3
     - UNCLASSIFIED
     - Class is 15
   * - 4
     - MALFORMED
     - A tree walk read 8 nodes without a leaf
   * - 5
     - NO_BANK
     - The bank was BAD or had no trees
   * - 6
     - BANK_UE
     - An uncorrectable node word during the walk
   * - 7
     - LOW_CONF
     - Margin below LOWCONF_MARGIN
   * - 8
     - RETRIGGER
     - A retrigger fell in this event's hold-off
   * - 9
     - PRETRIG_SHORT
     - Window start clamped after reset
   * - 10
     - TIME_LATE
     - A time load moved time backwards since the previous trigger
   * - 11
     - FRAME_ERR
     - A frame of the window had a missing channel
   * - 12
     - FE_UE
     - The window overlaps an uncorrectable error in front-end state or its settling time
   * - 13
     - WATCHDOG
     - The window was padded by the ADC watchdog
   * - 14
     - ABORTED
     - The event was ended by the progress guard or by a control check before its record was complete (Errors, Control state)

Payload format
--------------

The payload of an event is the Rice-coded 5/3 wavelet transform of its window, 16 * W coefficients, as one bit stream packed from bit 0 of the first 64-bit word upward. The last word is padded with zeros.

5/3 transform. Each channel's window ``x[0..W-1]`` is transformed over five levels. At one level with input ``x`` of even length ``N``::

   d[n] = x[2n+1] - ((x[2n] + x[2n+2]) >>> 1)        with x[N] = x[N-2]
   s[n] = x[2n] + ((d[n-1] + d[n] + 2) >>> 2)         with d[-1] = d[0]

for ``n = 0 .. N/2 - 1``. ``d`` is the level's detail band (D1 to D5), ``s`` is the next level's input, and the ``s`` of level 5 is band A5. All values fit in 16 bits signed.

Coefficient order. The order is fixed by a slot schedule that visits frame slots ``f = 0, 1, ..., W + 80`` and, in each, channels ``c = 0 .. 15``. Slot ``(f, c)`` belongs to level 1 when ``f`` is odd, to level ``2 + t`` when ``f`` is even, ``f > 0`` and ``f/2`` has ``t <= 3`` trailing zero bits, and to no level otherwise. Each level of each channel keeps a queue of its input values (level 1 receives ``x[f]`` in slot ``(f, c)`` for ``f < W``, before the slot's step). In a slot of level ``j`` the channel's level ``j`` does exactly one of:

* if two unconsumed input values are queued: consume them as pair ``m``. For ``m >= 1`` this completes output pair ``m - 1`` (``d[m-1]`` and ``s[m-1]``), for ``m = 0`` nothing is output;
* otherwise, if all ``N_j / 2`` input pairs are consumed and pair ``N_j/2 - 1`` has not been output: output it, using the edge rule ``x[N] = x[N-2]``;
* otherwise nothing.

When a step outputs pair ``n``, ``d[n]`` is appended to the payload as band ``D_j`` of channel ``c``, and ``s[n]`` is pushed to level ``j + 1`` of the same channel, or appended as band A5 right after the D5 coefficient when ``j = 5``. ``N_j = W / 2^(j-1)``. The last output is the A5 pair of channel 15 in slot ``(W + 80, 15)``.

Rice code. Each coefficient ``v`` is coded with the current parameter ``k`` of its context, the pair (channel, band), 96 contexts in all. Every context starts each event at ``k = 4``.

* ``u = 2v`` for ``v >= 0`` and ``u = -2v - 1`` for ``v < 0`` (0 to 65535).
* ``q = u >> k``. If ``q < 16`` the code is ``q`` one bits, one zero bit, then the ``k`` low bits of ``u`` from bit 0 up. Otherwise the code is 16 one bits followed by the 16 bits of ``u`` from bit 0 up.
* After every 32 coefficients of a context, ``S`` being the sum of their ``u``, the context's ``k`` becomes 0 when ``S < 32`` and ``min(15, floor(log2(S)) - 5)`` otherwise.

Bits of a code enter the stream in the order listed. A decoder that knows W rebuilds the window from the payload and the schedule above. For a TRUNCATED record it decodes the codes that lie wholly inside the written words.

A readout that ends early (Errors) gives the payload of a shorter window of W' frames, W' being the end of the 32-frame group that holds the last sample read but at least 256, in which every sample after the last one sent is zero. The record is flagged WINDOW_UE, and the last sample sent need not hold the ADC's value.

Register map
------------

Registers are 32 bits wide at word addresses. Reads and writes to an address not listed get SLVERR (reads return 0). A write to a read-only register gets SLVERR and changes nothing. Byte strobes apply to every writable register, IRQ_STATUS and CMD included. A write to a root table entry or a node word must have all strobes set, and a BANKn_SIZE write with a tree count above 64 or a class count outside 2 to 8 is refused, both with SLVERR and no change. Address bits 1:0 are ignored. Reset values are given in hexadecimal. "TMR" marks words held in three voted copies. Every configuration and control-state register is TMR. Shadow registers hold the next configuration, and their active copies are read at the shadow address plus 0x100.

.. list-table::
   :header-rows: 1
   :widths: 9 16 6 11 6 52

   * - Offset
     - Name
     - Access
     - Reset
     - TMR
     - Fields
   * - 0x000
     - ID
     - RO
     - 43525301
     -
     - Block identifier
   * - 0x004
     - INSTANCE
     - RO
     - strap
     -
     - [1:0] ``instance_id``
   * - 0x008
     - CTRL
     - RW
     - 00000004
     - yes
     - [0] TRIG_EN, [1] RING_EN, [2] SCRUB_EN
   * - 0x00C
     - COMMIT
     - RW
     - 00000000
     - yes
     - Write [0]=1 to request a commit. A request while one is pending adds nothing. Read: [0] PENDING, [1] REFUSED (last commit refused, cleared by the next request)
   * - 0x010
     - CMD
     - WO
     -
     -
     - [0] BANK0_CLEAR, [1] BANK1_CLEAR, [2] COUNTERS_CLEAR, [3] ERRLOG_POP. Reads return 0. A write whose BANKn_CLEAR names a bank in use gets SLVERR and none of its commands is carried out
   * - 0x014
     - STATUS
     - RO
     - 
     -
     - [0] INIT_DONE (set when the ring sweep and both bank sweeps after reset have ended), [1] COMMIT_PENDING, [3:2] SLOT_BUSY, [4] READOUT_ACTIVE, [15:8] GENERATION
   * - 0x018
     - SCRUB_INTERVAL
     - RW
     - 00000100
     - yes
     - [15:0] cycles between scrub reads of each memory (0 acts as 1)
   * - 0x020
     - IRQ_STATUS
     - RW1C
     - 00000000
     - yes
     - Interrupt causes, table below
   * - 0x024
     - IRQ_ENABLE
     - RW
     - 00000000
     - yes
     - One enable per cause
   * - 0x030
     - TIME_LO
     - RO
     -
     -
     - Time of the current frame [31:0]. Reading it latches TIME_HI
   * - 0x034
     - TIME_HI
     - RO
     -
     -
     - [15:0] time [47:32] as latched by the last TIME_LO read
   * - 0x038
     - TIME_LOAD_LO
     - RW
     - 00000000
     - yes
     - Time loaded on ``time_sync`` [31:0]
   * - 0x03C
     - TIME_LOAD_HI
     - RW
     - 00000000
     - yes
     - [15:0] time loaded [47:32]
   * - 0x040
     - WINDOW
     - RW shadow
     - 01000400
     - yes
     - [11:0] W frames (256 to 2048, multiple of 32), [26:16] P frames (128 to 1024, less than W)
   * - 0x044
     - HOLDOFF
     - RW shadow
     - 00000400
     - yes
     - [15:0] hold-off in frames
   * - 0x048
     - COINC
     - RW shadow
     - 00400002
     - yes
     - [4:0] COINC_COUNT (1 to 16), [31:16] COINC_WINDOW frames (1 to 65535)
   * - 0x04C
     - FILTER
     - RW shadow
     - 00000C0A
     - yes
     - [3:0] HP_SHIFT (2 to 15), [11:8] MS_SHIFT (4 to 15)
   * - 0x050
     - MS_MIN
     - RW shadow
     - 00000100
     - yes
     - [31:0] mean-square floor, 1/16 LSB squared
   * - 0x054
     - WATCHDOG
     - RW shadow
     - 00004000
     - yes
     - [23:0] ADC gap limit in cycles, 0 disables
   * - 0x058
     - CLASSIFY
     - RW shadow
     - 00000000
     - yes
     - [0] BANK_SEL, [31:8] LOWCONF_MARGIN
   * - 0x060 + 4i
     - GAIN_i (i = 0..7)
     - RW shadow
     - 04000400
     - yes
     - [11:0] gain of channel 2i, [27:16] gain of channel 2i + 1, 1.0 = 1024
   * - 0x080 + 4i
     - THRESH_i (i = 0..3)
     - RW shadow
     - 50505050
     - yes
     - byte j = threshold multiple of channel 4i + j, 1.0 = 16
   * - 0x0A0
     - DESC_BASE
     - RW
     - 00000000
     - yes
     - [31:8] descriptor ring base (256-byte aligned)
   * - 0x0A4
     - DESC_COUNT
     - RW
     - 00000004
     - yes
     - [3:0] log2 of the descriptor count (1 to 15)
   * - 0x0A8
     - DESC_PROD
     - RO
     - 00000000
     - yes
     - [15:0] producer index
   * - 0x0AC
     - DESC_CONS
     - RW
     - 00000000
     - yes
     - [15:0] consumer index
   * - 0x0B0
     - PAY_BASE
     - RW
     - 00000000
     - yes
     - [31:12] payload ring base (4 KB aligned)
   * - 0x0B4
     - PAY_PAGES
     - RW
     - 00000001
     - yes
     - [15:0] payload ring size in 4 KB pages (1 or more)
   * - 0x0B8
     - PAY_PROD
     - RO
     - 00000000
     - yes
     - Payload producer byte count
   * - 0x0BC
     - PAY_CONS
     - RW
     - 00000000
     - yes
     - Payload consumer byte count ([2:0] ignored, read as 0)
   * - 0x0C0 + 4n
     - counters
     - RO
     - 00000000
     - yes
     - Table below
   * - 0x100
     - ERRLOG_STATUS
     - RO
     - 00000000
     - 
     - [4:0] entries held (0 to 16), [8] OVERFLOW
   * - 0x104
     - ERRLOG_ENTRY
     - RO
     - 00000000
     - 
     - Oldest entry: [15:0] word address, [21:16] memory ID, [30] UE, [31] VALID
   * - 0x110
     - AXI_ERR_ADDR
     - RO
     - 00000000
     - yes
     - Address of the last write burst with an error response
   * - 0x114
     - AXI_ERR_INFO
     - RO
     - 00000000
     - yes
     - [1:0] BRESP, [2] 1 for a descriptor write, 0 for payload
   * - 0x140 to 0x18C
     - active copies
     - RO
     -
     - yes
     - Applied configuration, same layout and reset values as 0x040 to 0x08C. 0x15C is not listed.
   * - 0x1C0 + 16b
     - BANKb_STATE
     - RO
     - 00000000
     - 
     - [1:0] use count, [8] BAD, [9] INIT_BUSY
   * - 0x1C4 + 16b
     - BANKb_ID
     - RW
     - 00000000
     - yes
     - [15:0] software ID of bank b
   * - 0x1C8 + 16b
     - BANKb_SIZE
     - RW
     - 00000200
     - yes
     - [6:0] tree count (0 to 64), [11:8] class count (2 to 8)
   * - 0x1000 + 0x100b + 4t
     - ROOTb_t
     - RW
     - 00000000
     - 
     - [12:0] root node of tree t of bank b (SECDED array)
   * - 0x20000 + 0x10000b + 8n
     - NODEb_n low
     - RW
     - 00000000
     - 
     - Node n bits 31:0. A write is held until the high word is written
   * - 0x20004 + 0x10000b + 8n
     - NODEb_n high
     - RW
     - 00000000
     - 
     - [23:0] node n bits 55:32. A write stores the whole node

Bank window reads follow the same use rule as writes: a read of a bank that is in use or BAD gets SLVERR and returns 0. BANKn_ID, BANKn_SIZE and BANKb_STATE are read at any time. A read of a node or root with an uncorrectable error returns SLVERR. A node low-word write is held in a staging register of the bank, and the next high-word write to that bank stores it, with its own bits 55:32, at the high word's node. The staged word stays until the next low-word write of that bank.

Counters, 32 bits, wrapping, cleared together by CMD.COUNTERS_CLEAR:

.. list-table::
   :header-rows: 1
   :widths: 12 22 66

   * - Offset
     - Counter
     - Counts
   * - 0x0C0
     - TRIGGERS
     - Triggers (not retriggers)
   * - 0x0C4
     - RECORDS
     - Descriptors published
   * - 0x0C8
     - DROPS
     - All drops
   * - 0x0CC
     - DROP_SLOT
     - Triggers with both slots busy
   * - 0x0D0
     - DROP_DESC
     - Events with no free descriptor at readout start
   * - 0x0D4
     - DROP_DESC_ERR
     - Events whose descriptor write got an error response
   * - 0x0D8
     - RETRIGGERS
     - Retriggers
   * - 0x0DC
     - FRAME_ERRORS
     - Frames with a missing channel
   * - 0x0E0
     - WATCHDOG
     - Watchdog firings
   * - 0x0E4
     - CE
     - Corrected single-bit errors, all memories
   * - 0x0E8
     - UE
     - Uncorrectable errors, all memories
   * - 0x0EC
     - TMR_FIX
     - TMR words corrected
   * - 0x0F0
     - TRUNCATED
     - Events whose payload was truncated, counted when the event's last burst is planned
   * - 0x0F4
     - PAYLOAD_ERR
     - Payload write bursts with an error response
   * - 0x0F8
     - CAND_EXPIRED
     - Candidates that expired

Interrupt causes (IRQ_STATUS and IRQ_ENABLE bit n). A cause in cycle t sets its IRQ_STATUS bit from cycle t + 1, and ``irq`` is high exactly while IRQ_STATUS AND IRQ_ENABLE is nonzero.

.. list-table::
   :header-rows: 1
   :widths: 8 22 70

   * - n
     - Cause
     - Set when
   * - 0
     - RECORD
     - A descriptor is published
   * - 1
     - DROP
     - Any drop is counted
   * - 2
     - DESC_ERR
     - A descriptor write got an error response
   * - 3
     - PAYLOAD_ERR
     - A payload write got an error response
   * - 4
     - UE
     - Any uncorrectable memory error
   * - 5
     - BANK_BAD
     - A bank is marked BAD
   * - 6
     - TIME_LATE
     - A time load moved time backwards
   * - 7
     - WATCHDOG
     - The ADC watchdog fired
   * - 8
     - FRAME_ERR
     - A frame error is counted
   * - 9
     - COMMIT_DONE
     - A configuration is applied
   * - 10
     - COMMIT_REFUSED
     - A commit is refused
   * - 11
     - CE
     - Any corrected memory error
   * - 12
     - TMR_FIX
     - A TMR word is corrected
   * - 13
     - ERRLOG_OVERFLOW
     - An error could not be logged, because the log or a unit's report queue was full or a flop array's scrub report met a user read's report (raised by every error that sets OVERFLOW)

Ring registers (DESC_BASE, DESC_COUNT, PAY_BASE, PAY_PAGES) can be written only while RING_EN is 0 and no event holds a reserved descriptor; otherwise SLVERR. A DESC_CONS write is accepted only when it moves the index forward by no more than the published records (``new - old <= DESC_PROD - old``, mod 2^16), and a PAY_CONS write only when ``new - old <= PAY_PROD - old`` (mod 2^32); otherwise SLVERR and no change. A write of 0 to DESC_COUNT or PAY_PAGES gets SLVERR and changes nothing.

Time
----

The time counter is 48 bits and counts frames. It is 0 after reset and each frame start adds 1, so the first frame after reset has time 1. A rising edge of ``time_sync``, after a two-flop synchronizer, makes the next frame that starts take the time TIME_LOAD instead. Frame starts are seen at the front end's output, about 24 cycles after the frame's first word is at the ADC port. With the rising edge at the ``time_sync`` pin in cycle E, the load goes to a frame whose first word reaches the ADC port after cycle E + 8 if no earlier frame took it, never to one whose first word arrived before cycle E - 24, and for a frame whose first word arrives in between the order is free. When the loaded time is less than the time the frame would have had, TIME_LATE is raised and the next trigger's record is flagged TIME_LATE. A second edge before the load is done replaces nothing (the load happens once).

Errors
------

Every memory word carries a (64,56) or smaller Hsiao SECDED code, and every TMR word has three copies with one parity bit each. The test of the design flips bits in all of them.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Condition
     - Outcome
   * - Channel tag out of order or word lost
     - Frame error counted and FRAME_ERR raised. Frame rules above. The record of a window containing the frame is flagged FRAME_ERR.
   * - Both slots busy at a trigger
     - DROP_SLOT and DROPS counted, DROP raised.
   * - No free descriptor at readout start
     - DROP_DESC and DROPS counted, DROP raised, no payload written.
   * - Payload ring full or FIFO overflow
     - Payload truncated to whole words, record flagged TRUNCATED, TRUNCATED counted, payload length exact.
   * - Error response on a payload write
     - Record flagged PAYLOAD_ERR, PAYLOAD_ERR counted and raised, address logged.
   * - Error response on a descriptor write
     - DROP_DESC_ERR and DROPS counted, DESC_PROD not advanced, address logged, DESC_ERR raised.
   * - Single-bit memory error
     - Data corrected, outputs unchanged, CE counted and raised, entry logged, word written back.
   * - Double-bit error in a capture ring word of a window
     - Record flagged WINDOW_UE and unclassified, UE counted and raised, entry logged.
   * - Double-bit error in a tree bank node or root table entry
     - Bank marked BAD, event unclassified and flagged BANK_UE, UE and BANK_BAD raised.
   * - Double-bit error in a channel's front-end state
     - The channel's filter state and mean square restart (``x_prev`` = current code, ``acc`` = 0, ``ms`` = MS_MIN). Every window that overlaps the frames from the error to ``2^(HP_SHIFT+3)`` frames after it is flagged FE_UE and unclassified.
   * - Double-bit error in any other memory (transform, coder, FIFO, feature or descriptor state)
     - The record of the event that used the word is flagged WINDOW_UE and unclassified, UE counted and raised.
   * - Failed control check of the trigger
     - The open candidate is cancelled and no trigger is taken for P frames. The cancelled candidate is counted in neither CAND_EXPIRED nor RETRIGGERS. The failure ends the hold-off of the latest trigger, so a candidate that opens after the P frames is a trigger even where that hold-off would still run. Every window that reaches back to the failure is flagged FE_UE and unclassified, as after a front-end UE, and so is a trigger taken in the failure's cycle. Slots already held are not affected. UE counted and raised, entry logged with memory ID 23.
   * - Failed control check of the capture readout
     - The readout is ended by the record writer's event clear and its record is written ABORTED. Events still queued are read as usual. UE counted and raised, entry logged with memory ID 39, address 1.
   * - Failed control check of the capture writer or its poison table
     - Every sample read from the failure until 4,104 frames later is marked uncorrectable, so every record of a window read in that span is flagged WINDOW_UE and unclassified. UE counted and raised, entry logged with memory ID 39, address 0 or 2.
   * - Single-bit error in a register that holds event data (capture packer, last samples, staging word and readout buffer, 5/3, 9/7, band energy and coder written flags, coder packer, record writer skid buffers, feature word assembly, held tree result, payload start and length, and the copies of the length)
     - Data corrected, outputs unchanged, CE counted and raised, entry logged with the register group's memory ID (table below). Each check that finds the upset is counted, at the point and by the rule that the design description gives for the group (Register protection). A corrected value is written back, so the upset is counted once, except in a last sample of the capture that fills its channel in several ring words, which is counted at each of those ring writes.
   * - Uncorrectable error in a register that holds event data (the same registers)
     - The record of the event whose data the register held is flagged WINDOW_UE and unclassified, UE counted and raised, entry logged with the register group's memory ID. Each uncorrectable check is counted at the point and by the rule that the design description gives for the group. A value that cannot be corrected is counted at each check that uses it, for example at both ring writes of a group closed by the watchdog and at every padded frame that repeats a readout buffer sample, as for a memory word that is read again.
   * - 9/7 engine or band energy pass not finished within 256 cycles of the window's last slot
     - The event's band energies are abandoned and vector entries 56 to 62 are sent as zero. The record is flagged WINDOW_UE and unclassified, UE counted once and raised, entry logged with memory ID 56. An end of that event's 9/7 transform that comes later is ignored, so the next event is not affected.
   * - Readout of a window not finished within its bound, its position or window fields found in error, its first frame older than 4,031 frames when it starts, or its next frame 4,064 frames old while it runs
     - The readout ends at once with a last sample marked uncorrectable, so the record is flagged WINDOW_UE and unclassified, with every later stage of the event ended as usual. UE counted once and raised, entry logged with memory ID 57 (address 0 for the bound, 1 for the position or window fields, 2 for either age). For a readout that ends at its first sample, as one whose first frame is older than 4,031 frames at readout start does, the record is also flagged TRUNCATED, its payload words are free, its start and length exact, and its other flags are formed as for any record. The next event is read as usual. The bound is ``32 * W`` cycles of the readout, counted only while it is neither paused on ``pay_hwm`` by the pause rule nor waiting for a frame that the ADC has not yet delivered. An ordinary readout takes ``16 * W`` such cycles and a few hundred more.
   * - Coder still busy 255 cycles after the window's last slot, or between events
     - The event that the coder holds ends with a zero-padded last word and its record is flagged WINDOW_UE and unclassified. Bits held with no event open are dropped. UE counted once and raised, entry logged with memory ID 59 (address 0 for an ended event, 1 for dropped bits).
   * - 9/7 level state found in error
     - The record of the event in the 9/7 engine at the check, or of the next event when none is, is flagged WINDOW_UE and unclassified, UE counted once and raised, entry logged with memory ID 58, address 0.
   * - Control register of the 9/7 engine, the feature unit or the tree engine found in error by its check bit
     - UE counted once and raised, entry logged with memory ID 47 (address 2), 61 or 62. The events in flight end flagged ABORTED, and the units are idle for the next event.
   * - Malformed tree, or no valid bank
     - Event unclassified and flagged MALFORMED or NO_BANK.
   * - ADC silent past the watchdog count
     - Open windows padded and flagged WATCHDOG, candidates cancelled, WATCHDOG counted and raised.
   * - TMR copy mismatch
     - Copies failing parity are left out of the vote, the voted value is written back to all copies, TMR_FIX counted and raised. Any two flipped bits in one word are corrected. When a counter increments in a cycle in which exactly one of its copies passes parity, the increment shows one cycle later. The trigger's event slots are TMR words as well, and so are the trigger's count pulses, check result and the valid and flag bits of its hit pipeline, the capture readout's run state, bound count, stream control and pause verdict, the lifting schedule's drain control, window length and slot control, the 5/3 engine's epoch, event flags, output queue control and error queue count, the coder's end guard, epoch, report places and packer control, the abort flags of the schedule, the 5/3 engine and the coder, the UE flags in flight of the 5/3 engine and the coder, the report and count flags of the written-flag checks of the 5/3 engine, the coder, the 9/7 engine and the band energy pass, the coder's packer and guard report flags, the 9/7 level check's report and the band energy time-out report, the feature unit's event, send and sample pipeline control, the tree engine's state, ranking, slot fields, walk, bank window stages and bad-bank pulses, the waits of the error reports of the trigger, the capture and the tree engine, the failure flags of the control checks of the 9/7 engine, the feature unit and the tree engine, the front end's watchdog, input line, frame tracking, stage flags, sequence number and error queue, and the timebase's time and load control (design description, Register protection). Corrections of several TMR words of one unit in one cycle count once, for the trigger, the capture, the coder, the record writer, the lifting schedule with the 9/7 engine, the 5/3 engine, the feature unit, the tree engine, and the front end with the timebase.
   * - ``time_sync`` load earlier than current time
     - Loaded, TIME_LATE raised, the next trigger's record flagged TIME_LATE.
   * - Control check of a unit between the readout and the record writer fails
     - UE counted and raised, entry logged with the unit's control-check memory ID (table below). Every event in flight is ended by an event clear (Control state).
   * - Oldest held event not written within the progress guard's limit
     - UE counted once and raised, entry logged with memory ID 60 and the slot as address. The event is ended by an event clear, or dropped when its readout never started (Control state).

CE and UE count every read that finds an error, by a user or by the scrubber, as given below for memory words. CE and UE also count every check of a register group that finds an error, once per case as given in the design description, every time-out of the band energy pass, every readout ended by its bound or checks, every failed check of the 9/7 level state, every action of the coder's end guard and every failed control check of the trigger or the capture. The error log holds the 16 oldest unread entries. Further errors are counted but not logged, and ERRLOG_STATUS.OVERFLOW is set until COUNTERS_CLEAR. COUNTERS_CLEAR leaves the log's entries. Each unit's error port holds up to two memory reports waiting to be logged, and a third is counted but not logged and sets OVERFLOW. Beside them the capture and the coder hold one waiting report of each of their register groups, and the record writer keeps counts of waiting reports per memory as the design description gives (Record writer). Reports are logged oldest batch first, in memory ID order within a batch. A read of ERRLOG_ENTRY whose entry is itself uncorrectable gets SLVERR. The background scrubber is given one word of every memory each SCRUB_INTERVAL cycles. A macro reads it on a cycle with no other access that follows a cycle without a read, and a word that finds the macro busy is read later, so every 2048-word macro is swept in ``2048 * SCRUB_INTERVAL`` cycles (524,288 at the reset value) plus at most 768 cycles. A macro writes a word corrected by a user read back in a later cycle without an access. When corrections of two other words are still waiting, the scrubber reads the word's block of 64 words again in cycles that the sweep leaves free, also while SCRUB_EN is 0, and writes the word back, so no correction is dropped. Flop arrays are read and written back for the scrubber beside their users, so each is swept in its depth times SCRUB_INTERVAL cycles under any traffic, and a corrected word is written back three cycles after its scrub read. When a scrub read's error report comes in the same cycle as a user read's report from the same array, the scrub report is counted in CE or UE and a corrected word is still written back, but the report is not logged, and OVERFLOW is set. Flop arrays that are rewritten on every use are also swept by that use: the front-end state every 16 valid ADC words, the 5/3 and coder contexts during every event, which rewrites each word before it reads it.

A memory word with a single-bit error is counted in CE and logged by the first read that returns it. Every flip that is still in its word when a read by a user or by the scrubber reaches it is therefore counted at least once, and the sweep reaches every word within the bound above. A flip in a word that is rewritten before any read reaches it is not counted. A read that returns the word after the read that found it and before its corrected word is written back counts and logs it once more, and no read after the write-back or after a write of new data does. Such a read is one of these:

* A user read of the word, or on a flop array a scrub read of it, in the cycles until the write-back of a correction of the word. On a flop array a user read and a scrub read of the word in the same cycle are both counted.
* On a macro, the scrubber's second read of a word whose scrub correction was displaced by a user read's correction of another word before its write-back.
* On a macro, the rescan read of a word whose correction found both write-back registers holding corrections of other words and so marked its block, or found the block already marked, instead of being held. Each such correction leads to at most one rescan read of the word while the flip is still in it.

A word with an uncorrectable error stays so until it is rewritten, and it is counted in UE and logged at every read until then, including every rescan read of its block.

Memory identifiers in the error log (ERRLOG_ENTRY bits 21:16). Identifiers 48 to 55 name register groups with check bits, 56 names the time-out of the band energy pass, 57 the bound and checks of the capture readout, 58 the check of the 9/7 level state, 59 the coder's end guard and 60 the record writer's progress guard. Identifiers 23, 39, 47, 61, 62 and 63 name the control checks of the units. Every other identifier names a SECDED memory, and its word address is the word's index in that memory, except for the 9/7 queues, whose address the design description gives (9/7 engine).

.. list-table::
   :header-rows: 1
   :widths: 12 44 44

   * - ID
     - Memory or register group
     - Word address
   * - 0 to 7
     - Capture ring macro ``m`` (channels ``2m`` and ``2m + 1``)
     - Word index
   * - 8 to 11, 12 to 15
     - Tree bank 0, bank 1, node macros 0 to 3
     - Word index
   * - 16, 17
     - Front-end filter state, mean square
     - Word index
   * - 18
     - Threshold snapshot
     - Word index
   * - 19 to 22
     - 5/3 contexts of level 1, levels 2 and 4, levels 3 and 5, 5/3 output queue
     - Word index
   * - 23
     - Trigger control check (candidate, hold-off, error history and settings)
     - 0
   * - 24 to 28
     - 9/7 contexts of levels 1 to 5
     - Word index
   * - 29
     - 9/7 queues
     - Design description
   * - 30
     - Rice contexts
     - Word index
   * - 31, 32
     - Payload FIFO halves
     - Word index
   * - 33, 34
     - Descriptor buffer of slot 0, slot 1
     - Word index
   * - 35, 36
     - Root table of bank 0, bank 1
     - Word index
   * - 37
     - Feature vector of the tree engine
     - Word index
   * - 38
     - Feature state
     - Word index
   * - 39
     - Capture control check
     - 0 for the writer's frame and group positions, 1 for the readout's pads, ring word flags and response lanes, 2 for the poison table
   * - 40 to 45
     - Band energy accumulators of D1 to D5 and A5
     - Word index
   * - 46
     - Error log
     - Word index
   * - 47
     - Lifting control check
     - 0 for the lifting schedule, 1 for the 5/3 engine, 2 for the 9/7 engine
   * - 48
     - Capture packer, last samples and staging word, checked at the ring write
     - ``1024 * channel + group``, the group being the word's frame sequence number divided by 4, modulo 1,024
   * - 49
     - Capture readout buffer
     - ``4 * channel + lane``, the lane being the sample's position in its ring word (its frame sequence number modulo 4, or for a padded frame that of the frame it repeats)
   * - 50
     - 5/3 written flags
     - Lowest uncorrectable group of eight flags, or the lowest group found in error when none is uncorrectable: 0 and 1 level 1, 2 to 5 levels 2 and 4, 6 to 9 levels 3 and 5
   * - 51
     - Coder written flags
     - Lowest uncorrectable group of eight flags, or the lowest group found in error when none is uncorrectable (0 to 15), flag ``16 * band + channel``
   * - 52
     - Coder packer
     - 0
   * - 53
     - Record writer registers
     - ``32 * group + word``: group 0 payload skid buffer (word 0), 1 descriptor skid buffer (descriptor word), 2 feature word assembly (descriptor word written), 3 held tree result (descriptor word of the failing write), 4 payload start and length (word 4), 5 W data register (word 0 for a payload word, 1 for a descriptor word)
   * - 54
     - 9/7 written flags
     - Lowest uncorrectable group of eight flags, or the lowest group found in error when none is uncorrectable (0 to 9), flag ``16 * level + channel`` with level 0 for level 1
   * - 55
     - Band energy written flags
     - Lowest uncorrectable group of eight flags, or the lowest group found in error when none is uncorrectable (0 to 11), flag ``16 * band + channel`` with D1 as band 0 and A5 as band 5
   * - 56
     - Band energy pass time-out (9/7 engine or pass not finished)
     - 0
   * - 57
     - Capture readout ended by its bound or its checks
     - 0 for the bound, 1 for the position or window fields, 2 for the age at the start
   * - 58
     - 9/7 level state check
     - 0
   * - 59
     - Coder end guard
     - 0 for an event ended, 1 for held bits dropped
   * - 60
     - Progress guard of the record writer
     - Slot of the oldest held event (0 or 1)
   * - 61
     - Feature unit control check
     - 0 for the feature unit, 1 for the band energy
   * - 62
     - Tree engine control check
     - 0 for the engine, 1 for the walkers
   * - 63
     - Coder and record writer control check
     - 0 for the coder, 1 for the record writer

Control state
~~~~~~~~~~~~~

Control state is every register that sequences an event or lives from one event to the next: state machine states, pointers, counts, valid, pending and done bits, queue positions, epochs, and the guard and error flags that steer what happens next. Each such register is either a TMR word or carries a check bit. A flip of a TMR word is corrected and counted in TMR_FIX, and the record is unchanged. The ``time_sync`` synchronizer is held three times and voted two of three, so a flip there is outvoted and not counted, because the three can also differ for a cycle at a real edge. A failed check bit ends the affected event flagged, counts UE, logs an entry with the unit's own control-check memory ID and leaves the unit clean by the next event boundary. Data registers (samples, coefficients, codes, sums and feature values in flight) are outside this rule. A flip there can change only the record of the event that holds the data, never a later event, and never holds the block. The design description lists them by unit with their bit counts (Register protection).

Event clear. A failed control check in any unit from the capture readout to the record writer, or a fire of the progress guard, makes an event clear. A failed control check of the record writer makes the clear only when the register that failed is read in that cycle for an event that the clear ends, and is otherwise counted and logged only. Every event that holds a descriptor reservation at the clear (its readout has started) and is not complete ends. An event is complete when its whole payload stream, its feature vector and its tree result have arrived, and such an event is written as it is, after the older ones. An event whose descriptor is already being written is also left alone. Events still waiting in the capture for their readout are kept and read out after the clear, and the capture of the other slot goes on. Configuration, rings, counters and the error log are kept, and no reset is needed. The readout starts no event in the cycle of the clear or in the 32 cycles after it.

Each ended event is written as a record in trigger order, counted in RECORDS, and flagged ABORTED, WINDOW_UE and UNCLASSIFIED with class 15. Fields that had arrived before the clear are written as they are, and fields that had not are 0 (the tree result with its flags, margin and scores, and each feature word of four features). Words 0 to 3 and 5 carry the event's trigger fields as in any record. The payload start and length are exact for the payload words written, so software frees them as for any other record. Payload bursts planned before the clear are written in full, PAY_PROD never steps back, and payload words not yet planned are dropped. A record whose payload stream had not ended at the clear, or whose words were dropped, is also flagged TRUNCATED and counted in TRUNCATED. An ended record waits for the responses of its payload bursts as any record does, so a late SLVERR flags it PAYLOAD_ERR. A descriptor error response on it is a DROP_DESC_ERR as usual.

Progress guard. The record writer watches the oldest held event (the trigger's slot order). From the cycle its window has closed it counts frame starts until the event's readout has sent its last sample, with a limit of 4,096 frames (GUARD_FRAMES), and from then on it counts the cycles in which no write address, write beat or write response is outstanding or held back by the interconnect, with a limit of 8,192 cycles (GUARD_CYCLES). The count holds while the event's descriptor is being written, and starts again when the slot is freed or taken again. At the limit the guard fires once for the event: UE is counted, an entry is logged with ID 60 and the slot as address, and an event clear ends the event. When the event holds no reservation, because its readout never started, and the other slot holds one, the event is dropped at once through the capture's DROP_DESC path (DROP_DESC and DROPS counted, no clear). When neither slot holds one, the clear frees the units and a second count of 96 cycles (GUARD_REARM) gives the readout the chance to start the event, after which it is dropped the same way with a second entry logged.

At the nominal ADC rate and with an interconnect that answers without wait states, the guard fires at most 65,536 + 8,192 = 73,728 cycles after the window closes, and the ended record is written inside the 80,000-cycle limit. A slower ADC or a waiting interconnect stretches both figures by exactly those waits, so a silent ADC with WATCHDOG at 0 never makes the guard fire, and an ordinary event never ends by the guard because the capture's age limit ends every readout within 4,032 frames of its window close.

Reset
-----

There is one clock domain and one reset, so a reset of the block resets everything at once. While ``rst_n`` is low no port accepts a transfer: ``s_axil_awready``, ``s_axil_wready``, ``s_axil_arready``, ``s_axil_bvalid``, ``s_axil_rvalid``, ``m_axi_awvalid``, ``m_axi_wvalid`` and ``irq`` are 0, ``m_axi_bready`` is 0, and ADC words are ignored. A reset with AXI4 bursts outstanding abandons them, so the system must reset the interconnect together with the block.

Every register takes its reset value. The memories are not reset. After ``rst_n`` rises, an init sweep writes the all-zero codeword to every memory word (2,048 cycles), which also empties both tree banks. In the first cycle after reset the AXI4-Lite slave accepts register accesses and the front end accepts ADC words. Triggering, capture ring writes and bank window accesses wait for the init sweep (bank accesses are held, not refused). STATUS.INIT_DONE shows the end of the sweep.

Simultaneous requests
---------------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Requests that meet
     - Outcome
   * - AXI4-Lite read and write of one register in the same cycle
     - The read returns the value before the write.
   * - Read accepted after a write to the same register and before the write's response
     - The read returns the old or the new value.
   * - Write of IRQ_STATUS clearing a bit that hardware sets in the same cycle
     - The bit stays set.
   * - COUNTERS_CLEAR and a counter increment in the same cycle
     - The counter becomes the increment (1), so no event is lost from the invariant.
   * - COUNTERS_CLEAR and an error that sets ERRLOG_STATUS.OVERFLOW in the same cycle
     - OVERFLOW stays set.
   * - DESC_CONS write and a descriptor space check in the same or the next cycle
     - The check uses the old value. The new value is used from the second cycle after the write.
   * - PAY_CONS write and a payload space check in the same cycle
     - The check uses the old value. The new value is used from the next cycle.
   * - COMMIT write in the cycle of an event boundary
     - The commit is applied at the first boundary after the cycle the write is accepted in.
   * - FILTER, MS_MIN or GAIN write while a commit is pending, up to and including the cycle in which it is applied or refused
     - The write reads back at once and leaves the pending commit unchanged. The commit applies the values held when its COMMIT write was accepted, and the next commit applies the new value.
   * - FILTER, MS_MIN or GAIN write next to a COMMIT write
     - A write accepted before the COMMIT write is applied by that commit, and one accepted after it waits for the next commit. The two writes cannot be accepted in one cycle.
   * - A hit in the cycle a configuration is applied
     - The hit is ignored. Triggering is held off from that cycle.
   * - Bank write accepted in the cycle a commit applies that selects the bank
     - The write completes, because the bank was not in use when it was accepted. No event can use the bank before the P frames of hold-off.
   * - BANK_CLEAR and a commit selecting the same bank in the same cycle
     - The commit is checked against the BAD flag before the clear.
   * - Scrub write-back and a functional write to the same word
     - The functional write wins and the write-back is cancelled. On a flop array a functional write to another word does not delay the write-back.
   * - Two error reports in one cycle
     - Both are counted. They are logged in memory ID order.
   * - Trigger in the cycle a slot is freed
     - The trigger can take the freed slot. The cycle is the one of the trigger unit's decision, 25 cycles after the qualifying word was at the ADC port.
