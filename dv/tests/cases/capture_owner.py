# =============================================================================
# capture_owner.py : firmware arms against the supervisor's captures
# =============================================================================

from tdpd_model import capture, obs, regmap, supervisor
from tdpd_model.obscase import CAP_STATUS_MASK, settings

from .capture_cases import NOMINAL, base_config, new_case, segment_lines
from .common import Entry

PATH_DELAY = NOMINAL + 3.25
LENGTH_K = 1
LENGTH = 1024 * LENGTH_K
QUIET = 600
START_AHEAD = 300
# Edges from a command to the supervisor's arm, bounded generously
ARM_LATENCY = (2, 40)
# Lines of a firmware capture from its arm to its done, with a margin
CAPTURE_SPAN = 500
# A signal that ends with the capture's last written group, so that an arm
# after its done waits for the next signal
SHORT_LINES = 336
# Back-to-back refused arms after a pass ends. Each takes four edges, and the
# supervisor arms again within 20 edges of the end.
TRAIN_WRITES = 12

CAP_IDLE_DONE = regmap.CAP_STATUS_DONE | regmap.CAP_STATUS_TRIGGERED
STATE_MASK = regmap.SUP_STATUS_STATE_MASK
RUNNING = regmap.SUP_STATUS_RUNNING
BEST_KNOWN = regmap.SUP_STATUS_BEST_KNOWN
BASELINE = regmap.SUP_STATUS_BASELINE
FLOOR = regmap.SUP_OBS_POWER_FLOOR_RESET


def state(code):
    return code << regmap.SUP_STATUS_STATE_SHIFT


def register_word(value):
    return value & 0xFFFFFFFF


def supervisor_nmse(case):
    """Evaluate pass of the supervisor over the model buffers, and its NMSE word."""
    result = case.last_capture
    reason, usable = supervisor.capture_verdict(False, result.overrange, result.energy, FLOOR,
                                                result.length, result.decimation)
    assert usable, "the supervisor's capture freezes with reason %d" % reason
    aligned = case.evaluate(result.length, case.align_active)
    assert not aligned.fail, "the supervisor's evaluate pass fails"
    nmse = supervisor.nmse_word(aligned.err_energy, aligned.ref_energy)
    case.figures["nmse %d" % len(case.figures)] = "%d (%.2f dB)" % (nmse, nmse / 256)
    return aligned, nmse


def expect_measured(case, nmse, best, cycles):
    """NMSE registers and the supervisor's state while its next capture waits for a signal."""
    case.read(regmap.SUP_SYSTEM_NMSE, register_word(nmse))
    case.read(regmap.SUP_BEST_NMSE, register_word(best))
    status = regmap.BANK_STATUS_VERIFIED | regmap.BANK_STATUS_NMSE_KNOWN
    case.read(regmap.BANK_STATUS, ((best & 0xFFFF) << 16) | status)
    case.read(regmap.SUP_STATUS, RUNNING | BEST_KNOWN | state(regmap.SUP_STATE_CAPTURE))
    case.read(regmap.SUP_CYCLES, cycles)
    case.read(regmap.SUP_FREEZES, 0)
    case.read(regmap.CAP_STATUS, regmap.CAP_STATUS_BUSY, CAP_STATUS_MASK)


def refused_arm(case):
    case.write_err(regmap.CAP_CONTROL, regmap.CAP_CONTROL_ARM)


def stop_adaptation(case):
    case.write(regmap.COMMAND, regmap.COMMAND_STOP)
    case.poll(regmap.SUP_STATUS, state(regmap.SUP_STATE_STOPPED), STATE_MASK | RUNNING, 2000)
    case.running = False
    case.write(regmap.IRQ_STATUS3, regmap.IRQ_CAP_DONE | regmap.IRQ_CAP_ABORT)


# -----------------------------------------------------------------------------
# Cases
# -----------------------------------------------------------------------------
def arm_in_evaluate(name, seed):
    """A firmware arm while the supervisor's evaluate pass reads the buffers.

    The transmit input stays active for a capture that the arm would start,
    and goes quiet before the pass ends, so that the supervisor's next
    capture waits while the results are read.
    """
    case = new_case(name, seed, "firmware arm refused during a frozen-mode evaluate pass")
    first = case.signal(1200, 1200, settings(PATH_DELAY))
    after = first.start + first.lines + case.align_budget(LENGTH) + 2000
    second = case.signal(after, segment_lines(LENGTH), settings(NOMINAL))
    case.build_streams(second.start + second.lines + 2000)
    case.start_streams()
    case.configure(cap=base_config(LENGTH_K))

    case.comment("start in frozen mode ahead of the signal")
    start = first.start - START_AHEAD
    case.at(start)
    case.write(regmap.COMMAND, regmap.COMMAND_START)
    case.running = True
    result = case.supervised_capture(list(range(start + ARM_LATENCY[0], start + ARM_LATENCY[1])))
    aligned, nmse = supervisor_nmse(case)

    case.comment("firmware arm 100 edges after the capture's done, in the evaluate pass")
    arm = result.end_edge + 100
    assert arm + CAPTURE_SPAN < first.start + first.lines, "the signal ends before a capture would"
    case.at(arm)
    refused_arm(case)
    case.read(regmap.CAP_STATUS, CAP_IDLE_DONE, CAP_STATUS_MASK)
    case.read(regmap.SUP_STATUS, RUNNING | state(regmap.SUP_STATE_EVALUATE), RUNNING | STATE_MASK)
    case.read(regmap.ALIGN_STATUS, regmap.ALIGN_STATUS_BUSY, regmap.ALIGN_STATUS_BUSY)
    case.at(arm + CAPTURE_SPAN)
    case.read(regmap.CAP_STATUS, CAP_IDLE_DONE, CAP_STATUS_MASK)

    case.comment("baseline of the supervisor's own capture")
    case.poll(regmap.SUP_CYCLES, 2, 0xFFFFFFFF, case.align_budget(LENGTH))
    expect_measured(case, nmse, nmse, 2)
    case.read_align(aligned, LENGTH, manual=False)

    case.comment("stopped in frozen mode, a firmware capture is taken and read back")
    stop_adaptation(case)
    case.arm(second.start - START_AHEAD)
    case.read_buffers(range(LENGTH))
    case.end()
    return case


