Kecskemet-LRP design
====================

Kecskemet-LRP is split into accumulation and processing, which meet only at the histogram banks and the
frame sequencer. Accumulation takes all events that the 16 TDC lanes deliver and counts each into the
bank of the open frame in its lane, at one event per lane per cycle. Processing works on the other bank
of each lane while the next frame accumulates. Two pixel engines correct and search the 16 histograms,
the weather classifier decides which echoes are fog or rain, and the record formatter writes 16 records
per frame. Everything runs on one 333 MHz clock with one synchronous reset.

.. code-block:: text

     TDC lanes x16 --> ingest lanes --> burst FIFO x16 --> accumulator lanes x16, banks 0 and 1
     shot strobe ----> shot tracker                          |
                            | open, close                    | read and clear, one port per engine
                            v                                v
                        frame sequencer --- pixel jobs ---> pixel engine 0 (even pixels)
                            |                               pixel engine 1 (odd pixels)
                            | frame tokens                  pass 1 --> two buffers --> pass 2
                            |                                | candidates            | raw words
                            v                                v                       v
     record stream <-- output FIFO <-- record formatter <-- weather classifier   snapshot packer
                                                                                     |
     APB <--> register file --> irq                                                  v snapshot

The frame sequencer gives each opened frame a bank, or drops the frame when both banks are held, and it
starts the draining of a full bank once none of its events is still in flight. Units talk through
SystemVerilog interfaces, and ``kl_top`` only wires them to the flat ports. Assertions sit in checker
modules that are bound to the units in all simulations.

.. list-table::
   :header-rows: 1
   :widths: 24 44 32

   * - unit
     - modules
     - main state
   * - ingest and sanitizer
     - ``kl_ingest``, ``kl_ingest_lane``, ``kl_shot_track``, ``kl_burst_fifo``
     - open frame, span, hot counts, per-frame drop counts
   * - histogram accumulator
     - ``kl_hist``, ``kl_hist_lane``
     - 32 bank RAMs, three-stage pipeline per lane
   * - frame sequencer
     - ``kl_frame_seq``, ``kl_token_queue``
     - bank states, bank contexts, token queue
   * - pixel engines, pass 1
     - ``kl_engine``, ``kl_pass1``, ``kl_coates``, ``kl_floor``, ``kl_isqrt``
     - working buffers, block means
   * - pixel engines, pass 2
     - ``kl_pass2``, ``kl_echo_filter``, ``kl_echo_detect``, ``kl_cand_list``, ``kl_divider``,
       ``kl_range``
     - 65-bin window, ranked list
   * - weather classifier
     - ``kl_weather``, ``kl_cand_store``, ``kl_fog_rain``, ``kl_slot_select``
     - candidate store, previous-frame memory
   * - record formatter
     - ``kl_record``, ``kl_out_fifo``, ``kl_snapshot``
     - output FIFO, snapshot buffer
   * - register file
     - ``kl_regs``
     - shadow parameters, statistics, interrupts

The ports, registers, record layout and every fixed-point step are given in the interface specification.
This document explains how the RTL gets there.

Event path
----------

Each lane has a pipeline of its own, and the 16 lanes do not arbitrate for anything. An event is
registered at the input and then again with its parity and bin. The five drop checks then run in the
order of the specification, and at the second edge after it was sampled the event is either pushed into
the lane's burst FIFO or counted in one drop counter. The shot tracker registers the strobe the same way
and decides the frame state one cycle later, so the lane checks always see the frame state of the edge at
which their event arrived. That is how an event in the cycle of a closing strobe ends up in the new
frame.

A frame takes its parameters from the shadow registers when it opens and keeps them in its bank context
until the frame has been reported. Ingest uses the window and hot-lane fields of the open frame, and
processing uses a registered copy of the draining frame's set, so an APB write never reaches a frame that
is already open.

The burst FIFO holds eight events. The accumulator takes one event per cycle from every lane after the
initial clear, and in normal operation a FIFO holds at most one entry. The FIFO drop is only reached in
the ingest unit testbench, which drives the accumulator's ready low at random.

Accumulator pipeline
--------------------

A bank holds 512 words of four 12-bit bins (bin 4w + k in bits [12k+11:12k] of word w). Each lane runs a
three-stage read-modify-write on the word of its event:

1. Read. The event's word address is sent to the bank RAM, and the stage compares the address with the
   events in stages 2 and 3.
2. Modify. The bin is incremented, saturating at 4,095, in the word that came from the RAM or from a
   forward.
3. Write. The word is written back at the end of the cycle and a copy is held for one more cycle.

Hazards are found on the word address, not on the bin, because the RAM is written a whole word at a time.
When the event in stage 2 has the same word, the new event takes that event's result one cycle later
straight from the stage 3 register. When only the event in stage 3 has the same word, the RAM read and
the write hit the same word in one cycle and the read data are undefined, so the new event takes the held
copy in the next cycle instead. The newer match wins when both apply.

