# ---------------------------------------------------------------------------
# test_cmd_cov.py : occasion starts beside a cancelled scan
# ---------------------------------------------------------------------------

import cocotb
from cocotb.triggers import FallingEdge

from front_env import cycles, read
from front_spec import (
    CTRL_NP_EN, HP, NOT_FOUND, OK, ROLE_NONE, addr,
)
from test_cmd import check_records, hp_plan, start_env, Source
from test_cmd_occ import finish, found_candidate, member

SEED = 83
SLOW_SCAN = (300, 320)
ADMIT_IDLE = 0


class ScanWatch:
    """Scan starts and the cycles in which a fetched start waits for a
    busy scan at the admission."""

    def __init__(self, dut):
        self.dut = dut
        self.starts = 0
        self.waits = 0
        cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.dut
        scan = dut.u_cmd.u_scan
        admit = dut.u_cmd.u_admit
        while True:
            await FallingEdge(dut.clk)
            if not read(dut.rst_n):
                continue
            self.starts += read(scan.start)
            if read(admit.admit_state_reg) == ADMIT_IDLE and read(admit.item_valid) and \
                    read(admit.starts_occasion) and read(admit.scan_busy):
                self.waits += 1


@cocotb.test()
async def test_start_after_cancelled_scan(dut):
    """A set-up of the disabled ring ends a scan whose reads are still out.
    The occasion's members fetched before it complete ungrouped, and the
    next OCC_START descriptor, also fetched before the set-up, starts no
    scan, because its slots may have been reused, so its occasion is
    ungrouped too. CI of the new ring stays at 0."""
    rng, watchdog, memory, apb, reader, writer, scheduler, firmware = await start_env(
        dut, 100000, SEED)
    source = Source(rng)
    watch = ScanWatch(dut)
    await firmware.setup()

    first = found_candidate(source, rng)
    first.occ_start = 1
    first.occ_cnt = 3
    second = found_candidate(source, rng)
    second.occ_start = 1
    second.occ_cnt = 3
    descriptors = [
        first,
        member(source, first, [rng.getrandbits(16) | 1]),
        member(source, first, [rng.getrandbits(16) | 1]),
        second,
        member(source, second, [second.rnti[0]]),
        found_candidate(source, rng),
    ]

    # Slow responses, so every fetch read is out before the first scan read
    reader.latency = (40, 48)
    await firmware.post(HP, descriptors)
    while not watch.starts:
        await cycles(dut, 1)
    fetched = len([r for r in reader.requests[HP] if r[1] == 64])
    assert fetched == len(descriptors), f"{fetched} fetch reads before the scan started"

    # The scan reads come back late, and the set-up ends the scan meanwhile
    reader.latency = SLOW_SCAN
    await apb.write(addr("CTRL"), CTRL_NP_EN)
    await apb.write(addr("HP_SIZE"), firmware.size[HP])
    firmware.pi[HP] = 0
    await finish(dut, firmware, len(descriptors))

    assert watch.waits == 0, "an OCC_START fetched before the set-up waited for a scan"
    assert watch.starts == 1, f"{watch.starts} scans, expected the cancelled one alone"
    statuses = check_records(firmware, scheduler, no_start={0, 3})
    assert set(statuses) <= {OK, NOT_FOUND}, f"statuses {statuses}"
    assert sum(statuses.values()) == len(descriptors)
    roles = [hp_plan(firmware, no_start={0, 3})[seq]["role"] for seq in range(len(descriptors))]
    assert roles == [ROLE_NONE] * len(descriptors), f"roles {roles}"
    assert not firmware.followers, "a descriptor completed as a follower"
    assert await firmware.ci(HP) == 0, "descriptors fetched before the set-up moved CI"
    watchdog.check()
