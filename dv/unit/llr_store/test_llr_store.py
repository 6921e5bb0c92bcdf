# ---------------------------------------------------------------------------
# test_llr_store.py : channel LLR store traffic and ECC injection
# ---------------------------------------------------------------------------
import random

import cocotb
from cocotb.triggers import RisingEdge

from llr_store_env import CODE_W, DATA_W, LOADERS, PORTS, ROWS, WAIT_BOUND, StoreBench

LOADER_NAMES = ("SCL0", "BP", "SCL1")


async def run_traffic(bench, cycles):
    bench.running = True
    await bench.cycles(cycles)
    await bench.quiesce()


# ---------------------------------------------------------------------------
# Random traffic on the drain and the three loaders
# ---------------------------------------------------------------------------
@cocotb.test()
@cocotb.parametrize(load=["light", "heavy", "uneven"])
async def test_random_traffic(dut, load):
    rng = random.Random({"light": 10, "heavy": 11, "uneven": 12}[load])
    rates = {"light": (0.3, (0.3, 0.3, 0.3)), "heavy": (1.0, (1.0, 1.0, 1.0)),
             "uneven": (0.8, (0.1, 0.9, 0.5))}[load]
    bench = StoreBench(dut, rng, write_rate=rates[0], load_rate=rates[1])
    await bench.start()
    await bench.fill()
    await run_traffic(bench, 3000)
    assert min(bench.responses) > 100, f"responses {bench.responses}"
    assert max(bench.max_wait) <= WAIT_BOUND, f"longest waits {bench.max_wait}"
    assert bench.corrected == 0 and bench.uncorrectable == 0
    dut._log.info("responses %s, longest waits %s", bench.responses, bench.max_wait)


@cocotb.test()
async def test_round_robin(dut):
    """The drain and the three loaders all waiting: each takes one row in
    four cycles, and none waits more than three."""
    rng = random.Random(20)
    bench = StoreBench(dut, rng, write_rate=1.0, load_rate=(1.0,) * LOADERS)
    await bench.start()
    await bench.fill()
    writes_before = len(bench.memory)
    bench.running = True
    start = bench.responses[:]
    start_writes = bench.writes_taken
    await bench.cycles(400)
    await bench.quiesce()
    served = [bench.responses[i] - start[i] for i in range(LOADERS)]
    served.append(bench.writes_taken - start_writes)
    assert all(95 <= count <= 105 for count in served), f"rows served (loaders, drain) {served}"
    assert max(bench.max_wait) == WAIT_BOUND, f"longest waits {bench.max_wait}"
    assert writes_before == ROWS


@cocotb.test()
async def test_wait_bound_each_loader(dut):
    """Each port in turn offers two rows back to back while the other three
    stream, joining in every arbitration state: a row is taken after at most
    three rows of the others, and the second row waits exactly that long."""
    rng = random.Random(25)
    bench = StoreBench(dut, rng, write_rate=0.0, load_rate=(0.0,) * LOADERS)
    await bench.start()
    await bench.fill()
    waits = {}
    for port in range(PORTS):
        for phase in range(PORTS):
            # others stream, the port under test joins after `phase` cycles
            bench.write_rate = 0.0 if port == 0 else 1.0
            bench.load_rate = [0.0 if port == loader + 1 else 1.0 for loader in range(LOADERS)]
            bench.running = True
            await bench.cycles(phase + 5)
            for _ in range(2):
                if port == 0:
                    bench.writes.append((rng.randrange(ROWS), rng.getrandbits(DATA_W)))
                else:
                    bench.loads[port - 1].append(rng.choice(list(bench.memory)))
            bench.max_wait[port] = 0
            await bench.cycles(12)
            waits[(port, phase)] = bench.max_wait[port]
            await bench.quiesce()
    assert max(waits.values()) <= WAIT_BOUND, f"waits {waits}"
    assert max(waits.values()) == WAIT_BOUND, f"the bound was never reached: {waits}"
    dut._log.info("longest wait of each port: %s",
                  [max(w for (p, _), w in waits.items() if p == port) for port in range(PORTS)])