The table below follows a burst on word 2 (bins 8 to 11), where bin 9 holds 5 beforehand. Events e1, e2
and e3 hit bin 9 in consecutive cycles, one cycle is empty and e4 hits bin 10. Cycle 0 is the cycle in
which e1 leaves the burst FIFO.

=====  =========  =======  =======  ================================  ==================================
cycle  FIFO head  stage 1  stage 2  stage 2 takes word 2 from         RAM write of word 2
=====  =========  =======  =======  ================================  ==================================
0      e1
1      e2         e1
2      e3         e2       e1       RAM read, bin 9 = 5, writes 6
3                 e3       e2       stage 3 (e1), 6 becomes 7         bin 9 = 6 (e1)
4      e4                  e3       stage 3 (e2), 7 becomes 8         bin 9 = 7 (e2)
5                 e4                                                  bin 9 = 8 (e3), read by e4 gives X
6                          e4       held copy (e3), bin 10 becomes 1
7                                                                     bin 9 = 8, bin 10 = 1 (e4)
=====  =========  =======  =======  ================================  ==================================

A new event is taken in each cycle, whatever the bins, and no event is stalled. An event is written six
cycles after the edge at which the lane sampled it. Each stage also raises a busy flag for its bank, and
the frame sequencer waits for these flags, and for the ingest pipeline and the FIFOs, before it drains a
bank. The RAM models give X on a read that meets a write to the same word, which makes a missing forward
show up in simulation.

The engines reach the same RAMs through a second path. A read-and-clear request reads a word of the idle
bank and writes zero into it one cycle later, and the response comes back two cycles after the request.
Because a bank only drains when none of its events is in flight, and events of a frame can only reach the
bank that frame took, the read-and-clear cannot meet an event on the same bank.

Banks and frame tokens
----------------------

Each lane has two banks. Bank 0 of all 16 lanes holds one frame and has one state, and so does bank 1. A
bank goes through four states:

============  ===========================  =========================================================
state         meaning                      leaves when
============  ===========================  =========================================================
FREE          all zero, ready for a frame  a frame opens (bank 0 first when both are free)
ACCUMULATING  holds the open frame         the frame closes
FULL          holds a closed frame         it holds the oldest full frame, no other bank drains and
                                           all its events have landed
DRAINING      read and cleared by pass 1   all 16 lanes are cleared and the formatter has popped
                                           the frame's token
============  ===========================  =========================================================

Every opened frame also pushes a frame token, so the formatter can report frames in the order they
opened. A frame that gets a bank pushes a bank token. A frame that finds no free bank is dropped and
either joins the run token at the tail of the queue or starts a new one. A run ends when a bank frame
opens behind it. The formatter writes 16 records for a bank token once the classifier delivers them, and
16 overrun records for each closed frame of a run, without waiting for the run to end.

The counts of a run are 16 bits wide, like the frame number, so a run holds at most 65,535 frames. The
sequencer tells the shot tracker whether an open is allowed, looking one cycle ahead so that an open
already on its way is counted. While the tail run is full and no bank is free, a strobe opens no frame,
and its events are dropped as out of window. Without this limit a record sink stalled for about ten
seconds at 64-shot frames would wrap the run counts and lose records.

A bank is only freed when the formatter has taken the last pixel of its frame, and not when pass 1 has
finished reading it. We hold it this long because the candidate store and the bank context (span, flags
and drop counts) belong to the frame until its records are written, and no other bank may drain in the
meantime. The price is that a stalled record sink holds the draining bank, and that is when frames get
dropped.

Here is an overrun with the record sink stalled from the start. The output FIFO holds 131 beats (128 in
its RAM and three in its output stage), so frame 0 (80 beats) fits into it and frame 1 does not. In the
table, B2 is the bank token of frame 2, R3-4 is the run of frames 3 and 4, and FULL, DRAINING means that
the bank is full and starts draining a few cycles later.

=======================  ==============  ==============  ====================  ======================
event                    bank 0          bank 1          tokens, head first    records
=======================  ==============  ==============  ====================  ======================
frame 0 opens            ACCUMULATING    FREE            B0
frame 0 closes, 1 opens  FULL, DRAINING  ACCUMULATING    B0, B1
frame 0 processed        FREE            ACCUMULATING    B1                    frame 0 in the FIFO
frame 1 closes, 2 opens  ACCUMULATING    FULL, DRAINING  B1, B2
frame 1 processed        ACCUMULATING    DRAINING        B1, B2                FIFO full at pixel 10
frame 2 closes, 3 opens  FULL            DRAINING        B1, B2, R3            ``OVERRUN_COUNT`` 1
frame 3 closes, 4 opens  FULL            DRAINING        B1, B2, R3-4          ``OVERRUN_COUNT`` 2
sink resumes             DRAINING        FREE            B2, R3-4              frames 0 and 1 leave
frame 4 closes, 5 opens  DRAINING        ACCUMULATING    B2, R3-4 ended, B5
frame 2 written          FREE            ACCUMULATING    R3-4, B5              frame 2
run written              FREE            ACCUMULATING    B5                    frames 3 and 4
=======================  ==============  ==============  ====================  ======================

