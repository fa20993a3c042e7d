Kecskemet-LRP interface specification
======================================

Kecskemet-LRP takes time-of-flight events from 16 TDC lanes, builds one histogram of 2,048 one-nanosecond
bins per lane and frame, corrects it for pile-up, finds up to four echoes per pixel, removes fog and rain
returns and sends one five-beat record per pixel. Lane *n* is pixel *n*. Everything runs on one clock and
one synchronous reset. This document gives what is seen at the ports and registers, and every number and
rounding that a bit-exact model of the block needs.

Integers are unsigned unless marked signed. ``>>`` on a signed value is an arithmetic shift, so it
rounds towards minus infinity, and on an unsigned value it truncates. ``UQm.n`` is an unsigned fixed-point
number with *n* fraction bits. A value "saturates at X" is clamped to X instead of wrapping.

Ports
-----

All inputs are sampled and all outputs change on the rising edge of ``clk``. In this document a
"cycle" or an "edge" means the rising edge at which an input is sampled, and an APB write happens at the
edge that ends its access phase.

.. list-table::
   :header-rows: 1
   :widths: 22 8 10 60

   * - port
     - dir
     - width
     - meaning
   * - ``clk``
     - in
     - 1
     - core clock, 333 MHz
   * - ``rst_n``
     - in
     - 1
     - synchronous reset, active low
   * - ``tdc_valid_i``
     - in
     - 16
     - bit *n*: lane *n* carries an event this cycle
   * - ``tdc_time_i``
     - in
     - 240
     - bits [15n+14:15n]: timestamp of lane *n*, 125 ps per LSB
   * - ``tdc_parity_i``
     - in
     - 16
     - bit *n*: even parity bit of lane *n*
   * - ``shot_strobe_i``
     - in
     - 1
     - the laser fired this cycle
   * - ``shot_id_i``
     - in
     - 8
     - ID of the shot, valid with the strobe
   * - ``psel_i``, ``penable_i``, ``pwrite_i``
     - in
     - 1
     - APB4 control
   * - ``paddr_i``
     - in
     - 12
     - byte address, bits [1:0] ignored
   * - ``pwdata_i``
     - in
     - 32
     - write data
   * - ``pstrb_i``
     - in
     - 4
     - write strobes, must be all ones
   * - ``pprot_i``
     - in
     - 3
     - ignored
   * - ``prdata_o``
     - out
     - 32
     - read data
   * - ``pready_o``
     - out
     - 1
     - high in every access phase outside reset (no wait states)
   * - ``pslverr_o``
     - out
     - 1
     - error, valid with ``pready_o``
   * - ``rec_tvalid_o``, ``rec_tready_i``
     - out, in
     - 1
     - record stream handshake
   * - ``rec_tdata_o``
     - out
     - 64
     - record beat
   * - ``rec_tlast_o``
     - out
     - 1
     - high on the fifth beat of every record
   * - ``snap_tvalid_o``, ``snap_tready_i``
     - out, in
     - 1
     - snapshot stream handshake
   * - ``snap_tdata_o``
     - out
     - 64
     - snapshot beat
   * - ``snap_tlast_o``
     - out
     - 1
     - high on the last beat of a snapshot
   * - ``irq_o``
     - out
     - 1
     - level interrupt

The TDC lanes have no ready: every event presented with ``tdc_valid_i`` high is counted, either in a
histogram bin or in exactly one drop counter. Both AXI4-Stream outputs follow the AXI4-Stream rules:
once ``tvalid`` is high, it and ``tdata``/``tlast`` hold until the beat is taken.

Build parameters
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - parameter
     - default
     - when 0
   * - ``PILEUP_EN``
     - 1
     - pass 1 gives c = 16 h, no pile-up cut-off or clamp, the pile-up flag stays 0
   * - ``WEATHER_EN``
     - 1
     - no fog or rain test, every unprotected soft candidate is suppressed, fog and rain counters read 0
   * - ``SNAPSHOT_EN``
     - 1
     - the snapshot port stays idle and the snapshot registers read 0

The minimal build sets all three to 0. The ports are the same in both builds. ``BUILD`` tells which
options are present.

Reset
~~~~~

While ``rst_n`` is low, every output is low (``pready_o`` included), lane inputs and strobes are ignored
and nothing is counted. Lane events and strobes are taken in from the first edge at which ``rst_n`` is
high (events are dropped as out of window, because no frame can be open yet). ``pready_o`` comes from a
register that reset clears, so an APB access whose setup phase is at that first edge completes at the
next edge with no wait state, like any other, while an access phase already under way when reset ends
completes one edge later, at the second edge. It is then answered like any other access.

The histogram RAMs are not reset. After reset the block writes zero into both banks of every lane, which
takes the first 512 edges at which ``rst_n`` is high. From the next edge on, ``INIT_DONE`` is high and a
strobe can open a frame. For example, with *r* the first edge at which ``rst_n`` is high and ``ENABLE``
already set by a write, a strobe at *r* + 511 opens nothing and one at *r* + 512 opens frame 0.
``CTRL.ENABLE`` has no effect before then.

Event path
----------

Bin and parity
~~~~~~~~~~~~~~

An event's bin is its timestamp bits [14:3], 0 to 4,095. Only bins 0 to 2,047 exist. The parity bit makes
the 16 bits {parity, timestamp} hold an even number of ones. An event whose 16 bits hold an odd number
of ones has a parity error.

Drop reasons
~~~~~~~~~~~~

Each event goes through these checks in order. The first that fails drops the event and increments the
lane's drop counter for that reason, and no other counter.

.. list-table::
   :header-rows: 1

   * - order
     - reason
     - the event is dropped when
   * - 0
     - parity
     - it has a parity error
   * - 1
     - window
     - no frame is open (including before ``INIT_DONE`` and while not enabled), or bin < ``BLANK_END``,
       or bin > ``RANGE_LIMIT``, or bin > 2,047
   * - 2
     - hot
     - the lane is masked as hot in this frame, or this event would be its ``HOT_LIMIT`` + 1-th
       event of the frame that passed checks 0 and 1
   * - 3
     - overrun
     - the frame was dropped because no bank was free when it opened
   * - 4
     - FIFO
     - the lane's eight-entry burst FIFO is full

``HOT_LIMIT`` = 0 turns the hot check off. When a lane turns hot, its hot flag is set for the frame and
``IRQ_STATUS.HOT`` is set. The mask and the hot count clear when the next frame opens. In normal
operation the accumulator never stalls after ``INIT_DONE``, so the FIFO drop is a guard that is only
reached in the ingest unit testbench, which holds the accumulator's ready low.

An accepted event increments its bin in the lane's bank of the frame by one. A bank is kept as 512 words
of four bins, bin 4w + k in bits [12k+11:12k] of word w. A bin saturates at 4,095
(``IRQ_STATUS.SATURATION`` is set when a bin reaches 4,095).

Frame attribution
~~~~~~~~~~~~~~~~~

Every event belongs to the frame that is open in its cycle. An event in the same cycle as a strobe
belongs to the state after that strobe, so when the strobe closes one frame and opens the next, the event
is the new frame's. An event in a cycle where no frame is open is dropped (as out of window, or for
parity, which comes first), and its drop is counted in the drop count of the next frame to open.
``STAT_CLEAR`` clears the statistics registers only, not these per-frame counts. Each frame's per-lane drop count is the number of
its lane's dropped events, over all five reasons, saturating at 4,095.

Shots and frames
----------------

Shot IDs
~~~~~~~~

Each strobe is a shot. The tracker compares its ID with the previous strobe's: delta = (ID - previous)
mod 256. The previous ID is then set to the received one in every case.

.. list-table::
   :header-rows: 1

   * - delta
     - name
     - outcome
   * - 1
     - in order
     - one shot
   * - 0
     - repeat
     - one shot, repeat flag, ``DUP_COUNT`` + 1
   * - 2 to ``SKIP_MAX`` + 1
     - skip
     - delta - 1 missed shots added to the open frame's span, then the strobe's own shot. Skip flag,
       ``MISSING_COUNT`` + (delta - 1)
   * - anything else
     - ID error
     - one shot, ID-error flag, ``ID_ERROR_COUNT`` + 1

Any of the three flags sets ``IRQ_STATUS.SHOT_ID``. The strobe that opens a frame is not compared and
starts the frame with a span of one. Its ID becomes the previous ID.

Opening and closing a frame
~~~~~~~~~~~~~~~~~~~~~~~~~~~

A frame opens at a strobe while ``CTRL.ENABLE`` is set, ``INIT_DONE`` is high and no frame is open, unless
a long overrun holds it back (see Frame tokens). It takes the shadow registers as written by APB writes at
earlier edges, and keeps that parameter set for its whole life.

A strobe that arrives while a frame is open is handled in this order:

1. Missed shots of a skip are added to the open frame's span.
2. If the span has now reached ``SHOTS_PER_FRAME``, the frame closes, and the same strobe opens a new frame
   (with span one, not compared, as above). Otherwise the strobe adds one shot to the span and is
   classified as in the table.

So a strobe that closes a frame only passes on the missed shots of a skip (with the skip flag and
``MISSING_COUNT``) to the old frame. A repeat or ID error on that strobe is neither flagged nor counted.
A ``LISTEN_TIMEOUT`` of 0 acts as 1. When the timeout and a clear of ``ENABLE`` close a frame from the
same edge, the timeout wins and the frame is not flagged short.

A frame also closes when its span is at least ``SHOTS_PER_FRAME`` and ``LISTEN_TIMEOUT`` cycles have
passed since its last strobe: with the last strobe at edge *s*, events up to edge *s* +
``LISTEN_TIMEOUT`` - 1 belong to the frame, and the frame is closed from edge *s* + ``LISTEN_TIMEOUT``
on, where a strobe opens a new frame.
A frame whose span passes ``SHOTS_PER_FRAME`` carries the long flag. Spans saturate at 4,095.

Clearing ``CTRL.ENABLE`` by a write at edge *w* closes an open frame, with the short flag: events and
strobes up to edge *w* belong to it, and from edge *w* + 1 on the frame is closed. It is then processed
and reported like any frame, with its actual span. Setting ``ENABLE`` by a write at edge *w* lets a strobe at
edge *w* + 1 or later open a frame. The first frame after ``ENABLE`` is set has no previous frame for the
rain test.

Banks and overrun
~~~~~~~~~~~~~~~~~

Each lane has two banks. A bank is FREE, ACCUMULATING, FULL or DRAINING. A frame that opens takes a FREE
bank (bank 0 if both are free). The frame sequencer gives a frame its bank two edges after the strobe
that opens it, so a bank that is FREE from edge *t* on can be taken by a frame whose strobe comes at edge
*t* - 1 or later, and a frame whose strobe comes at edge *t* - 2 or earlier finds it still held.

If no bank is FREE when a frame opens, the frame is dropped: it still gets a frame number, counts shots,
flags and drops, and closes as usual, but every event of it that passes checks 0 to 2 is dropped as
overrun. ``OVERRUN_COUNT`` increments and ``IRQ_STATUS.OVERRUN`` is set. The frames that hold the banks
are not touched.

A FULL bank starts DRAINING when it holds the oldest undrained frame, no other frame is draining and
none of its events is still in the ingest pipeline, the FIFO or the accumulator pipeline. It becomes FREE
once pass 1 has read and cleared all 16 lanes and the formatter has taken its frame's last pixel result.

