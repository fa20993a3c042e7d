Kecskemet-LRP test plan
=======================

Every top-level test drives the block through the plant testbench (``dv/tb``), which models the SPAD
photons, the TDC with parity errors, the laser shots, an APB master and two AXI4-Stream sinks with
random backpressure. The testbench writes the scene it played, edge by edge, and the records,
histograms and snapshots it received. The scene also holds each run of edges in which the record
sink held a valid beat back. The reference model (``dv/model``) replays the scene from the
interface specification alone and compares every record field, every drained histogram word, every
snapshot beat and every per-lane drop count exactly. It also reports the range error of hard targets
against a floating-point pile-up corrected ranging and the cycles from each frame's last shot to its
last record, which ``make test`` turns into failures above 0.1 bin RMS and 34,000 cycles. The
34,000 cycles are required without output backpressure, so the held edges between a frame's last
shot and its last record are taken off its count before the comparison. A run whose sink never
holds a beat back is judged on the full count. When the records show a run of ``RUN_MAX`` (65,535)
dropped frames, the checker also decides from the record edges and the bank reads which strobes
behind the run were held back, and a strobe that these bounds leave open fails the run. The tests
themselves read registers and record fields that they can predict from the ports. Three
constrained-random tests (``stress_frames``, ``stress_overrun`` and ``stress_regs``) draw scenes,
parameter writes at any time, shot-ID faults, ``ENABLE`` clears, long output stalls, register traffic
with W1C clears and resets in mid-traffic from their seed, and the checker then also judges every
register read they logged. It judges the ``pslverr_o`` of each logged read and of each write that is
logged with its strobes and response, which ``reset_access`` does for its accesses at the end of
reset.

The bound checkers in ``rtl/chk`` hold the concurrent assertions on handshakes, FIFOs, bank states,
the token queue and the keep guard, and they run in every simulation. The unit testbenches in
``dv/unit`` check the accumulator, Coates pipeline, echo finder, weather classifier, ingest unit and
register file against models of their own, written from the specification. The proofs in ``formal``
cover the accumulator at 2 lanes and 16 bins, the frame sequencer with its token queue against an
abstract formatter, and the correlator's event path and code sequence (section `Correlator`_).

A top-level test is run as ``make top-NAME.SEED`` on seeds 1 and 2, and as ``make top-min-NAME.SEED``
in the minimal build where the table says so. ``weather`` runs on the weather seeds and feeds
``make weather-score``.

``run_max`` is by far the longest run. It simulates 5.4 million cycles, most of them spent sending the
million records of its run at one beat per cycle, and the checker then compares 5.2 million beats.
It takes about two minutes per seed, half of it in the checker, which needs 1.6 GB of memory.

Cover points
------------

Cover points are ``cover property`` statements in the bound modules ``rtl/chk/kl_*_cov.sv``. Each is
named by its label, which is the name used in the tables below. ``make coverage`` counts them with
Verilator over every top-level run of both builds, every unit testbench,
the ingest testbench's backpressure run and every run of the correlator's testbench. It fails when a point named in this plan is not hit or
has no data, and when a checker declares a point that the plan does not name. The script takes the
names from this file, so the tables are the list of points. A point that no test can reach must be
listed under `Unreachable cover points`_ with its reason, and the script then fails if it is hit
after all.

A cover point counts the cycles where its condition holds, summed over the lanes, engines and runs,
so a point in a lane module is hit when any lane reaches it.

Event path
----------

.. list-table::
   :header-rows: 1
   :widths: 36 34 30

   * - feature or corner case
     - tests
     - cover points
   * - Parity check, drop reason 0
     - ``parity_all``, ``frames``, ``regs``, ingest unit
     - ``c_drop_parity``
   * - Window check: no frame open, before ``INIT_DONE``, ``BLANK_END``, ``RANGE_LIMIT``, bins above
       2,047
     - ``window_limits``, ``reset_mid``, ``reset_apb``, ingest unit
     - ``c_drop_window``
   * - Hot lane: the ``HOT_LIMIT`` + 1-th event masks the lane for the rest of its frame, the next
       frame clears it
     - ``hot``, ingest unit
     - ``c_hot_masked``, ``c_drop_hot``
   * - Overrun drop of events of a dropped frame
     - ``overrun_apb``, ``overrun_release``, ``token_five``, ``one_shot``
     - ``c_drop_overrun``
   * - Burst FIFO full and the FIFO drop, with the accumulator stalled by the testbench
     - ingest unit with backpressure (``make unit-ingest-backpressure``)
     - ``c_fifo_full``, ``c_drop_fifo``
   * - Count conservation: every event lands in one bin of its lane's frame or in exactly one drop
       counter
     - every top-level run, ingest unit, accumulator unit, proof ``prove``
     - all drop points above
   * - One event per lane per cycle with zero loss, 256-cycle bursts on one bin in all 16 lanes
     - ``zero_loss``, ``burst``
     - ``c_hazard_near_bank0``, ``c_hazard_near_bank1``
   * - Read-modify-write hazard on the same word one and two events back, in each bank
     - accumulator unit (directed hazards), ``burst``, ``zero_loss``, proof ``cover``
     - ``c_hazard_near_bank0``, ``c_hazard_near_bank1``, ``c_hazard_far_bank0``,
       ``c_hazard_far_bank1``
   * - Bin saturation at 4,095, held by further events, ``IRQ_STATUS.SATURATION``
     - ``burst``, ``sun_pileup``, accumulator unit
     - ``c_bin_saturate``, ``c_bin_hold``
   * - Frame attribution: an event in the cycle of a strobe, drops outside a frame counted in the next
     - ingest unit, ``enable_clear``, ``reset_mid``, ``run_max``
     -
   * - A bank is all zero before it accumulates again, and a frame never mixes bins of two frames
     - proof ``prove``, accumulator unit, every top-level run (drained words against the model)
     -