The records of frames 3 and 4 carry the frame number, pixel, OVERRUN, DROPS and HOT, and zero elsewhere.
Both frames had closed when the formatter reached the run. The drop counts of the whole run therefore go
into the records of frame 4, and those of frame 3 show zero drops. Had the formatter reached the run
while frame 4 was still open, frame 3 would have carried the totals so far. Frames 0 to 5 leave in order
in any case. The queue is eight deep and holds at most five tokens, which a checker assertion and the
``token_five`` test confirm. The run totals live in a ring of three entries, because at most three runs
are queued at once.

Pixel engines
-------------

When a bank starts draining, the sequencer hands eight pixel jobs to each engine (pixels 0, 2, ..., 14 to
engine 0 and 1, 3, ..., 15 to engine 1) and broadcasts the draining frame's number, span and parameters.
Each engine has two working buffers of 2,048 words. Pass 1 fills one buffer with corrected counts while
pass 2 searches the other, so a pixel's pass 2 overlaps the next pixel's pass 1. A buffer word holds the
corrected count c (UQ16.4) in bits [19:0] and the gain code g in bits [27:20].

Pass 1
~~~~~~

Pass 1 requests one bank word every four cycles and splits each response into four bins, which enter the
Coates pipeline one per cycle together with the running sum S of the earlier bins and N = span ×
``SPAD_COUNT``. The bank read therefore sets the pace, and the pipeline never stalls. Each raw word is
also copied to the snapshot packer.

The Coates pipeline computes c = -N ln(1 - h/D) with D = N - S. It first decides the cut-off. From the
first bin where D < ``PILEUP_DMIN``, or where h > 0 and D <= h, the bins of the pixel give c = 0 and g =
255, and pass 1 holds that state to the end of the pixel. Otherwise the reciprocal of D comes from a
64-entry seed table indexed by the normalized D and one Newton-Raphson step. It gives both the ratio R =
h/D in UQ0.24 and the gain code g, which is N/D in UQ6.2.

The log is taken of V = 1 - h/D in UQ0.24. For R below one half, V = 2^24 - R. From one half on, V is
computed from the difference, (D - h) times the reciprocal, so that close to the cut-off V keeps the
precision of the reciprocal rather than losing it in the subtraction. V is normalized by its e leading
zeros, so the table only has to cover 1/2 to 1. The six bits below the leading one select an entry of the
65-entry table LM[k] = -ln((64 + k)/128), and the 17 bits below them interpolate between LM[k] and
LM[k + 1]. Each leading zero adds ln 2, which is LM[0], so L = e LM[0] + LM[k] minus the interpolated
step, in UQ5.24. Because the table always sees a normalized value, the error stays within 1% over the
whole range up to the cut-off. Finally c = (N L) >> 20, saturated to 20 bits. With ``PILEUP_EN`` = 0 the
pipeline is a single register that gives c = 16 h and g = 4.

Corrected counts go into the working buffer at their bin address and into the floor unit, which sums
them over 32 blocks of 64 bins as they pass. After the last bin, each block mean (sum >> 6, or
sum × RECIP[j] >> 16 for the block that holds the cut-off) is ranked against all 32 blocks, one block
per cycle. Of the n blocks that are in window and hold bins before the cut-off, the one at index n/4 in
ascending order becomes the floor F. A digit-by-digit square root then gives Q from 16 max(F,
``NOISE_MIN``), one result bit per cycle, and the threshold follows. Pass 1 offers the pixel to pass 2
with F, Q, the threshold and the pile-up flag, and takes the next job once pass 2 has taken it.

Pass 2
~~~~~~

Pass 2 reads its buffer one bin per cycle and then leaves 32 empty slots before the next pixel. These
slots are the zeros that the filter and the detector must see outside bins 0 to 2,047, and the next pixel
follows without any flush. The four-tap filter is a transposed FIR with one adder per stage.

The detector keeps the filtered levels in a delay line and judges a bin when it sits at the centre of a
65-bin window. Its stages then find the nearest higher level on each side, take the side minima over the
part of each side that is both short of that level and within ``BASE_HALF`` bins, test the prominence
against the gain-scaled noise term, and measure width, rise and area at half prominence. The area comes
from two taps of a line of running sums. A maximum carries only its own results down the stages. A new
one can start in each cycle, and a run of maxima costs no extra time.

