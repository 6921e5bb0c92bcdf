# ---------------------------------------------------------------------------
# dma_env.py : DMA testbench with AXI slave and client models
# ---------------------------------------------------------------------------

import random
from collections import deque

from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge, Timer
import cocotb

ADDR_WIDTH = 40
RD_CLIENTS = 4
WR_CLIENTS = 2
BEAT = 16
PAGE = 4096
READS_MAX = 8

# Read buffer space of each read client, in beats
REGION_BEATS = (32, 64, 16, 16)

# Read clients that honour rd_stop: the two descriptor clients
STOP_CLIENTS = (0, 2)

OKAY = 0
EXOKAY = 1
SLVERR = 2
DECERR = 3

MEM_BASE = 0xA5_4000_0000
MEM_SIZE = 1 << 20


class TestbenchError(AssertionError):
    pass


def check(condition, message):
    if not condition:
        raise TestbenchError(message)


def place(value, index, width, item):
    mask = ((1 << width) - 1) << (index * width)
    return (value & ~mask) | ((item & ((1 << width) - 1)) << (index * width))


def sample(signal):
    """Returns the integer value of a signal, or None if it holds X or Z."""
    value = signal.value
    if not value.is_resolvable:
        return None
    return int(value)


def sample_fields(signal, count, width):
    """Returns the lanes of a flat bus, each an integer or None if it holds X or Z."""
    text = str(signal.value)
    total = len(text)
    lanes = []
    for index in range(count):
        part = text[total - (index + 1) * width:total - index * width]
        lanes.append(int(part, 2) if part.strip("01") == "" else None)
    return lanes


# ===========================================================================
# Memory
# ===========================================================================


