Design review
=============

The plan was reviewed before design work by reviewers who had no part in it. They worked concrete cases
through it and reported only faults they could show. A second reading of the plan and the requirements
added the cases marked R. Each row gives the failing case, its severity, the fix now in the design and
the specification, and the test or run that covers it. Tests are ``make top-NAME.SEED`` runs checked
against the reference model unless marked as a unit test or an assertion.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - DR1
     - Noise ripple on dense fog gives 16 to 25 maxima above threshold, so a protected car behind it is
       ninth or lower and never reaches the classifier.
     - high
     - Prominence test against a local baseline. Class and protection are known at detection, and the
       list is ranked by protection, class, then peak.
     - echo unit test (ripple on a broad return), ``fog_target``, ``weather``
   * - DR2
     - A target of 12 counts on fog at 16 has no half-level crossing within 32 bins. Its width reads 37,
       so it is classed soft and suppressed.
     - high
     - Width and rise time at half prominence over the local baseline, area above it.
     - echo unit test (target on a fog tail), ``fog_merge``
   * - DR3
     - In the first frame after enable in rain, four isolated soft returns kept as uncertain outrank a
       protected car, which is dropped.
     - high
     - Protected candidates take slots first, then the list ranking. Overflow is flagged.
     - weather unit test (slot reassignment), ``rain_first``, keep-guard assertion
   * - DR4
     - With output held back, frame k+1 drains while frame k's candidates wait and overwrites them.
       One-shot frames push the token queue past four.
     - high
     - A bank is freed only after the formatter has taken its frame's last pixel result. Assertion on
       the queue bound.
     - ``overrun_apb``, ``one_shot``, token queue assertion
   * - DR5
     - Strobes 63 and 64 are lost and 65 arrives. Their events are in frame n's bank but their count goes
       to frame n+1, so D reaches zero and empty bins clamp to full scale.
     - high
     - Missed shots before a strobe belong to the open frame, whose span may pass the frame length
       (flagged). The new frame starts at span one. c = 0 when h = 0.
     - ``skip``, ``sun_pileup``
   * - DR6
     - ID 0x1E then 0x1D reads as a skip of 255 and closes the frame early.
     - medium
     - Programmable maximum skip. A larger or backward distance is an ID error that adds one shot and
       resynchronizes.
     - ``skip``, ``ids``
   * - DR7
     - A frozen shot ID makes every strobe a repeat, so the frame never closes and no record appears.
     - high
     - Every strobe counts as a shot. A repeat is only flagged and counted.
     - ``ids``
   * - DR8
     - After an overrun the laser pauses. The dropped run never ends, so its closed frames' records are
       never sent.
     - high
     - The formatter writes every closed frame of a run as it reaches the token, with the totals so far
       in the last frame written.
     - ``overrun_release``
   * - DR9
     - Offset 3 bins and an echo at bin 1 wrap the range to 524 m. Bin 2,047 with a large scale wraps to
       a short range.
     - medium
     - Signed wide range computation, clamped to the 20-bit field with a flag.
     - echo unit test (offset and scale limits), ``range_limits``
   * - DR10
     - 128 soft candidates compared through a one-read RAM take 16,384 cycles, 37,540 in all against
       34,000.
     - high
     - Bin, soft and valid bits of all entries in flops, one probe against all 128 per cycle.
     - ``worst_time``
   * - R1
     - In full sun with one SPAD, by bin 576 only 0.2 shots are live, so the floor is 0 and one late
       photon with D = 2 gives c = 44, a protected false target.
     - high
     - Below a programmable D the pixel is cut off: c = 0, the block and later ones leave the floor, and
       the pixel is flagged as piled up.
     - Coates unit test (cut-off), ``sun_pileup``
   * - R2
     - With a slow sink, the sequence 2, run 3, 4, run 5, 6, run 7 needs five tokens, so a four-entry
       queue loses a frame's records.
     - high
     - The queue is eight deep and a bank frame's token retires when its bank is freed. The assertion
       bound is five.
     - ``token_five``, token queue assertion
   * - R3
     - Clearing ENABLE in mid-frame leaves the open bank ACCUMULATING forever, or mixes shots from before
       and after the pause.
     - high
     - Clearing ENABLE closes the open frame at once with the short flag, and it is reported normally.
     - ``enable_clear``
   * - R4
     - A stalled snapshot sink stalls the engine that holds the pixel, so the bank is never released and
       the record stream stops.
     - high
     - The snapshot has a buffer for a whole histogram. If it is still busy, the next snapshot is skipped
       and flagged. The engines never stall.
     - ``snap_stall``
   * - R5
     - At night the floor is 0, so a 6-count raindrop four bins wide passes any SNR test and is
       protected.
     - high
     - The SNR and prominence tests use the square root of max(floor, ``NOISE_MIN``).
     - ``night_rain``
   * - R6
     - Two sections of the plan disagree on whether a dropped run waits for its end before its records
       are sent.
     - medium
     - The formatter sends each closed frame of a run without waiting. Which records carry the drop
       totals is stated in the specification.
     - ``overrun_release``
   * - R7
     - A bin with h/D between 63/64 and 1 before the cut-off is corrected from a log table whose last
       interval runs from ln 64 to ln 4,096. With h = 127 and D = 128 the correction comes out about
       30% high, so a near-saturated early bin inflates the floor and the echo heights behind it.
     - medium
     - The log is taken of 1 - h/D normalized by its leading zeros, from a 65-entry table of the
       mantissa, with 1 - h/D formed from D - h once h/D reaches one half. L stays within 1% of
       -ln(1 - h/D) over the whole range, as the specification states.
     - Coates unit test (every h in the last 1/64 of D against floating point), model self-tests,
       ``sun_pileup``
   * - R8
     - The record sink stalls while frames keep opening. After 65,536 dropped frames (about ten seconds
       at 64-shot frames) the 16-bit counts of the run token wrap, and the records of those frames are
       lost with no gap in the frame numbers.
     - high
     - A run holds at most 65,535 frames. While the tail run is full and no bank is free, a strobe
       opens no frame and its events are dropped as out of window.
     - sequencer proof at a run limit of 3 (``seq_prove``, ``seq_cover``), run-limit assertions in
       every simulation, ``run_max`` (a full run of 65,535 frames and strobes held back behind it)
   * - R9
     - An APB access whose setup phase is at the last edge of reset is in its access phase, with
       ``pready_o`` low, at the first edge out of reset. The register file took only a setup phase
       as the start of a transfer, so the access completed one edge later with no error and no data
       (an unmapped read, a write to ``BUILD`` or of ``SHOTS_PER_FRAME`` 0, a write with ``pstrb_i``
       0x3, and a read of ``BUILD`` returning 0), and a legal write acted at the wait-state edge.
     - medium
     - A transfer starts at a setup phase or at an access phase that meets ``pready_o`` low, and a
       write acts only at the edge that ends its access phase. The specification says that such an
       access is answered like any other.
     - ``reset_access`` in both builds, the register checker's error assertions and its assertion
       that settings change only at the end of a write