A candidate is inserted into the eight-entry ranked list in one cycle. It is compared with all entries at
once and goes in behind all entries whose key {protected, class rank, peak} is at least as high, which
keeps equal keys in bin order. When the last bin has left the detector, the kept candidates go in list
order through a nine-stage restoring divider for the sub-bin offset and through the range stage, then
into the candidate store, followed by the pixel summary. Pass 2 keeps two pixel contexts, so one pixel
can be read while the list of the one before is still being sent.

Frame budget
~~~~~~~~~~~~

The budget runs from the last strobe of a frame to the last beat of its last record, with no output
backpressure, and must stay within 34,000 cycles. Pass 1 sets the pace, because it takes 2,109 + C cycles
per pixel against 2,080 for pass 2 (2,048 reads and the 32-slot gap), where C is the latency of the
Coates pipeline. The 2,109 cycles are 3 cycles of request and read latency, 2,048 bins, 55 cycles in the
floor unit (4 for the block means, 34 for the ranking, 14 for the square root and 3 for the threshold)
and 3 cycles of hand-over to pass 2 and the next job. Both engines run in step, and a frame costs eight
pixel periods. Pass 2 of the last pixel takes 2,117 + n cycles from the hand-over to its summary, where n
is the number of kept candidates (at most 8).

====================================================================================  ===========
step                                                                                  cycles
====================================================================================  ===========
last strobe to the close of the frame (``LISTEN_TIMEOUT`` + 2, 696 in the testbench)  698
close to the start of draining, and to the first job                                  2
pass 1 of the first seven pixels of each engine, 7 × (2,109 + C)                      14,763 + 7C
pass 1 of the eighth pixel, up to its hand-over                                       2,108 + C
pass 2 of the eighth pixel, with eight candidates                                     2,125
last candidates of engine 1 written into the store                                    8
weather walk, slot choice and the formatter up to pixel 15                            142
output FIFO to the port                                                               3
total                                                                                 19,849 + 8C
====================================================================================  ===========

Draining starts up to three cycles later when events of the frame are still in the accumulator at the
close. The worst-case run (``make top-worst_time.1``, eight soft candidates in each pixel) measures
19,969 cycles, which matches the table with the present Coates pipeline of 15 stages. The limit leaves room for more
than 1,700 cycles of C.

Weather classifier
------------------

The candidate store holds eight candidates for each of the 16 pixels. The bin, valid, soft and protected
bits of all 128 entries sit in flops, where one candidate can be compared with the whole frame in a
single cycle. The echo fields go into a 128 × 64 RAM. Both engines can send in the same cycle, so engine
1 writes through an eight-entry queue that drains while engine 0 is idle.

Once all 16 pixel summaries are in and the queue is empty, we walk the 128 entries in pixel and rank
order, one per cycle, through three stages:

1. The entry is picked and the window of its bin ± 2 is formed.
2. The window is compared with every valid soft entry of the frame, which gives one hit bit per pixel,
   and with the pixel's row of the previous-frame memory.
3. The pixels that hit are counted. A soft entry is fog when at least ``FOG_K`` pixels hit, its own
   included, and rain when it is not fog, a previous frame exists and the previous row has no hit. An
   unprotected fog or rain entry is marked suppressed. With no previous frame, a soft entry that is not
   fog is marked to be reported as uncertain. With ``WEATHER_EN`` = 0 there are no tests and no
   previous-frame memory, and each unprotected soft entry is suppressed.

Each pixel's row of the previous-frame memory is rewritten with this frame's bins and soft bits as soon
as that pixel has been probed. After the walk, the memory holds the frame just processed. Protected and
suppressed candidates count for the tests of others and are stored like any other.

The slot choice runs behind the walk. As soon as a pixel's eight entries are done, its first four
surviving entries in list order are picked from the flop bits, their echo fields are read from the RAM
one per cycle, and the filled slots are sorted by range on the way to the formatter. Take a pixel whose
list holds these candidates:

====  ============================================  =====  ================
rank  candidate                                     bin    walk
====  ============================================  =====  ================
0     hard, protected                               912    kept
1     hard                                          1,500  kept
2     uncertain                                     640    kept
3     soft, six pixels within two bins              301    fog, suppressed
4     soft, nothing near it in the last frame       455    rain, suppressed
5     soft, in the last frame too, one pixel only   1,420  kept
6     soft, in the last frame too, one pixel only   1,650  kept
====  ============================================  =====  ================

Ranks 0, 1, 2, 5 and 6 survive. The first four fill the slots and OVERFLOW is set, and the record gives
the echoes at bins 640, 912, 1,420 and 1,500 in that order, with SUPPRESSED = 2. The protected target
behind the fog could not lose its slot, because protected candidates head the list and are not
suppressed. Each pixel result waits on the pixel port while the formatter writes its five beats, and the
walk moves on at one pixel per eight cycles, which keeps the formatter busy. The store is cleared when
the formatter takes pixel 15.