Each step takes one cycle once its conditions hold, and verification checks this bound. A FULL bank that
holds the oldest undrained frame is DRAINING in the cycle after the first cycle in which the other bank
is not DRAINING and none of its events is left in the pipelines. A DRAINING bank is FREE one cycle after
the later of the two events it waits for, the report of its last lane read by pass 1 and the pop of its
token by the formatter with the frame's last pixel result. For example, when the formatter pops the token
at edge *e* and pass 1 has already read all 16 lanes, the bank is FREE from edge *e* + 1, and a frame whose
strobe comes at edge *e* or later takes it.

Pass 1 writes zero to every word that it reads, so a bank is all zero before it accumulates again.
Events of a frame can only reach the bank that the frame took, so the read-and-clear of a draining bank
never meets an event.

Frame tokens
~~~~~~~~~~~~

Frames are reported in the order they opened. The frame sequencer keeps a queue of tokens for the
formatter. A token is a bank frame, or a run of consecutive dropped frames. A dropped frame joins the run
at the tail of the queue if there is one, and starts a new run otherwise. A run ends when a bank frame
opens after it.

A run holds at most 65,535 frames (``RUN_MAX``), because its frame counts are 16 bits wide like the frame
number. When a strobe would open a frame in a cycle where no bank is FREE and the run at the tail of the
queue already holds ``RUN_MAX`` frames, it opens no frame. This takes a record stream stalled for about
10 s at 64 shots per frame, and far less with one-shot frames. The strobe still closes an open frame as
usual, and its ID becomes the previous ID, but it belongs to no frame. Like every strobe that opens no
frame, it is not compared, so it sets no flag and adds to no shot counter, and it counts in neither
``FRAME_COUNT`` nor ``OVERRUN_COUNT``. Events from its edge on are dropped as out of window, as between
frames, and their drops are counted in the next frame to open. That frame is opened by the first strobe
after a bank becomes FREE, so it is a bank frame and ends the run as before. The frame numbers have no gap,
and every frame that opened still gets its 16 records.

The formatter takes tokens from the head. For a bank frame it waits for the classifier and writes the 16
records. For a run it writes 16 flagged records for each frame of the run that has closed, without waiting
for the run to end, and retires the run once it has ended and all its frames are written. The queue holds
at most five tokens and is eight deep. Runs and bank frames alternate, and a queued bank frame still holds
its bank, so at most two are queued. The longest queue is therefore a run, a bank frame, a run, a bank
frame and a run. It is reached when the formatter is still writing the oldest run, both banks hold newer
frames and a frame is dropped.

The records of a dropped frame carry the per-lane drop counts and hot flags that were collected since the
last dropped frame of the same run was written, in the records of the last closed frame at the moment
the formatter starts writing, and zero drop counts in the other frames written together with it. The sum
of a lane's drop counts over all records of a run is therefore exact (unless a batch saturates at
4,095), while the split between frames depends on when the formatter reaches the run. The hot flag of a
run's records follows the same rule, as the OR over the batch.

Processing
----------

The two pixel engines take the lanes of the draining bank: engine 0 the even pixels, engine 1 the odd
ones. Per pixel, pass 1 reads and clears the bank and fills a working buffer with corrected counts, and
pass 2 filters the buffer and finds the echoes. The following defines the arithmetic exactly. Parameters
are those of the frame being processed.

Pass 1: pile-up correction
~~~~~~~~~~~~~~~~~~~~~~~~~~

For bin *i* with raw count h (12 bits):

* N = span × ``SPAD_COUNT``, 16 bits (span saturated at 4,095).
* S = sum of h(j) for j < i, 23 bits. D = N - S, signed.
* The pixel is cut off from the first bin *u* at which D < ``PILEUP_DMIN`` (signed compare,
  ``PILEUP_DMIN`` unsigned), or h > 0 and D <= h. From *u* on, c = 0 and the pile-up flag is set.
  Because S only grows, the cut-off holds for the rest of the pixel.
* Otherwise, if h = 0, c = 0.
* Otherwise c is computed as below.

Each bin also gets a gain code g, which tells pass 2 how much the correction has amplified the counts
there, so that its noise tests scale with it. g = min((N × X1 + 2^(p+13)) >> (p + 14), 255), the
ratio N/D in UQ6.2 rounded to nearest, for every bin before the cut-off (h = 0 included), and g = 255
from the cut-off on. D is at least 1 before the cut-off unless N = 0, which only a span of 0 together with a
``PILEUP_DMIN`` of 0 allows, and then g = 0.