Shots and frames
----------------

.. list-table::
   :header-rows: 1
   :widths: 36 34 30

   * - feature or corner case
     - tests
     - cover points
   * - Repeated shot ID: one shot, repeat flag, ``DUP_COUNT``
     - ``skip``, ``ids``, ingest unit
     - ``c_shot_repeat``
   * - Shot ID skipped mid-frame within ``SKIP_MAX``: missed shots added, skip flag,
       ``MISSING_COUNT``
     - ``skip``, ``ids``, ingest unit
     - ``c_shot_skip``
   * - ID error: backward or oversized step, one shot, ``ID_ERROR_COUNT``
     - ``skip``, ``ids``, ingest unit
     - ``c_shot_id_error``
   * - A skip whose missed shots complete the frame, the long flag
     - ``skip``, ``ids``, ingest unit
     -
   * - Frame closed by its shot count, the same strobe opening the next
     - every multi-frame test
     - ``c_close_count``
   * - Frame closed by the listen timeout
     - ``smoke``, ``frames``, ``one_shot``, ingest unit
     - ``c_close_timeout``
   * - Frame closed by clearing ``ENABLE``, short flag, ``ENABLE`` cleared with a strobe in the same
       cycle
     - ``enable_clear``, ingest unit
     - ``c_close_enable``
   * - Parameters written over APB take effect only at the next frame boundary
     - ``frames`` (``WINDOW`` written mid-frame), ``overrun_apb``
     - ``c_param_next_frame``
   * - APB writes during accumulation while the output is held back into overrun
     - ``overrun_apb``
     - ``c_param_next_frame``, ``c_banks_held_drop``, ``c_out_fifo_full``
   * - Both banks held when a frame opens: the frame is dropped, counted and flagged, and the frames
       holding the banks are not touched
     - ``overrun_apb``, ``overrun_release``, ``token_five``, ``one_shot``
     - ``c_banks_held_drop``
   * - Records of a dropped run written while one bank drains and the other holds a full frame
     - ``token_five``, ``overrun_release``
     - ``c_run_while_draining``
   * - Frame token queue at its bound of five tokens
     - ``token_five``, proof ``seq_cover``
     - ``c_token_depth_max``
   * - A run of ``RUN_MAX`` dropped frames. A strobe behind it while no bank is FREE opens no frame,
       though it still closes the open one. It is not compared, counts in neither ``FRAME_COUNT``
       nor ``OVERRUN_COUNT``, its events are window drops of the next frame, and the frame numbers
       have no gap
     - ``run_max``, ingest unit (open-allowed held low), proofs ``seq_prove`` and ``seq_cover`` at a
       run limit of 3
     -
   * - A bank freed at edge *t* and strobes at *t* - 2 and *t* - 1 with the other bank held: the
       frame opened at *t* - 2 is dropped and the one opened at *t* - 1 takes the freed bank. The
       test first measures how many edges after a release of the record sink the bank is freed,
       then brings the design into the same state again and aims the strobes from that count. It
       checks that the bank was freed exactly at the predicted edge.
     - ``bank_freed``
     - ``c_strobe_before_free``, ``c_strobe_two_before_free``
   * - The largest span the frame rules allow: 399 shots of a 400-shot frame and a skip of 254
       missed shots close the frame at 653, with the long and skip flags. Span saturation at
       4,095 cannot be reached.
     - ``span_limit``
     - ``c_span_saturate`` (unreachable)
   * - Every frame gives exactly 16 records, dropped frames included, and frames are reported in
       the order they opened
     - every top-level run, proof ``seq_prove``
     -
   * - A bank opens again only after it has been read, cleared and freed, and each bank step takes
       one cycle once its condition holds
     - proof ``seq_prove``, sequencer checker in every top-level run
     -

Processing
----------