Records and snapshot
--------------------

The formatter works through the token queue from the head and writes beats into the output FIFO at one
per cycle. The FIFO is a 128 × 64 RAM with a three-entry output stage, which keeps the RAM read enable
independent of the sink's ready. Drop counts, hot flags and shot flags of a bank frame come from the bank
context, and those of a run from the run totals.

The snapshot packer copies the selected pixel's raw words into a 512-word buffer of its own as pass 1
reads them, and sends the header and the 512 beats behind the copy as fast as the sink takes them. A
stalled snapshot sink therefore cannot stall an engine. A snapshot that would start while the buffer is
still being sent is skipped, and the next header that is sent carries the skip flag.

Memories
--------

All arrays sit behind two wrappers. ``kl_ram_1r1w`` and ``kl_ram_1rw`` keep an array of up to 4,096 bits
in flops and tile anything larger with the ASAP7 fake macros. Both give X in simulation where the macro
output is undefined (a read of a word that is written in the same cycle, or the output of the one-port
RAM after a write).

===========================  ============  =========  ============================  ======
array                        words × bits  instances  macros per instance           macros
===========================  ============  =========  ============================  ======
histogram banks              512 × 48      32         4 × ``fakeregfile_128x64``    128
snapshot buffer              512 × 48      1          4 × ``fakeregfile_128x64``    4
candidate store echo fields  128 × 64      1          1 × ``fakeregfile_128x64``    1
output FIFO                  128 × 64      1          1 × ``fakeregfile_128x64``    1
working buffers              2,048 × 32    4          1 × ``fakeram7_2048x39``      4
previous-frame memory        16 × 96       1          flops                         0
===========================  ============  =========  ============================  ======

The default build thus has 134 register-file macros and 4 SRAM macros, the count that ``make synth``
gives. The minimal build leaves out the snapshot buffer, which saves four of them. A histogram bank uses
48 of the 64 bits of its macros and masks the rest. The one-port macro has no mask, so the padding bits
of a working buffer word are written with zero. The register-file macros have separate read and write
ports, which the accumulator needs for its read and write in the same cycle. The working buffers do not,
because each buffer belongs to one pass at a time.

Reset
-----

Reset is synchronous and active low, and all control state is reset. Most datapath registers are not, and
the valid bits that qualify them are. The RAMs keep whatever they power up with.

After reset, the accumulator writes zero into words 0 to 511 of both banks of every lane, one word per
cycle, which takes 512 cycles. Only then does it raise ``STATUS.INIT_DONE`` and take events, and the shot
tracker opens no frame before that, so ``CTRL.ENABLE`` has no effect until then. Events in the meantime
are dropped as out of window. From then on pass 1 clears every word it reads, which keeps the banks at
zero without another sweep.

The other RAMs need no clear. A working buffer is written in full by pass 1 before pass 2 reads it, and
the output FIFO, the snapshot buffer and the candidate store are only read where they were written. The
previous-frame memory is read in the first frame after reset, but its result is ignored, because no
previous frame exists.

Pass 2 has delay lines that are not reset. It takes no pixel for the first 127 cycles after reset, while
the zeros from the filter fill them. The register file drives ``pready_o`` from a register that reset
clears, so an APB access that is already in its access phase when reset ends completes one edge later.

Coded-shot correlator
---------------------

Other lidars on the road fire pulses that our SPADs detect, and one that fires at our shot rate shows
up in the histograms as a target that is not there. ``kl_xcorr`` removes it by coding our shots in
time. It is a block of its own, placed between the TDC front end and ``kl_top`` on the same lane
interface, so ``kl_top`` is unchanged. The two blocks share the clock and have separate resets, APB
slaves and interrupts.

.. code-block:: text

    TDC lanes x16 --> kl_xcorr: de-hop lane x16 ---------------------------------> kl_top lanes x16
    slot strobe + ID --> code sequencer (256 x 10-bit table) -- strobe + ID, same latency --> kl_top
                           | code_delay_o --> laser driver
                         interference monitor (raw bins of two shot sets, every event) --> flag, irq
    APB <--> kl_xcorr registers (control, code table, counters, monitor results)

How coding works
~~~~~~~~~~~~~~~~

Each shot slot starts with the strobe, which is the TDC's time zero, and the laser fires the shot a code
delay later. ``kl_xcorr`` is the only source of that delay. It shows the delay for the next shot on
``code_delay_o``, the driver fires with the value it sees at the strobe's edge, and ``kl_xcorr`` latches
the same value at the same edge. The delay it later subtracts is therefore always the one that was
fired, whatever the shot IDs do. The sequence index steps at every strobe while coding is on and has
nothing to do with the IDs, so a skipped, repeated or corrupted ID cannot put the sequence out of step.

