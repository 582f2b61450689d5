# =============================================================================
# directed.py  Set placement, memory reads and early setup for directed tests
# =============================================================================

from .env import KhTest


class MemoryReads:
    """Cycle of every ReadNoSnp the SN-F models receive, per line."""

    def __init__(self, bench):
        self.bench = bench
        self.seen = {}
        self._chained = bench.mem_read_seen
        bench.mem_read_seen = self.read_seen

    def read_seen(self, sn, line, cycle):
        self.seen.setdefault(line, []).append(cycle)
        self._chained(sn, line, cycle)

    def count(self, line, since=0):
        return sum(1 for cycle in self.seen.get(line, []) if cycle >= since)


class PreparedTest(KhTest):
    """Calls prepare() on the bench before reset, so a partner can hold credits from the start."""

    async def run_phase(self):
        attach = self.env.attach

        def attach_and_prepare(dut, seed):
            bench = attach(dut, seed)
            self.prepare(bench)
            return bench

        self.env.attach = attach_and_prepare
        await super().run_phase()

    def prepare(self, bench):
        pass


def same_set(bench, first, count, start=0):
    """Lines in the SF set of first, which is line modulo the set count."""
    return [first + (start + k) * bench.sf_sets for k in range(count)]


def bank_of(line):
    return line & 3


def snoop_entries(bench, port, line):
    """(cycle, opcode, context) of every snoop RN-F port received for line."""
    return [(entry[0], entry[1], entry[3]) for entry in bench.rnf[port].snoop_log if entry[2] == line]


class SetPlru:
    """Way choice of one 16-way SF set: lowest free way, else the two-level pseudo-LRU."""

    def __init__(self):
        self.valid = [False] * 16
        self.macro_bits = [0, 0, 0]
        self.row_bits = [[0, 0, 0] for _ in range(4)]

    @staticmethod
    def _choose(bits):
        if bits[0]:
            return 3 if bits[2] else 2
        return 1 if bits[1] else 0

    @staticmethod
    def _point_away(bits, index):
        bits[0] = 1 - (index >> 1)
        bits[1 if index < 2 else 2] = 1 - (index & 1)

    def write(self, way):
        self.valid[way] = True
        self._point_away(self.macro_bits, way // 4)
        self._point_away(self.row_bits[way // 4], way % 4)

    def place(self):
        """Way the next allocation takes, and whether it evicts."""
        for way, used in enumerate(self.valid):
            if not used:
                return way, False
        macro = self._choose(self.macro_bits)
        return 4 * macro + self._choose(self.row_bits[macro]), True