.. list-table::
   :header-rows: 1
   :widths: 36 34 30

   * - feature or corner case
     - tests
     - cover points
   * - Coates correction with the seeded reciprocal and the interpolated log, bit exact
     - Coates unit, every default-build top-level run
     -
   * - Pile-up cut-off on ``PILEUP_DMIN`` or D <= h, saturation under full-sun pile-up
     - Coates unit, ``sun_pileup``
     - ``c_pileup_cutoff``
   * - Noise floor from the 25th percentile of the block means, partial cut-off block, threshold
     - ``sun_pileup``, ``frames``, every top-level run
     -
   * - 4-tap filter, local maxima, prominence, width, rise and area
     - echo unit, ``ranging``, ``fog_merge``, every top-level run
     -
   * - More than eight candidates in one pixel, the ranked list keeps the first eight
     - echo unit, ``fog_target``, ``worst_time``
     - ``c_list_overflow``
   * - Parabolic sub-bin offset, range offset and scale, range clamp
     - ``ranging``, ``range_limits``, echo unit
     -
   * - Hard-target range error at most 0.1 bin RMS, 64 shots, peak SNR 10 or more
     - ``ranging``
     -
   * - Last shot to last record within 34,000 cycles without backpressure, and within 34,000
       cycles not counting the held edges under backpressure
     - ``worst_time``, ``smoke``, ``frames``, the stress tests
     -

Weather classifier
------------------

.. list-table::
   :header-rows: 1
   :widths: 36 34 30

   * - feature or corner case
     - tests
     - cover points
   * - Fog layer of exactly ``FOG_K`` pixels, and one of ``FOG_K`` - 1 that is not fog
     - weather unit (directed frames), ``weather``
     - ``c_fog_at_k``, ``c_fog_below_k``
   * - Rain test with a previous frame, rain suppressed
     - ``night_rain``, ``weather``, weather unit
     - ``c_rain_prev``, ``c_rain_suppressed``
   * - Rain test without a previous frame, soft reported as uncertain
     - ``rain_first``, weather unit
     - ``c_rain_no_prev``
   * - More than four survivors in one pixel, overflow flag
     - ``worst_time``, weather unit
     - ``c_slot_overflow``
   * - A protected echo (narrow, SNR above the keep threshold) is never suppressed
     - ``fog_target``, ``fog_merge``, ``weather``, weather unit, keep-guard assertion
     -
   * - A hard target beyond dense fog
     - ``fog_target``
     -
   * - A fog peak merging with a target two bins away
     - ``fog_merge``
     -
   * - At least 95% of fog-only and rain-only echoes suppressed, 99% of hard targets kept
     - ``weather`` (``make weather-score``)
     -
   * - Minimal build: no fog or rain test, every unprotected soft candidate suppressed
     - ``min-fog_target``, ``min-rain_first``, weather unit
     -

Records, snapshot and registers
-------------------------------

.. list-table::
   :header-rows: 1
   :widths: 36 34 30

   * - feature or corner case
     - tests
     - cover points
   * - Output FIFO full while the record sink holds ``tready`` low
     - ``overrun_apb``, ``token_five``
     - ``c_out_fifo_full``
   * - Snapshot of one pixel per frame, skipped while the buffer is still being sent, skip flag in
       the next header
     - ``snap_stall``, ``frames``
     - ``c_snap_skipped``
   * - Register map, reserved bits, ``pslverr_o`` on unmapped, read-only, partial-strobe and illegal
       writes
     - ``regs``, register unit
     -
   * - W1C and a new interrupt event in one cycle, ``STAT_CLEAR`` and an increment in one cycle,
       statistics saturating at 4,095
     - ``regs``, register unit
     -
   * - APB write of a parameter in the cycle a frame opens
     - ``overrun_apb``
     -
   * - Reset in mid-traffic: outputs low, both banks cleared, ``INIT_DONE`` after 512 cycles
     - ``reset_mid``, ``reset_apb``
     - ``c_reset_mid_traffic``
   * - APB access in the first cycle after reset ends: an access phase that waited through reset, and
       a setup phase at the first edge
     - ``reset_mid``, ``reset_apb``
     - ``c_apb_first_access``, ``c_apb_first_setup``
   * - An access phase under way when reset ends, one reset for each kind: reads of ``BUILD`` and of
       an unmapped address, writes of ``BUILD`` and of ``FRAME_CFG`` with ``SHOTS_PER_FRAME`` 0, a
       write with ``pstrb_i`` 0x3, and a legal write of ``FRAME_CFG``. Each waits at the first edge
       out of reset and ends at the second with the response of any other access. A register read
       back after a refused write is unchanged, and the frames after the legal write use its
       ``SHOTS_PER_FRAME``.
     - ``reset_access``, ``min-reset_access``
     -

Unreachable cover points
------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - cover point
     - reason
   * - ``c_span_saturate``
     - A strobe closes a frame once its span has reached ``SHOTS_PER_FRAME``, which is at most
       400, and a skip adds at most 254 missed shots, so no span passes 653.

The FIFO points are reached only in the ingest testbench, because the accumulator never stalls after
``INIT_DONE`` at the top level.

What is not covered
-------------------

Only the default and the minimal build are simulated, so a build that leaves out just one of
pile-up correction, weather confirmation and the snapshot port is not run. No cover point counts a
strobe held back behind a full run, so ``run_max`` checks the held strobes from its register reads
and records.

