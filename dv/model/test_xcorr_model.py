#!/usr/bin/env python3
"""Self-tests of the kl_xcorr model on hand-worked cases; runs with or without pytest."""

import os
import sys
import tempfile

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import kl_model as km  # noqa: E402
import kl_xcorr_model as xm  # noqa: E402

RESET = (0, 7)
SPAN_256 = 8 << 4


def scene(strobes=(), events=(), writes=(), reads=(), resets=(RESET,), end=None):
    sc = xm.XScene()
    sc.resets = list(resets)
    sc.strobes = list(strobes)
    sc.events = list(events)
    sc.writes = [(*w, None) if len(w) == 4 else (*w, 0xF, None) for w in writes]
    sc.reads = [(e, a, 0, 0) for e, a in reads]
    last = max([e for e, *_ in list(strobes) + list(events) + list(writes) + list(reads)] + [0])
    sc.end = last + 10 if end is None else end
    return sc


def read_values(result):
    return {(edge, addr): (want, err) for edge, addr, want, err, _, _ in result.reads}


def even_parity(time):
    return bin(time).count("1") & 1


def table_writes(edge, values):
    return [(edge + i, 0x400 + 4 * i, v) for i, v in enumerate(values)]


# Code sequence

def test_worked_example():
    # table 17, 200, 5, span 256 ns, coding on: the port shows 17, a strobe at 100 fires 17 ns,
    # the index steps to 1 and the port shows 200 from edge 100 on
    writes = table_writes(10, [17, 200, 5]) + [(20, 0x000, SPAN_256 | 1)]
    sc = scene(strobes=[(100, 5)], events=[(104, 2, 8136, even_parity(8136))], writes=writes,
               reads=[(100, 0x004), (101, 0x004)])
    res = xm.run(sc)
    assert res.codes[100] == 17
    assert res.code_delay_at(100) == 17 and res.code_delay_at(101) == 200
    # 8,136 - 8 x 17 = 8,000, three edges later
    assert res.outs[107] == [(2, 8000, even_parity(8000))]
    assert res.strobes_out == [(103, 5)]
    reads = read_values(res)
    assert reads[(100, 0x004)] == (0 | 17 << 8, 0)
    assert reads[(101, 0x004)] == (1 | 200 << 8, 0)


def test_span_mask_and_clamp():
    st = xm.XState()
    st.code_en = 1
    st.table[0] = 0x3FF
    for span, delay in [(0, 0), (1, 1), (8, 255), (10, 1023), (11, 1023), (15, 1023)]:
        st.span = span
        assert st.next_delay == delay, span
    st.code_en = 0
    assert st.next_delay == 0


def test_index_steps_only_with_coding_on():
    writes = table_writes(10, [3, 4, 5]) + [(20, 0x000, SPAN_256)]
    sc = scene(strobes=[(30, 0), (40, 1), (50, 2), (60, 3)],
               writes=writes + [(45, 0x000, SPAN_256 | 1)], reads=[(44, 0x004), (70, 0x004)])
    res = xm.run(sc)
    assert [res.codes[e] for e in (30, 40, 50, 60)] == [0, 0, 3, 4]
    assert read_values(res)[(44, 0x004)] == (0, 0)
    assert read_values(res)[(70, 0x004)] == (2 | 5 << 8, 0)


def test_xr1_coding_switched_on_at_a_strobe():
    # the shot at the write's edge fires with 0 and is de-hopped with 0, and the index does
    # not step because CODE_EN was 0 before the edge
    writes = table_writes(10, [180, 7]) + [(50, 0x000, SPAN_256 | 1)]
    sc = scene(strobes=[(50, 1), (80, 2)],
               events=[(55, 0, 1000, even_parity(1000)), (85, 0, 2000, even_parity(2000))],
               writes=writes)
    res = xm.run(sc)
    assert res.codes[50] == 0 and res.codes[80] == 180
    assert res.code_delay_at(50) == 0 and res.code_delay_at(51) == 180
    assert res.code_delay_at(81) == 7
    assert res.outs[58] == [(0, 1000, even_parity(1000))]
    assert res.outs[88] == [(0, 2000 - 1440, even_parity(560))]


def test_xr1_coding_switched_off_at_a_strobe():
    writes = table_writes(10, [100, 50]) + [(20, 0x000, SPAN_256 | 1), (60, 0x000, SPAN_256)]
    sc = scene(strobes=[(40, 0), (60, 1), (90, 2)],
               events=[(61, 1, 1000, even_parity(1000)), (95, 1, 1000, even_parity(1000))],
               writes=writes, reads=[(100, 0x004)])
    res = xm.run(sc)
    # strobe at 60 fires 50 ns: the port value before the write's edge
    assert [res.codes[e] for e in (40, 60, 90)] == [100, 50, 0]
    assert res.outs[64] == [(1, 600, even_parity(600))]
    assert res.outs[98] == [(1, 1000, even_parity(1000))]
    # the strobe at 60 stepped the index to 2 because coding was on before the edge
    assert read_values(res)[(100, 0x004)] == (2, 0)