The sequencer computes the port's next value from the state after the coming edge, with a write to
``CTRL`` or to the entry at the index bypassed into it. The port therefore never lags a write or a
strobe, and a write never needs to be refused or held until the next strobe. A write only changes the
delay of shots whose strobe comes after it.

Here is one shot worked through. The table holds 17, 200, 5, ... with a 256 ns span, coding is on and
the index is 0, so the port shows 17.

====  ==================================================  ========================================
edge  input                                               kl_xcorr
====  ==================================================  ========================================
100   strobe, ID 42                                       shot delay 17, index 1, port shows 200
100   lane 3, T = 24 (3 ns, sunlight)                      first stage: T and shot delay 17
101                                                       24 < 136: early, dropped, counted
102                                                       strobe in the output register
103                                                       ``kl_top`` samples the strobe, ID 42
440   lane 5, T = 8,136 (1,017 ns, echo of a target at     first stage: T and shot delay 17
      1,000 ns)
441                                                       8,136 - 136 = 8,000, not early
442                                                       output 8,000 with new parity
443                                                       ``kl_top`` samples 8,000, bin 1,000
====  ==================================================  ========================================

Each lane is three registers deep: the input, the subtract and compare, and the output. An event with a
parity error skips the subtract and leaves as it came, so that ``kl_top`` still counts it as a parity
drop. The strobe and ID take the same three registers, which keeps every event in its shot and frame at
``kl_top``.

Why an interferer spreads
~~~~~~~~~~~~~~~~~~~~~~~~~

Our echo from a target at *tau* arrives at raw time *tau* + d_k in shot *k*, and after the subtraction it
is at *tau* in every shot. Over a 64-shot frame its photons pile into the same bin, as without coding.
A pulsed sensor locked to our slots puts its pulse at the same raw time *r* in every shot. After the
subtraction it lands at *r* - d_k, which moves over the whole 256 ns span from shot to shot. Its 64
pulses become 64 single spikes spread over about 256 bins, where without coding they would stack into
one bin as a ghost with the height of a good target. A sensor of our own family fires at its own code
delay e_k and lands at *r* + e_k - d_k, which is just as spread, and one whose rate is 0.1% off drifts
by a further 2.5 ns per shot. The peak of the interferer falls by about min(shots, span / pulse width),
64 in this case, and coding costs no photons and no event rate.

A few spikes can still meet by chance. With three interferer photons per shot in a dark scene, about two
dozen pairs of spikes fall within two bins of each other in every pixel, and some of them clear
``kl_top``'s minimum height. This is why the ghost target is set at one interferer photon per shot and
lane, and the false-echo rate at higher rates is measured and printed as the limit.

Chance clusters matter most behind strong targets. There the targets have used up much of the shot
count N, and the pile-up correction multiplies each late count by N / D, three to five times in the
chained scenes. With ``kl_top``'s default prominence factor of 3.0, a cluster of five to ten counts
there passed as an echo in about one pixel in five. The minimum height and the threshold do not scale
with the gain, but the prominence test does, so with coding on we raise ``PROM_K`` to 8.0. In the
chained scenes the largest cluster reached 8.3 times the gain-scaled noise and the weakest hard
target 73.

Codes need room in the shot slot: the listen window of 2,048 ns plus the span must fit in the shot
period, and ``kl_top``'s ``LISTEN_TIMEOUT`` must wait for the latest echo of a frame's last shot, which
comes up to the span later than without coding.

Interference monitor
~~~~~~~~~~~~~~~~~~~~

De-hopping rejects an uncoded interferer on its own, but software wants to know that one is there. Our
own echoes hop with the code in raw time, while an uncoded pulsed source comes back at the same raw
time in every shot. The monitor therefore splits the shots of a window into two sets by the top bit of
their delay within the span. At a 256 ns span, set A fired in the first 128 ns and set B in the second,
so an echo of ours lands in different raw bins in the two sets, apart from one shared bin, while an
uncoded source lands in the same bin in both. The statistic of a bin is the smaller of its two counts,
and the window is flagged when the largest of these minima stands out from their mean by more than a
minimum count and by more than K times the square root of the mean. The root term keeps full sun from
flagging on its Poisson noise. A window whose shots fall nearly all in one set cannot be judged and is
reported as undecided.

Every valid event of every lane counts, parity errors and early events included, because an uncoded
source and our own echoes reach all 16 lanes within the same few cycles. The first monitor took one
sample per cycle and kept about one in sixteen of those photons while it kept spread-out sunlight
almost whole, so it missed nearly every interferer. Each lane now decodes its 16 ns raw bin as two
one-hot halves, each bin counts the lanes that hit it in a small adder tree, and the next stage adds
that count to the bin of the current shot's set. There are 192 bins, which cover 2,048 ns plus the
largest span, with one 12-bit saturating counter per bin and set, and one adder per bin that serves
the set of the current shot.

