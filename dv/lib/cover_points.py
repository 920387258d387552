import atexit

from cocotb_coverage.coverage import CoverPoint, coverage_db

EXPORT_FILE = "cover_points.yml"

# name: (bins, what a hit means)
POINTS = {
    "corner.dvid_shed_release": (
        ["drop"],
        "the enabled phase count drops while a DVID ramp still moves the DAC code, after a load release",
    ),
    "corner.rail_clamped": (
        ["upper", "lower"],
        "an error code at the ADC rail (255 or -256) in an update whose integrator sits at IMAX or IMIN",
    ),
    "corner.shadow_inverted": (
        ["inverted"],
        "a vote that sees the lower shadow bound above the upper one",
    ),
    "corner.commit_override": (
        ["pending"],
        "a commit requested while tre_active is high",
    ),
    "corner.ocp_last_phase": (
        ["replaced", "none left"],
        "a phase OCP on the only active phase, with an idle phase taking over or none left",
    ),
    "invariant.command_clamp": (
        ["dmin", "dmax"],
        "a main command at the duty limits DMIN or DMAX",
    ),
    "invariant.integrator_clamp": (
        ["imin", "imax"],
        "the main integrator at IMIN or IMAX",
    ),
    "invariant.pulse_limits": (
        ["min on", "min off"],
        "a pulse or a low time within one clock of MIN_ON or MIN_OFF",
    ),
    "invariant.vote_replaced": (
        ["replaced"],
        "a main command outside the shadow bounds, replaced by the vote",
    ),
    "invariant.pwm_off": (
        ["disabled", "faulted"],
        "pwm_o checked on a disabled phase while another pulses, or on a phase after its OCP latched",
    ),
}

_samplers = {}
_changed = False


def _make_sampler(name, bins):
    @CoverPoint(name, xf=lambda value: value, bins=list(bins))
    def sampler(value):
        pass
    return sampler


def export():
    global _changed
    if _changed:
        coverage_db.export_to_yaml(EXPORT_FILE)
        _changed = False


def sample(name, value):
    """Samples one point; a value that matches no bin counts nothing."""
    global _changed
    if not _samplers:
        for point, (bins, _) in POINTS.items():
            _samplers[point] = _make_sampler(point, bins)
    if name not in _samplers:
        raise KeyError(f"no cover point {name}")
    bins = POINTS[name][0]
    if value not in bins:
        return
    first = coverage_db[name].detailed_coverage[value] == 0
    _samplers[name](value)
    _changed = True
    # a first hit is written at once, later counts when the simulation ends
    if first:
        export()


atexit.register(export)
