from dataclasses import dataclass

DAC_W = 12
FRAC_W = 16
REF_W = DAC_W + FRAC_W
SLEW_W = 18
LOADLINE_W = 9
ITOT_W = 13
LOADLINE_SHIFT = 12
DAC_MAX = (1 << DAC_W) - 1

RAMP_ZERO = 0
RAMP_START = 1
RAMP_TRACK = 2
RAMP_STOP = 3

# slew steps in DAC codes x 2^-16 per update
SLEW_1MV_US = 6291
SLEW_5MV_US = 31457
SLEW_10MV_US = 62915
SLEW_40MV_US = 251658
SLEW_MAX = (1 << SLEW_W) - 1


@dataclass
class Inputs:
    upd: int = 0
    ramp: int = RAMP_ZERO
    vid: int = 1500
    dvid_slew: int = SLEW_10MV_US
    ss_slew: int = SLEW_5MV_US
    sd_slew: int = SLEW_5MV_US
    loadline: int = 0
    itot: int = 0


def target_of(vid):
    return vid << FRAC_W


def toward(value, target, step):
    if value < target:
        return min(value + step, target)
    return max(value - step, target)


def next_reference(value, inputs):
    if inputs.ramp == RAMP_ZERO:
        return 0
    if inputs.ramp == RAMP_STOP:
        return toward(value, 0, inputs.sd_slew)
    step = inputs.ss_slew if inputs.ramp == RAMP_START else inputs.dvid_slew
    return toward(value, target_of(inputs.vid), step)


def droop_of(itot, loadline):
    """Load-line droop in DAC codes, rounded toward minus infinity.

    Itot is 0.125 A per LSB and the load line 1/1024 mOhm per LSB, so one
    DAC code (0.5 mV) is 4096 product LSBs."""
    return (itot * loadline) >> LOADLINE_SHIFT


def dac_code(value, droop, zero_mode):
    if zero_mode:
        return 0
    return max(0, min(DAC_MAX, (value >> FRAC_W) - droop))


class RefModel:
    """Reference, droop and DAC code as held after each rising clock edge.

    An update steps the reference at its edge 0 with the mode and settings
    held before that edge, registers the droop at edge 1 from the current and
    load line held before edge 1, and loads the DAC code at edge 2 from the
    reference and droop held before edge 2. An update taken in ZERO mode
    loads DAC code 0."""

    def __init__(self):
        self.reset()

    def reset(self):
        self.value = 0
        self.droop = 0
        self.dac = 0
        # zero-mode flag of the update waiting for edge 1 and for edge 2
        self.at_edge1 = None
        self.at_edge2 = None

    def edge(self, inputs):
        dac = self.dac
        if self.at_edge2 is not None:
            dac = dac_code(self.value, self.droop, self.at_edge2)
        droop = self.droop
        if self.at_edge1 is not None:
            droop = droop_of(inputs.itot, inputs.loadline)
        value = self.value
        if inputs.upd:
            value = next_reference(self.value, inputs)

        self.at_edge2 = self.at_edge1
        self.at_edge1 = (inputs.ramp == RAMP_ZERO) if inputs.upd else None
        self.value = value
        self.droop = droop
        self.dac = dac

    def at_target(self, vid):
        return self.value == target_of(vid)

    def at_zero(self):
        return self.value == 0
