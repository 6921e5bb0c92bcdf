# ---------------------------------------------------------------------------
# test_top_uci_limits.py : UCI encodes at the largest E
# ---------------------------------------------------------------------------
import cocotb
import numpy as np
from py3gpp.nrCRCEncode import nrCRCEncode
from py3gpp.nrPolarEncode import nrPolarEncode
from py3gpp.nrRateMatchPolar import nrRateMatchPolar

from test_top_uci import UciTest
from tb.env import run
from tmg_model import construct, ratematch, uci
from tmg_model.layout import DESC_BYTES, RING_NP

BEAT_BYTES = 16
DESCRIPTOR_BEATS = DESC_BYTES // BEAT_BYTES
# largest A with one code block at E >= 1088, and the largest A of all
ONE_BLOCK_A = 359
LARGEST_A = uci.A_MAX
ONE_BLOCK_E = 8192
TWO_BLOCK_E = 16383
# bounds of the interface specification, section 4.4 (A = 1,706, N = 1,024, C = 2)
CYCLE_BOUNDS = {8192: 600, 16383: 900}


# ===========================================================================
# Reference checks
# ===========================================================================
def standard_log2n(A, E):
    """log2 N by the standard's rule for the first code block."""
    plan = uci.plan(A, E, construct.N_MAX_UPLINK)
    return construct.select_n(plan.K_r, plan.E_r, construct.N_MAX_UPLINK).bit_length() - 1


def check_against_py3gpp(A, E, log2n, payload):
    """Compares the model's encode of one job with py3gpp step by step.

    CRC attach, N selection, the polar transform and repetition rate matching
    come from py3gpp, and the channel interleaver from the project's reference
    rate matcher, because py3gpp has none. Returns the number of blocks checked.
    """
    result = uci.encode(A, E, log2n, payload)
    plan = result.job
    if plan.mode != uci.REPETITION or plan.n_pc:
        raise AssertionError(f"A {A}, E {E}: {plan.mode} with {plan.n_pc} PC bits is outside "
                             "what py3gpp encodes")

    shares = np.concatenate([block[:plan.block_payload] for block in result.blocks])
    if shares[:plan.filler].any() or not np.array_equal(shares[plan.filler:], payload):
        raise AssertionError(f"A {A}, E {E}: code blocks do not carry the payload")

    for index, block in enumerate(result.blocks):
        theirs = nrCRCEncode(block[:plan.block_payload].astype(int), plan.poly)[:, 0]
        if not np.array_equal(block, theirs):
            raise AssertionError(f"A {A}, E {E}: CRC of block {index} differs from py3gpp")

        codeword = nrPolarEncode(block.astype(int), plan.E_r, nmax=construct.N_MAX_UPLINK,
                                 iil=False)
        if len(codeword) != plan.N:
            raise AssertionError(f"A {A}, E {E}: py3gpp picks N = {len(codeword)}, the job "
                                 f"has N = {plan.N}")
        mine = uci.transform(uci.place(result.tables, block))
        if not np.array_equal(mine, codeword):
            raise AssertionError(f"A {A}, E {E}: polar codeword of block {index} differs "
                                 "from py3gpp")

        selected = np.asarray(nrRateMatchPolar(np.asarray(codeword), plan.K_r, plan.E_r))
        interleaved = ratematch.channel_interleave(selected)
        coded = result.coded[index * plan.E_r:(index + 1) * plan.E_r]
        if not np.array_equal(coded, interleaved.astype(np.uint8)):
            raise AssertionError(f"A {A}, E {E}: coded bits of block {index} differ from "
                                 "py3gpp's rate matching and the reference interleaver")

    if result.coded[plan.C * plan.E_r:].any():
        raise AssertionError(f"A {A}, E {E}: coded bits past C E_r are not 0")
    return len(result.blocks)


# ===========================================================================
# Port timing
# ===========================================================================
class PortTimes:
    """Cycles of the AXI events of the one UCI job in flight.

    Acceptance and the encoder's result are not seen at the ports, so the
    encode time is bracketed. The longest reading runs from the end of the
    descriptor read to the record's address, the shortest from the payload
    read address to the last output write response.
    """

    def __init__(self, env):
        self.env = env
        self.reads_done = []
        self.read_addresses = []
        self.write_addresses = []
        self.responses = []
        monitor = env.monitor
        monitor.read_done_listeners.append(
            lambda burst, cycle: self.reads_done.append((burst.address, cycle)))
        monitor.ar_listeners.append(
            lambda address, beats, cycle: self.read_addresses.append((address, beats, cycle)))
        monitor.aw_listeners.append(
            lambda burst: self.write_addresses.append((burst.address, burst.aw_cycle)))
        monitor.burst_listeners.append(
            lambda burst: self.responses.append((burst.address, burst.b_cycle)))

    def mark(self):
        return tuple(len(items) for items in (self.reads_done, self.read_addresses,
                                              self.write_addresses, self.responses))

    def bracket(self, job, descriptor, cq_range, mark):
        reads_done, read_addresses, write_addresses, responses = (
            items[start:] for items, start in zip(
                (self.reads_done, self.read_addresses, self.write_addresses, self.responses),
                mark))
        desc = job.desc
        out_stop = desc.out_addr + uci.plan(desc.K, desc.E, desc.log2n).out_bytes

        fetched = [cycle for address, cycle in reads_done if address == descriptor]
        payload = [cycle for address, beats, cycle in read_addresses
                   if address <= desc.in_addr < address + BEAT_BYTES * beats]
        output = [cycle for address, cycle in responses if desc.out_addr <= address < out_stop]
        if not fetched or not payload or not output:
            raise AssertionError(f"{job.label}: descriptor read {fetched}, payload reads "
                                 f"{payload}, output responses {output}")
        last_response = max(output)
        records = [cycle for address, cycle in write_addresses
                   if cq_range[0] <= address < cq_range[1] and cycle > last_response]
        if not records:
            raise AssertionError(f"{job.label}: no record write after the output")
        return last_response - payload[0], records[0] - fetched[0]