In the correlator, only two of the 32 lane counters are driven to saturation (one forwarded and one
early counter in ``saturate_all``), since the other lanes' counters are copies of the same logic and
each would add about a million events to a run. The monitor's 24-bit totals never saturate in a test,
because that takes about 16.7 million samples. The chained runs are not in ``make coverage``.

Correlator
----------

``kl_xcorr`` has a testbench of its own (``dv/xtb``) that drives all 16 lanes at full rate, the slot
strobe, its APB slave and its reset, and logs every output event and strobe, the code delay at every
strobe and at every change, the interrupt line and every register access. ``dv/model/kl_xcorr_check.py``
replays the scene through the correlator's model (``kl_xcorr_model.py``), which was written from the
interface specification alone, and compares all of it exactly. The bound checker ``kl_xcorr_chk``
asserts in every simulation that each event leaves once, forwarded or counted early, that it keeps its
shot, and that the delay subtracted is the code port's value at the shot's strobe. ``kl_xc_regs_chk``
holds the APB, interrupt, counter and monitor rules. A run is ``make xcorr-NAME.SEED`` on seeds 1
and 2.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - feature or corner case
     - tests
   * - Random events on every lane, parity errors, early events, random strobes and register traffic
     - ``random``
   * - Strobes in every cycle and at short random spacing, every lane busy in every cycle
     - ``strobe_rate``
   * - Coding switched off at a strobe's edge and on between strobes, ``SEQ_CLEAR``, span and table
       writes at a strobe's edge and between strobes (XR1)
     - ``code_switch``
   * - ``CTRL`` and table writes with the laser stopped and running, then a restart (XR5)
     - ``laser_stop``
   * - Skipped, repeated and wrong shot IDs, and strobes lost before the correlator (XR1)
     - ``shot_ids``
   * - A forwarded counter saturating, a clear at the edge that would saturate ``SHOT_COUNT``
     - ``saturate``
   * - Windows of 16 shots from a table with eight delays in each half of the span for every window,
       with an uncoded pulsed source in one or two bins (every window flagged) and without one (none
       flagged), no window undecided
     - ``mon_flag``, ``mon_noflag``
   * - Window length changed in a window, ``WINDOW`` 0, ``MON_EN`` cleared in a window, latches read
       one edge before, at and after the latch edge, events in the last bin below NBINS and the first
       one from it, parity errors among them
     - ``mon_window``
   * - Unmapped, read-only, partial-strobe and unaligned accesses, W1C and ``STAT_CLEAR`` meeting
       an interrupt event and a count
     - ``regs``
   * - Resets of the correlator alone in mid-traffic, each followed by an access at the first edge
       after it and by one whose access phase spans the end of reset
     - ``reset_mid``
   * - Every span value from 0 to 15 with the span's largest delay, taken from an entry whose bits
       above the span are set, events at 8 D - 1, 8 D, time 0, the largest time and the raw limit,
       parity errors on early events, an early drop on every lane, every lane's counts
     - ``span_edges``
   * - The index wrapping under strobes on consecutive edges with every lane busy and every register
       read, ``SEQ_CLEAR`` one edge before a strobe, at it and after it with ``CODE_EN`` switched
       both ways, ``STAT_CLEAR`` with ``SEQ_CLEAR`` at the edge that counts the strobe, table and
       ``CTRL`` writes landing on strobes at full rate
     - ``seq_corners``
   * - W1C of each interrupt bit one edge before its own event, at it and after it, ``IRQ_ENABLE``
       changed with bits pending, ``MIN``, ``WINDOW``, ``SPAN`` and ``MON_EN`` written from a strobe's
       edge to three edges on, ``STAT_CLEAR`` around a window's latch, the first edge of
       ``WINDOW_OPEN`` and ``FLAG``, ``MIN`` at equality, ``UNDECIDED`` of one-shot windows, a window
       of 255 shots with ``K`` 255
     - ``irq_corners``
   * - Every event followed into its shot's set and bin, with each window's latches checked: random
       delays at spans of 8 to 10, windows of 2 to 6 shots, all 16 lanes valid in some cycles,
       parity errors, stamps below the delay and from bin NBINS on, a source in one bin of both
       sets, events with the monitor off between runs of windows
     - ``mon_sets``
   * - ``SHOT_COUNT``, both halves of ``MON_COUNT`` (windows of two shots, one in each set, on
       every edge), a ``FWD_COUNT`` and an ``EARLY_COUNT`` each reaching 65,535 at its own edge,
       which a W1C of ``SATURATION`` meets, then held full
     - ``saturate_all``
   * - A window of two shots, one in each set, with 66,000 events in one and over 4,095 in the
       other, nearly all in one bin, so that the bin saturates at 4,095 while the totals pass 16
       bits, at a span from 7 to 15, with ``K`` and ``MIN`` at random
     - ``mon_bin_max``
   * - Resets of one to six edges in mid-traffic with strobes and events on the three edges before,
       in the reset and on the first edges after it, an access whose setup phase is at the first
       edge, every register and table entry back at its reset value, and the delay still 0 before
       the first strobe while the port shows an entry
     - ``reset_edges``
   * - Accesses whose access phase waits through the end of a reset of one to four edges, set up at
       any edge of it: a read of ``MON_CFG``, whose reset value is not 0, reads and writes of
       unmapped offsets, writes to read-only registers and with a partial strobe, and an accepted
       ``CTRL`` write, each response checked and ``CTRL`` and ``MON_CFG`` read back
     - ``reset_access``
   * - Windows of two shots in turn with events in one bin of both sets, of set A only, of set B
       only, none, only from bin NBINS on, and in different bins of the two sets, each window's
       latches checked
     - ``mon_empty``
   * - All 16 lanes into one bin in one cycle, 16 lanes split over two to four bins, and 16 astride
       the bin limit, with parity errors, in windows of two shots
     - ``mon_all_lanes``
   * - A bin of each set driven to 4,079, 4,094, 4,095 and past it, by 16 lanes at once and by a
       partial cycle first or last, with ``K`` and ``MIN`` up to their largest values
     - ``mon_bin_sat``
   * - Events at the edge of the strobe that ends a window (counted in the new one) and at the edge
       before it (in the old one), windows of one to three shots, and windows of one shot ending on
       consecutive edges, each read in the one edge in which its latches show
     - ``mon_end_event``
   * - Each flag term failing alone: EXCESS equal to and below ``MIN`` with the square-root term
       passing, the square-root term at equality and below with EXCESS above ``MIN``, and each
       passing by one count, at MEAN 0, 4, 9 and 25 and ``K`` up to 255
     - ``mon_terms``
   * - Undecided windows from tables with the delays of a window in one half of the span, 3 and 13
       of 16 in one half, and coding off, beside decided ones with 4 and 12 of 16 and windows of 2 to
       5 shots at the quarter limit, each with an uncoded source that every decided window flags
     - ``mon_skewed``
   * - ``WINDOW`` written in a window (applies to the next), ``MIN`` written from three edges before
       the ending strobe to three after it, ``SPAN`` raised and lowered between the two shots of a
       window with events in bins 144 to 191, ``MON_EN`` cleared around a window's end, and random
       settings written at and around strobes in traffic
     - ``mon_cfg_mid``

