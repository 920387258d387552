import evr_model
from evr_env import LoopCheck
from regmap import RegMap

MAP = RegMap()
STATUS = MAP.addr("STATUS")


class PhaseCheck(LoopCheck):
    """The loop check, with every STATUS read also compared with the model's
    presented set. A read that ends at an edge 0 returns the set before that
    edge, which is the model's state before the update is replayed."""

    def __init__(self, env, model=None, since_edge=0):
        if model is None:
            model = evr_model.Controller(has_rpr=env.has_rpr, has_tre=env.has_tre)
            model.run_at = env.run_at
        super().__init__(env, model, since_edge)
        self.status_reads = []
        self.status_mismatches = []
        self.references = {}

    def _transfer(self, transfer, edge):
        env = self.env
        access = edge - 1
        served = not env.core_in_reset(access) and not env.bus_in_reset(access)
        if served and not transfer.write and transfer.address == STATUS and transfer.pslverr == 0:
            phmgr = self.model.phmgr
            expected = (phmgr.count, phmgr.mask)
            seen = (MAP.get("STATUS", "COUNT", transfer.prdata), MAP.get("STATUS", "MASK", transfer.prdata))
            self.status_reads.append((edge, seen))
            if seen != expected:
                self.status_mismatches.append((edge, expected, seen))
        super()._transfer(transfer, edge)

    def run(self, until_edge=None):
        mismatches = super().run(until_edge)
        for edge, value in self.model.timeline.get("REF", []):
            self.references[edge] = value
        return mismatches

    def reference_at(self, edge):
        """The reference R after the edge 0 of the update at the given edge."""
        return self.references.get(edge)

    def report(self, limit=8):
        lines = [super().report(limit)]
        for edge, expected, seen in self.status_mismatches[:limit]:
            lines.append(f"STATUS read at edge {edge}: count and mask {seen}, model {expected}")
        return "\n".join(line for line in lines if line)

    def assert_clean(self):
        assert self.results, "no update was checked"
        assert not self.mismatches and not self.apb_mismatches and not self.status_mismatches, \
            f"{len(self.mismatches)} command, {len(self.apb_mismatches)} register and " \
            f"{len(self.status_mismatches)} phase-set mismatches\n{self.report()}"


class PinRules:
    """Per-clock rules at the pins: no high side without its stage enabled,
    and a phase whose PHASE_FAULT bit has been set stays tri-stated from the
    clock after the one in which prot_phase_fault_evt reports it. The record
    of faulted phases is dropped while rst_n is low."""

    def __init__(self):
        self.faulted = 0
        self.reported = 0
        self.findings = []

    def __call__(self, env, clock):
        if env.input_at("rst_n", clock) == 0:
            self.faulted = 0
            self.reported = 0
            return
        self.faulted |= self.reported
        event = env.read_net("prot_phase_fault_evt")
        self.reported = event or 0
        pwm = env.pwm or 0
        enable = env.pwm_en or 0
        if len(self.findings) >= 20:
            return
        if pwm & ~enable:
            self.findings.append(f"clock {clock}: pwm_o {pwm:#04x} high on a stage that is not enabled ({enable:#04x})")
        if (pwm | enable) & self.faulted:
            self.findings.append(f"clock {clock}: pwm_o {pwm:#04x}, pwm_en_o {enable:#04x} on faulted phases "
                                 f"{self.faulted:#04x}")


class IntegratorWatch:
    """pid_integ in every clock against the limits of the bank in force."""

    def __init__(self, imin, imax):
        self.low = imin << 16
        self.high = imax << 16
        self.outside = []
        self.at_high = 0
        self.at_low = 0

    def __call__(self, env, clock):
        value = env.read_net("pid_integ", 36)
        if value is None or not self.low <= value <= self.high:
            if len(self.outside) < 20:
                self.outside.append((clock, value))
            return
        self.at_high += value == self.high
        self.at_low += value == self.low


async def read_field(env, register, name):
    return MAP.get(register, name, await env.read_ok(MAP.addr(register)))
