# ---------------------------------------------------------------------------
# test_cmd_uci.py : job bus order with a busy UCI encoder
# ---------------------------------------------------------------------------

import cocotb
from cocotb.triggers import FallingEdge

from front_env import JOB_FIELDS, after_edge, cycles, read, unpack
from front_spec import HP, NP, UCI, expected_check
from test_cmd import Source, check_record_writes, check_records, start_env, CQ_BASE

SEED = 37
ENCODE_CYCLES = 300


# ---------------------------------------------------------------------------
# Encoder model
# ---------------------------------------------------------------------------
class Encoder:
    """Takes UCI jobs from the shared job bus. Its ready depends only on its
    own state, and it is busy for a while after each job it takes."""

    def __init__(self, dut, scheduler):
        self.dut = dut
        self.busy = True
        self.left = 0
        self.offered_busy = 0
        self.taken = []
        scheduler.accepts = self.accepts
        dut.uci_ready.value = 0
        self.task = cocotb.start_soon(self._run())

    def accepts(self, job, scheduler_ready):
        if job["TYPE"] != UCI:
            return scheduler_ready
        if self.busy:
            self.offered_busy += 1
        return not self.busy

    def release(self):
        self.busy = False

    async def _run(self):
        # The state for the next cycle is set at the falling edge, before the
        # scheduler model asks for it after the rising edge
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            if not read(dut.rst_n):
                continue
            took = read(dut.job_valid) and read(dut.job_ready)
            job = unpack(read(dut.job_data), JOB_FIELDS) if took else None
            if took and job["TYPE"] == UCI:
                self.taken.append(job)
                self.busy = True
                self.left = ENCODE_CYCLES
            elif self.left:
                self.left -= 1
                self.busy = self.left > 0
            await after_edge(dut)
            dut.uci_ready.value = int(not self.busy)


def valid_descriptors(make, ring, count):
    """Descriptors that pass every field check, so each becomes a job."""
    found = []
    while len(found) < count:
        desc = make(link=0)
        if expected_check(desc, ring, count - len(found), has_uci=True) is None:
            found.append(desc)
    return found


# ---------------------------------------------------------------------------
# Tests
# ---------------------------------------------------------------------------
@cocotb.test()
async def test_high_priority_passes_waiting_uci(dut):
    """Normal-ring UCI jobs wait while the encoder is busy. High-priority
    jobs published after them still reach the scheduler, in ring order, and
    no UCI job is offered until the encoder can take it. Every record is
    then checked against its descriptor."""
    rng, watchdog, memory, apb, reader, writer, scheduler, firmware = await start_env(
        dut, 120000, SEED)
    encoder = Encoder(dut, scheduler)
    source = Source(rng)
    await firmware.setup()

    uci = valid_descriptors(lambda **f: source.uci(k=rng.randint(12, 300), e=1024, **f), NP, 3)
    # The first UCI job reaches its slot, and the others wait in the fetch
    await firmware.post(NP, uci)
    await cycles(dut, 300)

    dci = valid_descriptors(source.dci, HP, 6)
    await firmware.post(HP, dci)
    waited = 0
    while len([job for job in scheduler.jobs if job["RING"] == HP]) < len(dci):
        await cycles(dut, 10)
        waited += 10
        assert waited < 5000, "high-priority jobs held behind a waiting UCI job"
    assert not encoder.taken, "a UCI job was taken while the encoder was busy"
    assert encoder.offered_busy == 0, (
        f"a UCI job was offered for {encoder.offered_busy} cycles while the encoder was busy")
    hp_jobs = [job["INDEX"] for job in scheduler.jobs if job["RING"] == HP]
    assert hp_jobs == [index for _, index, _ in firmware.posted[HP]], (
        f"high-priority jobs out of ring order: {hp_jobs}")

    encoder.release()
    await firmware.wait_records(len(uci) + len(dci))
    await cycles(dut, 50)
    assert encoder.offered_busy == 0, (
        f"a UCI job was offered for {encoder.offered_busy} cycles while the encoder was busy")
    assert [job["INDEX"] for job in encoder.taken] == [
        index for _, index, _ in firmware.posted[NP]], "UCI jobs out of ring order"
    check_records(firmware, scheduler, has_uci=True)
    records, error = check_record_writes(writer, CQ_BASE, firmware.size["CQ"])
    assert (records, error) == (len(uci) + len(dci), None)
    watchdog.check()
