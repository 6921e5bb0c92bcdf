# ---------------------------------------------------------------------------
# error_regs.py : error unit and watchdog registers over the block model
# ---------------------------------------------------------------------------
"""Register view of the interface specification, sections 3.1 and 3.7, for
the registers from 0x090 up, on top of the block model.

The counts of the error unit depend on injected store errors that the block
model does not run, so a test sets the values that it expects with
``expect_count`` and ``expect_first``, or reports each store error with the
engine whose load found it (``store_error``) and each watchdog expiry of any
engine (``expiry``); a write then clears them as the register file does.
Every other register is the model's.
"""

from tmg_model.block import COUNTER_MAX, BlockModel

from .defs import D

WDOG_RESET = {D.REG_WDOG_BP: 0x02000, D.REG_WDOG_SCL: 0x02000, D.REG_WDOG_UCI: 0x10000}
INJECT_WRITABLE = 0x00FF_FF37
COUNT_REGS = (D.REG_ECC_CORR, D.REG_ECC_UNCORR)
FIRST_VALID = 1 << D.EF_VALID_BIT
FIRST_UNCORR = 1 << D.EF_UNCORR_BIT
FIRST_WHERE = ((1 << D.EF_WHERE_W) - 1) << D.EF_WHERE_LSB
FIRST_ENGINE = ((1 << D.EF_ENGINE_W) - 1) << D.EF_ENGINE_LSB
SCL_LOADERS = (D.ENG_SCL, D.ENG_SCL1)


def first_engine(value):
    """ENGINE field of an ECC_FIRST value."""
    return (value & FIRST_ENGINE) >> D.EF_ENGINE_LSB


def store_first(uncorrectable, syndrome, engine=0, where=0):
    """ECC_FIRST of a store error found by a load of `engine` (ENG_*)."""
    return (FIRST_VALID | (FIRST_UNCORR if uncorrectable else 0)
            | (D.ECC_MEM_STORE << D.EF_MEM_LSB) | (syndrome << D.EF_SYNDROME_LSB)
            | (engine << D.EF_ENGINE_LSB) | (where << D.EF_WHERE_LSB))


def strobe_mask(strb):
    return sum(0xFF << (8 * lane) for lane in range(4) if strb >> lane & 1)


class ErrorRegisterModel(BlockModel):

    def reset(self):
        super().reset()
        self.unit_values.update(WDOG_RESET)
        self.unit_values[D.REG_ECC_INJECT] = 0
        self.counts = {address: 0 for address in COUNT_REGS}
        self.first = 0
        self.where_known = True

    # Values the test predicts from the errors it injected
    def expect_count(self, address, value):
        self.counts[address] = value

    def expect_first(self, value):
        self.first = value

    def store_error(self, uncorrectable, syndrome, engine, where=None):
        """One row that a load of `engine` read with an error: counted, and
        captured when ECC_FIRST holds nothing. WHERE, unknown to a test that
        does not place the job's slot, is taken from the first read."""
        address = D.REG_ECC_UNCORR if uncorrectable else D.REG_ECC_CORR
        self.counts[address] = min(self.counts[address] + 1, COUNTER_MAX)
        if not self.first & FIRST_VALID:
            self.first = store_first(uncorrectable, syndrome, engine, where or 0)
            self.where_known = where is not None

    def expiry(self, count=1):
        """Watchdog expiries of any engine."""
        self.wdog_expiries = min(self.wdog_expiries + count, COUNTER_MAX)

    def first_differences(self, value):
        """Fields of a read ECC_FIRST that differ from the prediction; WHERE
        is compared only when the test placed the error, and is kept from
        the first read otherwise."""
        mask = 0xFFFF_FFFF if self.where_known else ~FIRST_WHERE & 0xFFFF_FFFF
        if (value ^ self.first) & mask:
            return f"ECC_FIRST {value:#010x}, predicted {self.first:#010x}" + \
                ("" if mask == 0xFFFF_FFFF else " outside WHERE")
        if value & FIRST_VALID:
            self.first = value
            self.where_known = True
        return None

    def inject_taken(self):
        """The block cleared ARM after a once-mode injection."""
        if not self.unit_values[D.REG_ECC_INJECT] & (1 << D.EI_PERSIST_BIT):
            self.unit_values[D.REG_ECC_INJECT] &= ~(1 << D.EI_ARM_BIT)

    def apb_read(self, address):
        if address in COUNT_REGS:
            return self.counts[address], 0
        if address == D.REG_ECC_FIRST:
            return self.first, 0
        return super().apb_read(address)

    def apb_write(self, address, data, strb=0xF):
        mask = strobe_mask(strb)
        if address in COUNT_REGS:
            if mask:
                self.counts[address] = 0
            return 0
        if address == D.REG_INTERNAL_ERR:
            if mask:
                self.internal_errors = 0
            return 0
        if address == D.REG_ECC_FIRST:
            if data & mask & FIRST_VALID:
                self.first = 0
            return 0
        if address == D.REG_ECC_INJECT:
            old = self.unit_values[address]
            self.unit_values[address] = (old & ~mask | data & mask) & INJECT_WRITABLE
            return 0
        return super().apb_write(address, data, strb)


def install(firmware):
    """Gives the firmware's shadow model this register view; call before the
    first register access of a test."""
    model = ErrorRegisterModel(memory=firmware.model.memory, units=tuple(firmware.model.units))
    firmware.model = model
    return model
