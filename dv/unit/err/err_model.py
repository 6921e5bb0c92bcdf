# ---------------------------------------------------------------------------
# err_model.py : cycle model of the error unit
# ---------------------------------------------------------------------------

SATURATED = 0xFFFFFFFF

# event_pulse bits (IRQ_STATUS)
IRQ_ECC_UNCORR = 4
IRQ_ECC_CORR = 5
IRQ_WATCHDOG = 6
IRQ_INTERNAL = 7

# ECC_FIRST fields
FIRST_VALID = 1 << 31
FIRST_UNCORR = 1 << 30
FIRST_MEM_LSB = 28
FIRST_SYNDROME_LSB = 16
FIRST_ENGINE_LSB = 12
MEM_STORE = 0
MEM_CACHE = 1

# ENGINE codes (ECC_FIRST.ENGINE and the record)
ENGINE_NONE = 0
ENGINE_BP = 1
ENGINE_SCL0 = 2
ENGINE_SCL1 = 3
STORE_ENGINES = (ENGINE_BP, ENGINE_SCL0, ENGINE_SCL1)

# internal_err_pulse and wdog_pulse bits
SOURCE_SCL0 = 0
SOURCE_BP = 1
SOURCE_CMD_UCI = 2
SOURCE_SCL1 = 3
SOURCES = 4
ALL_SOURCES = (1 << SOURCES) - 1

# ECC_INJECT fields
INJECT_ARM = 1 << 0
INJECT_DOUBLE = 1 << 1
INJECT_PERSIST = 1 << 2
INJECT_MEM_LSB = 4
INJECT_BIT0_LSB = 8
INJECT_BIT1_LSB = 16

COUNTERS = ("ecc_corr_count", "ecc_uncorr_count", "internal_err_count", "wdog_count")
CLEARS = {"ecc_corr_count": "clear_corr_pulse", "ecc_uncorr_count": "clear_uncorr_pulse",
          "internal_err_count": "clear_internal_pulse", "wdog_count": "clear_wdog_pulse"}

EVENT_INPUTS = {
    "store_ecc_valid": 0, "store_ecc_uncorrectable": 0, "store_ecc_addr": 0,
    "store_ecc_syndrome": 0, "store_ecc_engine": 0, "cache_ecc_valid": 0, "cache_ecc_uncorrectable": 0,
    "cache_ecc_entry": 0, "cache_ecc_syndrome": 0, "internal_err_pulse": 0, "wdog_pulse": 0,
    "clear_corr_pulse": 0, "clear_uncorr_pulse": 0, "clear_first_pulse": 0,
    "clear_internal_pulse": 0, "clear_wdog_pulse": 0,
}


def quiet():
    return dict(EVENT_INPUTS)


def first_word(uncorrectable, memory, syndrome, where, engine=ENGINE_NONE):
    return (FIRST_VALID | (int(uncorrectable) << 30) | (memory << FIRST_MEM_LSB)
            | (syndrome << FIRST_SYNDROME_LSB) | (engine << FIRST_ENGINE_LSB) | where)


class ErrModel:
    """Counts, first-error capture and interrupt causes.

    The unit registers its events once, so the events of cycle c raise
    event_pulse in cycle c + 1 and show in the counts and ECC_FIRST from
    cycle c + 2. The register file sends a clear pulse in the access cycle of
    the write and the unit acts on it at the end of that cycle, so an event
    in the access cycle or the cycle before it is counted after the clear.
    """

    def __init__(self):
        self.reset()

    def reset(self):
        self.counts = {name: 0 for name in COUNTERS}
        self.first = 0
        self.pipe = quiet()

    def clock(self, inputs, in_reset=False):
        """One rising edge with `inputs` driven in the cycle before it."""
        if in_reset:
            self.reset()
            return
        sampled = self.pipe
        for name, increment in self.increments(sampled).items():
            value = 0 if inputs[CLEARS[name]] else self.counts[name]
            self.counts[name] = min(SATURATED, value + increment)
        if inputs["clear_first_pulse"]:
            self.first = 0
        if not self.first & FIRST_VALID:
            if sampled["store_ecc_valid"]:
                self.first = first_word(sampled["store_ecc_uncorrectable"], MEM_STORE,
                                        sampled["store_ecc_syndrome"], sampled["store_ecc_addr"],
                                        sampled["store_ecc_engine"])
            elif sampled["cache_ecc_valid"]:
                self.first = first_word(sampled["cache_ecc_uncorrectable"], MEM_CACHE,
                                        sampled["cache_ecc_syndrome"], sampled["cache_ecc_entry"])
        self.pipe = dict(inputs)

    @staticmethod
    def increments(inputs):
        store = inputs["store_ecc_valid"]
        cache = inputs["cache_ecc_valid"]
        store_uncorr = bool(store and inputs["store_ecc_uncorrectable"])
        cache_uncorr = bool(cache and inputs["cache_ecc_uncorrectable"])
        store_corr = bool(store) and not store_uncorr
        cache_corr = bool(cache) and not cache_uncorr
        return {
            "ecc_corr_count": int(store_corr) + int(cache_corr),
            "ecc_uncorr_count": int(store_uncorr) + int(cache_uncorr),
            "internal_err_count": bin(inputs["internal_err_pulse"]).count("1"),
            "wdog_count": bin(inputs["wdog_pulse"]).count("1"),
        }

    def event_pulse(self):
        """Interrupt causes of the inputs registered at the last edge."""
        increments = self.increments(self.pipe)
        value = 0
        if increments["ecc_uncorr_count"]:
            value |= 1 << IRQ_ECC_UNCORR
        if increments["ecc_corr_count"]:
            value |= 1 << IRQ_ECC_CORR
        if increments["wdog_count"]:
            value |= 1 << IRQ_WATCHDOG
        if increments["internal_err_count"]:
            value |= 1 << IRQ_INTERNAL
        return value

    def outputs(self):
        expected = dict(self.counts)
        expected["ecc_first"] = self.first
        expected["event_pulse"] = self.event_pulse()
        return expected
