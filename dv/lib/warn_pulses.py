import cocotb


class WarnPulseMonitor:
    """Recovers the pulses of one WARN bit from irq_o.

    The bit is made the only interrupt source, and a stream of back-to-back
    writes of one to the bit clears it at every second edge. The bit held in
    clock c is irq_o of clock c + 1, and it sets at the edge after the clock
    of its pulse unless that edge also clears it. So the bit after an edge
    that clears it is exactly the pulse of the clock before, and after any
    other edge it tells the pulse only when it was clear before that edge.
    A clock whose pulse cannot be told is kept as hidden."""

    def __init__(self, env, name):
        self.env = env
        self.name = name
        self.mask = 1 << env.map.lsb("WARN", name)
        self.address = env.map.addr("WARN")
        self.irq = {}
        self.since = None
        self.until = None
        self.running = False
        self._task = None
        env.hooks.append(self._sample)

    def _sample(self, env, clock):
        self.irq[clock] = env.irq

    async def start(self, settle=True):
        """Makes the bit the only interrupt source and starts the clear
        stream. Without settle the reset enables are relied on and the first
        clear follows at once."""
        m = self.env.map
        if settle:
            await self.env.write_ok(m.addr("IRQ_FAULT_EN"), 0)
        await self.env.write_ok(m.addr("IRQ_WARN_EN"), self.mask)
        self.running = True
        self._task = cocotb.start_soon(self._clear())
        if settle:
            await self.env.clocks(4)
        self.since = self.env.clock

    async def stop(self):
        self.running = False
        await self._task
        self.until = self.env.clock - 1

    async def _clear(self):
        apb = self.env.apb
        queued = []
        while self.running or queued:
            while self.running and len(queued) < 2:
                queued.append(apb.submit(True, self.address, self.mask))
            await queued.pop(0).done.wait()

    def clear_edges(self):
        return {transfer.edge for transfer in self.env.apb.log
                if transfer.write and transfer.address == self.address and transfer.data & self.mask
                and transfer.pslverr == 0}

    def decode(self):
        """(clocks of the pulses seen, clocks whose pulse cannot be told)
        between start() and stop()."""
        clears = self.clear_edges()
        pulses = []
        hidden = []
        for edge in range(self.since + 1, self.until):
            held = self.irq[edge + 1]
            before = self.irq[edge]
            if edge in clears or not before:
                if held:
                    pulses.append(edge - 1)
            else:
                hidden.append(edge - 1)
        return pulses, hidden
