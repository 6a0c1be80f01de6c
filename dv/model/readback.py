# =============================================================================
# readback.py : values the testbench read back through APB
# =============================================================================

import bisect

import numpy as np

from registers import (
    ADDR_ADP_CFG, ADDR_ADP_LAMBDA, ADDR_CAP_ADDR, ADDR_CAP_DATA, ADDR_COEF_BASE, ADDR_MASK,
    ADDR_STEP_BASE, ADDR_STEP_END, COEF_BANK_STRIDE, COEF_STRIDE, PLAIN_REGISTERS, STEP_STRIDE,
    merge, to_signed16,
)

# -----------------------------------------------------------------------------
# Fields
# -----------------------------------------------------------------------------
CAP_INDEX_MASK = 0xFFFF
CAP_MEMORY_SHIFT = 16

MEMORY_U = 0
MEMORY_RAW = 1
MEMORY_ALIGNED = 2

# Registers whose writes are replayed
REPLAYED = (ADDR_ADP_CFG, ADDR_ADP_LAMBDA, ADDR_CAP_ADDR)
RESET_VALUES = {addr: PLAIN_REGISTERS[addr][1] for addr in REPLAYED}
STORED_BITS = {addr: PLAIN_REGISTERS[addr][2] for addr in REPLAYED}


def split_word(word):
    return to_signed16(word), to_signed16(word >> 16)


class Snapshot:
    """One coefficient bank, read in full in one sweep of the coefficient window."""

    def __init__(self, bank, first_edge, last_edge, coef_i, coef_q):
        self.bank = bank
        self.first_edge = first_edge
        self.last_edge = last_edge
        self.coef_i = coef_i
        self.coef_q = coef_q

    def describe(self):
        return "bank %d read at edges %d..%d" % (self.bank, self.first_edge, self.last_edge)


class Readback:
    def __init__(self, records, params):
        self.params = params
        self.capture = []
        self.steps = []
        self.snapshots = []
        self.register_reads = {}
        self.register_writes = {addr: ([], []) for addr in RESET_VALUES}
        self.sweep = None
        for record in records:
            if record.write:
                self.write(record)
            elif not record.err:
                self.read(record)

    # -------------------------------------------------------------------------
    # Replay
    # -------------------------------------------------------------------------
    def write(self, record):
        addr = record.addr & ADDR_MASK
        if record.err or addr not in self.register_writes:
            return
        edges, values = self.register_writes[addr]
        old = values[-1] if values else RESET_VALUES[addr]
        edges.append(record.edge)
        values.append(merge(old, record.data, record.strobe) & STORED_BITS[addr])

    def read(self, record):
        addr = record.addr & ADDR_MASK
        edge = record.edge
        if addr == ADDR_CAP_DATA:
            where = self.value_at(ADDR_CAP_ADDR, edge)
            memory = where >> CAP_MEMORY_SHIFT
            index = where & CAP_INDEX_MASK
            self.capture.append((edge, memory, index, record.data))
            self.advance_capture_index(edge, where)
        elif ADDR_STEP_BASE <= addr < ADDR_STEP_END:
            column, offset = divmod(addr - ADDR_STEP_BASE, STEP_STRIDE)
            self.steps.append((edge, column, offset // 4, record.data))
        elif ADDR_COEF_BASE <= addr < ADDR_COEF_BASE + 2 * COEF_BANK_STRIDE:
            self.coefficient_read(record, addr)
        else:
            self.register_reads.setdefault(addr, []).append((edge, record.data))

    def advance_capture_index(self, edge, where):
        # An accepted CAP_DATA read moves the index as if software had written it.
        edges, values = self.register_writes[ADDR_CAP_ADDR]
        step = (where & ~CAP_INDEX_MASK) | ((where + 1) & CAP_INDEX_MASK)
        edges.append(edge)
        values.append(step)

    def coefficient_read(self, record, addr):
        bank, index = divmod((addr - ADDR_COEF_BASE) // 4, COEF_BANK_STRIDE // 4)
        k, lag = divmod(index, COEF_STRIDE)
        order, memory = self.params.order, self.params.memory
        if k >= order or lag >= memory:
            return
        if self.sweep is None or self.sweep[0] != bank or (k, lag) in self.sweep[2]:
            self.sweep = (bank, record.edge, {})
        self.sweep[2][(k, lag)] = record.data
        if len(self.sweep[2]) == order * memory:
            words = self.sweep[2]
            coef_i = np.zeros((order, memory), dtype=np.int64)
            coef_q = np.zeros((order, memory), dtype=np.int64)
            for (row, column), word in words.items():
                coef_i[row, column], coef_q[row, column] = split_word(word)
            self.snapshots.append(Snapshot(bank, self.sweep[1], record.edge, coef_i, coef_q))
            self.sweep = None

    # -------------------------------------------------------------------------
    # Queries
    # -------------------------------------------------------------------------
    def value_at(self, addr, edge):
        edges, values = self.register_writes[addr]
        position = bisect.bisect_right(edges, edge)
        return values[position - 1] if position else RESET_VALUES[addr]

    def last_read(self, addr, edge, after=-1):
        found = None
        for read_edge, data in self.register_reads.get(addr, ()):
            if after < read_edge <= edge:
                found = data
        return found

    def reads_between(self, addr, first, last):
        return [(edge, data) for edge, data in self.register_reads.get(addr, ())
                if first < edge <= last]

    def capture_image(self, memory, first, last, size):
        """Samples of one capture memory read in (first, last], or the missing indices."""
        values = {}
        for edge, where, index, data in self.capture:
            if first < edge <= last and where == memory and index < size:
                values[index] = data
        missing = [index for index in range(size) if index not in values]
        if missing:
            return None, missing
        words = [values[index] for index in range(size)]
        return (np.array([to_signed16(word) for word in words], dtype=np.int64),
                np.array([to_signed16(word >> 16) for word in words], dtype=np.int64)), []

    def step_image(self, first, last, columns):
        parts = {}
        for edge, column, imag, data in self.steps:
            if first < edge <= last and column < columns:
                parts[(column, imag)] = data
        if len(parts) != 2 * columns:
            return None
        bits = np.array([[parts[(column, 0)], parts[(column, 1)]] for column in range(columns)],
                        dtype=np.uint32)
        values = bits.view(np.float32).astype(np.float64)
        return values[:, 0] + 1j * values[:, 1]

    def latest_snapshot(self, bank, first, last):
        found = None
        for snapshot in self.snapshots:
            if snapshot.bank == bank and first < snapshot.last_edge <= last:
                found = snapshot
        return found
