# ---------------------------------------------------------------------------
# test_dma.py : unit tests of the DMA engine
# ---------------------------------------------------------------------------

import cocotb

from dma_env import (
    BEAT,
    DECERR,
    MEM_BASE,
    MEM_SIZE,
    OKAY,
    PAGE,
    RD_CLIENTS,
    READS_MAX,
    REGION_BEATS,
    SLVERR,
    WR_CLIENTS,
    DmaEnv,
    check,
)

READ_AREA = (MEM_BASE, MEM_BASE + MEM_SIZE // 2)
WRITE_AREA = (MEM_BASE + MEM_SIZE // 2, MEM_BASE + MEM_SIZE)
OUT_DEPTH = 4


# ===========================================================================
# Stimulus helpers
# ===========================================================================


def random_length(rng):
    pick = rng.random()
    if pick < 0.35:
        return rng.randint(1, 64)
    if pick < 0.65:
        return rng.randint(65, 1024)
    return rng.randint(1025, 8192)


def random_read(rng, area=READ_AREA, length=None):
    length = random_length(rng) if length is None else length
    address = rng.randint(area[0], area[1] - length)
    return address, length


class WriteSpace:
    """Hands out disjoint, 16-byte aligned write buffers."""

    def __init__(self, rng, area=WRITE_AREA):
        self.rng = rng
        self.next = area[0]
        self.end = area[1]

    def take(self, beats):
        address = self.next + self.rng.randint(0, 40) * BEAT
        check(address + beats * BEAT <= self.end, "write area exhausted")
        self.next = address + beats * BEAT
        return address


def random_beats(rng):
    pick = rng.random()
    if pick < 0.4:
        return rng.randint(1, 2)
    if pick < 0.7:
        return rng.randint(3, 40)
    return rng.randint(41, 1023)


def random_payload(rng, beats, partial=True):
    data = [rng.getrandbits(128) for _ in range(beats)]
    strobes = []
    for _ in range(beats):
        if partial and rng.random() < 0.3:
            strobes.append(rng.getrandbits(16))
        else:
            strobes.append(0xFFFF)
    return data, strobes


def set_backpressure(env, rng, level):
    """Level 0 is a fast slave and fast clients; level 1 stalls every channel at random."""
    slave = env.slave
    if level == 0:
        slave.ar_ready_rate = slave.aw_ready_rate = slave.w_ready_rate = 1.0
        slave.r_valid_rate = slave.b_valid_rate = 1.0
        slave.r_latency = (2, 2)
        slave.b_latency = (1, 1)
        for reader in env.readers:
            reader.ready_rate = 1.0
        for writer in env.writers:
            writer.data_rate = 1.0
        return
    slave.ar_ready_rate = 0.5
    slave.aw_ready_rate = 0.5
    slave.w_ready_rate = 0.6
    slave.r_valid_rate = 0.7
    slave.b_valid_rate = 0.5
    slave.r_latency = (1, 30)
    slave.b_latency = (1, 20)
    for reader in env.readers:
        reader.ready_rate = rng.choice((0.3, 0.6, 0.9))
        reader.gap = (0, 6)
    for writer in env.writers:
        writer.data_rate = rng.choice((0.4, 0.8))
        writer.gap = (0, 6)


def queue_write(env, space, index, beats, address=None):
    rng = env.rng
    address = space.take(beats) if address is None else address
    data, strobes = random_payload(rng, beats)
    env.writers[index].queue(address, beats, data, strobes)
    return address


def completed_reads(env):
    return sum(len(reader.completed) for reader in env.readers)


def completed_writes(env):
    return sum(len(writer.completed) for writer in env.writers)


# ===========================================================================
# Tests
# ===========================================================================


@cocotb.test()
async def test_directed_reads(dut):
    """Aligned and unaligned edge cases on every read client."""
    env = DmaEnv(dut, seed=11)
    await env.start()
    page = MEM_BASE + 16 * PAGE
    cases = [
        (page, 1), (page + 15, 1), (page + 1, 16), (page + 15, 17), (page, 16), (page + 3, 13),
        (page + 4, 12), (page + 5, 12), (page, 256), (page + 7, 300), (page + 9, 7),
        (page + PAGE - 5, 100), (page + PAGE - 16, 32), (page + PAGE - 256, 512),
        (page + 3, 8192), (page, 8192), (page + 2 * PAGE - 1, 2),
    ]
    for reader in env.readers:
        for address, length in cases:
            reader.queue(address + reader.index * 3 * PAGE, length)
    await env.wait_done(60000)
    check(completed_reads(env) == RD_CLIENTS * len(cases), "not every read completed")
    dut._log.info("directed reads: %d requests checked", completed_reads(env))


@cocotb.test()
async def test_random_reads(dut):
    """Random unaligned reads on all clients with backpressure everywhere."""
    env = DmaEnv(dut, seed=23)
    await env.start()
    set_backpressure(env, env.rng, 1)
    count = 0
    for reader in env.readers:
        for _ in range(30):
            reader.queue(*random_read(env.rng))
            count += 1
    await env.wait_done(400000)
    check(completed_reads(env) == count, "not every read completed")
    crossings = sum(1 for _, address, length in
                    [(c, a, l) for reader in env.readers for c, a, l, _ in reader.completed]
                    if (address % PAGE) + length > PAGE)
    check(crossings > 10, f"only {crossings} requests crossed a 4 KB boundary")
    dut._log.info("random reads: %d requests, %d crossing 4 KB, %d bursts", count, crossings,
                  len(env.slave.ar_log))


@cocotb.test()
async def test_random_writes(dut):
    """Random write requests on both clients, split at 16 beats and 4 KB."""
    env = DmaEnv(dut, seed=37)
    await env.start()
    set_backpressure(env, env.rng, 1)
    space = WriteSpace(env.rng)
    count = 0
    for _ in range(14):
        for index in range(WR_CLIENTS):
            queue_write(env, space, index, random_beats(env.rng))
            count += 1
    await env.wait_done(300000)
    check(completed_writes(env) == count, "not every write completed")
    checked = env.check_writes()
    crossings = sum(1 for writer in env.writers for _, address, beats, _ in writer.completed
                    if (address % PAGE) + beats * BEAT > PAGE)
    check(crossings > 3, f"only {crossings} write requests crossed a 4 KB boundary")
    dut._log.info("random writes: %d requests, %d bytes checked, %d bursts", count, checked,
                  len(env.slave.aw_log))


@cocotb.test()
async def test_read_errors(dut):
    """SLVERR and DECERR on chosen beats reach the right request with rsp_last."""
    env = DmaEnv(dut, seed=41)
    await env.start()
    set_backpressure(env, env.rng, 1)
    memory = env.memory
    base = MEM_BASE + 40 * PAGE
    cases = []

    # Error on the first beat of an unaligned request, which only primes the realigner
    memory.read_errors[base] = SLVERR
    cases.append((base + 5, 40))
    # Error on the last beat
    memory.read_errors[base + PAGE + 48] = DECERR
    cases.append((base + PAGE + 3, 55))
    # Two errors, the first one is reported
    memory.read_errors[base + 2 * PAGE + 64] = DECERR
    memory.read_errors[base + 2 * PAGE + 128] = SLVERR
    cases.append((base + 2 * PAGE + 1, 400))
    # Error in the second burst of a request that crosses 4 KB
    memory.read_errors[base + 4 * PAGE] = SLVERR
    cases.append((base + 4 * PAGE - 30, 200))
    # Error on the beat that feeds the flush step
    memory.read_errors[base + 5 * PAGE + 32] = SLVERR
    cases.append((base + 5 * PAGE + 4, 40))
    # Clean request next to an error beat
    cases.append((base + 5 * PAGE + 48, 64))
    # Request that runs past the end of the memory, answered by DECERR
    cases.append((MEM_BASE + MEM_SIZE - 100, 300))
    # Request wholly outside the memory
    cases.append((MEM_BASE + MEM_SIZE + 7 * PAGE + 9, 70))

    for reader in env.readers:
        for address, length in cases:
            reader.queue(address, length)

    # Random reads over a page sprinkled with errors
    sprinkled = MEM_BASE + 80 * PAGE
    for _ in range(40):
        memory.read_errors[sprinkled + env.rng.randrange(0, 8 * PAGE, BEAT)] = env.rng.choice((SLVERR, DECERR))
    for reader in env.readers:
        for _ in range(10):
            reader.queue(*random_read(env.rng, (sprinkled - 512, sprinkled + 8 * PAGE + 512),
                                      env.rng.randint(1, 1500)))
    await env.wait_done(300000)
    errors = [entry for reader in env.readers for entry in reader.completed if entry[3] != OKAY]
    kinds = {entry[3] for entry in errors}
    check(kinds == {SLVERR, DECERR}, f"error kinds seen {kinds}")
    dut._log.info("read errors: %d requests, %d ended with an error", completed_reads(env), len(errors))


@cocotb.test()
async def test_write_errors(dut):
    """SLVERR and DECERR on write bursts give one response per request with the first error."""
    env = DmaEnv(dut, seed=43)
    await env.start()
    set_backpressure(env, env.rng, 1)
    memory = env.memory
    space = WriteSpace(env.rng)
    for index in range(WR_CLIENTS):
        for beats, error_beats in ((1, (0,)), (2, (1,)), (40, (20, 33)), (300, (250,)), (17, (16,)),
                                   (5, ())):
            address = space.take(beats)
            for number, beat in enumerate(error_beats):
                memory.write_errors[address + beat * BEAT] = DECERR if number == 0 and beats % 2 else SLVERR
            queue_write(env, space, index, beats, address)
    # A request that ends outside the memory
    queue_write(env, space, 1, 20, MEM_BASE + MEM_SIZE - 5 * BEAT)
    await env.wait_done(200000)
    kinds = {entry[3] for writer in env.writers for entry in writer.completed}
    check(kinds == {OKAY, SLVERR, DECERR}, f"write results seen {kinds}")
    checked = env.check_writes()
    dut._log.info("write errors: %d requests, %d bytes checked", completed_writes(env), checked)


@cocotb.test()
async def test_mixed_traffic(dut):
    """All six clients at once, with errors and backpressure on every channel."""
    env = DmaEnv(dut, seed=59)
    await env.start()
    set_backpressure(env, env.rng, 1)
    rng = env.rng
    memory = env.memory
    for _ in range(60):
        memory.read_errors[rng.randrange(READ_AREA[0], READ_AREA[1], BEAT)] = rng.choice((SLVERR, DECERR))
    space = WriteSpace(rng)
    reads = writes = 0
    for reader in env.readers:
        for _ in range(20):
            reader.queue(*random_read(rng))
            reads += 1
    for _ in range(10):
        for index in range(WR_CLIENTS):
            beats = random_beats(rng)
            address = space.take(beats)
            if rng.random() < 0.3:
                memory.write_errors[address + rng.randrange(beats) * BEAT] = rng.choice((SLVERR, DECERR))
            queue_write(env, space, index, beats, address)
            writes += 1
    await env.wait_done(500000)
    check(completed_reads(env) == reads and completed_writes(env) == writes, "traffic incomplete")
    env.check_writes()
    dut._log.info("mixed: %d reads, %d writes, most reads in flight %d", reads, writes, env.slave.max_reads)


@cocotb.test()
async def test_priority(dut):
    """Competing read clients are granted in fixed priority order."""
    env = DmaEnv(dut, seed=61)
    await env.start()
    rng = env.rng
    windows = [MEM_BASE + (100 + 10 * index) * PAGE for index in range(RD_CLIENTS)]
    rounds = 0
    for _ in range(12):
        subset = [index for index in range(RD_CLIENTS) if rng.random() < 0.7] or [3, 0]
        env.slave.ar_hold = True
        start = len(env.slave.ar_log)
        for index in subset:
            env.readers[index].queue(windows[index] + rng.randrange(0, PAGE - 256, BEAT), rng.randint(1, 256))
        await env.cycles(12)
        env.slave.ar_hold = False
        await env.wait_done(5000)
        order = []
        for _, address, _ in env.slave.ar_log[start:]:
            order.append((address - MEM_BASE) // PAGE // 10 - 10)
        check(order == sorted(subset), f"grant order {order} for clients {subset}")
        rounds += 1
    dut._log.info("priority: %d rounds in order", rounds)


@cocotb.test()
async def test_drain_fairness(dut):
    """A busy high-priority client does not hold back the beats buffered for another."""
    env = DmaEnv(dut, seed=83)
    await env.start()
    busy, quiet = env.readers[0], env.readers[3]
    busy.ready_rate = quiet.ready_rate = 0.0
    for number in range(3):
        busy.queue(MEM_BASE + (60 + 2 * number) * PAGE + 1, 8192)
    quiet.queue(MEM_BASE + 70 * PAGE + 9, 200)
    await env.cycles(300)
    busy.ready_rate = quiet.ready_rate = 1.0
    release = env.cycle
    await env.cycles(40)
    early = [cycle for cycle in quiet.beat_cycles if cycle > release]
    check(len(early) >= 12, f"quiet client got {len(early)} beats in the 40 cycles after release")
    check(early[0] - release <= 8, f"quiet client waited {early[0] - release} cycles for its first beat")
    await env.wait_done(20000)
    dut._log.info("drain fairness: first beat %d cycles after release", early[0] - release)


@cocotb.test()
async def test_outstanding_limit(dut):
    """A slow slave sees exactly the read limit in flight, and never more."""
    env = DmaEnv(dut, seed=67)
    await env.start()
    env.slave.r_latency = (40, 60)
    for reader in env.readers:
        for _ in range(6):
            reader.queue(*random_read(env.rng, length=env.rng.randint(2000, 8192)))
    await env.wait_done(200000)
    check(env.slave.max_reads == READS_MAX, f"most reads in flight {env.slave.max_reads}")
    dut._log.info("outstanding: peak %d reads in flight", env.slave.max_reads)


@cocotb.test()
async def test_slow_client(dut):
    """A client that takes no beats holds only its own buffer space."""
    env = DmaEnv(dut, seed=71)
    await env.start()
    rng = env.rng
    stalled = 1
    window = (MEM_BASE + 110 * PAGE, MEM_BASE + 118 * PAGE)
    others_area = (MEM_BASE, MEM_BASE + 100 * PAGE)
    env.readers[stalled].ready_rate = 0.0
    for _ in range(3):
        env.readers[stalled].queue(*random_read(rng, window, 8192))
    others = 0
    for reader in env.readers:
        if reader.index != stalled:
            for _ in range(12):
                reader.queue(*random_read(rng, others_area))
                others += 1
    space = WriteSpace(rng)
    for index in range(WR_CLIENTS):
        for _ in range(5):
            queue_write(env, space, index, random_beats(rng))
    start = env.cycle
    while sum(len(reader.completed) for reader in env.readers if reader.index != stalled) < others \
            or not all(writer.done() for writer in env.writers):
        check(env.cycle - start < 300000, "watchdog: other clients blocked by the stalled client")
        await env.cycles(1)
    taken = sum(length for _, address, length in env.slave.ar_log if window[0] <= address < window[1] + PAGE)
    bound = REGION_BEATS[stalled] + OUT_DEPTH + 1
    check(taken <= bound, f"stalled client took {taken} beats, bound {bound}")
    check(taken >= REGION_BEATS[stalled], f"stalled client took only {taken} beats")
    env.readers[stalled].ready_rate = 1.0
    await env.wait_done(100000)
    dut._log.info("slow client: %d beats fetched while stalled, bound %d", taken, bound)


@cocotb.test()
async def test_stop_withdraw(dut):
    """Stops of the normal descriptor client alone withdraw the requests not yet offered on AR."""
    env = DmaEnv(dut, seed=89)
    await env.start()
    rng = env.rng
    client = env.readers[2]
    windows = [MEM_BASE + (64 + 2 * number) * PAGE for number in range(32)]
    queued = 0

    # Held AR: one burst waits on AR, one request in the splitter and one in the holding register
    env.slave.ar_hold = True
    for number in range(4):
        client.queue(windows[number] + 64 * number, 64)
        queued += 1
    await env.cycles(20)
    offered = sum(1 for request in client.active if request["offered"])
    check(len(client.active) == 3 and offered == 1,
          f"{len(client.active)} requests taken and {offered} offered with AR held")
    client.take_back = True
    client.stop = 1
    await env.cycles(1)
    client.stop = 0
    await env.cycles(2)
    check([count for _, count in client.withdrawals] == [2],
          f"withdrawals {client.withdrawals} after the stop with AR held")
    env.slave.ar_hold = False
    await env.wait_done(5000, "withdrawn requests offered again")

    # Random stops of 1 to 4 cycles over traffic on every client, with backpressure
    set_backpressure(env, rng, 1)
    other_area = (MEM_BASE, MEM_BASE + 64 * PAGE)
    for reader in env.readers:
        if reader is not client:
            for _ in range(15):
                reader.queue(*random_read(rng, other_area))
    for number in range(4, 64):
        length = rng.choice((32, 64, rng.randint(1, 2048)))
        offset = rng.randrange(0, PAGE, 64) if length <= 64 else rng.randint(0, PAGE - 1)
        client.queue(windows[number % len(windows)] + offset, length)
        queued += 1
    space = WriteSpace(rng)
    for index in range(WR_CLIENTS):
        for _ in range(4):
            queue_write(env, space, index, random_beats(rng))

    stops = []

    async def stopper():
        while not client.done():
            await env.cycles(rng.randint(0, 25))
            client.take_back = rng.random() < 0.5
            client.stop = 1
            stops.append(env.cycle)
            await env.cycles(rng.randint(1, 4))
            client.stop = 0

    stopping = cocotb.start_soon(stopper())
    await env.wait_done(400000)
    stopping.cancel()
    client.stop = 0
    await env.cycles(2)

    check(len(client.completed) == queued, f"{len(client.completed)} of {queued} requests completed")
    counts = [count for _, count in client.withdrawals[1:]]
    check(1 in counts and 2 in counts, f"random stops withdrew only {sorted(set(counts))}")
    check(len(stops) > len(counts), "every random stop found a request to withdraw")
    env.check_writes()
    dut._log.info("stop and withdraw: %d stops, %d withdrawals of one, %d of two", len(stops) + 1,
                  counts.count(1), counts.count(2) + 1)


@cocotb.test()
async def test_reset_mid_traffic(dut):
    """Reset with reads in flight and a write burst half sent, then new traffic."""
    env = DmaEnv(dut, seed=73)
    await env.start()
    rng = env.rng
    for attempt in range(3):
        set_backpressure(env, rng, 1)
        space = WriteSpace(rng)
        for reader in env.readers:
            for _ in range(4):
                reader.queue(*random_read(rng, length=rng.randint(500, 8192)))
        for index in range(WR_CLIENTS):
            queue_write(env, space, index, rng.randint(60, 400))
        start = env.cycle
        while not (env.slave.reads_out >= 1 and env.slave.w_burst is not None
                   and 0 < env.slave.w_burst["received"] < env.slave.w_burst["length"]):
            check(env.cycle - start < 20000, "watchdog: no mid-traffic point reached")
            await env.cycles(1)
        reads_in_flight = env.slave.reads_out
        env.hold_pending_in_reset = True
        env.set_reset(0)
        await env.cycles(1)

        # New requests are already valid in the first cycle after reset
        for reader in env.readers:
            reader.queue(*random_read(rng))
        for index in range(WR_CLIENTS):
            queue_write(env, space, index, rng.randint(1, 70))
        await env.cycles(2 + attempt)
        env.set_reset(1)
        env.hold_pending_in_reset = False
        await env.wait_done(100000, f"traffic after reset {attempt}")
        env.check_writes()
        for writer in env.writers:
            writer.written.clear()
        dut._log.info("reset %d with %d reads in flight, traffic after it completed", attempt,
                      reads_in_flight)


@cocotb.test()
async def test_throughput(dut):
    """One beat per cycle on the read data, client and write data streams."""
    env = DmaEnv(dut, seed=79)
    await env.start()
    env.slave.r_latency = (8, 8)
    for offset in (0, 5):
        env.slave.r_beats.clear()
        reader = env.readers[1]
        reader.completed.clear()
        for number in range(4):
            reader.queue(MEM_BASE + (20 + 4 * number) * PAGE + offset, 8192)
        start = env.cycle
        await env.wait_done(20000)
        beats = len(env.slave.r_beats)
        span = env.slave.r_beats[-1][0] - env.slave.r_beats[0][0] + 1
        check(beats / span >= 0.95, f"read data used {beats} of {span} cycles at offset {offset}")
        client_span = reader.completed[-1][0] - start
        client_beats = 4 * 8192 // BEAT
        check(client_beats / client_span >= 0.9, f"client took {client_beats} beats in {client_span} cycles")
        check(0 in env.idle_log[-client_span:], "idle stayed high during traffic")
        dut._log.info("throughput offset %d: %d beats in %d cycles on R, %d cycles to the client",
                      offset, beats, span, client_span)

    # Back-to-back descriptor-sized requests on one client
    reader = env.readers[0]
    reader.beat_cycles.clear()
    for number in range(48):
        reader.queue(MEM_BASE + 30 * PAGE + number * 64, 64)
    await env.wait_done(20000)
    span = reader.beat_cycles[-1] - reader.beat_cycles[0] + 1
    check(len(reader.beat_cycles) == 192, "short requests delivered the wrong beat count")
    check(192 / span >= 0.9, f"192 beats of short requests took {span} cycles")
    dut._log.info("throughput short requests: 192 beats in %d cycles", span)

    # All read clients at once share the read data channel
    env.slave.r_beats.clear()
    for reader in env.readers:
        for number in range(2):
            reader.queue(MEM_BASE + (40 + 8 * reader.index + 4 * number) * PAGE + 3, 8192)
    await env.wait_done(40000)
    beats = len(env.slave.r_beats)
    span = env.slave.r_beats[-1][0] - env.slave.r_beats[0][0] + 1
    check(beats / span >= 0.95, f"shared read data used {beats} of {span} cycles")

    # Write data
    space = WriteSpace(env.rng)
    env.slave.w_beats.clear()
    queue_write(env, space, 1, 1023)
    await env.wait_done(20000)
    beats = len(env.slave.w_beats)
    span = env.slave.w_beats[-1][0] - env.slave.w_beats[0][0] + 1
    check(beats / span >= 0.95, f"write data used {beats} of {span} cycles")
    env.check_writes()
    dut._log.info("throughput writes: %d beats in %d cycles", beats, span)