# ===========================================================================
# Largest E
# ===========================================================================
class UciLimitsTest(UciTest):

    max_cycles = 200_000

    def shapes(self):
        """(A, E, log2 N) of the largest-E jobs, N by the standard's rule."""
        shapes = []
        for A, E, blocks in ((ONE_BLOCK_A, ONE_BLOCK_E, 1), (LARGEST_A, ONE_BLOCK_E, 2),
                             (LARGEST_A, TWO_BLOCK_E, 2)):
            log2n = standard_log2n(A, E)
            plan = uci.plan(A, E, log2n)
            if plan.C != blocks or not plan.valid:
                raise AssertionError(f"A {A}, E {E}: C = {plan.C}, valid {plan.valid}")
            if plan.C == 1 and uci.plan(A + 1, E, log2n).C != 2:
                raise AssertionError(f"A {A} is not the largest A with one block at E {E}")
            shapes.append((A, E, log2n))
        return shapes

    def limit_job(self, A, E, log2n):
        job = self.uci_job(A, E, log2n)
        blocks = check_against_py3gpp(A, E, log2n, job.payload)
        self.logger.info(f"A {A}, E {E}, N {1 << log2n}: model agrees with py3gpp in "
                         f"{blocks} of {blocks} code blocks")
        return job


class LargestEWithoutStalls(UciLimitsTest):
    """Each largest-E job alone on a bus without stalls: the output is the
    model's bit for bit, and for A = 1,706 the encode time is within the
    specified bound. E one above the one-block limit is rejected."""

    backpressure = 0.0
    read_latency = (1, 1)
    write_latency = (1, 1)

    async def scenario(self):
        fw = self.fw
        await self.start_uci()
        times = PortTimes(self.env)
        cq_range = (fw.layout.cq_base, fw.layout.cq_base + 32 * fw.cq_size)
        ring_base = fw.rings[RING_NP].base

        failures = []
        for A, E, log2n in self.shapes():
            job = self.limit_job(A, E, log2n)
            mark = times.mark()
            await self.submit_uci(RING_NP, [job])
            await fw.wait_records(40_000)
            descriptor = ring_base + DESC_BYTES * job.notes["slot"]
            shortest, longest = times.bracket(job, descriptor, cq_range, mark)
            plan = uci.plan(A, E, log2n)
            self.logger.info(f"A {A}, E {E}, C {plan.C}: encode time between {shortest} and "
                             f"{longest} cycles")
            bound = CYCLE_BOUNDS.get(E) if A == LARGEST_A else None
            if bound is None:
                continue
            if shortest > bound:
                failures.append(f"A {A}, E {E}: at least {shortest} cycles, bound {bound}")
            elif longest > bound:
                failures.append(f"A {A}, E {E}: between {shortest} and {longest} cycles, so the "
                                f"bound {bound} cannot be confirmed from the ports")

        # one above the one-block limit
        await self.submit_uci(RING_NP, [self.uci_job(ONE_BLOCK_A, ONE_BLOCK_E + 1,
                                                     standard_log2n(ONE_BLOCK_A, ONE_BLOCK_E))])
        await self.env.finish()
        self.finish_check()
        if self.outputs.checked != len(self.shapes()):
            raise AssertionError(f"{self.outputs.checked} output buffers checked")
        if failures:
            raise AssertionError("; ".join(failures))


class LargestEWithBackpressure(UciLimitsTest):
    """The same jobs queued together with PBCH decodes, at 30 % backpressure
    on every channel; every output buffer is the model's."""

    async def scenario(self):
        await self.start_uci()
        queue = []
        for A, E, log2n in self.shapes():
            queue += [self.limit_job(A, E, log2n), self.jobs.pbch()]
        await self.submit_uci(RING_NP, queue)
        await self.env.finish()
        self.finish_check()
        if self.outputs.checked != len(self.shapes()):
            raise AssertionError(f"{self.outputs.checked} output buffers checked")


@cocotb.test()
async def largest_e_without_stalls(dut):
    await run(LargestEWithoutStalls)


@cocotb.test()
async def largest_e_with_backpressure(dut):
    await run(LargestEWithBackpressure)