def test_xr1_lost_strobe_and_ids():
    # IDs skip, repeat and jump: the index moves one per strobe. A strobe that never reaches
    # kl_xcorr leaves its shot de-hopped with the previous delay.
    writes = table_writes(10, [10, 20, 30, 40]) + [(20, 0x000, SPAN_256 | 1)]
    strobes = [(100, 9), (200, 9), (300, 200)]
    events = [(250, 3, 4000, even_parity(4000)), (350, 3, 4000, even_parity(4000))]
    res = xm.run(scene(strobes=strobes, events=events, writes=writes))
    assert [res.codes[e] for e in (100, 200, 300)] == [10, 20, 30]
    assert res.outs[253] == [(3, 4000 - 160, even_parity(3840))]
    assert res.outs[353] == [(3, 4000 - 240, even_parity(3760))]
    assert res.strobes_out == [(103, 9), (203, 9), (303, 200)]


def test_event_in_the_strobe_cycle_takes_the_new_delay():
    writes = table_writes(10, [5, 9]) + [(20, 0x000, SPAN_256 | 1)]
    events = [(99, 0, 800, even_parity(800)), (100, 0, 800, even_parity(800))]
    res = xm.run(scene(strobes=[(50, 0), (100, 1)], events=events, writes=writes))
    assert res.outs[102] == [(0, 760, even_parity(760))]
    assert res.outs[103] == [(0, 728, even_parity(728))]


def test_table_write_to_shown_entry_at_strobe():
    # shot takes the old entry, port shows the new one only if the index still points at it
    writes = table_writes(10, [11, 22]) + [(20, 0x000, SPAN_256 | 1), (40, 0x400, 99),
                                           (60, 0x400, 77), (60, 0x000, SPAN_256 | 1 | 1 << 8)]
    res = xm.run(scene(strobes=[(40, 0), (60, 1)], writes=writes))
    # at 40 the index moves to 1, so the new entry 0 is not shown
    assert res.codes[40] == 11 and res.code_delay_at(41) == 22
    # at 60 the shot fires 22, SEQ_CLEAR sets the index to 0, which shows the entry written then
    assert res.codes[60] == 22 and res.code_delay_at(61) == 77


def test_table_write_to_shown_entry_between_strobes():
    writes = table_writes(10, [11, 22]) + [(20, 0x000, SPAN_256 | 1), (30, 0x400, 0x3FF)]
    res = xm.run(scene(strobes=[(40, 0)], writes=writes))
    assert res.code_delay_at(30) == 11 and res.code_delay_at(31) == 255
    assert res.codes[40] == 255


def test_seq_clear_with_strobe():
    writes = table_writes(10, [1, 2, 3]) + [(20, 0x000, SPAN_256 | 1),
                                          (50, 0x000, SPAN_256 | 1 | 1 << 8)]
    res = xm.run(scene(strobes=[(30, 0), (40, 1), (50, 2)], writes=writes,
                       reads=[(51, 0x004), (51, 0x000)]))
    assert [res.codes[e] for e in (30, 40, 50)] == [1, 2, 3]
    reads = read_values(res)
    assert reads[(51, 0x004)] == (1 << 8, 0)
    # SEQ_CLEAR and STAT_CLEAR read 0
    assert reads[(51, 0x000)] == (SPAN_256 | 1, 0)


# Event path

def test_parity_error_passes_untouched():
    writes = table_writes(10, [50]) + [(20, 0x000, SPAN_256 | 1)]
    bad = 8 * 10 + 1
    events = [(60, 5, bad, even_parity(bad) ^ 1), (61, 5, 400, even_parity(400))]
    res = xm.run(scene(strobes=[(50, 0)], events=events, writes=writes,
                       reads=[(70, 0x114), (70, 0x154), (70, 0x008)]))
    # 81 is below 8 x 50 but carries a parity error, so it is forwarded as it came
    assert res.outs[63] == [(5, bad, even_parity(bad) ^ 1)]
    assert res.outs[64] == [(5, 0, 0)]
    reads = read_values(res)
    assert reads[(70, 0x114)] == (2, 0)
    assert reads[(70, 0x154)] == (0, 0)
    assert reads[(70, 0x008)] == (0, 0)


def test_early_drop_and_timing():
    writes = table_writes(10, [50]) + [(20, 0x000, SPAN_256 | 1)]
    events = [(60, 7, 399, even_parity(399))]
    res = xm.run(scene(strobes=[(50, 0)], events=events, writes=writes,
                       reads=[(62, 0x15C), (63, 0x15C), (62, 0x008), (63, 0x008)]))
    assert 63 not in res.outs
    reads = read_values(res)
    # counted at 62, so a read ending at 62 does not see it and one at 63 does
    assert reads[(62, 0x15C)] == (0, 0) and reads[(63, 0x15C)] == (1, 0)
    assert reads[(62, 0x008)] == (0, 0) and reads[(63, 0x008)] == (xm.IRQ_EARLY, 0)


