# ---------------------------------------------------------------------------
# memory.py : sparse byte memory with error regions
# ---------------------------------------------------------------------------
RESP_OKAY = 0
RESP_SLVERR = 2
RESP_DECERR = 3

PAGE = 4096
BEAT = 16


class Memory:
    """Byte-addressed memory. An error region answers every 16-byte beat that
    touches it with SLVERR or DECERR."""

    def __init__(self):
        self.pages = {}
        self.errors = []
        self.log = []

    def _page(self, address):
        number = address // PAGE
        if number not in self.pages:
            self.pages[number] = bytearray(PAGE)
        return self.pages[number]

    def write(self, address, data, record=True):
        data = bytes(data)
        for offset, value in enumerate(data):
            self._page(address + offset)[(address + offset) % PAGE] = value
        if record:
            self.log.append((address, data))

    def read(self, address, length):
        out = bytearray(length)
        for offset in range(length):
            page = self.pages.get((address + offset) // PAGE)
            if page is not None:
                out[offset] = page[(address + offset) % PAGE]
        return bytes(out)

    def add_error(self, address, length, response):
        self.errors.append((address, address + length, response))

    def response(self, address, length):
        """First non-OKAY response of the beats covering [address, address + length)."""
        first = address - address % BEAT
        last = -(-(address + length) // BEAT) * BEAT
        for beat in range(first, last, BEAT):
            for start, stop, response in self.errors:
                if start < beat + BEAT and beat < stop:
                    return response
        return RESP_OKAY