Here is one window worked through: 64 shots at a 256 ns span, ``K`` = 4.0 and ``MIN`` = 96, with 40
shots in set A and 24 in set B, so the window is decided (4 x 24 is not below 64). Sunlight leaves
about 2 counts in every bin of both sets. A wall of ours at 805 ns lands at raw 805 to 932 ns in set A
and at 933 to 1,060 ns in set B, so the two sets share only the bin of 928 to 943 ns, and there the
minimum holds only the few shots whose delay lies near the middle of the span. An uncoded
source at raw 592 ns lands in bin 37 in every shot of both sets and leaves 180 counts there in the
smaller set. The minima are then 2 in most bins and 180 in bin 37, so PEAK is 180 at bin 37, the mean
over the 144 bins that can hold events is 3, EXCESS is 177, above ``MIN`` and above 4.0 times the root
of 3, and the window is flagged.

A window's end must not hold up the next window, and with fast strobes windows can end at consecutive
edges. At the end the search takes the per-bin minima straight from the counters, while the counters
restart with the events of the new window at the same edge, so no event is lost at the boundary. The
search is a pairwise tree over the minima in eight levels, registered after levels 2, 4, 6, 7 and 8,
which gives the peak, its bin and the sum of the minima and takes a new window every cycle. The mean
is the sum times a constant reciprocal of the bin count (exact for every sum that can occur), and the
excess and the squared flag terms follow in their own stages, so every window's result latches a fixed
13 edges after the strobe that ends it. The monitor needs about 50,000 cells, most of them in the 384
counters with their adders and the 192 per-bin lane counts, which makes ``kl_xcorr`` about 78,000
cells in synthesis.

Reset
~~~~~

While ``kl_xcorr`` is in reset its outputs are low, so ``kl_top`` sees neither events nor strobes and
the laser fires uncoded. ``kl_top`` closes an open frame by its listen timeout only once the frame's span
has reached ``SHOTS_PER_FRAME``, and otherwise keeps it open until strobes resume or software clears its
``ENABLE``. Events in the lane pipelines
when reset comes are lost. The code table is reset to zero with the rest, so software must load it
again before it turns coding on.

Eye-safety shot scheduler
-------------------------

The laser is steered by a resonant MEMS mirror, and a class 1 sensor has to keep the energy that
reaches any direction inside a budget over time. ``kl_sched`` is the block that decides when the laser
fires. It locks to the mirror's zero crossings, walks a table of slot phases once per mirror period,
and lets a slot fire only while the credits of the angular region that the pulse will land in allow it.
It is the source of the slot strobe for ``kl_xcorr`` and, through it, the shot strobe of ``kl_top``,
so neither of those changes. It has its own reset, APB slave and interrupt on the shared clock.

.. code-block:: text

    mirror sense, mirror OK --> kl_sync --> phase tracker -- lock state, period, rising edge
                                                 |
    segment table (2 banks x 128 x 64 RAM) --> slot planner -- slot edge, region(s) --> energy governor
                                                 |    | groups, frame log                (64 + 1 credits)
                                                 |    +-- permit <---------------------------+
                                                 v
                                strobe + ID + fire --> kl_xcorr --> kl_top, and the laser driver
    emission toggle --> kl_sync --> emission monitor -- unexpected: charge and fault
    APB <--> kl_sched registers          irq          laser_arm --> laser driver

Locking to the mirror
~~~~~~~~~~~~~~~~~~~~~

The sense comparator is high while the mirror angle is positive, so both of its edges are zero
crossings. It chatters as the angle passes zero, so after accepting an edge the tracker ignores the line
for ``BLANK`` cycles and then accepts only a change to the other level. Every accepted rising edge ends a
period, whose length and first half are checked against the range, jump and duty limits. Acquire counts
good periods and locks at the rising edge that completes ``LOCK_PERIODS`` of them. From then on every
period is checked, and a bad one, a stall, mirror OK low or an unexpected emission puts the tracker in
Fault, where the laser is disarmed until software clears it.

The phase of a slot turns into a clock edge through the last measured period: the edge of phase *p* is
the rising edge plus ``OFFSET`` plus *p* x T_est / 2^24. ``OFFSET`` takes out the comparator's delay and
the two synchronizer flops, so a strobe comes at the edge at which the true mirror phase is *p*, give or
take the jitter and the change of the period since the last one. A 24 x 27-bit multiply is too slow for
one 3 ns cycle, so it is split over several stages, and the planner gives each step 16 cycles. Since a
slot is never closer than 834 cycles to the one before it, the planner is always far ahead of the beam.

One period, worked through
~~~~~~~~~~~~~~~~~~~~~~~~~~

