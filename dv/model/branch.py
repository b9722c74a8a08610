"""Branch model: combiner, two CFR stages, DPD actuator and protection"""

from . import cfr_peak
from .cfr_cancel import CfrCancelModel, stage_latency
from .config import NUM_CFR_STAGES
from .dpd import ACTUATOR_LATENCY, PROTECT_LATENCY, actuate, protect


def documented_latency():
    """Handshake-to-DAC latency from the unit documents, or None while one is missing."""
    from . import combiner
    if combiner.LATENCY is None:
        return None
    return (combiner.LATENCY + NUM_CFR_STAGES * stage_latency(cfr_peak.PEAK_LATENCY)
            + ACTUATOR_LATENCY + PROTECT_LATENCY)


class BranchResult:
    pass


def run_cfr(bus, config, stages=NUM_CFR_STAGES, stale_marks=None):
    """Both CFR stages on a combiner bus; returns the last bus and each stage's records and events.

    stale_marks lists (bus clock, BR_CFR_STALE mask), each the first combiner clock whose
    peaks the gates decide with that mask.
    """
    records = []
    events = []
    pulse_tables = [c.pulse for c in config.carriers]
    for stage in range(stages):
        settings = config.cfr[stage]
        peaks = cfr_peak.detect(bus["x"], bus["x0"], settings.threshold, settings.pulse_len,
                                bus.get("raw_x"), bus.get("raw_x0"))
        # Stage s decides its clock u at combiner clock u + s * stage_latency()
        offset = stage * stage_latency(cfr_peak.PEAK_LATENCY)
        marks = [(clock - offset, mask) for clock, mask in stale_marks or []]
        model = CfrCancelModel(stage, cfr_peak.PEAK_LATENCY, settings, config.carriers, pulse_tables,
                               config.cfr_spill, stale_marks=marks)
        bus, stage_events = model.run(bus, peaks)
        records.append(peaks)
        events.append(stage_events)
    return bus, records, events


def run_branch(bus, config, protect_window_start=0, stale_marks=None):
    """Chain from the combiner bus to the DAC, all in the clock domain of the bus.

    The DAC sample of bus clock u leaves at bus clock u plus tail_latency().
    """
    result = BranchResult()
    result.protect_window_start = protect_window_start
    result.comb = bus
    cfr_bus, result.peaks, result.cfr_events = run_cfr(bus, config, stale_marks=stale_marks)
    result.cfr = cfr_bus
    u, clamped = actuate(cfr_bus["x"].reshape(-1), config.lut, config.lags)
    result.u = u
    result.dpd_saturation = clamped.reshape(-1, 2).any(axis=1)
    protected = protect(u, config.protect.window_log2, config.protect.mean_limit,
                        config.protect.peak_limit, config.protect.ramp_len, protect_window_start)
    result.protect = protected
    result.dac = protected.dac
    return result


def monitor_offset():
    """Clocks from the combiner output to the monitor input."""
    return NUM_CFR_STAGES * stage_latency(cfr_peak.PEAK_LATENCY) + ACTUATOR_LATENCY


def tail_latency():
    return NUM_CFR_STAGES * stage_latency(cfr_peak.PEAK_LATENCY) + ACTUATOR_LATENCY + PROTECT_LATENCY