The chained testbench (``dv/chain``) runs the correlator in front of ``kl_top`` on one plant, at the
system settings of the specification for a 256 ns span. Our laser fires each shot at the strobe plus
the delay that the correlator shows, and other lidars can be added: a same-family sensor with its own
code at our shot rate or 0.1% off, and an uncoded pulsed sensor locked to our slots. Each run is checked
twice: the correlator's outputs against its model, and ``kl_top``'s records, histogram words and
snapshots against ``kl_top``'s model on the scene that the correlator's model says ``kl_top`` saw.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - feature or corner case
     - tests
   * - Both blocks chained with coding on and another sensor present
     - ``chain-smoke``
   * - Reset of the correlator alone in mid-frame while the laser fires, then programmed again
     - ``chain-xreset``
   * - Reset of ``kl_top`` alone in mid-frame while the correlator keeps its sequence
     - ``chain-treset``
   * - A target near bin 2,000 and the largest delay of the span in every frame's last shot (XR4)
     - ``chain-xr4``
   * - Ghost rejection with coding on and off, 1,024 pixels per interferer kind, and the printed sweep
       of 2, 4 and 8 photons, dark and in sunlight (XR2)
     - ``make xcorr-ghost-score``
   * - Monitor flag rate with an uncoded interferer over hard targets, a wall in all 16 lanes and the
       cover-glass return, and without one over hard targets, fog, rain, full sun, a wall and the
       cover glass, 216 windows of 64 shots on each side, at settings chosen on other seeds by
       ``make xcorr-monitor-tune`` (XR7, XR8)
     - ``make xcorr-monitor-score``, ``chain-monitor-check`` (its first 16 windows checked event by
       event against the model)

``make formal`` proves the three properties of the bound checker for every input sequence, with the
APB and the reset free as well, so coding, span, table and ``SEQ_CLEAR`` change at any edge. It also
proves that ``code_delay_o`` shows NEXT_DELAY after every edge, with the index wrapping at the table
depth. ``xc_prove`` runs at 2 lanes and 4 table entries and ``xc_full`` at the shipped 16 lanes and
256 entries. Both are unbounded, by k-induction of depth 8, and a proof that ends undecided or by its
timeout fails the target. ``xc_cover`` reaches, within 16 cycles, forwarded events that lost a
non-zero delay, parity errors passed, early drops, a strobe with coding on and a non-zero delay, a
reset with events in the lanes, the index wrapping, and a strobe at the edge of a write to the entry
at the index. The harness, its helper invariants and the planted faults that each proof catches are
described in the section "Correlator" of the formal proofs' README.