# ---------------------------------------------------------------------------
# Single-bit errors at every code-word position
# ---------------------------------------------------------------------------
@cocotb.test()
async def test_single_error_positions(dut):
    rng = random.Random(30)
    bench = StoreBench(dut, rng)
    await bench.start()
    await bench.fill()
    for position in range(CODE_W):
        address = rng.randrange(ROWS)
        loader = position % LOADERS
        await bench.arm(False, position, rng.randrange(256))
        await bench.write_row(address, rng.getrandbits(DATA_W))
        assert bench.flips[address] == [position]
        await bench.read_row(address, loader)
        # the arm is consumed: the next write of the row is clean
        await bench.write_row(address, rng.getrandbits(DATA_W))
        assert bench.flips[address] == []
        await bench.read_row(address, (loader + 1) % LOADERS)
    assert bench.corrected == CODE_W and bench.uncorrectable == 0
    assert len(bench.events) == CODE_W
    # the event names the loader that read the row, for each of the three
    assert all(count >= CODE_W // LOADERS for count in bench.event_loaders), \
        f"events per loader {bench.event_loaders}"


# ---------------------------------------------------------------------------
# Double-bit errors, and injections that flip nothing
# ---------------------------------------------------------------------------
@cocotb.test()
async def test_double_errors(dut):
    rng = random.Random(40)
    bench = StoreBench(dut, rng)
    await bench.start()
    await bench.fill()
    pairs = [(0, 1), (95, 96), (96, 103), (0, 103), (50, 50), (7, 104), (200, 3), (104, 255)]
    pairs += [tuple(rng.sample(range(CODE_W), 2)) for _ in range(60)]
    for first, second in pairs:
        address = rng.randrange(ROWS)
        await bench.arm(True, first, second)
        await bench.write_row(address, rng.getrandbits(DATA_W))
        await bench.read_row(address, rng.randrange(LOADERS))
        # read twice: the error stays in the RAM until the row is rewritten
        await bench.read_row(address, rng.randrange(LOADERS))
    uncorrectable_pairs = [pair for pair in pairs if pair[0] != pair[1] and max(pair) < CODE_W]
    assert bench.uncorrectable == 2 * len(uncorrectable_pairs)
    # one flip in range counts as a single error
    single_pairs = [pair for pair in pairs if pair[0] != pair[1] and min(pair) < CODE_W <= max(pair)]
    assert bench.corrected == 2 * len(single_pairs)


# ---------------------------------------------------------------------------
# Injection under random traffic
# ---------------------------------------------------------------------------
@cocotb.test()
async def test_inject_under_traffic(dut):
    rng = random.Random(50)
    bench = StoreBench(dut, rng, write_rate=0.4, load_rate=(0.6, 0.6, 0.6))
    await bench.start()
    await bench.fill()
    bench.running = True
    for index in range(80):
        double = index % 3 == 0
        await bench.arm(double, rng.randrange(CODE_W), rng.randrange(CODE_W))
        for _ in range(200):
            if not bench.injection_pending():
                break
            await bench.cycles(1)
        else:
            raise AssertionError("watchdog: armed injection never used")
        await bench.cycles(rng.randrange(30))
    await bench.quiesce()
    # each injected row that was read raised one event per read
    assert bench.corrected + bench.uncorrectable == len(bench.events)
    assert bench.corrected > 20 and bench.uncorrectable > 5, \
        f"corrected {bench.corrected}, uncorrectable {bench.uncorrectable}"
    assert min(bench.event_loaders) > 0, f"events per loader {bench.event_loaders}"


# ---------------------------------------------------------------------------
# Reset in mid-traffic, then requests in the first cycle after it
# ---------------------------------------------------------------------------
@cocotb.test()
async def test_reset_mid_traffic(dut):
    rng = random.Random(60)
    bench = StoreBench(dut, rng, write_rate=0.7, load_rate=(0.7, 0.7, 0.7))
    await bench.start()
    await bench.fill()
    for _ in range(6):
        bench.running = True
        await bench.cycles(rng.randrange(20, 200))
        # requests still offered at the reset are abandoned by their senders
        bench.running = False
        dut.rst_n.value = 0
        for _ in range(3):
            await RisingEdge(dut.clk)
            assert int(dut.st_wr_ready.value) == 0 and int(dut.ld_req_ready.value) == 0
            assert int(dut.ld_rsp_valid.value) == 0 and int(dut.ecc_event_valid.value) == 0
        await bench.reset(1)
        # a write and every load offered in the first cycle after reset
        bench.writes.append((rng.randrange(ROWS), rng.getrandbits(DATA_W)))
        for loader in range(LOADERS):
            bench.loads[loader].append(rng.choice(list(bench.memory)))
        bench._drive()
        await bench.quiesce()
    await run_traffic(bench, 300)


# ---------------------------------------------------------------------------
# Loads and a write of the same row offered together
# ---------------------------------------------------------------------------
@cocotb.test()
async def test_read_after_write(dut):
    rng = random.Random(70)
    bench = StoreBench(dut, rng)
    await bench.start()
    await bench.fill()
    for _ in range(100):
        address = rng.randrange(ROWS)
        # the order of acceptance decides which data each load returns
        bench.writes.append((address, rng.getrandbits(DATA_W)))
        for loader in range(LOADERS):
            bench.loads[loader].append(address)
        await bench.cycles(rng.randrange(4))
        bench.writes.append((address, rng.getrandbits(DATA_W)))
        bench.loads[rng.randrange(LOADERS)].append(address)
        await bench.quiesce()
    assert sum(bench.responses) == 100 * (LOADERS + 1)
