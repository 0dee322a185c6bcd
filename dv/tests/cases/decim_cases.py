# =============================================================================
# decim_cases.py : capture and alignment at a decimated observation
# =============================================================================

from dataclasses import replace

import numpy as np

from tdpd_model import align, capture, obs
from tdpd_model.align import AlignConfig
from tdpd_model.obscase import ACCESS_CYCLES, ARM_LATENCY, ObsCase, settings

from .capture_cases import NOMINAL, base_config, check_delay, plan
from .common import Entry


# Each lag of the correlation sums W / R products, so the measured delay
# scatters more at R = 4 and 8. These bounds only keep the stimulus plan
# honest; the registers are compared with the model.
DELAY_TOLERANCE = {1: 3.0 / 64, 2: 5.0 / 64, 3: 10.0 / 64}


def decimated_config(length_k, r, **changes):
    return replace(base_config(length_k, **changes), decimation=r)


# -----------------------------------------------------------------------------
# Case with an isochronous observation stream
# -----------------------------------------------------------------------------
class DecimCase(ObsCase):
    """Captures whose observation file holds one beat every R edges.

    Each capture gets its own beat plan: the offset of its first beat
    before k_0, and edges relative to that beat where a due beat is left
    out or an extra beat is added. The beat phase changes only in the quiet
    stretch between segments, where no capture checks beats.
    """

    def __init__(self, name, seed, description):
        super().__init__(name, seed, description, obs_mode="file")
        self.obs_checks = True
        self.beat_plans = []
        self.anchors = []

    def add_capture(self, arm, r, length_k, offset, missing=(), extra=()):
        self.beat_plans.append(dict(arm=arm, r=r, length_k=length_k, offset=offset,
                                    missing=tuple(missing), extra=tuple(extra)))

    def build_streams(self, lines):
        super().build_streams(lines)
        full = self.obs_data.ravel()
        valid = np.zeros(lines, bool)
        beats = np.zeros((lines, 4), complex)
        bounds = self.switches[1:] + [lines]
        for index, entry in enumerate(self.beat_plans):
            lo = self.switches[index]
            hi = bounds[index]
            r = entry["r"]
            step = capture.rate(r)
            cfg = decimated_config(entry["length_k"], r)
            edge, _ = obs.trigger(self.streams, entry["arm"] + ARM_LATENCY[0], cfg)
            assert edge is not None, "capture %d does not trigger" % index
            start = capture.first_beat_edge(edge, cfg.loop_delay) - entry["offset"]
            self.anchors.append(start)
            mine, content = capture.adc_beats(full, r, start % step, lines)
            mine = mine.copy()
            for delta in entry["missing"]:
                mine[start + delta] = False
            for delta in entry["extra"]:
                k = start + delta
                mine[k] = True
                content[k] = capture.adc_beats(full, r, k % step, lines)[1][k]
            valid[lo:hi] = mine[lo:hi]
            beats[lo:hi] = content[lo:hi]
        self.obs_valid = valid
        self.obs_data = np.where(valid[:, None], beats, 0)
        self.streams = obs.EdgeStreams(self.valid, self.data, self.data, self.obs_valid,
                                       self.obs_data)

    def capture(self, index, expect_reason=obs.CAP_OK, read_words=True):
        """Arm capture `index` of the beat plan, with its result and buffer reads."""
        entry = self.beat_plans[index]
        r = entry["r"]
        result = self.arm(entry["arm"])
        assert result.reason == expect_reason, \
            "capture %d ends with %s" % (index, obs.CAP_REASONS[result.reason])
        if result.reason == obs.CAP_OK and r:
            assert result.first_edge == self.anchors[index], "the first beat is not the planned one"
        self.figures["capture %d plan" % index] = (
            "R %d offset %d n_0 %d E_obs %d" % (1 << r, entry["offset"], result.obs_first,
                                                 result.energy))
        if read_words and result.reason == obs.CAP_OK:
            length = result.length
            count = capture.sample_count(length, r)
            ends = set(range(0, 64)) | set(range(count - 16, min(count + 16, length)))
            self.read_buffers(sorted(ends | set(range(0, count, 7))), keys=("obs",))
            self.read_buffers(range(0, length, 29), keys=("u", "y"))
        return result


def new_case(name, seed, description):
    case = DecimCase(name, seed, description)
    case.read(0x00000, 0x54445044)
    return case


def schedule(case, captures, length_k, align_after=False, window=4096, delays=None):
    """Segments, one per capture; returns their arm lines."""
    paths = [settings(NOMINAL + (delays[i] if delays else 0.0)) for i in range(len(captures))]
    length = 1024 * length_k
    reads = 2 * length // 29 + length // 7 + 200
    arms, total = plan(case, paths, length, align_after=align_after, window=window,
                       extra=ACCESS_CYCLES * reads)
    for arm, (r, offset, missing, extra) in zip(arms, captures):
        case.add_capture(arm, r, length_k, offset, missing, extra)
    case.build_streams(total)
    case.start_streams()
    return arms


# -----------------------------------------------------------------------------
# Cases
# -----------------------------------------------------------------------------
def capture_rate(r, length_k):
    """A capture at R = 2^r at every offset of the first beat in its window."""
    def build(name, seed):
        rate = 1 << r
        case = new_case(name, seed, "captures at R = %d with the first beat at each edge of "
                        "its window" % rate)
        captures = [(r, offset, (), ()) for offset in range(rate)]
        schedule(case, captures, length_k)
        case.configure(cap=decimated_config(length_k, r))
        for index in range(rate):
            case.capture(index)
        case.end()
        return case
    return build


