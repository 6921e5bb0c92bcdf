# ---------------------------------------------------------------------------
# apb_agent.py : APB4 agent on cocotbext-apb
# ---------------------------------------------------------------------------

import logging

from cocotb.triggers import FallingEdge, Lock, RisingEdge
from cocotbext.apb import ApbBus, ApbHost
from cocotbext.apb.constants import APBSlvErr
from pyuvm import uvm_agent

PROT_VALUES = (0b000, 0b001, 0b010, 0b011, 0b100, 0b101, 0b110, 0b111)


class ApbAgent(uvm_agent):
    """ApbHost compares PSLVERR with the error the caller expects and raises
    APBSlvErr on a difference, so every access states its expected error.

    Accesses are serialized with a lock. ApbHost.read takes every queued
    response until it finds its own, so two concurrent readers lose one
    response and the other spins without advancing time.
    """

    def build_phase(self):
        super().build_phase()
        self.dut = None
        self.host = None
        self.monitor = None
        self.rng = None
        self.history = []

    def attach(self, dut, monitor, rng):
        self.dut = dut
        self.monitor = monitor
        self.rng = rng
        self.host = ApbHost(ApbBus.from_prefix(dut, "s_apb"), dut.clk, seednum=rng.getrandbits(24))
        self.host.log.setLevel(logging.WARNING)
        self.lock = Lock()

    def _prot(self):
        return PROT_VALUES[self.rng.randrange(len(PROT_VALUES))]

    async def write(self, address, data, strb=0xF, error=False):
        try:
            async with self.lock:
                await self.host.write(address, data & 0xFFFFFFFF, strb=strb, prot=self._prot(),
                                      error_expected=bool(error))
        except APBSlvErr as fault:
            raise AssertionError(f"APB write {address:#05x} = {data:#010x} strobes {strb:#x}: "
                                 f"{fault}") from None
        self.history.append((self.monitor.cycle, "write", address, data, strb, error))

    async def read(self, address, error=False):
        try:
            async with self.lock:
                value = await self.host.read(address, prot=self._prot(),
                                             error_expected=bool(error))
        except APBSlvErr as fault:
            raise AssertionError(f"APB read {address:#05x}: {fault}") from None
        value = int.from_bytes(value, "little") if isinstance(value, (bytes, bytearray)) else value
        self.history.append((self.monitor.cycle, "read", address, value, 0, error))
        return value

    async def read_on_release(self, address, hold_cycles):
        """Releases a reset already driven and reads with the setup phase in
        the first cycle that has rst_n high.

        The host idles on the rising edge, so a read queued in the cycle
        before the last reset edge drives PSEL right after that edge, and
        rst_n rises at the falling edge of the same cycle.
        """
        async with self.lock:
            clock = self.dut.clk
            for _ in range(hold_cycles - 1):
                await RisingEdge(clock)
            await FallingEdge(clock)
            if not self.host.idle:
                raise AssertionError("APB host busy at the release of reset")
            tx_id = self.host.read_nowait(address, prot=self._prot())
            await RisingEdge(clock)
            await FallingEdge(clock)
            self.dut.rst_n.value = 1
            release_cycle = self.monitor.cycle
            while True:
                for item in list(self.host.queue_rx):
                    data, item_id = item
                    if item_id == tx_id:
                        self.host.queue_rx.remove(item)
                        if self.monitor.cycle - release_cycle > 3:
                            raise AssertionError("first APB access after reset took "
                                                 f"{self.monitor.cycle - release_cycle} cycles")
                        return int.from_bytes(data, "little")
                await FallingEdge(clock)