def test_shot_count_and_stat_clear():
    strobes = [(20, 0), (21, 1), (22, 2), (30, 3)]
    writes = [(32, 0x000, 1 << 9)]
    res = xm.run(scene(strobes=strobes, writes=writes,
                       reads=[(24, 0x014), (25, 0x014), (33, 0x014)]))
    reads = read_values(res)
    assert reads[(24, 0x014)] == (2, 0) and reads[(25, 0x014)] == (3, 0)
    # the clear and the count of the strobe at 30 meet at 32
    assert reads[(33, 0x014)] == (0, 0)


def test_counter_saturation():
    sc = scene(strobes=[(10 + i, i & 0xFF) for i in range(65536)],
               writes=[(20, 0x00C, 0xF)],
               reads=[(65536 + 10, 0x014), (65536 + 10, 0x008), (65536 + 11, 0x014),
                      (65536 + 11, 0x008), (65536 + 20, 0x014)])
    res = xm.run(sc)
    reads = read_values(res)
    # strobe k (from 0) is counted at edge 12 + k, so 65,535 are in after edge 65,546
    assert reads[(65536 + 10, 0x014)] == (65534, 0)
    assert reads[(65536 + 10, 0x008)] == (0, 0)
    assert reads[(65536 + 11, 0x014)] == (65535, 0)
    assert reads[(65536 + 11, 0x008)] == (xm.IRQ_SATURATION, 0)
    assert reads[(65536 + 20, 0x014)] == (65535, 0)
    assert res.irq_at(65536 + 11) == 1 and res.irq_at(65536 + 10) == 0


def test_w1c_and_new_event_at_one_edge():
    events = [(60, 0, 10, even_parity(10)), (100, 0, 10, even_parity(10))]
    writes = table_writes(10, [50]) + [(20, 0x000, SPAN_256 | 1), (80, 0x008, 0xF),
                                       (102, 0x008, 0xF)]
    res = xm.run(scene(strobes=[(50, 0)], events=events, writes=writes,
                       reads=[(81, 0x008), (103, 0x008)]))
    reads = read_values(res)
    assert reads[(81, 0x008)] == (0, 0)
    assert reads[(103, 0x008)] == (xm.IRQ_EARLY, 0)


def test_register_access_errors():
    writes = [(20, 0x004, 1), (21, 0x014, 1), (22, 0x01C, 1), (23, 0x104, 1),
              (24, 0x00C, 0xF, 0x7), (25, 0x800, 1), (26, 0x010, 0x02345678),
              (27, 0x403, 0xFFFF)]
    reads = [(30, 0x01C), (30, 0x034), (30, 0x180), (30, 0x0FC), (30, 0x00C), (30, 0x010),
             (30, 0x400), (30, 0x7FC), (30, 0x17C), (30, 0x013)]
    res = xm.run(scene(writes=writes, reads=reads))
    got = read_values(res)
    assert got[(30, 0x01C)][1] == 1 and got[(30, 0x034)][1] == 1
    assert got[(30, 0x180)][1] == 1 and got[(30, 0x0FC)][1] == 1
    assert got[(30, 0x00C)] == (0, 0)
    assert got[(30, 0x010)] == (0x02345678, 0)
    assert got[(30, 0x013)] == (0x02345678, 0)
    # a write to 0x403 lands in entry 0, masked to ten bits
    assert got[(30, 0x400)] == (0x3FF, 0)
    assert got[(30, 0x7FC)] == (0, 0) and got[(30, 0x17C)] == (0, 0)
    assert [xm.write_error(a, s) for a, s in [(0x004, 0xF), (0x00C, 0x7), (0x400, 0xF),
                                              (0x7FC, 0xF), (0x800, 0xF), (0x030, 0xF)]] == \
        [1, 1, 0, 0, 1, 1]


def test_irq_level():
    writes = table_writes(10, [50]) + [(20, 0x000, SPAN_256 | 1), (70, 0x00C, 0x8),
                                       (80, 0x00C, 0x0), (90, 0x00C, 0x8), (100, 0x008, 0x8)]
    res = xm.run(scene(strobes=[(50, 0)], events=[(60, 0, 10, even_parity(10))],
                       writes=writes))
    assert [res.irq_at(e) for e in (62, 63, 71, 80, 81, 91, 100, 101)] == \
        [0, 0, 1, 1, 0, 1, 1, 0]


# Reset