def arm_at_rearm(name, seed):
    """Firmware arms around the supervisor's own arms, and a firmware capture met by a start.

    A firmware capture that is busy when adaptation starts ends first, and
    the supervisor arms once the unit is idle. After each evaluate pass a
    train of arms, written once the pass reads as ended and shifted by one
    more edge at each pass, meets the supervisor's next arm.
    """
    case = new_case(name, seed, "firmware arms around the supervisor's arms and a start")
    path = settings(PATH_DELAY)
    start = 1200
    firmware = case.signal(start, SHORT_LINES, path)
    passes = []
    start += SHORT_LINES + QUIET
    for _ in range(4):
        passes.append(case.signal(start, SHORT_LINES, path))
        start += SHORT_LINES + case.align_budget(LENGTH) + 2000
    case.build_streams(start)
    case.start_streams()
    case.configure(cap=base_config(LENGTH_K))

    case.comment("firmware capture armed while stopped, then a start while it waits")
    arm = firmware.start - START_AHEAD
    case.at(arm)
    assert capture.firmware_arm_taken(False, case.running, case.sup_mode)
    case.write(regmap.CAP_CONTROL, regmap.CAP_CONTROL_ARM)
    arms = list(range(arm + ARM_LATENCY[0], arm + ARM_LATENCY[1]))
    assert obs.trigger_is_robust(case.streams, arms, case.cap_active)
    own = capture.capture(case.streams, arms[0], case.cap_active)
    assert own.reason == obs.CAP_OK
    case.read(regmap.CAP_STATUS, regmap.CAP_STATUS_BUSY | regmap.CAP_STATUS_MANUAL, CAP_STATUS_MASK)
    case.write(regmap.COMMAND, regmap.COMMAND_START)
    case.running = True
    case.read(regmap.SUP_STATUS, RUNNING | BASELINE | state(regmap.SUP_STATE_ARM))
    case.read(regmap.SUP_CYCLES, 0)
    refused_arm(case)
    case.read(regmap.CAP_STATUS, regmap.CAP_STATUS_BUSY | regmap.CAP_STATUS_MANUAL, CAP_STATUS_MASK)

    case.comment("the firmware capture ends, and the supervisor arms in the quiet stretch")
    case.at(own.end_edge + 50)
    case.read(regmap.IRQ_STATUS3, regmap.IRQ_CAP_DONE, regmap.IRQ_CAP_DONE | regmap.IRQ_CAP_ABORT)
    case.read(regmap.SUP_CYCLES, 1)
    case.read(regmap.CAP_STATUS, regmap.CAP_STATUS_BUSY, CAP_STATUS_MASK)
    case.read(regmap.SUP_STATUS, RUNNING | BASELINE | state(regmap.SUP_STATE_CAPTURE))
    case.write(regmap.IRQ_STATUS3, regmap.IRQ_CAP_DONE | regmap.IRQ_CAP_ABORT)
    rearm = own.end_edge - 1

    best = None
    for index, segment in enumerate(passes):
        case.comment("capture cycle %d, arms from the end of its pass, %d edges late"
                     % (index + 1, index))
        result = case.supervised_capture([rearm, (rearm + segment.start) // 2, segment.start - 100])
        aligned, nmse = supervisor_nmse(case)
        best = nmse if best is None else best
        case.at(result.end_edge + 100)
        case.poll(regmap.ALIGN_STATUS, 0, regmap.ALIGN_STATUS_BUSY, case.align_budget(LENGTH))
        if index:
            case.wait(index)
        for _ in range(TRAIN_WRITES):
            refused_arm(case)
        case.poll(regmap.SUP_CYCLES, index + 2, 0xFFFFFFFF, 1000)
        expect_measured(case, nmse, best, index + 2)
        case.read_align(aligned, LENGTH, manual=False)
        rearm = result.end_edge

    case.comment("stopped with no freeze")
    stop_adaptation(case)
    case.read(regmap.SUP_FREEZES, 0)
    case.end()
    return case


CASES = {
    "capture_arm_pass": Entry(arm_in_evaluate, 2801,
                              "firmware arm refused during the supervisor's evaluate pass"),
    "capture_arm_rearm": Entry(arm_at_rearm, 2802,
                               "firmware arms refused around the supervisor's arms"),
}