``make mutants`` holds ten rows for the correlator (M34 to M36, M39 and M41 to M46), five in control
logic and five in data, drawn from its sequencer, lanes, monitor and register file by the same
script, seed and operators as the rows of ``kl_top``. The three rows drawn from the first monitor
(M37, M38 and M40) left the table when the monitor was rebuilt on two shot sets, because their
lines are gone, and M44 to M46 were drawn in their place. Each row runs ``make xcorr-quick``, which
is the ``random``, ``code_switch``, ``laser_stop``, ``mon_flag``, ``mon_window`` and ``regs`` tests
on seed 1, except M46, which lets the square-root term of the flag pass at equality and runs
``make xcorr-mon_terms.1``. M45 only lets a table entry past the last one count as mapped, inside a
range that ends at the last entry, so it is proved equivalent on the register file instead of
being killed.

We also probed the correlator's testbench beyond those rows with 68 one-line faults, applied to
copies of the RTL and spread over the sequencer (14), the lanes (13), the monitor (23) and the
register file (18), in control and in data lines. Besides the operators of the mutant rows they
include slips a designer makes: an edge or bound off by one, a missing reset, a wrong field bit and
two requests at one edge taken in the wrong order. Each fault ran the correlator's whole list on
seeds 1 and 2, and ``chain-smoke.1`` where the list passed. Of the 68, 58 were killed at once, and
seven of the ten survivors cannot change any output at the shipped size. Two were gaps, which
``reset_access`` and ``mon_empty`` now close: an access phase that waited through reset lost its error response and
read data when it completed, and a window with no sample reported the peak bin of the window
before it. The one fault left is the saturation of the monitor's totals at 2^24 - 1. Reaching it
takes a window of more than 16.7 million samples, which is far beyond the length of any run in the
list, so it stays unkilled.

``make coverage`` scores the correlator as a block of its own, beside ``kl_top``. Its testbench is
built again under Verilator, each run of the correlator's list is judged as ``make xcorr-NAME.SEED``
judges it, and the files of ``rtl/xcorr/kl_xcorr.f`` must reach the target for lines and for
branches by themselves, whatever ``kl_top``'s figures are. The chained runs are left out because the
correlator's own runs already reach every line and every branch that Verilator scores in it.

The cover points below are bound into ``kl_xcorr`` by ``kl_xcorr_cov``. An early drop is counted on
each lane separately, so ``c_xc_early_drop_0`` to ``c_xc_early_drop_15`` are sixteen points. We take
the laser as stopped once 128 edges have passed without a strobe, which is longer than the shot
period of every running laser in ``laser_stop``. The tests named are those whose coverage runs hit
the point on seeds 1 and 2.