def test_reset_loses_the_pipeline():
    # reset at 50..51: events at 48 and 49 are lost, one at 47 is out at 50, strobes ignored
    writes = table_writes(10, [3, 6]) + [(20, 0x000, SPAN_256 | 1)]
    events = [(47, 0, 100, even_parity(100)), (48, 1, 100, even_parity(100)),
              (49, 2, 100, even_parity(100)), (50, 3, 100, even_parity(100)),
              (52, 4, 100, even_parity(100))]
    res = xm.run(scene(strobes=[(30, 0), (49, 1), (51, 2)], events=events, writes=writes,
                       resets=[RESET, (50, 51)], reads=[(60, 0x100 + 4 * k) for k in range(5)]
                       + [(60, 0x014), (60, 0x004)]))
    assert res.outs == {50: [(0, 76, even_parity(76))], 55: [(4, 100, even_parity(100))]}
    assert res.strobes_out == [(33, 0)]
    reads = read_values(res)
    assert [reads[(60, 0x100 + 4 * k)][0] for k in range(5)] == [0, 0, 0, 0, 1]
    assert reads[(60, 0x014)] == (0, 0)
    # the table, CTRL and the shot delay are cleared
    assert reads[(60, 0x004)] == (0, 0)
    assert res.codes[49] == 6 and res.codes[51] == 0
    assert res.code_delay_at(51) == 0


# Monitor

def monitor_writes(window, span=8, k=0x40, minimum=96, code=0):
    return [(13, 0x010, window | k << 8 | minimum << 16), (14, 0x000, span << 4 | 2 | code)]