Take a 2 kHz mirror (T = 166,500 cycles), ``OFFSET`` = -5, ``FRAME_SHOTS`` = 4, ``LANDING_WINDOW`` = 400,
``LANDING_LEAD`` = 32 and a bank of three segments: segment 0 from phase 0 with FIRE clear (the
turnaround) in region 4, segment 1 from
0x080000 with STEP 0x01C000 (1,138 cycles) in region 5, and segment 2 from 0x0C0000 with FIRE clear in
region 6, marked LAST. A rising edge is accepted at edge 50,000 while Locked, and no group is open.

======  ==========================================================================================
edge    what happens
======  ==========================================================================================
50,000  rising edge accepted, period measured as 166,500. The walk starts and the shadowed settings
        load
50,016  step 0 ready: segment 0 has FIRE clear and no group is open, so nothing else happens
50,032  step 1 ready: phase 0x080000 gives 50,000 - 5 + 5,203 = 55,198, far enough from the last
        strobe, so the slot waits
55,198  strobe, group starts with FIRST_PHASE 0x080000. Its landing window runs from 55,166 to
        55,598. It starts before segment 1's own edge, 55,198, so region 4 is asked as well, and it ends
        before the edge of segment 2 at 57,799. Regions 4 and 5 and the field hold ``PULSE_ENERGY``,
        the slot fires and all three are charged. The emission window is 55,199 to 55,710
about   the driver fires the code delay after edge 55,199 and toggles its line, which is seen two
55,250  edges after it is first sampled: the expected emission of this window
56,336  step 2's slot (phase 0x09C000) strobes, 1,138 edges after the last one
57,474  step 3's slot (phase 0x0B8000) strobes. Its landing window reaches 57,874, past 57,799, and
        segment 2 is region 6, so regions 5 and 6 must hold the energy and both are charged
57,490  step 4 ready: segment 2 has FIRE clear and the group holds 3 of 4 strobes, so a completion
        starts. The walk ends, since segment 2 is the last
58,308  completion strobe with fire low, 834 edges after the last one. The group is full, and its
        entry goes to the frame log: FIRED 3, DENIED 0, FILLED 1, END 1
216,500 next rising edge, next walk
======  ==========================================================================================

``kl_top`` sees four strobes and closes its frame at the next strobe, so the frame is exactly the group,
and software places its records with the log entry: the period count, the first phase and the counts.
Without the completion strobe the next period's first slot would be the fourth shot of this frame, and
the frame would hold slots from both sides of the turnaround.

How the energy bound follows from the credits
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each region's credit, and the global one, is clipped to its cap at every edge, then refilled at a tick
and capped again, and then charged. So after any edge a credit is at most the cap in effect. A slot
fires only when its clipped credit holds ``PULSE_ENERGY``, and the charge comes after the refill of the
same edge, so a fired slot on its own never takes a credit below zero. Over any interval the charges
are the credit at its start, plus what the refills added, minus the credit at its end and what the clip
removed. The first is at most the cap, the refills are at most the sum of the refill ticks in the
interval, and after the last fired slot the credit is at least zero less any unexpected emissions. The
energy of fired slots in any interval is therefore at most the cap plus the refills, and the energy that
arrives is at most that plus the unexpected emissions, which are charged as they are seen.

Two details keep that true in practice. A lowered cap clips the credit at the edge it takes effect, so
software cannot leave an old, larger credit to spend. And a pulse does not land exactly at its slot's
phase. It leaves up to the largest code delay after its strobe while the mirror keeps moving, and the
strobe itself can come a few cycles before or after the true time of its phase, because the period
estimate is the last period and the crossings jitter. So a slot close to either end of its segment can
land in the neighbouring one. The landing window therefore reaches ``LANDING_LEAD`` cycles back and
``LANDING_WINDOW`` cycles forward. The planner computes the edges of the segment's start and end, and a
slot whose window reaches past either one into a segment of another region is charged to both regions.
For entry 0 the segment before is the last segment of the period before. The table keeps the LAST bit
of every entry beside the RAM, so it always knows the first entry with LAST set, and the walk reads
that entry's region at its start. A table whose segments are all longer than the window never puts a
slot in three regions. If one does, the slot is denied, because the governor charges at most two.

A stopped mirror is the case the regions cannot see: every slot lands in the same direction while the
planner spreads them over regions. Only the global credit and ``EDGE_TIMEOUT`` bound it, so mirror OK
from the driver is the fast path, and the specification gives the largest number of such pulses.

Faults, groups and reset
~~~~~~~~~~~~~~~~~~~~~~~~

A fault stops firing at the edge it is found, including a slot at that edge, and disarms the laser at
the same edge. The strobes do not stop at once: a group that was partly filled is completed with
strobes whose fire is low, at the slot spacing, so that ``kl_top``'s frame ends where the group ends.
The same happens when software clears ``ENABLE``. A reset of ``kl_sched`` alone clears the credits, so a
reset in the middle of a burst cannot hand out a second budget, and restarts the shot IDs and the
group numbers, which software re-aligns with ``kl_top``'s frame numbers.
