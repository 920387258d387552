from collections import deque

import cocotb
from cocotb.triggers import Event, FallingEdge, ReadOnly


class Transfer:
    __slots__ = ("write", "address", "data", "access_clock", "edge", "prdata", "pslverr", "pready_low",
                 "done", "started", "first_access")

    def __init__(self, write, address, data, access_clock):
        self.write = write
        self.address = address
        self.data = data
        self.access_clock = access_clock
        self.edge = None
        self.prdata = None
        self.pslverr = None
        self.pready_low = 0
        self.done = Event()
        self.started = None
        self.first_access = None

    def __repr__(self):
        kind = "write" if self.write else "read"
        data = f" {self.data:#010x}" if self.write else ""
        result = "" if self.edge is None else f" -> prdata {self.prdata:#010x} pslverr {self.pslverr} at edge {self.edge}"
        return f"{kind} {self.address:#05x}{data}{result}"


class ApbMaster:
    """APB3 master that drives on the falling edge and samples the access
    phase after the signals settle.

    Clock c is the period that holds falling edge c, and edge c + 1 is the
    rising edge that ends it. A transfer whose setup phase is clock c has its
    access phase in clock c + 1 and completes at edge c + 2 when pready is
    high. A transfer may ask for its access phase in a given clock, and the
    bus idles until then."""

    def __init__(self, dut):
        self.dut = dut
        self.queue = deque()
        self.current = None
        self.phase = "idle"
        self.clock = 0
        self.log = []
        self.prdata_outside_reads = []
        self._task = None
        self._psel = dut.psel
        self._penable = dut.penable
        self._pwrite = dut.pwrite
        self._paddr = dut.paddr
        self._pwdata = dut.pwdata
        self._psel.value = 0
        self._penable.value = 0
        self._pwrite.value = 0
        self._paddr.value = 0
        self._pwdata.value = 0

    # standalone use, when no environment calls drive() and sample()
    def start(self):
        if self._task is None:
            self._task = cocotb.start_soon(self._run())

    async def _run(self):
        while True:
            await FallingEdge(self.dut.clk)
            self.clock += 1
            self.drive(self.clock)
            await ReadOnly()
            self.sample(self.clock)

    def submit(self, write, address, data=0, access_clock=None):
        transfer = Transfer(write, address, data & 0xFFFFFFFF, access_clock)
        self.queue.append(transfer)
        return transfer

    async def read(self, address, access_clock=None):
        transfer = self.submit(False, address, 0, access_clock)
        await transfer.done.wait()
        return transfer

    async def write(self, address, data, access_clock=None):
        transfer = self.submit(True, address, data, access_clock)
        await transfer.done.wait()
        return transfer

    @property
    def idle(self):
        return self.current is None and not self.queue

    def drive(self, clock):
        if self.phase == "setup":
            self._penable.value = 1
            self.phase = "access"
            self.current.first_access = clock
            return
        if self.phase == "access":
            return
        if self.queue:
            transfer = self.queue[0]
            if transfer.access_clock is None or transfer.access_clock - 1 <= clock:
                if transfer.access_clock is not None and transfer.access_clock - 1 < clock:
                    raise RuntimeError(f"{transfer}: access clock {transfer.access_clock} already passed at {clock}")
                self.queue.popleft()
                self.current = transfer
                transfer.started = clock
                self._psel.value = 1
                self._penable.value = 0
                self._pwrite.value = int(transfer.write)
                self._paddr.value = transfer.address
                self._pwdata.value = transfer.data if transfer.write else 0
                self.phase = "setup"
                return
        self._psel.value = 0
        self._penable.value = 0
        self.phase = "idle"

    def sample(self, clock):
        if self.phase != "access" or self.current.write:
            prdata = self.dut.prdata.value
            if not prdata.is_resolvable or int(prdata) != 0:
                self.prdata_outside_reads.append((clock, str(prdata)))
        if self.phase != "access":
            return
        transfer = self.current
        ready = self.dut.pready.value
        if not ready.is_resolvable or int(ready) != 1:
            transfer.pready_low += 1
            return
        prdata = self.dut.prdata.value
        pslverr = self.dut.pslverr.value
        transfer.prdata = int(prdata) if prdata.is_resolvable else -1
        transfer.pslverr = int(pslverr) if pslverr.is_resolvable else -1
        transfer.edge = clock + 1
        self.log.append(transfer)
        self.current = None
        self.phase = "done"
        transfer.done.set()