.. list-table:: Correlator cover points
   :header-rows: 1
   :widths: 30 42 28

   * - cover point
     - condition
     - tests
   * - ``c_xc_early_drop_0`` to ``c_xc_early_drop_15``
     - An event before our pulse is dropped as early, one point per lane
     - every test but ``saturate``, on every lane but in ``mon_empty`` (lanes 5, 8 and 12),
       ``saturate_all`` (lanes 3 and 15) and ``mon_skewed`` (lanes 0 to 3)
   * - ``c_xc_parity_passed``
     - An event with a parity error leaves untouched
     - every test but ``saturate``, ``irq_corners``, ``saturate_all``, ``mon_bin_max``,
       ``mon_empty``, ``mon_bin_sat``, ``mon_end_event``, ``mon_terms`` and ``mon_skewed``
   * - ``c_xc_delay_span_max``
     - A strobe with coding on takes the largest delay of the span, 2^span - 1 with a span of 1 or
       more
     - every test but ``saturate``, ``mon_flag``, ``mon_noflag``, ``mon_bin_max``, ``mon_empty``,
       ``mon_all_lanes``, ``mon_bin_sat``, ``mon_end_event``, ``mon_terms``, ``mon_skewed`` and
       ``mon_cfg_mid``
   * - ``c_xc_index_wrap``
     - A strobe steps the sequence index from 255 to 0
     - ``random``, ``strobe_rate``, ``mon_window``, ``seq_corners``, ``irq_corners``,
       ``saturate_all``
   * - ``c_xc_code_on_strobe``
     - ``CTRL`` switches coding on at a strobe's edge
     - ``seq_corners``, ``reset_edges``, ``reset_access``
   * - ``c_xc_code_off_strobe``
     - ``CTRL`` switches coding off at a strobe's edge
     - ``random``, ``code_switch``, ``laser_stop``, ``seq_corners``
   * - ``c_xc_table_shown_strobe``
     - A table write to the entry on the code port at a strobe's edge, coding on
     - ``code_switch``, ``reset_mid``, ``seq_corners``
   * - ``c_xc_table_next_strobe``
     - A table write at a strobe's edge to the entry that the strobe moves the index to, coding on
     - ``code_switch``, ``seq_corners``
   * - ``c_xc_ctrl_laser_stopped``
     - A ``CTRL`` write with coding on while the laser is stopped
     - ``random``, ``code_switch``, ``laser_stop``, ``span_edges``, ``reset_edges``, ``mon_sets``,
       ``mon_bin_max``, ``mon_empty``, ``mon_all_lanes``, ``mon_bin_sat``, ``mon_end_event``,
       ``mon_terms``, ``mon_skewed``, ``mon_cfg_mid``
   * - ``c_xc_mon_all_lanes_one_bin``
     - The monitor counts all 16 lanes into one bin at one edge
     - ``mon_all_lanes``, ``mon_bin_max``, ``mon_bin_sat``
   * - ``c_xc_mon_bin_saturate``
     - A monitor bin counter is driven past 4,095 and held there
     - ``mon_bin_max``, ``mon_bin_sat``
   * - ``c_xc_mon_end_with_event``
     - A window ends at an edge that also brings counted events, which go to the new window
     - every test but ``saturate``, ``shot_ids``, ``code_switch`` and ``mon_skewed``
   * - ``c_xc_mon_min_fails``
     - A decided window fails only the ``MIN`` test (EXCESS <= ``MIN``, square-root term passing)
     - ``random``, ``strobe_rate``, ``laser_stop``, ``mon_noflag``, ``mon_window``, ``regs``,
       ``reset_mid``, ``seq_corners``, ``irq_corners``, ``mon_sets``, ``mon_bin_sat``, ``mon_terms``,
       ``mon_cfg_mid``
   * - ``c_xc_mon_root_fails``
     - A decided window fails only the square-root term (EXCESS > ``MIN``)
     - ``random``, ``irq_corners``, ``mon_terms``
   * - ``c_xc_mon_undecided``
     - A window ends undecided
     - every test but ``saturate``, ``shot_ids``, ``code_switch``, ``mon_flag``,
       ``mon_noflag``, ``saturate_all``, ``mon_bin_max``, ``mon_empty``, ``mon_all_lanes``,
       ``mon_bin_sat`` and ``mon_terms``
   * - ``c_xc_mon_flag``
     - A window ends flagged
     - every test but ``saturate``, ``shot_ids``, ``laser_stop``, ``span_edges`` and
       ``mon_noflag``
   * - ``c_xc_mon_noflag``
     - A decided window ends without a flag
     - every test but ``saturate``, ``shot_ids``, ``code_switch``, ``span_edges``,
       ``mon_flag``, ``reset_edges``, ``reset_access``, ``mon_bin_max``, ``mon_all_lanes``,
       ``mon_end_event`` and ``mon_skewed``
   * - ``c_xc_mon_cfg_mid_window``
     - ``MON_CFG`` is written while a window is open
     - ``random``, ``strobe_rate``, ``laser_stop``, ``mon_window``, ``regs``, ``reset_mid``,
       ``irq_corners``, ``reset_access``, ``mon_bin_sat``, ``mon_terms``, ``mon_cfg_mid``
   * - ``c_xc_count_saturate``
     - A statistics counter reaches 65,535
     - ``saturate``, ``saturate_all``
   * - ``c_xc_count_hold``
     - An increment meets a statistics counter at 65,535 and is held
     - ``saturate``, ``saturate_all``
   * - ``c_xc_reset_mid_traffic``
     - ``rst_n`` falls with events or a strobe in the last cycle
     - ``reset_mid``, ``reset_edges``, ``reset_access``
   * - ``c_xc_apb_first_setup``, ``c_xc_apb_first_access``
     - A setup phase, or an access phase that waited through reset, at the first edge after reset
     - ``reset_mid``, ``reset_edges`` (setup), ``reset_mid``, ``reset_access`` (access)

Scheduler
---------

``kl_sched`` has a testbench of its own (``dv/stb``) on a plant of a resonant mirror, a laser driver
and an energy meter. The mirror's comparator has a delay, jitter and chatter, its period drifts or
jumps, and it can stop at any phase or lose its amplitude, which drops mirror OK. The driver fires
each fired and armed strobe after a random code delay of up to the span and toggles its emission line
a fixed latency after the pulse, and tests can drop a pulse or add one with no slot.
``dv/model/kl_sched_check.py`` replays the scene through the scheduler's model, which was written
from the interface specification alone, and compares every output and every APB response exactly.