def first_beat_window(name, seed):
    case = new_case(name, seed, "first beat inside, before and after its window, and two "
                    "beats in it")
    captures = []
    expected = []
    for r in (1, 2, 3):
        rate = 1 << r
        for offset in range(rate):
            captures.append((r, offset, (), ()))
            expected.append(obs.CAP_OK)
        # The offsets below are of the beat left in place: one edge before
        # the window with none in it, one edge after it with none in it, and
        # a second beat at the last edge of the window.
        captures.append((r, rate, (rate,), ()))
        captures.append((r, -1, (-rate,), ()))
        captures.append((r, rate - 1, (), (rate - 1,)))
        expected.extend([obs.CAP_OBS_MISS] * 3)
    schedule(case, captures, 1)
    current = None
    for index, (r, offset, _, _) in enumerate(captures):
        if r != current:
            case.comment("R = %d" % (1 << r))
            case.configure(cap=decimated_config(1, r))
            current = r
        case.capture(index, expected[index], read_words=offset == 0)
    case.end()
    return case


def beat_miss(name, seed):
    r = 2
    words = 2048 // 4
    last = words
    captures = [
        (r, 1, (4 * 50,), ()),
        (r, 2, (), (4 * 50 - 1,)),
        (r, 3, (4 * 80,), (4 * 80 - 1,)),
        (r, 0, (last,), ()),
        (r, 1, (), (last + 1,)),
        (r, 2, (last + 4,), ()),
    ]
    expected = [obs.CAP_OBS_MISS] * 4 + [obs.CAP_OK] * 2
    case = new_case(name, seed, "missing, extra and early beats at R = 4 inside and just "
                    "after the written range")
    schedule(case, captures, 2)
    case.configure(cap=decimated_config(2, r))
    for index in range(len(captures)):
        case.capture(index, expected[index], read_words=expected[index] == obs.CAP_OK)
    case.end()
    return case


def align_rate(r, delays, length_k=8, window=4096, expect=None):
    def build(name, seed):
        case = new_case(name, seed, "alignment at R = %d at residual delays %s"
                        % (1 << r, ", ".join("%g" % d for d in delays)))
        captures = [(r, index % (1 << r), (), ()) for index in range(len(delays))]
        schedule(case, captures, length_k, align_after=True, window=window, delays=delays)
        case.configure(cap=decimated_config(length_k, r), align_cfg=AlignConfig(window=window))
        for index, delay in enumerate(delays):
            if index:
                case.path_switch(index)
            case.capture(index, read_words=False)
            result = case.align()
            if expect is None:
                check_delay(case, NOMINAL + delay, DELAY_TOLERANCE[r])
            else:
                assert result.reason == expect, align.ALIGN_REASONS[result.reason]
        case.end()
        return case
    return build


def obs_energy(name, seed):
    case = new_case(name, seed, "observation energy at R = 1 and R = 4, up to a 16K "
                    "capture at full scale")
    hot = settings(NOMINAL, gain=3.0)
    paths = [settings(NOMINAL), hot, settings(NOMINAL), hot]
    arms, total = plan(case, paths, 16384, align_after=False, rms_dbfs=-12.0,
                       extra=ACCESS_CYCLES * 6000)
    for arm, r in zip(arms, (0, 0, 2, 2)):
        case.add_capture(arm, r, 16, 2 if r else 0)
    case.build_streams(total)
    case.start_streams()
    for index, r in enumerate((0, 0, 2, 2)):
        if index in (0, 2):
            case.configure(cap=decimated_config(16, r))
        result = case.capture(index, read_words=index % 2 == 0)
        if index % 2:
            assert result.energy > (1 << 42) >> (2 * r), "the hot capture is not near full scale"
    case.end()
    return case


CASES = {
    "capture_decim_r2": Entry(capture_rate(1, 2), 2301, "capture at R = 2, every first-beat "
                              "offset"),
    "capture_decim_r4": Entry(capture_rate(2, 4), 2302, "capture at R = 4, every first-beat "
                              "offset"),
    "capture_decim_r8": Entry(capture_rate(3, 16), 2303, "capture at R = 8, every first-beat "
                              "offset"),
    "obs_first_beat_window": Entry(first_beat_window, 2304, "first beat in, before and after "
                                   "its window, R = 2, 4 and 8"),
    "obs_beat_miss": Entry(beat_miss, 2305, "missing and early beats at R = 4"),
    "align_decim_r2": Entry(align_rate(1, [-256.0, 3.0, 3.25, 256.0]), 2306,
                            "alignment at R = 2, lag limits and fractions"),
    "align_decim_r4": Entry(align_rate(2, [-256.0, 3.5, -17.75, 256.0]), 2307,
                            "alignment at R = 4, lag limits and fractions"),
    "align_decim_r8": Entry(align_rate(3, [-256.0, 0.0, 5.625, 256.0]), 2308,
                            "alignment at R = 8, lag limits and fractions"),
    "align_decim_edge": Entry(align_rate(2, [-257.0, 257.0], length_k=4, window=1024,
                                         expect=align.ALIGN_EDGE), 2309,
                              "lags of 257 fail at the edge at R = 4"),
    "capture_obs_energy": Entry(obs_energy, 2310, "observation energy at R = 1 and 4"),
}
