# =============================================================================
# regcases.py  Register checks shared by the full and reduced builds
# =============================================================================

from .flits import NUM_RN, NUM_RNF
from .regtest import RegisterTest, irq_level

COUNTERS = ("CNT_CYCLES", "CNT_REQ", "CNT_RETRY", "CNT_SNP", "CNT_SF_CE", "CNT_WAY_CHANGE",
            "CNT_CG_TRK", "CNT_CG_BUF", "CNT_CG_PIPE")
STATUS = ("OCC_STATUS", "SF_STATUS", "RN_RX_LINK", "RN_TX_LINK", "SN_LINK", "COH_STATUS",
          "PWR_STATUS", "SF_DAMAGED")


def links_word(states, shift):
    word = 0
    for index, state in enumerate(states):
        word |= state << shift(index)
    return word


def check(bench, condition, message):
    if not condition:
        bench.errors.error(message)


async def idle(bench, cycles=80):
    await bench.drain()
    await bench.cycles(cycles)


async def expected_status(bench):
    """Status registers of an idle node with every link up and every RN-F connected."""
    h = bench.regs.h
    rx = links_word([bench.rn_links[n].tx_state for n in range(NUM_RN)], h["KH_RN_LINK_SHIFT"])
    tx = links_word([bench.rn_links[n].rx_state for n in range(NUM_RN)], h["KH_RN_LINK_SHIFT"])
    sn = 0
    for k in range(2):
        sn |= bench.sn_links[k].tx_state << h["KH_SN_RX_LINK_SHIFT"](k)
        sn |= bench.sn_links[k].rx_state << h["KH_SN_TX_LINK_SHIFT"](k)
    acks = sum(1 << n for n in range(NUM_RNF) if bench.rnf[n].syscoack)
    occupancy = sum(1 for entry in bench.model.sf.values() if entry.presence)
    return {
        "OCC_STATUS": 0,
        "SF_STATUS": h["KH_SF_READY"] | (occupancy << h["KH_SF_OCCUPANCY_SHIFT"]),
        "RN_RX_LINK": rx, "RN_TX_LINK": tx, "SN_LINK": sn,
        "COH_STATUS": acks << h["KH_COH_SYSCOACK_SHIFT"],
        "PWR_STATUS": 0, "SF_DAMAGED": 0,
    }


LINK_STATUS = ("RN_RX_LINK", "RN_TX_LINK", "SN_LINK")


async def compare_status(bench, what, names=None):
    for name, want in (await expected_status(bench)).items():
        if names is not None and name not in names:
            continue
        value = await bench.apb.read_ok(bench.regs.offset(name))
        check(bench, value == want, f"{name} reads {value:#010x}, expected {want:#010x} ({what})")


class ResetValuesCase(RegisterTest):
    """ID read in the first cycle out of reset, every register's reset value, status during the sweep."""

    first_read = "ID"

    def prepare(self, bench):
        bench.count_sf = True
        bench.count_cg = True
        bench.count_cycles = True

    async def early(self, bench):
        regs = bench.regs
        first = self.first_result
        check(bench, first.slverr == 0 and first.data == regs["ID"].reset,
              f"ID read in the first cycle after reset gave {first.data:#010x} slverr {first.slverr}, "
              f"expected {regs['ID'].reset:#010x}")
        status = await bench.apb.read_ok(regs.offset("SF_STATUS"))
        check(bench, not status & regs.h["KH_SF_READY"] and status & regs.h["KH_SF_SWEEP_BUSY"],
              f"SF_STATUS {status:#010x} during the initialization sweep: READY must be 0, SWEEP_BUSY 1")
        coh = await bench.apb.read_ok(regs.offset("COH_STATUS"))
        check(bench, coh == 0, f"COH_STATUS {coh:#010x} during the initialization sweep, expected 0")

    async def body(self, bench):
        regs = bench.regs
        await idle(bench)
        for reg in regs.registers:
            value = await bench.apb.read_ok(reg.offset)
            check(bench, value & ~reg.defined == 0,
                  f"{reg.name} reads {value:#010x}: reserved bits {value & ~reg.defined:#010x} set")
            base = reg.name.split("[")[0]
            if base in STATUS or base in COUNTERS:
                continue
            check(bench, value == reg.reset, f"{reg.name} reset value {value:#010x}, expected {reg.reset:#010x}")

        # Counters run from the first cycle out of reset, since CNT_CTRL.ENABLE resets to 1
        own = {"CNT_REQ": 0, "CNT_RETRY": 0, "CNT_SNP": 0, "CNT_WAY_CHANGE": 0,
               "CNT_SF_CE": bench.sf_macro_count, "CNT_CG_TRK": bench.cg_counts[0],
               "CNT_CG_BUF": bench.cg_counts[1], "CNT_CG_PIPE": bench.cg_counts[2]}
        check(bench, bench.sf_macro_count > 0, "no SF macro enable seen during the initialization sweep")
        for name, want in own.items():
            value = await bench.apb.read_ok(regs.offset(name))
            check(bench, value == want, f"{name} reads {value} after reset, testbench counted {want}")
        cycles = await bench.apb.read_ok(regs.offset("CNT_CYCLES"))
        counted = bench.events["cycles"]
        # The read returns the count of up to four cycles before its setup phase
        check(bench, counted - 7 <= cycles <= counted, f"CNT_CYCLES reads {cycles}, {counted} cycles since reset")

        # Status fields of the units built so far; StatusFields covers the rest
        h = regs.h
        occupancy = await bench.apb.read_ok(regs.offset("OCC_STATUS"))
        check(bench, occupancy == 0, f"OCC_STATUS {occupancy:#010x} while idle")
        status = await bench.apb.read_ok(regs.offset("SF_STATUS"))
        busy = h["KH_SF_SWEEP_BUSY"] | h["KH_SF_WAY_BUSY"] | (h["KH_SF_STATUS_WAYS_MASK"] << h["KH_SF_STATUS_WAYS_SHIFT"])
        check(bench, status & h["KH_SF_READY"] and not status & busy,
              f"SF_STATUS {status:#010x} after the sweep: READY must be set, WAYS 0, no sweep or way change")
        coh = await bench.apb.read_ok(regs.offset("COH_STATUS"))
        want = h["KH_COH_RNF_MASK"] << h["KH_COH_SYSCOACK_SHIFT"]
        check(bench, coh == want, f"COH_STATUS {coh:#010x} with every RN-F connected, expected {want:#010x}")
        check(bench, irq_level(bench) == 0, "o_irq not low after reset")