The meter checks the energy bound of the specification in every run: for every region and the field
and every interval, the energy of the fired slots' pulses is at most the cap in effect at the
interval's start plus the refills of its ticks. A pulse is placed in the region where it truly
landed, from the mirror's phase at its emission, not in the region that the design charged. While a
stopped mirror holds its angle, its pulses are held to the specification's figure for a stopped
mirror instead of the regions' caps. A run is ``make sched-NAME.SEED`` on seeds 1 and 2.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - feature or corner case
     - tests
   * - Lock through comparator chatter and jitter, a blank shorter than the chatter, a relock after
       a disable
     - ``lock``
   * - A period drifting both ways within ``T_JUMP``, then past it
     - ``drift``
   * - Period jumps past and within ``T_JUMP``, a period out of range, a wrong duty
     - ``period_jump``
   * - A mirror stopped at a random phase, the stall one edge before, at and after a slot, a stall
       while acquiring, and the stopped mirror's pulses against the specification's figure
     - ``stall``
   * - Mirror OK falling around a slot, at random, while acquiring and while Off, and short glitches
     - ``mirror_ok``
   * - Denials and refills at caps of a few pulses, caps of 0, a refill at every edge
     - ``energy``
   * - A cap lowered while Locked, clipped at the rising edge at which it takes effect (SR2)
     - ``cap_lower``
   * - Slots near the edge of a segment of another region at the largest span, checked at the true
       landing angle (SR4)
     - ``region_edges``
   * - ``SLOT_MIN`` written below its floor and around it (SR3)
     - ``slot_min_floor``
   * - Swaps while Off, acquiring, in Fault and at an accepted rising edge, a second request while
       one is pending, a table write at the swap
     - ``swap``, ``collisions``
   * - Late slots, spacing skips and walks cut short
     - ``skips``
   * - Group completions at a segment with FIRE clear, at a fault and at a disable, each log entry's
       end
     - ``completion``
   * - The frame log overflowing, pops and head reads at a push, pops of an empty log
     - ``log_overflow``, ``collisions``
   * - Missing and unexpected emissions, toggles at the end of a window, at the next fired strobe and
       at a fired slot's edge
     - ``emissions``, ``collisions``
   * - Resets of the scheduler alone in mid-traffic, each followed by an access at the first edge
       after it or by one whose access phase spans its end
     - ``reset_mid``
   * - Every case of the specification's list of requests that meet at one edge, and unmapped,
       read-only, partial-strobe and unaligned accesses
     - ``collisions``
   * - Group completions whose strobes overlap the waiting slots of the next segment, slots skipped
       at their own edge and later slots of the same walk that fire, a segment with FIRE clear
       resolving at the edge of a fault and of a disable
     - ``completion_overlap``
   * - Requests at one edge that no other test meets: a push lost to a full log, a pop of an empty
       log at a push, a swap request at the edge a pending swap lands, a table write at a walk's
       start edge, causes gathered over two faults, a clear at the edge a counter saturates
     - ``edge_meetings``
   * - Strobes that lead their slot's phase within the tracker's error at the start of a segment,
       with code delay 0 and with a growing period, entry 0's first slot within ``LANDING_LEAD`` of
       R + ``OFFSET`` with a last segment whose region differs from entry 127's, slots up to 1,100
       cycles before the next segment or the end of the period at code delays up to 341 cycles, and
       a slot with three regions, each region metered at the true landing angle
     - ``landing_lead``

The plan's targets are measured by the testbench from the plant's record, and a run fails when it
misses one. Each has a make target that prints the figures of its runs.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - target
     - make target (runs)
   * - Slots spaced at ``SLOT_MIN`` (834 and 1,050) with credit to spare all fire, with no skip
     - ``sched-target-throughput`` (``throughput``)
   * - Phase accuracy at 2 kHz and at 50 Hz with 10 ppm drift per period, jitter and chatter
     - ``sched-target-phase`` (``phase``), ``sched-target-phase50`` (``phase50``)
   * - Fault reaction to mirror OK falling and to a stopped mirror
     - ``sched-target-fault`` (``mirror_ok``, ``stall``)
   * - A clean mirror fires within ``LOCK_PERIODS`` + 2 periods of ``ENABLE``
     - ``sched-target-lock`` (``lock_time``)
   * - The energy bound
     - ``sched-target-energy`` (every run)

``make sched-probe`` runs eight probes that program the design against the testbench's plan or
mislead the testbench, at least one for each target and for the energy bound, and fails unless each
of them makes its run fail. ``make sched-plant`` checks the plant alone, including the meter against
a brute-force count over every pair of edges.

The chained testbench of all three blocks (``dv/schain``, ``make schain-NAME.SEED`` on seeds 1 and 2)
runs ``kl_sched``, ``kl_xcorr`` and ``kl_top`` on one plant with coding on, and checks each block against
its own model. It also checks every ``kl_top`` frame against the frame-log entry of its number (the
frame's shots are the group's strobes, the fired, denied and filled counts agree with the laser's
emissions, and no frame holds slots from both sides of a gap), every far echo in its own shot and
frame, and the energy bound.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - feature, corner case or target
     - tests and make target
   * - A turnaround mid-group, caps that deny slots, a fault mid-group, code delays over the whole
       span
     - ``smoke``
   * - Far targets at the largest delay with slots at ``SLOT_MIN`` (SR3)
     - ``far``
   * - A reset of each block alone in mid-traffic, each followed by an access at the first edge after
       it, and the re-alignment of frames and groups that the specification gives software
     - ``sreset``, ``xreset``, ``treset``
   * - Throughput at ``SLOT_MIN``, phase accuracy at 2 kHz, frame alignment
     - ``schain-target-throughput``, ``schain-target-phase``, ``schain-target-frames``