def test_bins_sets_and_recip():
    assert [xm.mon_bins(span) for span in range(16)] == [129] * 5 + [130, 132, 136, 144, 160] + \
        [192] * 6
    assert xm.RECIP == [-(-(1 << 27) // xm.mon_bins(span)) for span in range(11)]
    assert [xm.shot_set(d, s) for d, s in [(127, 8), (128, 8), (1023, 0), (1, 1), (0x200, 11),
                                           (0x1FF, 10), (0x3FF, 9), (0x0FF, 9)]] == \
        [0, 1, 0, 1, 1, 0, 1, 0]


def test_mean_is_the_floor_of_the_average():
    for span in range(11):
        nbins = xm.mon_bins(span)
        for total in range(0, 192 * 4095 + 1):
            assert xm.mean_of(total, span) == total // nbins, (span, total)
    assert xm.mean_of(466, 8) == 3


def test_worked_example():
    # 64 shots, 40 in set A and 24 in set B, K 4.0, MIN 96: minima 2 in 143 bins, 180 in bin 37
    hist_a = [2] * 144 + [0] * 48
    hist_b = [7] * 144 + [0] * 48
    hist_a[37] = 180
    hist_b[37] = 300
    values = xm.window_result(hist_a, hist_b, 40, 24, 64, 8, 64, 96)
    assert values == {"peak": 180, "bin": 37, "mean": 3, "excess": 177, "undecided": 0,
                      "flag": 1}


def test_flag_terms():
    # EXCESS must be above MIN, strictly
    assert xm.decide(99, 3, 32, 32, 64, 0, 96) == (96, 0, 0)
    assert xm.decide(100, 3, 32, 32, 64, 0, 96) == (97, 0, 1)
    # 256 x 16^2 = 64^2 x 16: the root term fails at equality and passes one count above
    assert xm.decide(32, 16, 32, 32, 64, 64, 0) == (16, 0, 0)
    assert xm.decide(33, 16, 32, 32, 64, 64, 0) == (17, 0, 1)
    # root term failing alone while EXCESS is above MIN, and MIN failing alone
    assert xm.decide(140, 100, 32, 32, 64, 64, 10) == (40, 0, 0)
    assert xm.decide(140, 0, 32, 32, 64, 64, 200) == (140, 0, 0)
    # a peak at or below the mean gives EXCESS 0
    assert xm.decide(5, 5, 32, 32, 64, 0, 0) == (0, 0, 0)
    assert xm.decide(5, 9, 32, 32, 64, 0, 0) == (0, 0, 0)
    # a quarter of the window in the smaller set is decided, one shot less is not
    assert xm.decide(4000, 0, 16, 48, 64, 0, 0) == (4000, 0, 1)
    assert xm.decide(4000, 0, 15, 49, 64, 0, 0) == (4000, 1, 0)
    assert xm.decide(4000, 0, 1, 0, 1, 0, 0) == (4000, 1, 0)
    assert xm.decide(4000, 0, 1, 2, 3, 0, 0) == (4000, 0, 1)
    # the largest values: 256 x 4,095^2 against 255^2 x 4,095
    assert xm.decide(4095, 0, 1, 1, 2, 255, 4094) == (4095, 0, 1)
    assert xm.decide(4095, 4094, 1, 1, 2, 255, 0) == (1, 0, 0)


def test_peak_bin_and_bins_past_nbins():
    hist = [0] * xm.MON_BINS
    assert xm.window_result(hist, hist, 1, 1, 2, 8, 0, 0)["bin"] == 0
    hist_a = [0] * xm.MON_BINS
    hist_b = [0] * xm.MON_BINS
    for index, a, b in [(3, 5, 9), (10, 6, 5), (20, 7, 7), (150, 100, 100), (191, 50, 60)]:
        hist_a[index] = a
        hist_b[index] = b
    # the lowest of the bins that reach the peak, and nothing from bin NBINS on
    assert xm.window_result(hist_a, hist_b, 1, 1, 2, 8, 0, 0)["peak"] == 7
    assert xm.window_result(hist_a, hist_b, 1, 1, 2, 8, 0, 0)["bin"] == 20
    hist_b[20] = 5
    values = xm.window_result(hist_a, hist_b, 1, 1, 2, 8, 0, 0)
    assert (values["peak"], values["bin"], values["mean"]) == (5, 3, 0)
    values = xm.window_result(hist_a, hist_b, 1, 1, 2, 10, 0, 0)
    assert (values["peak"], values["bin"], values["mean"]) == (100, 150, 0)
    assert xm.window_result(hist_a, hist_b, 1, 1, 2, 15, 0, 0)["mean"] == (5 + 5 + 5 + 100 + 50) // 192


def test_window_boundaries_and_latch_edge():
    # WINDOW 2, coding off so every shot is in set A. Strobes at 20 and 30 form the first window,
    # 40 ends it and opens the second, and the first is latched at 40 + 13
    strobes = [(20, 0), (30, 1), (40, 2), (50, 3), (60, 4)]
    events = [(20, 0, 1000, even_parity(1000)), (39, 1, 3000, even_parity(3000)),
              (40, 2, 5000, even_parity(5000))]
    reads = [(53, 0x028), (54, 0x028), (54, 0x018), (54, 0x008), (54, 0x030), (54, 0x004),
             (54, 0x020)]
    res = xm.run(scene(strobes=strobes, events=events, writes=monitor_writes(2), reads=reads))
    first = res.windows[0]
    assert (first["open_edge"], first["end_edge"], first["latch_edge"]) == (22, 42, 53)
    assert first["hist_a"][1000 >> 7] == 1 and first["hist_a"][3000 >> 7] == 1
    assert first["total_a"] == 2 and first["total_b"] == 0 and sum(first["hist_b"]) == 0
    got = read_values(res)
    assert got[(53, 0x028)] == (0, 0)
    assert got[(54, 0x028)] == (2, 0)
    assert got[(54, 0x018)] == (1, 0)
    assert got[(54, 0x008)] == (xm.IRQ_WINDOW | xm.IRQ_UNDECIDED, 0)
    assert got[(54, 0x030)] == (2, 0)
    assert got[(54, 0x004)] == (1 << 20 | 1 << 22, 0)
    assert got[(54, 0x020)] == (0, 0)
    assert res.windows[1]["total_a"] == 1 and res.windows[1]["hist_a"][5000 >> 7] == 1


def test_shot_sets_follow_the_delay():
    # span 256 ns: delays 127, 0 and 5 in set A, 128, 255 and 200 in set B
    delays = [127, 128, 0, 255, 200, 5]
    writes = table_writes(15, delays) + monitor_writes(6, minimum=0, code=1)
    strobes = [(30 + 10 * k, k) for k in range(7)]
    events = [(35 + 10 * k, 3, 8 * (d + 100), even_parity(8 * (d + 100)))
              for k, d in enumerate(delays)]
    res = xm.run(scene(strobes=strobes, events=events, writes=writes,
                       reads=[(30 + 60 + 14, 0x030), (104, 0x020), (104, 0x024), (104, 0x004)]))
    win = res.windows[0]
    assert (win["shots_a"], win["shots_b"]) == (3, 3)
    assert [i for i, v in enumerate(win["hist_a"]) if v] == [6, 14]
    assert win["hist_a"][6] == 2
    assert [i for i, v in enumerate(win["hist_b"]) if v] == [14, 18, 22]
    got = read_values(res)
    assert got[(104, 0x030)] == (3 | 3 << 16, 0)
    assert got[(104, 0x020)] == (1 | 14 << 16, 0)
    assert got[(104, 0x024)] == (0 | 1 << 16, 0)
    assert got[(104, 0x004)][0] >> 21 & 3 == 1


def test_shot_set_takes_the_span_before_the_strobe():
    # the strobe at 40 meets a write of SPAN 7: it fires entry 1, 128, masked by span 8, so it
    # is in set B by bit 7. The next shot fires entry 2, 0xC0 masked to 64, in set B by bit 6,
    # and the one after it entry 3, 0, in set A.
    writes = table_writes(15, [128, 128, 0xC0]) + monitor_writes(2, code=1) + \
        [(40, 0x000, 7 << 4 | 3)]
    res = xm.run(scene(strobes=[(30, 0), (40, 1), (50, 2), (60, 3), (70, 4)], writes=writes))
    assert [res.codes[e] for e in (30, 40, 50, 60)] == [128, 128, 64, 0]
    assert (res.windows[0]["shots_a"], res.windows[0]["shots_b"]) == (0, 2)
    assert (res.windows[1]["shots_a"], res.windows[1]["shots_b"]) == (1, 1)


def test_every_event_counts():
    # delay 100 ns, set A. All 16 lanes into one bin at one edge add 16. An early event and one
    # with a parity error count, a bin from NBINS on does not.
    writes = table_writes(15, [100]) + monitor_writes(1, code=1)
    events = [(35, lane, 2000, even_parity(2000)) for lane in range(16)]
    events += [(36, 0, 5, even_parity(5)), (36, 1, 18431, even_parity(18431) ^ 1),
               (36, 2, 18432, even_parity(18432)), (36, 3, 32767, even_parity(32767)),
               (37, 4, 18304, even_parity(18304))]
    res = xm.run(scene(strobes=[(30, 0), (40, 1)], events=events, writes=writes))
    win = res.windows[0]
    assert win["hist_a"][2000 >> 7] == 16
    assert win["hist_a"][0] == 1 and win["hist_a"][143] == 2
    assert win["total_a"] == 19 and sum(win["hist_b"]) == 0
    assert res.counts["early"] == 1 and res.counts["parity"] == 1


def test_bin_saturates_and_total_goes_on():
    # 260 edges of all 16 lanes in bin 20 of set A: the bin stops at 4,095, TOTAL_A reads 4,160.
    # Set B gets 4,095 exactly in 4,095 events on one lane.
    writes = table_writes(15, [0, 128]) + monitor_writes(2, code=1)
    stamp = 20 * 128 + 1100
    events = [(100 + c, lane, stamp, even_parity(stamp)) for c in range(260) for lane in range(16)]
    events += [(500 + c, 7, stamp, even_parity(stamp)) for c in range(4095)]
    strobes = [(90, 0), (495, 1), (5000, 2)]
    res = xm.run(scene(strobes=strobes, events=events, writes=writes,
                       reads=[(5014, 0x020), (5014, 0x024), (5014, 0x028), (5014, 0x02C)]))
    win = res.windows[0]
    assert win["hist_a"][(stamp >> 7)] == 4095 and win["total_a"] == 4160
    assert win["hist_b"][(stamp >> 7)] == 4095 and win["total_b"] == 4095
    got = read_values(res)
    assert got[(5014, 0x020)] == (4095 | (stamp >> 7) << 16, 0)
    # 4,095 / 144 = 28.4
    assert got[(5014, 0x024)] == (28 | (4095 - 28) << 16, 0)
    assert got[(5014, 0x028)] == (4160, 0) and got[(5014, 0x02C)] == (4095, 0)


def test_flag_latches_and_counts():
    # 64 shots of a spread table, an uncoded source on four lanes at raw time 1,500 ns in every
    # shot and our echo at 500 ns on two lanes: only the source's bin is high in both sets
    delays = [(k * 37) % 256 for k in range(64)]
    writes = table_writes(8, delays) + [(72, 0x010, 64 | 0x40 << 8 | 32 << 16),
                                        (73, 0x000, SPAN_256 | 3), (74, 0x00C, 0x1F)]
    strobes = []
    events = []
    hist = [[0] * 144, [0] * 144]
    for shot in range(65):
        edge = 100 + 40 * shot
        strobes.append((edge, shot))
        if shot == 64:
            break
        group = delays[shot] >> 7
        for lane in range(4):
            events.append((edge + 5, lane, 12000, even_parity(12000)))
            hist[group][12000 >> 7] += 1
        echo = 8 * (delays[shot] + 500)
        for lane in (8, 9):
            events.append((edge + 6, lane, echo, even_parity(echo)))
            hist[group][echo >> 7] += 1
    shots_b = sum(d >> 7 for d in delays)
    minima = [min(a, b) for a, b in zip(*hist)]
    mean = sum(minima) // 144
    latch = 100 + 40 * 64 + 13
    reads = [(latch, 0x018), (latch + 1, 0x018), (latch + 1, 0x008), (latch + 1, 0x004),
             (latch + 1, 0x020), (latch + 1, 0x024), (latch + 1, 0x030)]
    res = xm.run(scene(strobes=strobes, events=events, writes=writes, reads=reads))
    win = res.windows[0]
    assert (win["shots_a"], win["shots_b"]) == (64 - shots_b, shots_b)
    assert win["peak"] == 4 * min(shots_b, 64 - shots_b) == max(minima)
    assert win["bin"] == 12000 >> 7 and win["mean"] == mean and win["flag"] == 1
    got = read_values(res)
    assert got[(latch, 0x018)] == (0, 0)
    assert got[(latch + 1, 0x018)] == (1 | 1 << 16, 0)
    assert got[(latch + 1, 0x008)] == (xm.IRQ_WINDOW | xm.IRQ_INTERFERENCE, 0)
    assert got[(latch + 1, 0x004)][0] >> 20 & 7 == 3
    assert got[(latch + 1, 0x020)] == (win["peak"] | (12000 >> 7) << 16, 0)
    assert got[(latch + 1, 0x024)] == (mean | (win["peak"] - mean) << 16, 0)
    assert got[(latch + 1, 0x030)] == ((64 - shots_b) | shots_b << 16, 0)
    assert res.irq_at(latch) == 0 and res.irq_at(latch + 1) == 1


def test_windows_at_consecutive_edges():
    # WINDOW 1 and a strobe on every edge: window k holds k + 1 events and is latched at 34 + k
    strobes = [(20 + k, k) for k in range(7)]
    events = [(20 + k, lane, 128 * k + 5, even_parity(128 * k + 5))
              for k in range(6) for lane in range(k + 1)]
    reads = [(34 + k, 0x028) for k in range(7)] + [(40, 0x018)]
    res = xm.run(scene(strobes=strobes, events=events, writes=monitor_writes(1), reads=reads))
    got = read_values(res)
    assert [got[(34 + k, 0x028)][0] for k in range(7)] == [0, 1, 2, 3, 4, 5, 6]
    assert got[(40, 0x018)] == (6, 0)
    assert [w["latch_edge"] for w in res.windows] == [34 + k for k in range(6)]


def test_window_zero_acts_as_one_and_status_open():
    strobes = [(20, 0), (21, 1), (22, 2)]
    res = xm.run(scene(strobes=strobes, writes=monitor_writes(0),
                       reads=[(22, 0x004), (23, 0x004)]))
    assert [w["end_edge"] for w in res.windows] == [23, 24]
    reads = read_values(res)
    assert reads[(22, 0x004)][0] >> 20 & 1 == 0
    assert reads[(23, 0x004)][0] >> 20 & 1 == 1


def test_mon_en_cleared_abandons_window():
    strobes = [(20, 0), (30, 1), (40, 2), (50, 3)]
    writes = monitor_writes(2) + [(33, 0x000, SPAN_256)]
    res = xm.run(scene(strobes=strobes, writes=writes,
                       reads=[(34, 0x004), (35, 0x004), (60, 0x018)]))
    assert res.windows == []
    reads = read_values(res)
    assert reads[(34, 0x004)][0] >> 20 & 1 == 1
    assert reads[(35, 0x004)][0] >> 20 & 1 == 0
    assert reads[(60, 0x018)] == (0, 0)


def test_mon_en_cleared_around_the_window_end():
    # the strobe at 30 ends the window at its monitor edge 32. MON_EN cleared at 31 abandons the
    # window, cleared at 32 it is still latched at 43
    for clear, ended in ((31, 0), (32, 1)):
        strobes = [(20, 0), (30, 1)]
        writes = monitor_writes(1) + [(clear, 0x000, SPAN_256)]
        res = xm.run(scene(strobes=strobes, writes=writes, reads=[(43, 0x018), (44, 0x018)]))
        got = read_values(res)
        assert len(res.windows) == ended
        assert got[(43, 0x018)] == (0, 0) and got[(44, 0x018)] == (ended, 0)


def test_settings_taken_at_the_ending_monitor_edge():
    # one event of one lane in bin 20 of both sets makes PEAK 1, MEAN 0, so the flag follows
    # MIN 0 or 1: MIN written at s + 1 applies to the window ended at s, at s + 2 it does not
    for at, flag in ((41, 1), (42, 0)):
        writes = table_writes(15, [0, 128]) + monitor_writes(2, minimum=1, code=1) + \
            [(at, 0x010, 2 | 0x40 << 8)]
        events = [(22, 0, 2600, even_parity(2600)), (32, 0, 2600, even_parity(2600))]
        res = xm.run(scene(strobes=[(20, 0), (30, 1), (40, 2)], events=events, writes=writes))
        assert res.windows[0]["flag"] == flag
        assert res.windows[0]["min"] == 1 - flag


def test_span_lowered_during_a_window():
    # SPAN 10: entry 0 (delay 0) is set A, entry 1 (512) set B. Two events in bin 150 of each set
    # and one in bin 20. SPAN 8 written at 38 drops bin 150 from the result, and an event in bin
    # 150 sampled at 39 is not counted.
    writes = table_writes(15, [0, 512]) + monitor_writes(2, span=10, code=1) + \
        [(38, 0x000, 8 << 4 | 3)]
    events = [(22, lane, 19200, even_parity(19200)) for lane in (0, 1)]
    events += [(32, lane, 19200, even_parity(19200)) for lane in (0, 1)]
    events += [(23, 0, 2600, even_parity(2600)), (33, 0, 2600, even_parity(2600)),
               (39, 5, 19200, even_parity(19200))]
    res = xm.run(scene(strobes=[(20, 0), (30, 1), (40, 2)], events=events, writes=writes))
    win = res.windows[0]
    assert (win["shots_a"], win["shots_b"]) == (1, 1)
    assert win["hist_a"][150] == 2 and win["hist_b"][150] == 2 and win["total_b"] == 3
    assert (win["peak"], win["bin"], win["span"]) == (1, 20, 8)


def test_window_length_change_mid_window():
    strobes = [(20 + 10 * k, k) for k in range(8)]
    writes = monitor_writes(3) + [(35, 0x010, 2 | 0x20 << 8 | 32 << 16)]
    res = xm.run(scene(strobes=strobes, writes=writes))
    # first window keeps 3 shots, the next one takes 2
    assert [(w["open_edge"], w["end_edge"], w["shots"]) for w in res.windows] == \
        [(22, 52, 3), (52, 72, 2), (72, 92, 2)]


def test_mon_cfg_fields_and_reset():
    writes = [(20, 0x010, 0xFFFFFFFF), (21, 0x00C, 0xFFFFFFFF)]
    events = [(31, 0, 2600, even_parity(2600))]
    res = xm.run(scene(strobes=[(30, 0), (40, 1)], events=events,
                       writes=writes + [(23, 0x010, 1), (25, 0x000, SPAN_256 | 2)],
                       resets=[RESET, (70, 71)],
                       reads=[(10, 0x010), (22, 0x010), (22, 0x00C), (60, 0x028), (73, 0x028),
                              (73, 0x010), (73, 0x004)]))
    got = read_values(res)
    assert got[(10, 0x010)] == (xm.MON_CFG_RESET, 0) and xm.MON_CFG_RESET == 64 | 64 << 8 | 96 << 16
    assert got[(22, 0x010)] == (0x0FFFFFFF, 0)
    assert got[(22, 0x00C)] == (0x1F, 0)
    assert got[(60, 0x028)] == (1, 0)
    assert got[(73, 0x028)] == (0, 0) and got[(73, 0x010)] == (xm.MON_CFG_RESET, 0)
    assert got[(73, 0x004)] == (0, 0)


# Scene files

def write_scene(text):
    handle = tempfile.NamedTemporaryFile("w", suffix=".scene", delete=False)
    handle.write(text)
    handle.close()
    return handle.name


def test_parse_check_and_derive():
    text = "\n".join([
        "build 1 1 1", "seed 3", "test chain", "reset 0 7", "xreset 0 7",
        "apb 20 040 00000040", "interferer same 1.0",
        "xapb 10 400 00000011 f 0", "xapb 11 000 00000081", "xapb 30 004 00000000 f 1",
        "strobe 100 4", "xcode 100 17", "event 104 2 8136 0", "event 104 3 8 1",
        "object 0 2 hard 1000.0 2.0",
        "xout 107 2 8000 0", "xstrobe 103 4", "xread 120 004 00000001 0",
        "xdelay 9 0", "xdelay 12 17", "xdelay 101 0", "xirq 9 0", "end 200", ""])
    path = write_scene(text)
    sc = xm.parse(path)
    assert sc.other_kinds == {"interferer": 1}
    res = xm.run(sc)
    assert xm.check(sc, res) == []
    out = path + ".top"
    xm.derive_top_scene(path, out)
    top = km.parse_scene(out)
    assert top.strobes == [(103, 4)]
    assert top.events == [(107, 2, 8000, 0)]
    assert top.apb == [(20, 0x040, 0x40)] and top.end == 200 and top.seed == 3
    assert top.objects == [(0, 2, "hard", 1000.0, 2.0)]

    # each kind of departure is found
    bad = text.replace("xout 107 2 8000 0", "xout 107 2 8001 1").replace(
        "xcode 100 17", "xcode 100 16").replace("xread 120 004 00000001 0",
                                                "xread 120 004 0000c801 1")
    bad = bad.replace("xdelay 101 0", "xdelay 102 200")
    found = xm.check(xm.parse(write_scene(bad)))
    assert len(found) == 5, found
    missing = text.replace("xstrobe 103 4\n", "")
    assert any("xstrobe" in t for t in xm.check(xm.parse(write_scene(missing))))
    no_code = text.replace("xcode 100 17\n", "")
    assert xm.check(xm.parse(write_scene(no_code))) == [
        "no xcode line for the strobes of the scene"]


def main():
    tests = [(name, obj) for name, obj in sorted(globals().items())
             if name.startswith("test_") and callable(obj)]
    failed = 0
    for name, test in tests:
        try:
            test()
            print(f"PASS {name}")
        except Exception as err:  # noqa: BLE001
            failed += 1
            print(f"FAIL {name}: {type(err).__name__}: {err}")
    print(f"{len(tests) - failed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