The reciprocal of D (1 <= D < 2^16 here): p = floor(log2 D). m = (D << 16) >> p, so 2^16 <= m < 2^17.
s = (m >> 10) & 63. X0 = SEED[s], where SEED[s] = (2^24 // (129 + 2s) + 1) >> 1 (integer division).
E = 2^17 - ((m × X0) >> 16). X1 = (X0 × E) >> 16.

The ratio: R = min(((h × X1) << 8) >> p, 2^24 - 1), which is h/D in UQ0.24.

The log is taken of V = 1 - h/D in UQ0.24, normalized by its leading zeros, so that its error is
small and even over the whole range up to the cut-off. When R < 2^23, V = 2^24 - R. When R >= 2^23,
V = min((((D - h) × X1) << 8) >> p, 2^24 - 1), taken from the difference so that near the cut-off
V keeps the precision of the reciprocal instead of losing it to the subtraction. V is at least 1.

e is the number of leading zeros of V in 24 bits (0 to 23) and M = V << e, so 2^23 <= M < 2^24.
k = (M >> 17) & 63 and f = M & (2^17 - 1). LM[k] = round(-ln((64 + k) / 128) × 2^24) for k = 0 to 64,
where round is to nearest, ties up, so LM[0] = 11,629,080 and LM[64] = 0. Then

L = e × LM[0] + LM[k] - (((LM[k] - LM[k+1]) × f) >> 17),

a UQ5.24 value (29 bits). For every h and D before the cut-off, L is within 1% of -ln(1 - h/D).

The correction: c = min((N × L) >> 20, 0xFFFFF). c is UQ16.4 in count units. Unless it saturates, c
lies within 1% plus 1/16 count of -N ln(1 - h/D). The ratio and the log keep 24 fraction bits because N
reaches 65,535: with fewer, a single count in an early bin would vanish.

With ``PILEUP_EN`` = 0, c = h × 16 and g = 4 for every bin, and nothing is cut off.

Pass 1 writes c into bits [19:0] and g into bits [27:20] of the bin's working buffer word.

Pass 1: noise floor and threshold
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Block *k* (0 to 31) holds bins 64k to 64k + 63. Its sum is the sum of c over the block, and its mean is
sum >> 6 (UQ16.4). A block is in window when 64k + 63 >= ``BLANK_END`` and 64k <= ``RANGE_LIMIT``, and it
lies before the cut-off. The block that holds the cut-off bin *u* is also used when it is in window and at least one
of its bins precedes *u*: with j = u - 64k such bins (1 to 63), its mean is (sum × RECIP[j]) >> 16, where
RECIP[j] = 2^16 // j. In full sun the cut-off can come in block 0, and this partial block then still
gives the floor. With *n* blocks in window, the floor F is the value at index floor(n/4) of their means
sorted in ascending order (index 8 for all 32), or 0 when n = 0.

The noise term is Q = floor(sqrt(16 × max(F, ``NOISE_MIN``))), the square root of the noise level in
UQ.4. Pass 2 scales it at each candidate by the gain code of the candidate's bin:
Qg = (Q × SQRT_GAIN[g(i)]) >> 4, where SQRT_GAIN[g] = round(8 × sqrt(g)) (ties up), so SQRT_GAIN[4] =
16 leaves Q as it is. A corrected count carries the noise of the raw count times the square root of
N/D, and without this a single late photon near the cut-off passes every noise test.

The threshold is T = F + max((``THR_K`` × Q) >> 4, ``MIN_HEIGHT``). ``THR_K`` is UQ4.4 and
``MIN_HEIGHT`` UQ16.4.

The record's ambient level is min(F, 4095), in sixteenths of a count per bin.

Pass 2: filter
~~~~~~~~~~~~~~

y(i) = min((w0 c(i-1) + w1 c(i) + w2 c(i+1) + w3 c(i+2)) >> ``SHIFT``, 2^24 - 1), with the unsigned
8-bit taps ``TAP0`` to ``TAP3``. c and y are 0 outside bins 0 to 2,047. With the default taps 1, 3, 3, 1
and shift 3, y(i) is centred on i + 0.5, which the default range offset of -0.5 bin takes back.

Pass 2: detection
~~~~~~~~~~~~~~~~~

Bin *i* (0 to 2,047) holds a local maximum when y(i-1) < y(i), y(i) >= y(i+1) and y(i) >= T.

The window is bins i - 32 to i + 32. On the left, *a* is the largest j in i-32 to i-1 with y(j) > y(i),
or i - 33 if there is none. On the right, *z* is the smallest j in i+1 to i+32 with y(j) > y(i), or i + 33
if there is none. The side minima are taken over the nearer part of each side, up to ``BASE_HALF`` bins
away: min y(j) for max(a, i - ``BASE_HALF`` - 1) < j < i, and for i < j < min(z, i + ``BASE_HALF`` + 1).
The baseline b is the larger of the two. With the default of 8, a target riding on the flank of a fog
return is measured against the fog just beside it, not against the clear air 30 bins away, so it keeps
its own narrow width. The prominence is P = y(i) - b. The maximum is a candidate when 16 P >= ``PROM_K``
× Qg (``PROM_K`` UQ4.4).

Pass 2: measurements
~~~~~~~~~~~~~~~~~~~~

The half level is H = (y(i) + b) >> 1. On the left, lw = i - j for the largest j in i-32 to i-1 with y(j)
<= H, or 33 if there is none. On the right, rw = j - i for the smallest j in i+1 to i+32 with y(j) <= H,
or 33. Then:

* width = min(lw + rw - 1, 63), in bins;
* rise = lw;
* area = sum of y(j) for j from i - lw + 1 to i + rw - 1, minus (lw + rw - 1) × b, 32 bits;
* intensity = min(P, 65535), UQ12.4.

Pass 2: class and protection
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - class
     - when (first rule that holds)
   * - hard
     - width <= ``HARD_WIDTH`` and 16 × area <= P × ``HARD_RATIO`` and i > ``NEAR_BIN``
   * - soft
     - width >= ``SOFT_WIDTH`` or 16 × area >= P × ``SOFT_RATIO`` or i <= ``NEAR_BIN``
   * - uncertain
     - otherwise

``HARD_RATIO`` and ``SOFT_RATIO`` are UQ4.4. A candidate is protected when width <= ``HARD_WIDTH`` and
y(i) > F and 16 × (y(i) - F) > ``KEEP_K`` × Qg. Since Q is taken from max(F, ``NOISE_MIN``), a dark
scene does not make every narrow return protected, and since Qg grows with the gain, neither does the
tail of a piled-up histogram. A protected candidate is never suppressed.

Pass 2: candidate list
~~~~~~~~~~~~~~~~~~~~~~

The list keeps eight candidates. Its order is by the key {protected, class rank, y(i)}, highest first,
with class rank 2 for hard, 1 for uncertain and 0 for soft. Among equal keys the lower bin comes first. It
is exactly the first eight of all the pixel's candidates sorted that way. Further candidates are lost
without a count.

Pass 2: sub-bin offset and range
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

For each kept candidate, num = y(i+1) - y(i-1) (signed) and den = 2 (2 y(i) - y(i-1) - y(i+1)), which is
at least 2. The offset in 1/256 bin is d = sign(num) × floor(\|num\| × 256 / den), clamped to -128 to
128.

pos = i × 256 + d - 16 × ``RANGE_OFFSET`` (signed, in 1/256 bin, ``RANGE_OFFSET`` signed Q11.4 bins).
r = (pos × ``RANGE_SCALE``) >> 15, signed (``RANGE_SCALE`` UQ9.7 half-millimetres per bin, 38,373 for
299.79). A value r < 0 gives range 0 and r > 1,048,575 gives 1,048,575, both with the clamp flag.

Weather classifier
------------------

After all 16 pixels of a frame are in the candidate store, each valid soft candidate (all eight ranks of
every pixel) is tested:

* Fog: at least ``FOG_K`` pixels, its own included, hold a valid soft candidate whose bin is within two of
  its bin (\|difference\| <= 2).
* Rain: not fog, a previous frame exists, and in the previous frame the same pixel held no valid soft
  candidate within two bins.
* Otherwise, with no previous frame, the candidate is reported as uncertain instead of soft.

A previous frame exists when the last frame processed was this frame's number minus one and no write
cleared ``ENABLE`` at an edge from the strobe that opened that previous frame up to the strobe that opened
this frame, both included (a reset also ends it). The previous-frame memory takes the soft bits as pass 2
set them, before any change to uncertain, and includes suppressed candidates. A protected soft candidate
that is neither fog nor rain is reported as uncertain when there is no previous frame, like any other.
The NO_PREV flag is reported in both builds. The previous-frame memory keeps the bins and soft bits of all candidates of
the last processed frame. Protected candidates count for the fog and rain tests of others, but are never
suppressed. An unprotected fog or rain candidate is suppressed, and counted in the pixel's suppressed
count and in ``FOG_COUNT`` or ``RAIN_COUNT`` (fog first when both could apply, which cannot happen by the
rules).

With ``WEATHER_EN`` = 0, every unprotected soft candidate is suppressed and counted in the pixel only.

Slots
~~~~~

The survivors fill the four echo slots in list order, which puts protected candidates first. When there
are more than four, the overflow flag is set. The filled slots are then written in ascending range, ties
in list order. The echo count is the number of filled slots, and empty slots follow as zero beats.

Records
-------

Each frame gives 16 records, pixels 0 to 15 in order, of five 64-bit beats. ``tlast`` is high on the fifth.
Reserved bits are zero.

Status beat (beat 0):

.. list-table::
   :header-rows: 1

   * - bits
     - field
     - meaning
   * - 15:0
     - FRAME
     - frame number, 0 for the first frame after reset, one per opened frame, wraps at 65,536
   * - 19:16
     - PIXEL
     - pixel (lane)
   * - 22:20
     - ECHOES
     - number of filled slots, 0 to 4
   * - 23
     - OVERFLOW
     - more than four survivors
   * - 35:24
     - AMBIENT
     - noise floor, 1/16 count per bin, saturated
   * - 47:36
     - DROPS
     - the lane's drop count for the frame
   * - 51:48
     - SUPPRESSED
     - suppressed candidates, 0 to 8
   * - 52
     - OVERRUN
     - the frame was dropped, no echoes
   * - 53
     - HOT
     - the lane was masked as hot
   * - 54
     - PILEUP
     - the pixel was cut off
   * - 55, 56, 57
     - REPEAT, SKIP, ID_ERROR
     - shot-ID flags of the frame
   * - 58
     - LONG
     - span above ``SHOTS_PER_FRAME``
   * - 59
     - SHORT
     - closed by clearing ``ENABLE``
   * - 60
     - NO_PREV
     - no previous frame for the rain test

A dropped frame's records carry FRAME, PIXEL, OVERRUN, DROPS and HOT, and zero elsewhere.

Echo beat (beats 1 to 4, one per slot):

.. list-table::
   :header-rows: 1

   * - bits
     - field
     - meaning
   * - 19:0
     - RANGE
     - 0.5 mm units
   * - 35:20
     - INTENSITY
     - prominence, UQ12.4
   * - 41:36
     - WIDTH
     - bins
   * - 47:42
     - RISE
     - bins
   * - 49:48
     - CLASS
     - 0 empty, 1 hard, 2 uncertain, 3 soft
   * - 50
     - VALID
     - slot filled
   * - 51
     - PROTECTED
     - keep guard held
   * - 52
     - CLAMP
     - range clamped
   * - 63:53
     - BIN
     - bin of the maximum

Snapshot
--------

When ``SNAP_CFG.ENABLE`` is set for a frame, the raw histogram of pixel ``SNAP_CFG.PIXEL`` is sent as one
header beat and 512 data beats, ``tlast`` on the last. The header is {32'b0, 12'b0, PIXEL[3:0], FRAME[15:0]}
with bit 63 set when an earlier snapshot was skipped. Data beat *w* holds bins 4w to 4w + 3, bin 4w + k in
bits [16k+11:16k] with bits [16k+15:16k+12] zero. The histogram is copied into a buffer of its own as
pass 1 reads it, so a slow snapshot sink never stalls the engines. If the buffer is still being sent when
the next snapshot would start, that snapshot is skipped and the flag is set in the next header that is
sent. ``IRQ_STATUS.SNAPSHOT`` is set when the last beat is taken.

Registers
---------

All registers are 32 bits. Reserved bits read 0. An access to an address not in the table, a write with
``pstrb_i`` other than 0xF, a write to a read-only register, or a write of an illegal value ends with
``pslverr_o`` high and changes nothing. Parameters are shadowed: a write lands in the shadow register,
which a read returns, and a frame uses the shadow values present when it opens. An APB write in the same
cycle as a frame opens is not seen by that frame.

Statistics counters count events since reset or the last ``STAT_CLEAR`` and saturate at 4,095. A clear
and an increment in the same cycle leave 0. When any counter reaches 4,095, ``IRQ_STATUS.SATURATION`` is
set.

A counter, an ``IRQ_STATUS`` bit and ``LAST_FRAME`` take their new value at most 16 cycles after the
strobe, lane event, or last beat of a record or snapshot that moves them. ``FOG_COUNT`` and
``RAIN_COUNT``, and the ``SATURATION`` bit that they set, count a frame's suppressions at most 16 cycles
after its last record has been taken. Within that bound the latency is free, and the same-cycle rules
apply to the cycle at which the block counts.

.. list-table::
   :header-rows: 1
   :widths: 8 18 10 12 52

   * - offset
     - name
     - access
     - reset
     - fields
   * - 0x000
     - CTRL
     - RW
     - 0
     - [0] ENABLE. [1] STAT_CLEAR, write 1 to clear all statistics, reads 0
   * - 0x004
     - STATUS
     - RO
     - 0
     - [0] INIT_DONE. [1] FRAME_OPEN. [2] PROCESSING (a bank is draining). [7:4] TOKENS in the queue
   * - 0x008
     - BUILD
     - RO
     - build
     - [0] PILEUP_EN. [1] WEATHER_EN. [2] SNAPSHOT_EN. [12:8] lanes (16). [27:16] bins (2,048)
   * - 0x00C
     - IRQ_STATUS
     - W1C
     - 0
     - [0] FRAME_DONE (a frame's last record left). [1] OVERRUN. [2] PARITY. [3] HOT. [4] SHOT_ID.
       [5] SATURATION. [6] SNAPSHOT. A set and a clear of one bit in the same cycle leave it set
   * - 0x010
     - IRQ_ENABLE
     - RW
     - 0
     - [6:0], ``irq_o`` is the OR of IRQ_STATUS AND IRQ_ENABLE
   * - 0x014
     - FRAME_COUNT
     - RO
     - 0
     - [11:0] frames opened
   * - 0x018
     - OVERRUN_COUNT
     - RO
     - 0
     - [11:0] frames dropped
   * - 0x01C
     - MISSING_COUNT
     - RO
     - 0
     - [11:0] missed shot IDs of skips
   * - 0x020
     - DUP_COUNT
     - RO
     - 0
     - [11:0] repeated shot IDs
   * - 0x024
     - ID_ERROR_COUNT
     - RO
     - 0
     - [11:0] shot-ID errors
   * - 0x028
     - FOG_COUNT
     - RO
     - 0
     - [11:0] suppressed fog candidates
   * - 0x02C
     - RAIN_COUNT
     - RO
     - 0
     - [11:0] suppressed rain candidates
   * - 0x030
     - LAST_FRAME
     - RO
     - 0
     - [15:0] number of the frame whose last record left most recently
   * - 0x040
     - FRAME_CFG
     - RW
     - 0x02BC0040
     - [8:0] SHOTS_PER_FRAME, 1 to 400. [31:16] LISTEN_TIMEOUT, cycles
   * - 0x044
     - WINDOW
     - RW
     - 0x07FF0000
     - [10:0] BLANK_END. [26:16] RANGE_LIMIT
   * - 0x048
     - HOT_CFG
     - RW
     - 0
     - [15:0] HOT_LIMIT, 0 is off
   * - 0x04C
     - SHOT_CFG
     - RW
     - 0x00010004
     - [7:0] SKIP_MAX. [20:16] SPAD_COUNT, 1 to 16
   * - 0x050
     - PILEUP_CFG
     - RW
     - 0x00000008
     - [15:0] PILEUP_DMIN
   * - 0x054
     - TAPS
     - RW
     - 0x01030301
     - [7:0] TAP0. [15:8] TAP1. [23:16] TAP2. [31:24] TAP3
   * - 0x058
     - FILTER
     - RW
     - 0xC0304003
     - [3:0] SHIFT. [15:8] THR_K. [23:16] PROM_K. [31:24] KEEP_K, all K UQ4.4
   * - 0x05C
     - MIN_HEIGHT
     - RW
     - 0x00000030
     - [19:0] UQ16.4
   * - 0x060
     - NOISE_MIN
     - RW
     - 0x00000010
     - [19:0] UQ16.4
   * - 0x064
     - CLASS_CFG
     - RW
     - 0xA0500C06
     - [5:0] HARD_WIDTH. [13:8] SOFT_WIDTH. [23:16] HARD_RATIO. [31:24] SOFT_RATIO
   * - 0x068
     - WEATHER_CFG
     - RW
     - 0x0004014D
     - [10:0] NEAR_BIN. [20:16] FOG_K, 1 to 16
   * - 0x06C
     - RANGE_CFG
     - RW
     - 0xFFF895E5
     - [15:0] RANGE_SCALE. [31:16] RANGE_OFFSET, signed
   * - 0x070
     - SNAP_CFG
     - RW
     - 0
     - [3:0] PIXEL. [8] ENABLE
   * - 0x074
     - DETECT_CFG
     - RW
     - 0x00000008
     - [5:0] BASE_HALF, 1 to 32
   * - 0x100 + 32 l + 4 r
     - DROP[l][r]
     - RO
     - 0
     - [11:0] drops of lane l (0 to 15) for reason r (0 parity, 1 window, 2 hot, 3 overrun, 4 FIFO)

An illegal value is a SHOTS_PER_FRAME outside 1 to 400, a SPAD_COUNT outside 1 to 16, a FOG_K outside
1 to 16 or a BASE_HALF outside 1 to 32. STATUS follows the block's state a few cycles late: FRAME_OPEN
changes within four cycles of the strobe or write that opens or closes the frame. The reset value of KEEP_K, 12.0, keeps noise maxima on dense
fog and weak raindrops out of the keep guard while every hard target of peak SNR 12 or more stays
protected (``make weather-score``). ``STATUS.TOKENS`` and ``STATUS.PROCESSING`` are for debug and have no fixed timing.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1

   * - requests
     - outcome
   * - event and strobe in one cycle
     - the event belongs to the state after the strobe
   * - strobe that closes a frame and opens the next
     - both in that cycle, the old frame's drop counts are taken before the cycle's events are counted
   * - APB write of a parameter and frame open in one cycle
     - the frame takes the old value, the next frame the new one
   * - read-and-clear of a bank word and an event for it
     - cannot meet: a bank drains only when none of its events is in flight
   * - bank FREE from edge *t* and a strobe that opens a frame at edge *t* - 1
     - the frame takes the bank
   * - bank FREE from edge *t* and a strobe that opens a frame at edge *t* - 2
     - the frame is dropped unless the other bank is free
   * - strobe while no bank is FREE and the tail run holds ``RUN_MAX`` frames
     - no frame opens, and the strobe's events are dropped as out of window
   * - W1C and a new interrupt event in one cycle
     - the bit stays set
   * - ``STAT_CLEAR`` and a counter increment in one cycle
     - the counter reads 0
   * - ``ENABLE`` cleared and a strobe in one cycle
     - the strobe still counts for the open frame, which is closed from the next edge
   * - two engines reading the bank
     - free order, they read different lanes

Coded-shot correlator (kl_xcorr)
--------------------------------

``kl_xcorr`` is a separate top-level block that sits between the TDC front end and ``kl_top``. It
chooses a delay for each laser shot from a code table, tells the laser driver, and subtracts the same
delay from every timestamp of that shot before the event reaches ``kl_top``. Our own echoes then land
in the same bin shot after shot, while the pulses of another lidar, which do not follow our sequence,
are spread over the span of the code. ``kl_xcorr`` shares ``kl_top``'s clock but has its own reset,
its own APB4 slave and its own interrupt. An interference monitor beside the event path tells software
when an uncoded pulsed source is present. The conventions of this document (edges, fixed-point
formats, saturation) apply unchanged.

Ports
~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 8 10 60

   * - port
     - dir
     - width
     - meaning
   * - ``clk``
     - in
     - 1
     - core clock, 333 MHz, the clock of ``kl_top``
   * - ``rst_n``
     - in
     - 1
     - synchronous reset of ``kl_xcorr``, active low
   * - ``tdc_valid_i``, ``tdc_time_i``, ``tdc_parity_i``
     - in
     - 16, 240, 16
     - TDC lanes, as at ``kl_top``
   * - ``shot_strobe_i``, ``shot_id_i``
     - in
     - 1, 8
     - slot strobe and shot ID from the laser driver
   * - ``evt_valid_o``, ``evt_time_o``, ``evt_parity_o``
     - out
     - 16, 240, 16
     - de-hopped lanes, to ``kl_top``'s TDC lane inputs
   * - ``shot_strobe_o``, ``shot_id_o``
     - out
     - 1, 8
     - strobe and shot ID delayed like the events, to ``kl_top``
   * - ``code_delay_o``
     - out
     - 10
     - code delay of the next shot in ns, to the laser driver
   * - ``psel_i``, ``penable_i``, ``pwrite_i``, ``paddr_i``, ``pwdata_i``, ``pstrb_i``, ``pprot_i``
     - in
     - 1, 1, 1, 12, 32, 4, 3
     - APB4, as at ``kl_top``
   * - ``prdata_o``, ``pready_o``, ``pslverr_o``
     - out
     - 32, 1, 1
     - APB4 response
   * - ``irq_o``
     - out
     - 1
     - level interrupt

Every output is a register, except ``prdata_o``, which is selected from registers by the address
registered at the setup phase, so it holds no path from an input. The block is written for 16 lanes and
a 256-entry table. The RTL has parameters for the lane count, the table depth and the monitor's bin
count so that proofs can run small, and only the defaults are shipped.

Connection and system settings
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The TDC lanes and the slot strobe go to ``kl_xcorr``, its ``evt_*`` and ``shot_*_o`` outputs go to
``kl_top``'s ``tdc_*`` and ``shot_*_i`` inputs, and ``code_delay_o`` goes to the laser driver. Both
blocks have their own APB select and interrupt line. The strobe marks the start of a shot slot and is the
TDC's time zero. The laser driver samples ``code_delay_o`` at the edge at which the strobe is high, the
same edge at which ``kl_xcorr`` samples the strobe, and fires the shot that many nanoseconds after it.
An echo at round trip *tau* therefore reaches the TDC at raw time *tau* + delay.

Coding only works when the system is set up for it:

* The shot period must cover the listen window plus the span: 2,048 ns + span. At 400 kHz (2,500 ns)
  the span can be up to 256 ns, and at lower rates up to 1,024 ns.
* ``kl_top``'s ``LISTEN_TIMEOUT`` must cover raw times up to 2,048 ns plus the span, plus the TDC's own
  latency and the three cycles of ``kl_xcorr``: at least ceil((2,048 + span) / 3) + TDC latency + 3
  cycles, which is 771 cycles plus the TDC latency at a 256 ns span. With less, the far echoes of a
  frame's last shot arrive after the frame has closed and are counted in the next one.
* ``kl_top``'s ``FILTER.PROM_K`` should be raised to 8.0 (0x80) with coding on. The spread spikes of an
  interferer can still meet by chance, and behind strong targets the pile-up correction multiplies
  them by N / D, so with the default of 3.0 a cluster of a few spikes is kept as an echo. Only the
  prominence test scales with that gain, and a hard target of peak SNR 10 or more stands far above
  8.0 times the gain-scaled noise.
* The interference monitor needs a span of at least 256 ns, and it judges a window best when the
  window's shots are split evenly between its two sets. A table whose delays lie alternately in the
  lower and the upper half of the span (bit SPAN - 1 of entry *i* equal to *i* modulo 2) gives every
  window of an even number of shots the same count in each set, whatever strobe it starts at. Within
  each half the delays stay the sensor's own random code.

Code sequence
~~~~~~~~~~~~~

The code state is ``CTRL.CODE_EN``, ``CTRL.SPAN``, an 8-bit sequence index and the table of 256
10-bit delays. With SPAN taken as min(``CTRL.SPAN``, 10), the span is 2^SPAN ns and the next delay is

    NEXT_DELAY = CODE_EN ? (TABLE[INDEX] & (2^SPAN - 1)) : 0

``code_delay_o`` shows NEXT_DELAY of the state after the most recent edge, with no lag: a write at
edge *w* to ``CTRL`` or to the entry at the index shows on the port from edge *w* on, and so does the
index step of a strobe. A strobe at edge *s* takes the value that ``code_delay_o`` held before edge *s*
as its shot's delay, which is the delay the driver fired. At the same edge the index steps by one
(modulo 256) if ``CODE_EN`` was 1 before the edge. ``CTRL.SEQ_CLEAR`` written at edge *w* sets the
index to 0 after the edge, whatever a strobe at that edge does. The shot IDs play no part: skipped,
repeated and erroneous IDs pass to ``kl_top`` unchanged and do not move the index.

Each event sampled at edge *e* is de-hopped with the delay of the latest strobe at an edge no later
than *e*, so an event in the cycle of a strobe belongs to the new shot. Before the first strobe after
reset the delay is 0. A shot whose strobe is lost before ``kl_xcorr`` is de-hopped with the previous
shot's delay. This is the one case in which the delay subtracted is not the delay fired, and
``kl_top`` already flags the shot as a skip.

For example, with the table starting 17, 200, 5, a span of 256 ns, the index at 0 and coding on, the
port shows 17. A strobe at edge 100 fires the shot with 17 ns, steps the index to 1, and the port
shows 200 from edge 100 on. An echo of a target at 1,000 ns comes at raw time 1,017 ns (timestamp
8,136) and leaves ``kl_xcorr`` as 8,136 - 8 x 17 = 8,000.

Event path
~~~~~~~~~~

Each lane has its own pipeline with no ready and a fixed latency of three edges: an input sampled at
edge *s* is on the outputs after edge *s* + 2, so ``kl_top`` samples it at edge *s* + 3. The strobe and
the shot ID take the same three edges. With D the shot's delay, an event with timestamp T and parity
bit p is treated as follows:

.. list-table::
   :header-rows: 1

   * - case
     - output
     - counted in
   * - {p, T} has an odd number of ones (parity error)
     - forwarded untouched, T and p as they came
     - ``FWD_COUNT`` of the lane
   * - T < 8 D (the event came before our pulse)
     - dropped
     - ``EARLY_COUNT`` of the lane
   * - otherwise
     - forwarded with T - 8 D and even parity over the new 16 bits
     - ``FWD_COUNT`` of the lane

A parity error is never dropped here, so that ``kl_top`` counts it as a parity drop as it would without
``kl_xcorr``. Every input event is therefore forwarded exactly once or dropped exactly once, unless a
reset of ``kl_xcorr`` comes within the two edges after it (see Reset). The timestamp and parity outputs
of a lane without a valid event are 0.

Interference monitor
~~~~~~~~~~~~~~~~~~~~

Our own echoes hop with the code in raw time, while a pulsed source that is not coded with our
sequence comes back at the same raw time in every shot. The monitor splits the shots of a window into
two sets by their delay and keeps one raw-time histogram per set. An echo of ours lands in different
bins in the two sets, while an uncoded source lands in the same bin in both, so the smaller of the two
counts of a bin stands out only for the uncoded source. The monitor only watches: it never changes
the event stream, and it needs a span of at least 256 ns to tell the two apart.

The monitor works on the events and the strobe sampled at edge *s* at edge *s* + 2, its monitor edge,
and reads ``CTRL`` and ``MON_CFG`` as they stand before that edge. SPAN below is min(``CTRL.SPAN``, 10).

**Shot sets.** A shot is in set B when bit SPAN - 1 of its delay is 1, and in set A otherwise. SPAN here
is the setting as it stands before the strobe's own edge *s*, which is the setting that masked the
delay, so the set is the top bit of the delay within the span. At a 256 ns span, set A fired 0 to
127 ns after the strobe and set B 128 to 255 ns. With SPAN 0, or with coding off (delay 0), every shot
is in set A. An event belongs to the shot whose delay de-hops it, the latest strobe at an edge no later
than its own, so an event in the cycle of a strobe belongs to the new shot and to its set.

**Bins.** A bin holds 16 ns of raw time: bin = T >> 7, with T the 15-bit timestamp at ``kl_xcorr``'s
input, before de-hopping. The bins that can hold our events are 0 to NBINS - 1, with NBINS = 128 +
ceil(2^SPAN / 16):

.. list-table::
   :header-rows: 1

   * - SPAN
     - 0 to 4
     - 5
     - 6
     - 7
     - 8
     - 9
     - 10
   * - NBINS
     - 129
     - 130
     - 132
     - 136
     - 144
     - 160
     - 192
   * - RECIP
     - 1,040,448
     - 1,032,445
     - 1,016,801
     - 986,896
     - 932,068
     - 838,861
     - 699,051

An event counts when it is valid at the input, a window is open just after its monitor edge (see
Windows), and its bin is below NBINS, with SPAN as it stands before that edge. It counts in that
window. Events with a parity error and early events count like any other, because the monitor watches
photons, not the forwarded stream. Every lane counts, so up to 16 events count in one cycle, in one bin
or in several.

**Histograms.** Each set has 192 bin counters of 12 bits, A[b] and B[b]. A counted event adds one to
the counter of its bin in its shot's set. The events of one cycle all belong to one shot, and when
several of them fall into one bin the counter takes their sum at once, saturating at 4,095. All 16
lanes in one bin add 16. Each set also keeps TOTAL, the number of events counted in it (24 bits,
saturating at 16,777,215), and SHOTS, the number of its shots in the window (8 bits). TOTAL counts
every counted event, those that land in a saturated bin included, so TOTAL_A is exactly the number of
counted events of the window's set-A shots unless it saturates.

**Windows.** A window opens at a strobe whose monitor edge sees ``MON_EN`` at 1 and no window open. Its
length W is ``WINDOW`` as it stands then, with 0 acting as 1, and the opening strobe is its first shot.
The next W - 1 strobes are shots of the window. The strobe after them, shot W + 1, ends the window and
opens the next one as its first shot, so the events sampled at that strobe's edge count in the new
window, and those sampled one edge earlier count in the old one. A new window starts with every bin
counter, both totals and both shot counts at zero, and the opening strobe counts in its own set's
SHOTS. With ``MON_EN`` at 0 before a monitor edge, nothing counts at that edge and no window is open
after it, so clearing ``MON_EN`` abandons an open window with no result. A window that has already
ended is reported even if ``MON_EN`` is cleared before its results are latched.

**Result.** For a window ended by the strobe sampled at edge *s*, SPAN, ``K`` and ``MIN`` are taken as
they stand before edge *s* + 2. With M[b] = min(A[b], B[b]):

* PEAK is the largest M[b] over b = 0 to NBINS - 1, and BIN is the lowest b with M[b] = PEAK (0 when
  every M[b] is 0).
* SUM is the sum of M[b] over b = 0 to NBINS - 1, and MEAN = (SUM x RECIP[SPAN]) >> 27, with RECIP from
  the table above (RECIP = ceil(2^27 / NBINS)). This equals floor(SUM / NBINS) for every SUM up to
  192 x 4,095, so MEAN is at most 4,095.
* EXCESS = PEAK - MEAN when PEAK > MEAN, and 0 otherwise.
* UNDECIDED is 1 when 4 x min(SHOTS_A, SHOTS_B) < W, that is, when either set holds fewer than a
  quarter of the window's shots.
* FLAG is 1 when UNDECIDED is 0, EXCESS > ``MIN`` and 256 x EXCESS^2 > k^2 x MEAN, with k the value of
  the 8-bit ``K`` field. ``K`` is UQ4.4 (K = k / 16), so the last test is EXCESS > K x sqrt(MEAN),
  compared squared so that no root is taken.

Bins from NBINS to 191 take no part, even when they hold counts because SPAN was lowered during the
window. The square-root term keeps full sun, whose bins hold several hundred counts in each set, from
flagging on its Poisson noise, and ``MIN`` keeps a dark scene from flagging on the shared bin of a bright
echo of ours, where both sets hold part of the echo. A window whose table puts nearly all delays in one
half of the span cannot be judged, and with coding off every window is undecided.

PEAK, BIN, MEAN, EXCESS, both totals, both shot counts, FLAG and UNDECIDED are latched at edge *s* +
13. At that edge ``MON_COUNT`` counts the window and ``IRQ_STATUS.WINDOW`` is set, together with
``IRQ_STATUS.INTERFERENCE`` and the flagged count when FLAG is 1, and ``IRQ_STATUS.UNDECIDED`` when
UNDECIDED is 1. Every window that ends is latched 13 edges after the edge of its ending strobe, also
when windows end at consecutive strobes, so the latches always show the most recent window.

For example, take a window of 64 shots at a 256 ns span with 40 shots in set A and 24 in set B, K =
4.0 (k = 64) and ``MIN`` = 96. 4 x 24 = 96 is not below 64, so the window is decided. Say the minima
are 2 in 143 of the 144 bins and 180 in bin 37, where an uncoded source sits. Then PEAK = 180, BIN =
37, SUM = 466, MEAN = (466 x 932,068) >> 27 = 3, EXCESS = 177, and 177 > 96 and 256 x 177^2 =
8,020,224 > 64^2 x 3 = 12,288, so FLAG is 1.

Registers
~~~~~~~~~

All registers are 32 bits, reserved bits read 0, and ``pready_o`` is high in every access phase outside
reset, with no wait states. An address not in the table, a write to a read-only register and a write with
``pstrb_i`` other than 0xF end with ``pslverr_o`` high and change nothing. Every other write is taken at
the edge that ends its access phase, whatever the laser and the sequence are doing, and no field value is
refused. A read returns the state before that edge, and a read that ends with ``pslverr_o`` high returns
0. ``shot_id_o`` only has a meaning while ``shot_strobe_o`` is high.

Statistics counters are 16 bits and saturate at 65,535. An event or strobe sampled at edge *s* is counted
at edge *s* + 2, so a read that ends at edge *e* includes what was sampled up to edge *e* - 3.
``STAT_CLEAR`` clears the lane counters, ``SHOT_COUNT`` and ``MON_COUNT``, and a clear and an increment
at one edge leave 0. ``IRQ_STATUS.SATURATION`` is set at the edge at which any of them steps to its
maximum, but not when a clear at the same edge leaves it at 0, and not again while it stays there.
``IRQ_STATUS.EARLY`` is set at the edge at which an early drop is counted, also when ``STAT_CLEAR`` comes
at the same edge. ``irq_o`` is high after
every edge after which IRQ_STATUS AND IRQ_ENABLE is not zero.

.. list-table::
   :header-rows: 1
   :widths: 10 16 8 12 54

   * - offset
     - name
     - access
     - reset
     - fields
   * - 0x000
     - CTRL
     - RW
     - 0
     - [0] CODE_EN. [1] MON_EN. [7:4] SPAN, log2 of the span in ns, 11 to 15 act as 10.
       [8] SEQ_CLEAR, write 1 to set the index to 0, reads 0. [9] STAT_CLEAR, write 1 to clear the
       statistics, reads 0
   * - 0x004
     - STATUS
     - RO
     - 0
     - [7:0] INDEX. [17:8] NEXT_DELAY, the value on ``code_delay_o``. [20] WINDOW_OPEN, as the monitor
       sees it (from edge *s* + 2). [21] FLAG and [22] UNDECIDED of the last window, from edge *s* + 13
   * - 0x008
     - IRQ_STATUS
     - W1C
     - 0
     - [0] INTERFERENCE. [1] WINDOW, a window ended. [2] SATURATION. [3] EARLY. [4] UNDECIDED. A set and
       a clear of one bit at the same edge leave it set
   * - 0x00C
     - IRQ_ENABLE
     - RW
     - 0
     - [4:0]
   * - 0x010
     - MON_CFG
     - RW
     - 0x00604040
     - [7:0] WINDOW, shots (64). [15:8] K, UQ4.4 (4.0). [27:16] MIN, counts (96)
   * - 0x014
     - SHOT_COUNT
     - RO
     - 0
     - [15:0] strobes
   * - 0x018
     - MON_COUNT
     - RO
     - 0
     - [15:0] windows ended. [31:16] windows flagged
   * - 0x020
     - MON_PEAK
     - RO
     - 0
     - [11:0] PEAK. [23:16] BIN
   * - 0x024
     - MON_MEAN
     - RO
     - 0
     - [11:0] MEAN. [27:16] EXCESS
   * - 0x028
     - MON_TOTAL_A
     - RO
     - 0
     - [23:0] TOTAL_A, events counted in set A
   * - 0x02C
     - MON_TOTAL_B
     - RO
     - 0
     - [23:0] TOTAL_B, events counted in set B
   * - 0x030
     - MON_SHOTS
     - RO
     - 0
     - [7:0] SHOTS_A. [23:16] SHOTS_B
   * - 0x100 + 4 l
     - FWD_COUNT[l]
     - RO
     - 0
     - [15:0] events of lane l (0 to 15) forwarded
   * - 0x140 + 4 l
     - EARLY_COUNT[l]
     - RO
     - 0
     - [15:0] early events of lane l dropped
   * - 0x400 + 4 i
     - CODE_TABLE[i]
     - RW
     - 0
     - [9:0] delay of entry i (0 to 255) in ns

Reset
~~~~~

``kl_xcorr`` and ``kl_top`` are reset separately. At every edge at which ``kl_xcorr``'s ``rst_n`` is low,
all of its state is cleared: the registers and the code table, the index, the shot delay, the lane
pipelines and the monitor, which then has no window open and whose latches read 0. During reset every output is low, ``code_delay_o`` included, the inputs are ignored
and ``pready_o`` stays low. Inputs are taken from the first edge *r* at which ``rst_n`` is high. An APB
access whose setup phase is at edge *r* completes at edge *r* + 1 with no wait state, while an access
phase that was already under way when reset ended completes at edge *r* + 1 instead of *r*, as at
``kl_top``. An event or strobe sampled at edge *s* is lost, and counted nowhere, when ``rst_n`` is low at
edge *s* + 1 or *s* + 2.

While ``kl_xcorr`` is in reset, ``kl_top`` sees no events and no strobes, and the laser fires with
delay 0. ``kl_top`` treats this like any pause of the strobes: an open frame whose span has reached
``SHOTS_PER_FRAME`` closes by its listen timeout, and any other open frame stays open until strobes
resume or software clears ``kl_top``'s ``CTRL.ENABLE``, which closes it with the short flag. A reset of ``kl_top`` alone does not affect
``kl_xcorr``: events and strobes keep flowing and ``kl_top`` ignores them until its own reset ends.

Where requests meet at kl_xcorr
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - requests
     - outcome
   * - event and strobe in one cycle
     - the event is de-hopped with the new shot's delay
   * - strobe and a ``CTRL`` write at one edge
     - the shot takes the port value from before the edge, the index steps if ``CODE_EN`` was 1 before
       the edge, and the port shows the new state from the edge on
   * - strobe and a write to the table entry at the index
     - the shot takes the old entry, and the port shows the new one from the edge on if the index still
       points at it
   * - strobe and ``SEQ_CLEAR`` at one edge
     - the index is 0 after the edge
   * - window end and a register read in one cycle
     - a read that ends at edge *s* + 13 or earlier returns the previous window's latches
   * - window end and events at the same edge
     - the events of the ending strobe's edge count in the new window, those of the edge before in the
       old one, and none is lost or counted twice
   * - windows ending at consecutive strobes, even at consecutive edges
     - each is latched 13 edges after its ending strobe, in order
   * - all 16 lanes in one bin at one edge
     - the bin counter adds 16, saturating at 4,095, and the set's TOTAL adds 16
   * - an event into a bin at 4,095
     - the bin stays at 4,095 and TOTAL still counts the event
   * - ``MON_CFG`` written during a window
     - ``WINDOW`` applies from the next window, ``K`` and ``MIN`` as they stand before the monitor edge
       of the ending strobe
   * - ``CTRL.SPAN`` written during a window
     - each shot's set follows SPAN before its strobe's edge, each event's bin limit SPAN before its
       monitor edge, and NBINS and RECIP of the result SPAN before the monitor edge of the ending strobe
   * - ``MON_EN`` cleared and a window end
     - a window is abandoned when ``MON_EN`` is 0 before its ending strobe's monitor edge, and a window
       that has ended is latched whatever ``MON_EN`` does after
   * - W1C and a new interrupt event at one edge
     - the bit stays set
   * - ``STAT_CLEAR`` and a counter increment at one edge
     - the counter reads 0
   * - reset of ``kl_xcorr`` and events in its pipeline
     - those events are lost and counted nowhere

Eye-safety shot scheduler (kl_sched)
------------------------------------

``kl_sched`` decides when the laser fires. The beam is steered by a resonant MEMS mirror, and the only
thing we learn of the mirror's angle is when its sense comparator crosses zero. ``kl_sched`` locks to
those crossings, opens shot slots at programmed phases of the mirror period, and lets the laser fire in
a slot only while the energy sent into the slot's angular region stays inside a budget. Every slot gives
a strobe with a shot ID, which becomes the slot strobe of ``kl_xcorr`` and, through it, the shot strobe
of ``kl_top``. The fire output beside the strobe tells the laser driver whether to emit. The driver
answers each pulse with a toggle of its emission line, and ``kl_sched`` checks that every fired slot gave
exactly one pulse and no pulse came without a slot. The block has its own synchronous reset, APB4 slave
and interrupt, on the clock of the other two blocks.

Ports
~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 8 10 60

   * - port
     - dir
     - width
     - meaning
   * - ``clk``
     - in
     - 1
     - core clock, 333 MHz, shared with ``kl_xcorr`` and ``kl_top``
   * - ``rst_n``
     - in
     - 1
     - synchronous reset of ``kl_sched``, active low
   * - ``mirror_sense_i``
     - in
     - 1
     - asynchronous, high while the mirror angle is positive
   * - ``mirror_ok_i``
     - in
     - 1
     - asynchronous, high while the mirror driver's amplitude control is in range
   * - ``emit_toggle_i``
     - in
     - 1
     - asynchronous, toggled by the laser driver once for every pulse it emits
   * - ``shot_strobe_o``, ``shot_id_o``
     - out
     - 1, 8
     - slot strobe and shot ID, to ``kl_xcorr``'s ``shot_strobe_i`` and ``shot_id_i``
   * - ``fire_o``
     - out
     - 1
     - the laser fires in this slot, valid with the strobe, to the laser driver
   * - ``laser_arm_o``
     - out
     - 1
     - the laser may fire at all, to the laser driver
   * - ``psel_i``, ``penable_i``, ``pwrite_i``, ``paddr_i``, ``pwdata_i``, ``pstrb_i``, ``pprot_i``
     - in
     - 1, 1, 1, 12, 32, 4, 3
     - APB4, as at ``kl_top``
   * - ``prdata_o``, ``pready_o``, ``pslverr_o``
     - out
     - 32, 1, 1
     - APB4 response
   * - ``irq_o``
     - out
     - 1
     - level interrupt

Every output is a register, except ``prdata_o``, which is selected by the address registered at the
setup phase. A strobe "at edge *E*" means that ``shot_strobe_o`` is high from edge *E* to edge *E* + 1,
with ``shot_id_o`` and ``fire_o`` valid beside it, so ``kl_xcorr`` and the laser driver sample it at
edge *E* + 1. ``shot_id_o`` and ``fire_o`` are 0 while the strobe is low.

Connection and system settings
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``shot_strobe_o`` and ``shot_id_o`` drive ``kl_xcorr``'s slot strobe and ID. The laser driver samples
``fire_o``, ``laser_arm_o`` and ``kl_xcorr``'s ``code_delay_o`` at the edge at which ``kl_xcorr``
samples the strobe, and emits one pulse the code delay later when both ``fire_o`` and ``laser_arm_o``
were high. It toggles ``emit_toggle_i`` a fixed latency after each pulse it emits. A strobe with fire low
is still a shot for ``kl_xcorr`` and ``kl_top``, so the frames of ``kl_top`` stay on the slot grid, and
``kl_top`` only gathers ambient counts in it.

Software sets ``FRAME_SHOTS`` equal to ``kl_top``'s ``SHOTS_PER_FRAME``. With the three blocks enabled
before the first strobe, group *k* of ``kl_sched``'s frame log is ``kl_top``'s frame *k*.

``SLOT_MIN`` has a floor of 834 cycles in hardware (400 kHz at 333 MHz), so the shot rate never exceeds
what ``kl_top`` is built for. With coding on, every event of a shot must reach ``kl_xcorr`` before the
next strobe, so software must also keep

    SLOT_MIN >= ceil((2,048 + span) / 3) + L_TDC + 4

where the span is in ns and L_TDC is the TDC's latency in cycles. The 4 covers ``kl_xcorr``'s three
edges and the edge of the strobe itself. At a 256 ns span and a TDC latency of 22 cycles this asks for
794 cycles, so the floor holds it. At a 1,024 ns span it asks for 1,050. ``EMIT_WINDOW`` must cover the
largest code delay (341 cycles at a 1,024 ns span), the driver's latency and the synchronizer, and be
shorter than ``SLOT_MIN``.

Mirror inputs and edges
~~~~~~~~~~~~~~~~~~~~~~~

Each asynchronous input goes through two synchronizer flops. A level first sampled at edge *k* is seen
by the logic at edge *k* + 2, and everything below speaks of seen levels. The synchronizer flops and
the registers that hold the previous seen level are not reset, so they follow their inputs during reset
as well and the first edge after a reset sees no change that happened before it.

The sense comparator chatters near a crossing, so the tracker accepts edges as follows. It keeps the
level of the last accepted edge (the reference) and the edge at which it was accepted (*a*). At an edge
*e* > *a* + ``BLANK`` at which the seen level differs from the reference, it accepts an edge of that
kind at *e*: rising when the seen level is 1, falling when it is 0. Between *a* + 1 and *a* + ``BLANK``
every change is ignored. When the tracker leaves Off or Fault for Acquire at edge *w*, the reference
becomes the level seen at *w*, *a* becomes *w* and no edge is accepted at *w*.

A period starts at every accepted rising edge. At a rising edge accepted at *e*, with the previous one
at *r* and the falling edge between them at *f*, the period is T = *e* - *r* and its first half is
H = *f* - *r*, both saturating at 2^27 - 1. The first rising edge after the tracker enters Acquire has
no previous one, and measures nothing. The period is good when all three checks pass:

* range: ``T_MIN`` <= T <= ``T_MAX``;
* jump: \|T - T_prev\| <= ``T_JUMP``, where T_prev is the period measured before this one since the
  tracker entered Acquire (the check passes when there is none);
* duty: \|2 H - T\| <= 2 ``DUTY_TOL``.

T_prev becomes T after every measured period, good or bad. A stall is an edge *e* with
*e* - *a* >= ``EDGE_TIMEOUT`` at which no edge is accepted.

Lock states
~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - state
     - behaviour
   * - Off
     - ``CTRL.ENABLE`` is 0. No edge is accepted and nothing is checked. Setting ``ENABLE`` by a write at
       edge *w* enters Acquire at *w*.
   * - Acquire
     - Counts consecutive good periods. A bad period sets the count to 0. A stall, or mirror OK seen low,
       sets the count to 0 and forgets the previous rising edge, so the next rising edge measures
       nothing, and a stall also sets *a* to the stall's edge. When a good period leaves the count at
       ``LOCK_PERIODS`` or more (0 acts as 1), the tracker enters Locked at that rising edge.
   * - Locked
     - The laser may fire. A bad period, a stall, mirror OK seen low or an unexpected emission enters
       Fault at the edge at which it is found, and sets the matching ``FAULT_CAUSE`` bits.
   * - Fault
     - No edge is accepted. Stays until ``CTRL.FAULT_CLEAR`` is written 1 at edge *w* with ``ENABLE``
       staying 1, which enters Acquire at *w*.

Clearing ``ENABLE`` enters Off from any state at the edge of the write, and Off wins over a fault found at
that edge, which then sets no ``FAULT_CAUSE`` bit. Acceptance depends on the state before an edge, so an
edge at the edge that clears ``ENABLE`` is still accepted and measured. Mirror OK seen low at the edge of
an accepted rising edge lets that edge measure its period, but the count goes to 0 and the edge is
forgotten as the previous rising edge. The count of good periods goes on while Locked (a bad period, a
stall or mirror OK low sets it to 0), is held in Off and Fault, and is 0 on entering Acquire. A
``FAULT_CLEAR`` at the edge that enters Fault leaves the new causes set. ``EDGE_TIMEOUT`` must be larger
than ``BLANK``, or every stall restarts the blank and no edge is ever accepted. ``laser_arm_o`` is high after
every edge after which the state is Locked, so it falls at the edge at which a fault is found. The
count of good periods saturates at 255 and reads in ``STATUS``. ``PERIOD_COUNT`` counts every accepted
rising edge since reset, modulo 65,536, and ``PERIOD`` and ``HALF`` hold the last T and H measured.

Phases and slot edges
~~~~~~~~~~~~~~~~~~~~~

A phase is a 24-bit fraction of the mirror period, from the rising edge. The period estimate T_est of
a period that starts at the rising edge accepted at *R* is the period T measured at *R*. The edge of
phase *p* in that period is

    E(p) = R + OFFSET + floor(p x T_est / 2^24)

where ``OFFSET`` is a signed cycle count that takes out the delays of the comparator and the
synchronizer (the latter is two cycles). The formula is exact: the product has 51 bits and is
truncated. Phases up to 2^24 are used for segment bounds, so E(2^24) = R + OFFSET + T_est.

Segment table
~~~~~~~~~~~~~

The table describes one period as up to 128 segments in rising phase order. Each entry has two words:

.. list-table::
   :header-rows: 1
   :widths: 16 12 72

   * - word
     - bits
     - field
   * - ``SEG_LO``
     - [23:0]
     - START, the phase of the segment's first slot
   * -
     - [29:24]
     - REGION, the angular region (0 to 63) of the segment
   * -
     - [30]
     - FIRE, the segment's slots give strobes
   * -
     - [31]
     - LAST, this is the last segment of the period (entry 127 is the last in any case)
   * - ``SEG_HI``
     - [23:0]
     - STEP, the phase between the segment's slots

Segment *k*'s bound is the START of entry *k* + 1, or 2^24 for the last segment. Its slots lie at
START + *i* STEP for *i* = 0, 1, 2 and so on: the first slot always, and each further slot while its
phase is below the bound and STEP is not 0. The last segment is the first entry with LAST set, or
entry 127. The segment after the last one is entry 0 and the segment before entry 0 is the last one,
which only matters for the regions of a landing window. For those, entry 0 reaches down to phase 0
whatever its START, so a phase below it lies in entry 0's REGION.

The table has two banks, each a 128 x 64 one-port RAM. The slot planner reads only the active bank
and APB reaches only the idle one, so no RAM port is ever shared. ``STATUS.ACTIVE_BANK`` is 0 after
reset. Writing ``CTRL.SWAP`` requests a swap. When the state before the write's edge is not Locked, the
banks swap at that edge. Otherwise the request is pending and the banks swap at the first rising edge
accepted after the write's edge, or at the first edge after it at which the state before the edge is
not Locked, whichever comes first. A second request while one is pending changes nothing, and so does a request at the edge at which a
pending swap takes place: nothing is pending after it.

APB reaches entry *i* of the idle bank at ``SEG_LO[i]`` (0x800 + 8 *i*) and ``SEG_HI[i]`` (0x804 + 8 *i*).
Because the RAM has no write mask, a write to ``SEG_LO[i]`` only fills a holding register, and a write to
``SEG_HI[i]`` writes the whole entry *i* from the holding register and the written word. Software writes
the low word first. A read of either word reads entry *i* of the idle bank at the access's setup edge.
A read or write uses the bank that was idle before the edge at which the RAM is accessed (the setup edge
for a read, the edge that ends the access phase for a write), so a write at the edge of a swap still lands
in the bank that was idle before it, which is then active. The contents of the banks after reset are
undefined until written.

The walk
~~~~~~~~

The slot planner walks the active bank once per period. A walk starts at every rising edge accepted at
an edge *R* after which the state is Locked (including the rising edge at which Locked is entered). It
reads the bank as it stands and uses the ``OFFSET`` in effect after *R*. A walk in progress at *R* is cut
short there, which counts one missed walk (``MISSED_COUNT``) when the state is still Locked after *R*, and
a new walk starts. Whatever the old walk had due at *R* is dropped with no other count, and no slot
strobes at an accepted rising edge, even one that enters Fault. A walk also stops, without a count, at
the edge at which the state leaves Locked. A step due at that edge still resolves first, and a segment
with FIRE clear resolving there starts its completion with END 2 or 3, as the state change asks. A
missed walk does not set ``IRQ_STATUS.SKIP``.

The walk is a sequence of steps: one for every slot of a segment whose FIRE bit is set, and one for
every segment whose FIRE bit is clear. Step 0 is ready at *R* + 16, and each later step is ready 16
edges after the edge at which the step before it resolved. A step resolves as follows, with *K* its
ready edge, *E* the slot's edge and *L* the edge of the last strobe of any kind (none after reset):

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - case, checked in this order
     - outcome
   * - a segment with FIRE clear
     - resolves at *K*. It starts a group completion if a group is partly filled (see Frame groups)
   * - a slot with *E* < *K*
     - late, at *K*
   * - a slot with *E* - *L* < SLOT_MIN
     - spacing skip, at *K*
   * - any other slot
     - waits until *E*, where it is checked again (next row)
   * - a waiting slot at *E*, while a group completion runs or with *E* - *L* < SLOT_MIN (*L* the last
       strobe before *E*)
     - spacing skip, at *E*
   * - a waiting slot at *E* otherwise
     - strobe at *E*
   * - a slot still waiting at a rising edge accepted at or before *E*
     - the walk is cut short (one missed walk), no strobe

SLOT_MIN is max(``SLOT_MIN``, 834) as in effect before the edge of the check (*K* or *E*). While Locked the settings in effect only
change at rising edges, so a walk uses one set of them from *R* on. The walk ends when the last step of the last
segment has resolved. Late and spacing skips count in ``LATE_COUNT`` and ``SPACING_COUNT``, and
each kind of skip sets ``IRQ_STATUS.SKIP``.

For example, with T_est = 166,500 (a 2 kHz mirror), ``OFFSET`` = -4, the walk starting at *R* = 10,000
and segment 0 with START 0x010000 and STEP 0x00E000: step 0 is ready at 10,016 and its slot lies at
10,000 - 4 + floor(65,536 x 166,500 / 16,777,216) = 10,646, so it strobes at 10,646. Step 1 is ready at
10,662 and its slot, at phase 0x01E000, lies at 10,000 - 4 + 1,219 = 11,215, which is 569 edges after the
last strobe, below the floor of 834, so it is a spacing skip at 10,662. Step 2 is ready at 10,678 and its
slot at phase 0x02C000 lies at 11,784, 1,138 edges after the last strobe, so it strobes at 11,784.

Strobes and fire
~~~~~~~~~~~~~~~~

Every strobe carries the next shot ID, which is 0 for the first strobe after reset and steps by one
(modulo 256) at every strobe of any kind. A slot's strobe fires (``fire_o`` high) exactly when the
state is Locked both before and after its edge and its credits permit it (see Energy governor). A slot
strobe with fire low is denied and counts in ``DENIED_COUNT``, setting ``IRQ_STATUS.DENIED``, whether
the credits or a state change at its edge denied it. ``STROBE_COUNT`` counts every strobe,
``FIRED_COUNT`` the fired ones and ``FILL_COUNT`` the strobes of group completions.

Frame groups
~~~~~~~~~~~~

Strobes are counted in groups. A group starts at the first strobe after reset or after the previous
group ended, and takes its size F from ``FRAME_SHOTS`` as in effect before that edge (0 acts as 1). It ends at
its F-th strobe, at whose edge its frame-log entry is pushed. A group is partly filled while it holds
from 1 to F - 1 strobes.

A run of firing slots can stop in the middle of a group. When a segment with FIRE clear resolves, or
the state leaves Locked (a fault, or ``ENABLE`` cleared), at an edge *t* after which a group is partly
filled and no completion is running, a group completion starts. It gives strobes with fire low at the first
edges *e* > *t* with *e* - *L* >= SLOT_MIN (SLOT_MIN as above, in effect before *e*), one after another,
until the group ends. A completion runs on in every state, so a fault or a disable does not stop it.
It runs from edge *t* + 1 up to and including the edge of its last strobe, and a walk slot whose edge
comes in that time is a spacing skip at its edge. The walk itself goes on at its own pace, so the slots
after the completion are not lost. Every group's first strobe is a walk slot.

The frame log is a FIFO of 16 entries. Each entry holds:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - field
     - meaning
   * - GROUP
     - group number, 0 for the first group after reset, one per group, modulo 65,536
   * - PERIOD
     - ``PERIOD_COUNT`` after the edge of the group's first strobe
   * - FIRST_PHASE
     - phase of the group's first strobe
   * - FIRED, DENIED, FILLED
     - the group's fired slot strobes, denied slot strobes and completion strobes, which add up to F
   * - END
     - 0 the group filled with slots, 1 completed after a segment with FIRE clear, 2 after a fault,
       3 after ``ENABLE`` was cleared

The head entry reads in ``LOG_GROUP``, ``LOG_PHASE`` and ``LOG_COUNTS``, and writing ``CTRL.LOG_POP``
removes it. A push sets ``IRQ_STATUS.LOG``. A push into a full log, with no pop at the same edge, is
lost, counts in ``LOG_OVERFLOW_COUNT`` and sets ``IRQ_STATUS.LOG_OVERFLOW`` as well as ``LOG``. A pop of
an empty log does nothing, and with a push at the same edge the entry is appended.

Energy governor
~~~~~~~~~~~~~~~

Every region *r* (0 to 63) has a signed credit C_r and the field has a global credit C_g, all 26-bit two's
complement and 0 after reset. The governor's settings are ``PULSE_ENERGY``, ``REFILL_PERIOD``,
``REGION_CAP``, ``REGION_REFILL`` (the same for every region), ``GLOBAL_CAP`` and ``GLOBAL_REFILL``.

A refill tick counter is 0 after reset. At each edge, if it is at least ``REFILL_PERIOD`` - 1 (a value of
0 acts as 1), the edge is a tick and the counter becomes 0, otherwise it counts up by one. The period
compared is the one in effect before the edge.

A walk slot of segment *k* at edge *E* lands somewhere in its landing window, from *E* -
``LANDING_LEAD`` to *E* + ``LANDING_WINDOW``. The window reaches forward because the pulse leaves up to
the largest code delay after the strobe, and both ways because the tracker places a strobe up to 16
cycles plus its phase times the change of the period away from the true time of its phase. Software
therefore sets ``LANDING_LEAD`` to at least that error and ``LANDING_WINDOW`` to at least the largest
code delay plus that error, in cycles. With the walk's *R* and ``OFFSET``, let S be the edge of the
segment's start, E(START of entry *k*) for *k* > 0 and E(0) = *R* + ``OFFSET`` for entry 0, and B =
E(bound of segment *k*). The window reaches the segment before when *E* - ``LANDING_LEAD`` < S, and the
segment after when *E* + ``LANDING_WINDOW`` >= B (differences taken as signed). The slot's regions are
the distinct values among its own REGION and the REGION of each segment that its window reaches. It is
permitted when it has at most two regions and, for each of them and for the field,

    min(C, CAP) >= PULSE_ENERGY

with C the credit before edge *E* and CAP and ``PULSE_ENERGY`` in effect after it. A slot with three
regions is denied. A fired slot charges ``PULSE_ENERGY`` to each of its regions and to the field at *E*.
An unexpected emission found at edge *e* charges ``PULSE_ENERGY`` at *e* to the region or regions of the
last fired strobe before *e* (none after reset) and to the field.

A window reaches no further than the segments next to its own. A table must therefore give every segment
more than ``LANDING_LEAD`` + ``LANDING_WINDOW`` edges, or a slot can land two segments away in a region
that is not charged. In such a table no slot has three regions. For example, with ``LANDING_LEAD`` 32,
``LANDING_WINDOW`` 400 and a segment starting at S = 20,000, a slot at *E* = 20,010 reaches back to
19,978 and needs credit in the region before as well, while a slot at 20,040 needs credit only in its
own region, unless its window reaches the next segment. Note that with ``LANDING_LEAD`` above 0 the
first slot of a segment, which lies at its START, always reaches the segment before.

At every edge each credit goes through three steps, with the settings in effect after the edge:

1. clip: C = min(C, CAP);
2. refill, at a tick: C = min(C + REFILL, CAP);
3. charge: C = C - PULSE_ENERGY for each charge at this edge (at most two, a fired slot and an unexpected
   emission), saturating at -2^25.

A lowered cap therefore takes effect on the credit at the edge at which it takes effect, and a refill at
the edge of a slot does not count towards that slot's permit.

The bound. Take any edges *a* < *b* and one region (or the field). Let CAP_a be its cap in effect after
*a*, R the sum of the refills of the ticks in (*a*, *b*], and U the energy of the unexpected emissions
charged to it in (*a*, *b*]. The energy of the fired slots charged to it at edges in (*a*, *b*] is at
most CAP_a + R. The energy that reaches it is at most CAP_a + R + U, as long as every pulse lands in its
slot's charged region or regions. Both follow because the credit never exceeds the cap after any edge,
a slot fires only while its clipped credit holds ``PULSE_ENERGY``, and a fired slot therefore never
takes a credit below 0 by itself. Every pulse lands in a charged region when ``LANDING_LEAD`` and
``LANDING_WINDOW`` cover the errors above and the segments are long enough.

Emission windows
~~~~~~~~~~~~~~~~

An emission is a change of the seen level of ``emit_toggle_i`` from one edge to the next. A fired strobe at
edge *E* opens a window that holds the emissions at edges *E* + 1 to *E* + ``EMIT_WINDOW`` (0 acts as 1).
A later fired strobe at *E'* closes it at *E'*, so an emission at *E'* still belongs to the earlier window.
The first emission in a window is expected. ``EMIT_WINDOW`` is taken when the window opens. A window that closes without one counts a missing emission
(``MISSING_COUNT``, ``IRQ_STATUS.MISSING``) at its closing edge, and nothing is refunded. Every other
emission is unexpected: it counts in ``UNEXPECTED_COUNT``, sets ``IRQ_STATUS.UNEXPECTED``, is charged as
above, and enters Fault when the state is Locked. ``EMIT_COUNT`` counts every emission.

Faults
~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - cause (``FAULT_CAUSE`` bit)
     - found at
     - outcome
   * - RANGE (0), JUMP (1), DUTY (2)
     - the rising edge that measured the bad period
     - Fault from that edge while Locked; the count restarts while Acquiring
   * - STALL (3)
     - *a* + ``EDGE_TIMEOUT``
     - as above
   * - MIRROR_OK (4)
     - every edge at which mirror OK is seen low
     - as above
   * - UNEXPECTED (5)
     - the edge of the unexpected emission
     - Fault from that edge while Locked; counted and charged in every state

From the edge at which a fault is found no slot fires, including a slot at that same edge, and the laser
is disarmed. ``FAULT_CAUSE`` gets every cause found at the edge that entered Fault, and keeps them until
``FAULT_CLEAR`` is written, in any state. The group completion still runs.

A mirror that stops is only seen as a stall ``EDGE_TIMEOUT`` cycles after its last accepted edge, and
all that time its slots land in one direction while the planner spreads them over regions. Mirror OK
from the driver is the fast path. Let W = ``EDGE_TIMEOUT`` + 3 + D, the largest time in cycles from the
last true crossing to the stall, where D is the comparator's delay and the 3 covers the synchronizer and
the accepting edge. The number of pulses that a stopped mirror can receive in one direction is at most

    min(floor(W / SLOT_MIN) + 1, floor((GLOBAL_CAP + GLOBAL_REFILL x ceil(W / REFILL_PERIOD)) / PULSE_ENERGY))

and the global cap must be chosen against that figure.

Registers
~~~~~~~~~

All registers are 32 bits, reserved bits read 0, and ``pready_o`` is high in every access phase outside
reset, with no wait states. An address not in the table, a write to a read-only register and a write with
``pstrb_i`` other than 0xF end with ``pslverr_o`` high, change nothing and read 0. Every other write is
taken at the edge that ends its access phase, and a read returns the state before that edge (for the
segment table, the RAM read at the setup edge). Counters are 16 bits and saturate at 65,535.
``CTRL.STAT_CLEAR`` clears them, and a clear and an increment at one edge leave 0.
``IRQ_STATUS.SATURATION`` is set at the edge at which any counter steps to 65,535, but not when a clear
at the same edge leaves it at 0. ``PERIOD_COUNT`` is not one of these counters: it wraps and is never
cleared. ``FAULT_CAUSE`` bits gather over faults until ``FAULT_CLEAR`` is written. ``irq_o`` is high
after every edge after which IRQ_STATUS AND IRQ_ENABLE is not zero.

The tracker settings (0x020 to 0x034) take effect at the edge after their write. The settings from 0x040
to 0x068 are shadowed: a write lands in the shadow, which reads back, and the copy in effect is loaded
from the shadow as it stands before the edge at every edge before which the state is not Locked, and at
every rising edge accepted while the state before it is Locked. So while Locked a write takes effect at
the next rising edge, and otherwise at the edge after the write.

.. list-table::
   :header-rows: 1
   :widths: 10 18 8 12 52

   * - offset
     - name
     - access
     - reset
     - fields
   * - 0x000
     - CTRL
     - RW
     - 0
     - [0] ENABLE. Write 1 to act, read 0: [1] FAULT_CLEAR, [2] SWAP, [3] STAT_CLEAR, [4] LOG_POP
   * - 0x004
     - STATUS
     - RO
     - 0
     - [1:0] STATE (0 Off, 1 Acquire, 2 Locked, 3 Fault). [2] ACTIVE_BANK. [3] SWAP_PENDING. [4] ARM,
       as on ``laser_arm_o``. [5] COMPLETING, a group completion runs. [12:8] LOG_LEVEL, 0 to 16.
       [23:16] GOOD, the count of good periods. [31:24] NEXT_ID
   * - 0x008
     - IRQ_STATUS
     - W1C
     - 0
     - [0] FAULT. [1] LOCK, Locked entered. [2] MISSING. [3] UNEXPECTED. [4] DENIED. [5] SKIP.
       [6] LOG. [7] LOG_OVERFLOW. [8] SATURATION. A set and a clear of one bit at one edge leave it set
   * - 0x00C
     - IRQ_ENABLE
     - RW
     - 0
     - [8:0]
   * - 0x010
     - FAULT_CAUSE
     - RO
     - 0
     - [0] RANGE. [1] JUMP. [2] DUTY. [3] STALL. [4] MIRROR_OK. [5] UNEXPECTED
   * - 0x014
     - PERIOD
     - RO
     - 0
     - [26:0] T, the last period measured
   * - 0x018
     - HALF
     - RO
     - 0
     - [26:0] H of that period
   * - 0x01C
     - PERIOD_COUNT
     - RO
     - 0
     - [15:0] rising edges accepted
   * - 0x020
     - T_MIN
     - RW
     - 0
     - [26:0] cycles
   * - 0x024
     - T_MAX
     - RW
     - 0x7FFFFFF
     - [26:0] cycles
   * - 0x028
     - T_JUMP
     - RW
     - 0x7FFFFFF
     - [26:0] cycles
   * - 0x02C
     - DUTY_TOL
     - RW
     - 0x7FFFFFF
     - [26:0] cycles
   * - 0x030
     - EDGE_TIMEOUT
     - RW
     - 0x7FFFFFF
     - [26:0] cycles
   * - 0x034
     - TRACK
     - RW
     - 0x00040040
     - [15:0] BLANK, cycles (64). [23:16] LOCK_PERIODS (4)
   * - 0x040
     - OFFSET
     - RW
     - 0
     - [15:0] signed cycles
   * - 0x044
     - SLOT_MIN
     - RW
     - 834
     - [15:0] cycles, below 834 act as 834
   * - 0x048
     - FRAME_SHOTS
     - RW
     - 64
     - [8:0] strobes per group
   * - 0x04C
     - WINDOWS
     - RW
     - 0x01900200
     - [11:0] EMIT_WINDOW, cycles (512). [27:16] LANDING_WINDOW, cycles (400)
   * - 0x050
     - PULSE_ENERGY
     - RW
     - 1
     - [15:0] energy units per pulse
   * - 0x054
     - REFILL_PERIOD
     - RW
     - 3,330
     - [23:0] cycles between ticks
   * - 0x058
     - REGION_CAP
     - RW
     - 0
     - [23:0]
   * - 0x05C
     - REGION_REFILL
     - RW
     - 0
     - [23:0] per tick
   * - 0x060
     - GLOBAL_CAP
     - RW
     - 0
     - [23:0]
   * - 0x064
     - GLOBAL_REFILL
     - RW
     - 0
     - [23:0] per tick
   * - 0x068
     - LANDING_LEAD
     - RW
     - 32
     - [11:0] cycles by which a slot's landing window reaches back from its edge
   * - 0x080 to 0x0A8
     - counters
     - RO
     - 0
     - [15:0] in this order: STROBE, FIRED, DENIED, LATE, SPACING, MISSED, FILL, EMIT, MISSING,
       UNEXPECTED, LOG_OVERFLOW
   * - 0x0C0
     - LOG_GROUP
     - RO
     - 0
     - head entry: [15:0] GROUP. [31:16] PERIOD
   * - 0x0C4
     - LOG_PHASE
     - RO
     - 0
     - [23:0] FIRST_PHASE. [31] VALID, the log is not empty
   * - 0x0C8
     - LOG_COUNTS
     - RO
     - 0
     - [9:0] FIRED. [19:10] DENIED. [29:20] FILLED. [31:30] END
   * - 0x0E0
     - GLOBAL_CREDIT
     - RO
     - 0
     - [25:0] C_g, sign-extended to 32 bits
   * - 0x100 + 4 *r*
     - REGION_CREDIT[r]
     - RO
     - 0
     - [25:0] C_r of region *r* (0 to 63), sign-extended
   * - 0x800 + 8 *i*
     - SEG_LO[i]
     - RW
     - undefined
     - entry *i* (0 to 127) of the idle bank, as in Segment table
   * - 0x804 + 8 *i*
     - SEG_HI[i]
     - RW
     - undefined
     - the same entry's STEP

The head fields read 0 while the log is empty. With the reset values every cap is 0 and ``PULSE_ENERGY`` is
1, so every slot is denied until software sets the caps.

Reset
~~~~~

While ``rst_n`` is low at an edge, all state of ``kl_sched`` except the synchronizer flops, their
previous-level registers and the segment table RAM is cleared: the lock, the walk, the credits, the
refill counter, the frame log, the group, the shot ID and the registers. Every output is low and
``pready_o`` stays low. An APB access whose setup phase is at the first edge *r* with ``rst_n`` high
completes at *r* + 1, and an access phase already under way completes at *r* + 1 instead of *r*, as at
the other blocks.

A reset of ``kl_sched`` alone stops the strobes. ``kl_xcorr`` keeps its sequence, and ``kl_top`` keeps
its open frame: a frame whose span has reached ``SHOTS_PER_FRAME`` closes by its listen timeout, and any
other frame waits for strobes to resume. The first strobe after the reset carries ID 0, which ``kl_top``
takes as an ID error (or in order, if the previous ID happened to be 255), and the group numbers start
again at 0. Software therefore closes the open frame by clearing ``kl_top``'s ``CTRL.ENABLE`` (the
frame closes with the short flag) and setting it again before it enables ``kl_sched``, and from then on
group *k* of ``kl_sched`` is the frame whose number is *k* plus the number of the first frame opened
after that.

A reset of ``kl_xcorr`` alone takes its strobe outputs low, so ``kl_top`` sees no shots for that time,
and drives ``code_delay_o`` to 0, so the laser fires uncoded. ``kl_sched`` does not see it. Its emission
windows still cover delay 0, so every pulse is still checked. ``kl_top`` counts a strobe lost inside a
frame as a skip, so that frame still ends at its group's end. A lost first strobe of a group, however,
lets the frame before it close by its listen timeout, and every later frame is then one strobe off its
group. Software that resets ``kl_xcorr`` while strobes run therefore re-aligns as after a reset of
``kl_sched``: it clears ``kl_sched``'s ``ENABLE`` and waits for the completion to run out, clears and
sets ``kl_top``'s ``ENABLE``, and enables ``kl_sched`` again. The first group after that is the first frame
opened after that, and the numbers of both go up by one from there. A reset of ``kl_top`` alone does not reach
``kl_sched`` either, but ``kl_top``'s frame numbers start again at 0 while the groups go on, so software
re-aligns them as above.

Where requests meet at kl_sched
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - requests
     - outcome
   * - a slot's edge and a fault found at the same edge
     - the strobe is given with fire low and counts as denied, the walk stops, and a completion starts
       if the group is partly filled
   * - a slot's edge and a rising edge accepted at the same edge
     - no strobe. The walk is cut short and counts one missed walk if the state stays Locked
   * - a refill tick and a charge of one region at one edge
     - clip, then refill, then charge, with the permit judged on the credit before the edge
   * - a cap write and a slot at the rising edge at which the cap takes effect
     - no slot strobes at an accepted rising edge (the walk is cut short there). The credit is clipped to
       the new cap at that edge, before any charge of an unexpected emission, and the first slot of the
       new walk is judged against it
   * - ``CTRL.SWAP`` written at the edge of an accepted rising edge while Locked
     - the banks swap at the next accepted rising edge
   * - ``CTRL.SWAP`` written while not Locked
     - the banks swap at the write's edge
   * - an emission at the edge at which its window closes
     - it belongs to the window, which then closes without a missing count
   * - an emission at the edge of a new fired strobe
     - it belongs to the earlier window
   * - an unexpected emission and a fired slot at one edge
     - the slot still fires unless the state leaves Locked at that edge, which an unexpected emission
       while Locked does, so the slot is denied
   * - a frame-log push and ``LOG_POP`` at one edge
     - the head is removed and the new entry is appended; a full log then loses nothing
   * - a frame-log push and a read of the head at one edge
     - the read returns the head before the edge
   * - ``STAT_CLEAR`` and a counter increment at one edge
     - the counter reads 0
   * - W1C and a new interrupt event at one edge
     - the bit stays set
   * - ``ENABLE`` cleared at the edge of a slot
     - the strobe is given with fire low and counts as denied