Coded-shot correlator
---------------------

The correlator's plan was reviewed the same way, by a reviewer who read the requirements, the plan and
the interface specification of ``kl_top`` and worked cases through the correlator. XR6 was found while
the monitor was specified. Tests named ``xcorr-NAME.SEED`` are runs of the correlator's own testbench
and ``chain-NAME.SEED`` runs of the chained testbench, both checked against the models.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - XR1
     - The laser driver fires with the presented table entry of the next shot ID. Strobe 10 is lost
       and IDs 9 and 11 arrive: shot 10 is de-hopped with entry 9, and shot 11, fired with entry 10,
       with entry 11. Coding switched on at a strobe subtracts 180 ns from a shot fired with 0.
     - high
     - The correlator is the code's only source. The driver fires with the value on the code port at
       the strobe's edge, and the correlator latches that value at the same edge and subtracts it. The
       sequence index steps at every strobe and ignores the IDs. A lost strobe remains the one case
       where the delay subtracted differs, and is stated as a limit.
     - ``xcorr-shot_ids`` (skips, repeats, ID errors, a lost strobe), ``xcorr-code_switch`` (coding
       on and off at a strobe's edge and between strobes), the delay assertion of the correlator's
       checker
   * - XR2
     - Dark scene, 64 shots, 4 ns pulse, an interferer of 3 counts per shot in its peak bin: 64
       spikes over 256 bins give about 24 pairs within two bins per pixel, of about 6 counts, above
       ``kl_top``'s minimum height of 3.
     - medium
     - The ghost target is set at one detected interferer photon per shot and lane. The false-echo
       rate at 2, 4 and 8 photons, dark and in sunlight, is measured and printed as the limit.
     - ``make xcorr-ghost-score`` and its sweep
   * - XR3
     - Ambient 1,000 per coarse bin and an interferer of 1,000 in one bin give a peak-over-mean ratio
       of 1.94. No interferer and a target four times brighter spread over four bins give 1.88. No
       threshold on one histogram separates them.
     - high
     - Two sampled coarse histograms, raw and de-hopped. The flag needs the raw peak's excess above a
       minimum and above a ratio times the de-hopped peak's excess, at a span of at least 256 ns.
     - ``xcorr-mon_flag``, ``xcorr-mon_noflag``, ``make xcorr-monitor-score``
   * - XR4
     - ``LISTEN_TIMEOUT`` of 700 cycles (2,100 ns). Delay 220 ns and a target at 1,900 ns: the raw time
       of 2,120 ns arrives at edge *s* + 707, after the frame closed, and counts in the next frame.
     - high
     - ``LISTEN_TIMEOUT`` of at least ceil((2,048 + span) / 3) cycles plus the TDC latency and the
       correlator's three cycles, stated as a system setting. About 90 cycles more per frame.
     - ``chain-xr4`` (a target near bin 2,000 and the largest delay in every frame's last shot)
   * - XR5
     - Coding on, the laser stops. A write to turn coding off waits for a strobe that never comes, so
       every table write gets PSLVERR until the correlator is reset.
     - high
     - With XR1 no write needs refusing. The next delay is recomputed after every strobe and every
       write to ``CTRL`` or the shown entry.
     - ``xcorr-laser_stop`` (table and ``CTRL`` writes with the laser stopped and running, then a
       restart)
   * - XR6
     - Full sun, no interferer, 256 ns span. Events reach raw bins 0 to 35 only, so a raw mean over all
       64 bins reads 36/64 of the sunlit level, and every sunlit bin stands about 600 samples above
       it in a 64-shot window. Every window is flagged.
     - high
     - The raw mean is taken over the 33 to 48 bins that hold raw times up to 2,048 ns plus the span,
       through a constant reciprocal per span, and only events below that raw time are sampled.
     - ``make xcorr-monitor-score`` (full-sun windows), model self-tests of the monitor
   * - XR7
     - An uncoded interferer of one photon per shot and lane arrives on all 16 lanes in the same two
       or three cycles, and the round-robin sampler of the first monitor keeps about five of the 16,
       while spread-out sunlight is kept almost whole. 2 of 216 interferer windows were flagged, and
       no ratio and minimum met both targets.
     - high
     - Every event of every lane counts, through a count per bin of the lanes that hit it, added to
       saturating counters at full rate. XR3's de-hopped histogram and ratio go.
     - ``xcorr-mon_all_lanes`` (16 lanes in one bin in one cycle), ``xcorr-mon_sets``,
       ``xcorr-mon_end_event``, the set-total assertion and the ``xc_mon`` proof,
       ``make xcorr-monitor-score`` (target still missed, known issues)
   * - XR8
     - 64 shots at a 256 ns span. A car at 6 detections per lane and shot gives a de-hopped peak of
       6,144, and an interferer with 1,024 in one raw bin stays below 0.2 x 6,144, so it is never
       flagged. The cover-glass return does the same in every window.
     - high
     - Each window's shots are split into two sets by the top bit of their delay. Our echoes land in
       different raw bins in the two sets and an uncoded source in the same bin, so the statistic is
       the per-bin minimum of the two sets, tested against its mean with a minimum and a square-root
       term. A window with fewer than a quarter of its shots in either set is undecided.
     - the wall in all 16 lanes and the cover-glass return with and without the interferer in
       ``make xcorr-monitor-score``, ``xcorr-mon_skewed`` (a table skewed to one half, undecided),
       ``xcorr-mon_terms``

Eye-safety shot scheduler
-------------------------

The scheduler's plan was reviewed the same way, by a reviewer who read the requirements, the whole plan
and the specifications of the other two blocks. SR5, and R9 above, were found in the design after
release 1.2. Tests named ``sched-NAME`` run the scheduler's own
testbench and ``schain-NAME`` the chained testbench of all three blocks, each checked against the
reference models.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - SR1
     - ``kl_top`` frames are ``SHOTS_PER_FRAME`` consecutive strobes. One energy skip moves every later
       frame boundary by a position, and a record carries only its frame number, so software cannot
       place it. At ``kl_top``'s shortest frame a 2 kHz mirror sweeps over a third of the field, while
       a mirror slow enough for fine frames has tens of thousands of slots per period, too many for a
       table of positions.
     - high
     - Slots are computed from a table of segments (start phase, step, region, fire bit). A denied
       slot still gives its strobe with fire low. A run that ends mid-group is completed with fire-low
       strobes. A frame log gives each group's number, period count, first phase and counts.
     - ``schain-smoke`` and every chained run (each ``kl_top`` frame against the log entry of its
       number, with denials, a turnaround and a fault mid-group), ``schain-target-frames``,
       ``sched-completion``, ``sched-completion_overlap``
   * - SR2
     - Region cap 8 pulses and credit 8. Software writes cap 2, which takes effect at a rising edge
       with the credit still 8, and the region fires 8 pulses before the next refill.
     - high
     - Every credit is clipped to its cap at every edge, so a new cap clips it at the edge at which it
       takes effect.
     - ``sched-cap_lower`` (cap lowered while Locked, inside the energy-bound check of the plant's
       meter)
   * - SR3
     - ``SLOT_MIN`` of 768 cycles is 434 kHz. An event of shot *n* at 2,238 ns raw time or later
       reaches ``kl_xcorr`` after strobe *n* + 1 (TDC latency 22 cycles), is de-hopped with the wrong
       delay and counted in the wrong shot.
     - high
     - A floor of 834 cycles in hardware, and with coding on a software rule of the listen window
       plus the span plus the TDC and correlator latencies.
     - ``sched-slot_min_floor`` (``SLOT_MIN`` written below the floor), ``schain-far`` (far targets at
       the largest delay with slots at ``SLOT_MIN``, every far echo in its own shot and frame)
   * - SR4
     - 2 kHz mirror, 1,024 ns span. Near the centre a region passes in about 828 cycles, and one slot's
       landings spread over 341 cycles. A slot placed 100 cycles before a region edge lands in the next
       region in 21% of shots, and that region may have spent its credit.
     - high
     - A slot whose landing window reaches the next segment of another region needs credit in both and
       is charged to both.
     - ``sched-region_edges`` (slots near region edges at a 1,024 ns span, checked by the plant's meter
       at the true landing angle)
   * - SR5
     - A 10,000-cycle mirror with 2 cycles of crossing jitter, a segment of region 2 starting at phase
       0.95 after one of region 1, code delay 0. The tracker places the segment's first slot up to 6
       cycles before the true time of its phase, so about 40 of 120 pulses land in region 1, which
       the forward-only landing window neither asks nor charges, and region 1 receives about 45
       pulses over its cap plus refills.
     - high
     - The landing window also reaches back from the slot's edge by ``LANDING_LEAD``, against the
       edge of the segment's start, or of phase 0 for entry 0, whose segment before is the last one.
       A slot whose window meets the segments on both sides in two other regions is denied, and the
       specification asks for segments longer than the window.
     - ``sched-landing_lead`` (that mirror and table, and the look back from entry 0, checked by the
       plant's meter at the true landing angle), ``schain-smoke`` with code delays over the whole
       span