class Memory:
    def __init__(self, rng):
        self.data = bytearray(rng.randbytes(MEM_SIZE))
        self.read_errors = {}
        self.write_errors = {}

    @staticmethod
    def inside(address, length=BEAT):
        return MEM_BASE <= address and address + length <= MEM_BASE + MEM_SIZE

    def beat_resp(self, beat_address, write):
        errors = self.write_errors if write else self.read_errors
        if beat_address in errors:
            return errors[beat_address]
        if not self.inside(beat_address):
            return DECERR
        return OKAY

    def read_beat(self, beat_address):
        if not self.inside(beat_address):
            return 0
        offset = beat_address - MEM_BASE
        return int.from_bytes(self.data[offset:offset + BEAT], "little")

    def write_beat(self, beat_address, data, strobes):
        offset = beat_address - MEM_BASE
        raw = data.to_bytes(BEAT, "little")
        for lane in range(BEAT):
            if strobes >> lane & 1:
                self.data[offset + lane] = raw[lane]

    def byte(self, address):
        return self.data[address - MEM_BASE]

    def expected_read(self, address, length):
        """Dense beats and first error of a read request, from the memory contents."""
        first_beat = address & ~0xF
        last_beat = (address + length - 1) & ~0xF
        error = OKAY
        good = {}
        for beat_address in range(first_beat, last_beat + BEAT, BEAT):
            resp = self.beat_resp(beat_address, write=False)
            good[beat_address] = resp in (OKAY, EXOKAY)
            if error == OKAY and resp in (SLVERR, DECERR):
                error = resp
        beats = []
        for index in range((length + BEAT - 1) // BEAT):
            raw = bytearray(BEAT)
            for lane in range(BEAT):
                position = index * BEAT + lane
                byte_address = address + position
                if position < length and good[byte_address & ~0xF]:
                    raw[lane] = self.byte(byte_address)
            beats.append(int.from_bytes(raw, "little"))
        return beats, error

    def expected_write_error(self, address, beats):
        for index in range(beats):
            resp = self.beat_resp(address + index * BEAT, write=True)
            if resp in (SLVERR, DECERR):
                return resp
        return OKAY


# ===========================================================================
# AXI slave
# ===========================================================================


class AxiSlave:
    def __init__(self, dut, memory, rng):
        self.dut = dut
        self.memory = memory
        self.rng = rng
        self.ar_ready_rate = 1.0
        self.aw_ready_rate = 1.0
        self.w_ready_rate = 1.0
        self.r_valid_rate = 1.0
        self.b_valid_rate = 1.0
        self.r_latency = (2, 2)
        self.b_latency = (1, 1)
        self.ar_hold = False
        self.ar_log = []
        self.aw_log = []
        self.r_beats = []
        self.w_beats = []
        self.max_reads = 0
        self.max_writes = 0
        self.clear()

    def clear(self):
        self.reads = deque()
        self.r_current = None
        self.writes = deque()
        self.w_burst = None
        self.responses = deque()
        self.b_current = None
        self.reads_out = 0
        self.aw_count = 0
        self.b_count = 0
        self.drive_arready = 0
        self.drive_awready = 0
        self.drive_wready = 0
        self.drive_r = None
        self.drive_b = None
        self.last = None

    # Outputs
    def drive(self):
        dut = self.dut
        dut.m_axi_arready.value = self.drive_arready
        dut.m_axi_awready.value = self.drive_awready
        dut.m_axi_wready.value = self.drive_wready
        if self.drive_r is None:
            dut.m_axi_rvalid.value = 0
        else:
            data, resp, last = self.drive_r
            dut.m_axi_rvalid.value = 1
            dut.m_axi_rdata.value = data
            dut.m_axi_rresp.value = resp
            dut.m_axi_rlast.value = last
            dut.m_axi_rid.value = 0
        if self.drive_b is None:
            dut.m_axi_bvalid.value = 0
        else:
            dut.m_axi_bvalid.value = 1
            dut.m_axi_bresp.value = self.drive_b
            dut.m_axi_bid.value = 0

    def reset_drive(self):
        dut = self.dut
        for name in ("m_axi_arready", "m_axi_awready", "m_axi_wready", "m_axi_rvalid", "m_axi_bvalid"):
            getattr(dut, name).value = 0
        dut.m_axi_rdata.value = 0
        dut.m_axi_rresp.value = 0
        dut.m_axi_rlast.value = 0
        dut.m_axi_rid.value = 0
        dut.m_axi_bresp.value = 0
        dut.m_axi_bid.value = 0

    def read_ports(self):
        dut = self.dut
        names = (
            "m_axi_arvalid", "m_axi_araddr", "m_axi_arlen", "m_axi_arsize", "m_axi_arburst",
            "m_axi_arid", "m_axi_arlock", "m_axi_arcache", "m_axi_arprot", "m_axi_arqos",
            "m_axi_awvalid", "m_axi_awaddr", "m_axi_awlen", "m_axi_awsize", "m_axi_awburst",
            "m_axi_awid", "m_axi_awlock", "m_axi_awcache", "m_axi_awprot", "m_axi_awqos",
            "m_axi_wvalid", "m_axi_wdata", "m_axi_wstrb", "m_axi_wlast",
            "m_axi_rready", "m_axi_bready",
        )
        return {name[6:]: sample(getattr(dut, name)) for name in names}

    def check_address(self, kind, port, cycle):
        address = port[kind + "addr"]
        length = port[kind + "len"] + 1
        check(port[kind + "len"] <= 15, f"cycle {cycle}: {kind}len {length - 1} over 15")
        check(port[kind + "size"] == 4, f"cycle {cycle}: {kind}size {port[kind + 'size']}")
        check(port[kind + "burst"] == 1, f"cycle {cycle}: {kind}burst not INCR")
        check(port[kind + "id"] == 0, f"cycle {cycle}: {kind}id not 0")
        check(port[kind + "lock"] == 0 and port[kind + "cache"] == 3 and port[kind + "prot"] == 0
              and port[kind + "qos"] == 0, f"cycle {cycle}: {kind} attributes")
        check(address % BEAT == 0, f"cycle {cycle}: {kind}addr {address:#x} not aligned")
        check((address % PAGE) + length * BEAT <= PAGE,
              f"cycle {cycle}: {kind} burst {address:#x} len {length} crosses 4 KB")
        return address, length

    def sample(self, cycle, reset_now, reset_before):
        port = self.read_ports()
        if reset_before:
            quiet = ("arvalid", "awvalid", "wvalid", "rready", "bready")
            for name in quiet:
                check(port[name] == 0, f"cycle {cycle}: {name} not low in reset")
        if reset_now:
            self.clear()
            self.last = None
            return
        for name in ("arvalid", "awvalid", "wvalid", "rready", "bready"):
            check(port[name] is not None, f"cycle {cycle}: {name} unknown after reset")

        # Handshake rules against the previous cycle
        previous = self.last
        if previous is not None:
            for kind, payload in (("ar", ("araddr", "arlen")), ("aw", ("awaddr", "awlen")),
                                  ("w", ("wdata", "wstrb", "wlast"))):
                if previous[kind + "valid"] and not previous[kind + "ready_driven"]:
                    check(port[kind + "valid"] == 1, f"cycle {cycle}: {kind}valid dropped before ready")
                    for name in payload:
                        check(port[name] == previous[name], f"cycle {cycle}: {name} changed while stalled")
        port["arready_driven"] = self.drive_arready
        port["awready_driven"] = self.drive_awready
        port["wready_driven"] = self.drive_wready
        self.last = port

        if self.reads_out > 0:
            check(port["rready"] == 1, f"cycle {cycle}: rready low with reads outstanding")
        if self.aw_count > self.b_count:
            check(port["bready"] == 1, f"cycle {cycle}: bready low with writes outstanding")

        # Read data beat
        if self.drive_r is not None and port["rready"]:
            burst = self.reads[0]
            self.r_beats.append((cycle, burst["address"] + burst["sent"] * BEAT))
            burst["sent"] += 1
            if burst["sent"] == burst["length"]:
                self.reads.popleft()
                self.reads_out -= 1
            self.drive_r = None

        # Read address
        if port["arvalid"] and self.drive_arready:
            address, length = self.check_address("ar", port, cycle)
            self.reads.append({"address": address, "length": length, "sent": 0,
                               "due": cycle + self.rng.randint(*self.r_latency)})
            self.reads_out += 1
            self.max_reads = max(self.max_reads, self.reads_out)
            check(self.reads_out <= READS_MAX, f"cycle {cycle}: {self.reads_out} reads outstanding")
            self.ar_log.append((cycle, address, length))

        # Write data, checked against addresses accepted in earlier cycles
        if port["wvalid"] and self.drive_wready:
            if self.w_burst is None:
                check(len(self.writes) > 0, f"cycle {cycle}: write data before its address")
                self.w_burst = self.writes.popleft()
            burst = self.w_burst
            address = burst["address"] + burst["received"] * BEAT
            burst["received"] += 1
            check(port["wlast"] == (burst["received"] == burst["length"]),
                  f"cycle {cycle}: wlast wrong on beat {burst['received']} of {burst['length']}")
            resp = self.memory.beat_resp(address, write=True)
            if resp == OKAY:
                self.memory.write_beat(address, port["wdata"], port["wstrb"])
            elif burst["resp"] == OKAY:
                burst["resp"] = resp
            self.w_beats.append((cycle, address))
            if burst["received"] == burst["length"]:
                self.responses.append((cycle + self.rng.randint(*self.b_latency), burst["resp"]))
                self.w_burst = None

        # Write address
        if port["awvalid"] and self.drive_awready:
            address, length = self.check_address("aw", port, cycle)
            self.writes.append({"address": address, "length": length, "received": 0, "resp": OKAY})
            self.aw_count += 1
            self.max_writes = max(self.max_writes, self.aw_count - self.b_count)
            self.aw_log.append((cycle, address, length))

        # Write response
        if self.drive_b is not None and port["bready"]:
            self.b_count += 1
            self.drive_b = None

        # Next outputs
        self.drive_arready = int(not self.ar_hold and self.rng.random() < self.ar_ready_rate)
        self.drive_awready = int(self.rng.random() < self.aw_ready_rate)
        self.drive_wready = int(self.rng.random() < self.w_ready_rate)
        if self.drive_r is None and self.reads and self.reads[0]["due"] <= cycle:
            if self.rng.random() < self.r_valid_rate:
                burst = self.reads[0]
                address = burst["address"] + burst["sent"] * BEAT
                resp = self.memory.beat_resp(address, write=False)
                data = self.memory.read_beat(address) if resp == OKAY else self.rng.getrandbits(128)
                self.drive_r = (data, resp, int(burst["sent"] + 1 == burst["length"]))
        if self.drive_b is None and self.responses and self.responses[0][0] <= cycle:
            if self.rng.random() < self.b_valid_rate:
                self.drive_b = self.responses.popleft()[1]

    def busy(self):
        return bool(self.reads or self.writes or self.w_burst or self.responses
                    or self.drive_b is not None or self.drive_r is not None)


# ===========================================================================
# Read client
# ===========================================================================


class ReadClient:
    def __init__(self, index, env):
        self.index = index
        self.env = env
        self.rng = env.rng
        self.ready_rate = 1.0
        self.gap = (0, 0)
        self.completed = []
        self.delivered_beats = 0
        self.beat_cycles = []
        self.withdrawals = []
        self.stop = 0
        self.take_back = False
        self.clear()

    def clear(self):
        self.pending = deque()
        self.active = deque()
        self.valid = 0
        self.request = None
        self.wait = 0
        self.ready = 0
        self.last_rsp = None
        self.stop_driven = 0
        self.due_withdrawn = 0

    def reset(self, hold):
        """Drops the traffic in flight. With hold, queued requests stay and one is already valid."""
        if not hold:
            self.clear()
            return
        request, valid, pending = self.request, self.valid, self.pending
        self.clear()
        self.pending = pending
        if valid:
            self.request = request
            self.valid = 1
        elif self.pending:
            self.request = self.pending.popleft()
            self.valid = 1

    def queue(self, address, length):
        self.pending.append((address, length))

    def drive_stop(self):
        """Drives this cycle's stop. A stopped client may take back its waiting request in the
        same cycle."""
        self.stop_driven = self.stop
        if self.stop and self.take_back and self.valid and self.index in STOP_CLIENTS:
            self.pending.appendleft(self.request)
            self.valid = 0
            self.request = None
        return self.stop

    def sample(self, cycle, reset_now, req_ready, rsp_valid, rsp_data, rsp_last, rsp_err,
               withdrawn=0, ar_offer=None):
        if reset_now:
            self.clear()
            return
        name = f"read client {self.index}"

        # Withdrawal of the requests that the last stop cycle found not yet offered on AR.
        # They are the newest ones, and the client offers them again after the stop.
        check(withdrawn == self.due_withdrawn,
              f"cycle {cycle}: {name} withdrew {withdrawn} requests, expected {self.due_withdrawn}")
        if withdrawn:
            taken = [self.active.pop() for _ in range(withdrawn)]
            check(not any(request["offered"] for request in taken),
                  f"cycle {cycle}: {name} withdrew a request already offered on AR")
            for request in taken:
                self.pending.appendleft((request["address"], request["length"]))
            self.withdrawals.append((cycle, withdrawn))

        # Response stream rules
        previous = self.last_rsp
        if previous is not None and previous[0] and not previous[4]:
            check(rsp_valid == 1, f"cycle {cycle}: {name} rsp_valid dropped before ready")
            check((rsp_data, rsp_last, rsp_err) == previous[1:4],
                  f"cycle {cycle}: {name} response changed while stalled")
        self.last_rsp = (rsp_valid, rsp_data, rsp_last, rsp_err, self.ready)

        if rsp_valid and self.ready:
            check(len(self.active) > 0, f"cycle {cycle}: {name} beat without a request")
            request = self.active[0]
            index = request["received"]
            expected = request["beats"][index]
            check(rsp_data == expected,
                  f"cycle {cycle}: {name} request {request['address']:#x}+{request['length']} beat "
                  f"{index}: got {rsp_data:032x} expected {expected:032x}")
            final = index + 1 == len(request["beats"])
            check(rsp_last == int(final), f"cycle {cycle}: {name} rsp_last {rsp_last} on beat {index}")
            if final:
                check(rsp_err == request["error"],
                      f"cycle {cycle}: {name} request {request['address']:#x}+{request['length']} "
                      f"error {rsp_err} expected {request['error']}")
                self.active.popleft()
                self.completed.append((cycle, request["address"], request["length"], rsp_err))
            else:
                check(rsp_err == OKAY, f"cycle {cycle}: {name} error on a beat that is not last")
                request["received"] += 1
            self.delivered_beats += 1
            self.beat_cycles.append(cycle)

        # A request counts as offered once a burst at its first beat is on AR. Requests are
        # offered in order, and a stop test gives each request its own address window, so
        # only the oldest request not yet offered can match.
        if ar_offer is not None:
            for request in self.active:
                if not request["offered"]:
                    if ar_offer == request["address"] & ~(BEAT - 1):
                        request["offered"] = True
                    break

        stopped = self.stop_driven and self.index in STOP_CLIENTS
        self.due_withdrawn = 0
        if stopped:
            check(req_ready == 0, f"cycle {cycle}: {name} took a request while stopped")
            self.due_withdrawn = sum(1 for request in self.active if not request["offered"])

        if self.valid and req_ready:
            address, length = self.request
            beats, error = self.env.memory.expected_read(address, length)
            self.active.append({"address": address, "length": length, "beats": beats,
                                "error": error, "received": 0, "accepted": cycle,
                                "offered": False})
            self.valid = 0
            self.request = None
            self.wait = self.rng.randint(*self.gap)

        # A client that takes back its request raises no new one while stopped
        if stopped and self.take_back:
            self.ready = int(self.rng.random() < self.ready_rate)
            return

        if not self.valid and self.pending:
            if self.wait > 0:
                self.wait -= 1
            else:
                self.request = self.pending.popleft()
                self.valid = 1
        self.ready = int(self.rng.random() < self.ready_rate)

    def done(self):
        return not self.pending and not self.active and not self.valid


# ===========================================================================
# Write client
# ===========================================================================


class WriteClient:
    def __init__(self, index, env):
        self.index = index
        self.env = env
        self.rng = env.rng
        self.data_rate = 1.0
        self.gap = (0, 0)
        self.completed = []
        self.written = []
        self.clear()

    def clear(self):
        self.pending = deque()
        self.data = deque()
        self.outstanding = deque()
        self.valid = 0
        self.request = None
        self.wait = 0
        self.beat = None

    def reset(self, hold):
        """Drops the traffic in flight. With hold, queued requests stay and one is already valid."""
        if not hold:
            self.clear()
            return
        request, valid, pending = self.request, self.valid, self.pending
        self.clear()
        self.pending = pending
        if valid:
            self.request = request
            self.valid = 1
        elif self.pending:
            self.request = self.pending.popleft()
            self.valid = 1

    def queue(self, address, beats, data, strobes):
        self.pending.append((address, beats, data, strobes))

    def sample(self, cycle, reset_now, req_ready, dat_ready, rsp_valid, rsp_err):
        if reset_now:
            self.clear()
            return
        name = f"write client {self.index}"

        if rsp_valid:
            check(len(self.outstanding) > 0, f"cycle {cycle}: {name} response without a request")
            request = self.outstanding[0]
            check(request["sent"] == request["beats"],
                  f"cycle {cycle}: {name} response before all data was taken")
            check(rsp_err == request["error"],
                  f"cycle {cycle}: {name} request {request['address']:#x} x{request['beats']} "
                  f"error {rsp_err} expected {request['error']}")
            self.outstanding.popleft()
            self.completed.append((cycle, request["address"], request["beats"], rsp_err))
            self.written.append(request)

        if self.beat is not None and dat_ready:
            request = self.beat[3]
            request["sent"] += 1
            self.beat = None

        if self.valid and req_ready:
            address, beats, data, strobes = self.request
            error = self.env.memory.expected_write_error(address, beats)
            request = {"address": address, "beats": beats, "data": data, "strobes": strobes,
                       "error": error, "sent": 0}
            self.outstanding.append(request)
            for index in range(beats):
                self.data.append((data[index], strobes[index], int(index == beats - 1), request))
            self.valid = 0
            self.request = None
            self.wait = self.rng.randint(*self.gap)

        if not self.valid and self.pending:
            if self.wait > 0:
                self.wait -= 1
            else:
                self.request = self.pending.popleft()
                self.valid = 1
        if self.beat is None and self.data and self.rng.random() < self.data_rate:
            self.beat = self.data.popleft()

    def done(self):
        return not self.pending and not self.outstanding and not self.valid


# ===========================================================================
# Environment
# ===========================================================================


class DmaEnv:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.memory = Memory(self.rng)
        self.slave = AxiSlave(dut, self.memory, self.rng)
        self.readers = [ReadClient(index, self) for index in range(RD_CLIENTS)]
        self.writers = [WriteClient(index, self) for index in range(WR_CLIENTS)]
        self.cycle = 0
        self.reset_now = True
        self.reset_before = False
        self.idle_log = []
        self.rst_n = 0
        self.hold_pending_in_reset = False

    async def start(self, reset_cycles=5):
        dut = self.dut
        dut.rst_n.value = 0
        self.clear_client_ports()
        self.slave.reset_drive()
        cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
        cocotb.start_soon(self.run())
        await self.cycles(reset_cycles)
        self.rst_n = 1

    def clear_client_ports(self):
        dut = self.dut
        for name in ("rd_req_valid", "rd_req_addr", "rd_req_bytes", "rd_stop", "rd_rsp_ready",
                     "wr_req_valid", "wr_req_addr", "wr_req_beats", "wr_dat_valid", "wr_dat_data",
                     "wr_dat_strb", "wr_dat_last"):
            getattr(dut, name).value = 0

    async def cycles(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.clk)

    def set_reset(self, level):
        self.rst_n = level

    # Client ports
    def drive(self):
        dut = self.dut
        dut.rst_n.value = self.rst_n
        valid = addr = size = ready = stop = 0
        for reader in self.readers:
            stop |= reader.drive_stop() << reader.index
            if reader.valid:
                address, length = reader.request
                valid |= 1 << reader.index
                addr = place(addr, reader.index, ADDR_WIDTH, address)
                size = place(size, reader.index, 14, length)
            ready |= reader.ready << reader.index
        dut.rd_req_valid.value = valid
        dut.rd_req_addr.value = addr
        dut.rd_req_bytes.value = size
        dut.rd_rsp_ready.value = ready
        dut.rd_stop.value = stop

        valid = addr = beats = dat_valid = data = strobes = last = 0
        for writer in self.writers:
            if writer.valid:
                valid |= 1 << writer.index
                addr = place(addr, writer.index, ADDR_WIDTH, writer.request[0])
                beats = place(beats, writer.index, 10, writer.request[1])
            if writer.beat is not None:
                dat_valid |= 1 << writer.index
                data = place(data, writer.index, 128, writer.beat[0])
                strobes = place(strobes, writer.index, 16, writer.beat[1])
                last |= writer.beat[2] << writer.index
        dut.wr_req_valid.value = valid
        dut.wr_req_addr.value = addr
        dut.wr_req_beats.value = beats
        dut.wr_dat_valid.value = dat_valid
        dut.wr_dat_data.value = data
        dut.wr_dat_strb.value = strobes
        dut.wr_dat_last.value = last
        self.slave.drive()

    def sample(self):
        dut = self.dut
        cycle = self.cycle
        reset_now = sample(dut.rst_n) != 1
        reset_before = self.reset_before
        if reset_before:
            for name in ("rd_req_ready", "rd_rsp_valid", "wr_req_ready", "wr_dat_ready", "wr_rsp_valid"):
                check(sample(getattr(dut, name)) == 0, f"cycle {cycle}: {name} not low in reset")
        self.slave.sample(cycle, reset_now, reset_before)
        if reset_now:
            for client in self.readers + self.writers:
                client.reset(self.hold_pending_in_reset)
            self.reset_before = True
            return
        self.reset_before = False

        rd_req_ready = sample(dut.rd_req_ready)
        rd_rsp_valid = sample(dut.rd_rsp_valid)
        rd_rsp_data = sample_fields(dut.rd_rsp_data, RD_CLIENTS, 128)
        rd_rsp_last = sample_fields(dut.rd_rsp_last, RD_CLIENTS, 1)
        rd_rsp_err = sample_fields(dut.rd_rsp_err, RD_CLIENTS, 2)
        rd_withdrawn = sample_fields(dut.rd_withdrawn, RD_CLIENTS, 2)
        ar_offer = sample(dut.m_axi_araddr) if sample(dut.m_axi_arvalid) else None
        for value, name in ((rd_req_ready, "rd_req_ready"), (rd_rsp_valid, "rd_rsp_valid")):
            check(value is not None, f"cycle {cycle}: {name} unknown")
        check(None not in rd_withdrawn, f"cycle {cycle}: rd_withdrawn unknown")
        for reader in self.readers:
            index = reader.index
            valid = rd_rsp_valid >> index & 1
            if valid:
                data, last, err = rd_rsp_data[index], rd_rsp_last[index], rd_rsp_err[index]
                check(None not in (data, last, err), f"cycle {cycle}: response of client {index} unknown")
            else:
                data = last = err = None
            reader.sample(cycle, False, rd_req_ready >> index & 1, valid, data, last, err,
                          rd_withdrawn[index], ar_offer)

        wr_req_ready = sample(dut.wr_req_ready)
        wr_dat_ready = sample(dut.wr_dat_ready)
        wr_rsp_valid = sample(dut.wr_rsp_valid)
        wr_rsp_err = sample_fields(dut.wr_rsp_err, WR_CLIENTS, 2)
        for value, name in ((wr_req_ready, "wr_req_ready"), (wr_dat_ready, "wr_dat_ready"),
                            (wr_rsp_valid, "wr_rsp_valid")):
            check(value is not None, f"cycle {cycle}: {name} unknown")
        for writer in self.writers:
            index = writer.index
            writer.sample(cycle, False, wr_req_ready >> index & 1, wr_dat_ready >> index & 1,
                          wr_rsp_valid >> index & 1, wr_rsp_err[index])
        self.idle_log.append(sample(dut.idle))

    async def run(self):
        # Inputs change just after the clock edge, so no simulator can take
        # them as values of the edge itself.
        while True:
            await RisingEdge(self.dut.clk)
            await Timer(1, unit="ps")
            self.drive()
            await ReadOnly()
            self.cycle += 1
            self.sample()

    # Completion
    def done(self):
        return (all(client.done() for client in self.readers + self.writers)
                and not self.slave.busy())

    async def wait_done(self, limit, what="traffic"):
        """Cycle watchdog: fails the test when the traffic has not finished in time."""
        start = self.cycle
        while not self.done():
            check(self.cycle - start < limit, f"watchdog: {what} not finished after {limit} cycles")
            await RisingEdge(self.dut.clk)
        await self.cycles(4)
        check(sample(self.dut.idle) == 1, f"cycle {self.cycle}: idle low after the traffic ended")

    def check_writes(self):
        """Every written byte with its strobe set is in memory, except on error beats."""
        checked = 0
        for writer in self.writers:
            for request in writer.written:
                for index in range(request["beats"]):
                    beat_address = request["address"] + index * BEAT
                    if self.memory.beat_resp(beat_address, write=True) != OKAY:
                        continue
                    raw = request["data"][index].to_bytes(BEAT, "little")
                    for lane in range(BEAT):
                        if request["strobes"][index] >> lane & 1:
                            check(self.memory.byte(beat_address + lane) == raw[lane],
                                  f"write client {writer.index} byte {beat_address + lane:#x} wrong")
                            checked += 1
        return checked
