"""Fold unit tests against the bit-exact model"""

import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer

from iol_model import numerics
from iol_model.config import DEFAULT_CFG

CFG = DEFAULT_CFG
SLICES = CFG.slices
POINTS = CFG.points
PASS_HEIGHT = POINTS.bit_length() - 1
METRIC_WIDTH = 24 + numerics.METRIC_FRAC
METRIC_MASK = (1 << METRIC_WIDTH) - 1
SLOT_LLRS = 32
LANES = CFG.lanes
PRIOR_BITS = SLOT_LLRS * 8

# Fold depth of the default build: five max* levels of two cycles, and the
# pass accumulation four cycles more
FOLD_HEIGHT = max(CFG.max_qam_log2 // 2, min(CFG.table_depth, 64).bit_length() - 1)
LATENCY = 2 * (FOLD_HEIGHT - 1)
MULTI_PASS_EXTRA = 4
SINGLE_AFTER_MULTI_GAP = 4

# Largest leaf magnitude of the numerics bounds: |channel| < 2^16 * 72 plus
# the prior term of 1016, in metric LSBs
LEAF_BOUND = (2**16 * 72 + 1016) << numerics.METRIC_FRAC

# Tag fields with their widths, driven as in_<name> and read as out_<name>
TAG_FIELDS = {
    "valid": 1,
    "table_mode": 1,
    "order_log2": 4,
    "iterative": 1,
    "extrinsic": 1,
    "max_log": 1,
    "shift_in": 3,
    "shift_out": 3,
    "profile_index": 3,
    "bank": 1,
    "height": 3,
    "sym_count": 3,
    "pass": 2,
    "pass_log2": 2,
    "pass_final": 1,
    "first": 1,
    "last": 1,
    "llr_count": 6,
    "credits": 2,
    "seq": 8,
    "prior": PRIOR_BITS,
}


def to_signed(value, width=METRIC_WIDTH):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def resolved(value):
    """Integer of a sampled value, or None when it holds X or Z bits."""
    if not value.is_resolvable:
        return None
    return value.to_unsigned() if hasattr(value, "to_unsigned") else int(value)


def pack(values, width=METRIC_WIDTH):
    word = 0
    for index, value in enumerate(values):
        word |= (int(value) & ((1 << width) - 1)) << (index * width)
    return word


def unpack(word, count, width=METRIC_WIDTH):
    return [to_signed(word >> (index * width), width) for index in range(count)]


def square_symbols(height):
    return min(LANES, SLICES >> (height + 1))


def table_symbols(height):
    return min(LANES, POINTS >> height)


class Slot:
    """One issue slot at the fold input: tag fields and both leaf vectors."""

    def __init__(self, tag, slice_leaves, point_leaves):
        self.tag = tag
        self.slice_leaves = slice_leaves
        self.point_leaves = point_leaves


class FoldBench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.seq = 0
        self.cycle = 0
        self.expected = {}
        self.results = 0
        self.compared = 0
        self.errors = []
        self.last_multi_cycle = None

    # Stimulus helpers

    def leaves(self, count, spread=None):
        rng = self.rng
        if spread is None:
            spread = rng.choice([16, 64, 256, 600, 4096, 1 << 16, 1 << 24, LEAF_BOUND])
        base = rng.randint(-LEAF_BOUND + spread, LEAF_BOUND - spread) if spread < LEAF_BOUND else 0
        return [
            max(-LEAF_BOUND, min(LEAF_BOUND, base + rng.randint(-spread, spread)))
            for _ in range(count)
        ]

    def tag(self, **fields):
        rng = self.rng
        tag = {
            "valid": 1,
            "table_mode": 0,
            "order_log2": 2,
            "iterative": rng.randint(0, 1),
            "extrinsic": rng.randint(0, 1),
            "max_log": rng.randint(0, 1),
            "shift_in": rng.randint(0, 7),
            "shift_out": rng.randint(0, 7),
            "profile_index": rng.randint(0, 7),
            "bank": rng.randint(0, 1),
            "height": 1,
            "sym_count": 1,
            "pass": 0,
            "pass_log2": 0,
            "pass_final": 1,
            "first": rng.randint(0, 1),
            "last": rng.randint(0, 1),
            "llr_count": 0,
            "credits": rng.randint(1, 2),
            "seq": self.seq,
            "prior": rng.getrandbits(PRIOR_BITS),
        }
        tag.update(fields)
        return tag

    def single_slot(self, table_mode, height, max_log=None, sym_count=None, leaves=None):
        """A single-pass slot with random leaves on the unused input too."""
        rng = self.rng
        symbols = table_symbols(height) if table_mode else square_symbols(height)
        if sym_count is None:
            sym_count = rng.randint(1, symbols) if rng.random() < 0.5 else symbols
        bits = height if table_mode else 2 * height
        fields = {
            "table_mode": table_mode,
            "order_log2": bits,
            "height": height,
            "sym_count": sym_count,
            "llr_count": sym_count * bits,
        }
        if max_log is not None:
            fields["max_log"] = int(max_log)
        tag = self.tag(**fields)
        self.seq = (self.seq + 1) & 0xFF
        slice_leaves = self.leaves(SLICES)
        point_leaves = self.leaves(POINTS)
        if leaves is not None:
            if table_mode:
                point_leaves[: len(leaves)] = leaves
            else:
                slice_leaves[: len(leaves)] = leaves
        return [Slot(tag, slice_leaves, point_leaves)]

    def multi_symbol(self, pass_log2, max_log=None, pass_leaves=None):
        """The passes of one multi-pass symbol, issued on consecutive cycles."""
        passes = 1 << pass_log2
        common = self.tag(
            table_mode=1,
            order_log2=PASS_HEIGHT + pass_log2,
            height=PASS_HEIGHT,
            sym_count=1,
            pass_log2=pass_log2,
        )
        if max_log is not None:
            common["max_log"] = int(max_log)
        self.seq = (self.seq + 1) & 0xFF
        slots = []
        for p in range(passes):
            final = p == passes - 1
            tag = dict(common)
            tag["pass"] = p
            tag["pass_final"] = int(final)
            tag["llr_count"] = PASS_HEIGHT + pass_log2 if final else 0
            # Only the final pass must carry the result's fields, so vary
            # the free fields on the others.
            if not final:
                tag["prior"] = self.rng.getrandbits(PRIOR_BITS)
            points = pass_leaves[p] if pass_leaves is not None else self.leaves(POINTS)
            slots.append(Slot(tag, self.leaves(SLICES), list(points)))
        return slots

    # Expected results

    def expect_single(self, slot, issue_cycle):
        tag = slot.tag
        height = tag["height"]
        leaves = slot.point_leaves if tag["table_mode"] else slot.slice_leaves
        size = 1 << height
        pairs = []
        for j in range(tag["llr_count"]):
            group, label_bit = divmod(j, height)
            members = leaves[group * size : (group + 1) * size]
            pairs.append(numerics.fold_group(members, bool(tag["max_log"]))[label_bit])
        self.add_expected(issue_cycle + LATENCY, tag, pairs)

    def expect_multi(self, slots, final_cycle):
        tag = slots[-1].tag
        max_log = bool(tag["max_log"])
        roots = [numerics.root(s.point_leaves, max_log) for s in slots]
        local_pairs = [numerics.fold_group(s.point_leaves, max_log) for s in slots]
        pairs = numerics.fold_passes(roots, local_pairs, max_log)
        self.add_expected(final_cycle + LATENCY + MULTI_PASS_EXTRA, tag, pairs[: tag["llr_count"]])

    def add_expected(self, cycle, tag, pairs):
        if cycle in self.expected:
            self.errors.append(f"bench: two results expected in cycle {cycle}")
        self.expected[cycle] = (tag, pairs)

    # Signal access

    def drive(self, slot):
        dut = self.dut
        if slot is None:
            dut.in_valid.value = 0
            return
        for name, value in slot.tag.items():
            getattr(dut, f"in_{name}").value = value
        dut.slice_metric.value = pack(slot.slice_leaves)
        dut.point_metric.value = pack(slot.point_leaves)

    def drive_idle(self):
        self.dut.in_valid.value = 0

    def check_output(self):
        dut = self.dut
        valid = resolved(dut.out_valid.value)
        if valid is None:
            self.errors.append(f"cycle {self.cycle}: out_valid is unknown")
            return
        expected = self.expected.pop(self.cycle, None)
        if expected is None:
            if valid:
                self.errors.append(f"cycle {self.cycle}: unexpected result")
            return
        if not valid:
            self.errors.append(f"cycle {self.cycle}: missing result for seq {expected[0]['seq']}")
            return
        tag, pairs = expected
        self.results += 1
        for name in TAG_FIELDS:
            got = resolved(getattr(dut, f"out_{name}").value)
            if got != tag[name]:
                self.errors.append(
                    f"cycle {self.cycle}: tag field {name} is {got}, expected {tag[name]}"
                )
        raw0 = resolved(dut.out_sum0.value)
        raw1 = resolved(dut.out_sum1.value)
        if raw0 is None or raw1 is None:
            self.errors.append(f"cycle {self.cycle}: class sums hold unknown bits")
            return
        sum0 = unpack(raw0, SLOT_LLRS)
        sum1 = unpack(raw1, SLOT_LLRS)
        for j, (a0, a1) in enumerate(pairs):
            self.compared += 1
            if (sum0[j], sum1[j]) != (a0, a1):
                self.errors.append(
                    f"cycle {self.cycle} seq {tag['seq']} height {tag['height']} "
                    f"table {tag['table_mode']} passes {1 << tag['pass_log2']} "
                    f"max_log {tag['max_log']} position {j}: "
                    f"got ({sum0[j]}, {sum1[j]}), expected ({a0}, {a1})"
                )

    # Sequencing

    async def start(self):
        dut = self.dut
        dut.rst_ni.value = 0
        self.drive_idle()
        dut.slice_metric.value = 0
        dut.point_metric.value = 0
        await Timer(1, unit="ns")
        cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
        for _ in range(3):
            await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        dut.rst_ni.value = 1
        await FallingEdge(dut.clk)

    async def step(self, slot=None):
        """Check this cycle's output, then drive this cycle's input."""
        self.check_output()
        if slot is None:
            self.drive_idle()
        else:
            self.drive(slot)
        await FallingEdge(self.dut.clk)
        self.cycle += 1

    async def run(self, items, label):
        """Issue a list of items: None is an idle cycle, a list is one unit."""
        issued = 0
        for item in items:
            if item is None:
                await self.step()
                continue
            slots = item
            multi = slots[0].tag["pass_log2"] != 0
            if not multi and self.last_multi_cycle is not None:
                while self.cycle - self.last_multi_cycle <= SINGLE_AFTER_MULTI_GAP:
                    await self.step()
            first_cycle = self.cycle
            for slot in slots:
                await self.step(slot)
            if multi:
                self.last_multi_cycle = self.cycle - 1
                self.expect_multi(slots, self.cycle - 1)
            else:
                self.expect_single(slots[0], first_cycle)
            issued += 1
            if issued % 50 == 0:
                self.dut._log.info(
                    "%s: %d units issued, %d results checked", label, issued, self.results
                )
        await self.drain()
        self.dut._log.info(
            "%s: %d units issued, %d results and %d class-sum pairs checked, %d errors",
            label,
            issued,
            self.results,
            self.compared,
            len(self.errors),
        )

    async def drain(self):
        for _ in range(LATENCY + MULTI_PASS_EXTRA + 4):
            await self.step()
        if self.expected:
            self.errors.append(f"{len(self.expected)} expected results never appeared")

    def finish(self):
        for line in self.errors[:20]:
            self.dut._log.error(line)
        assert not self.errors, f"{len(self.errors)} mismatches, first: {self.errors[0]}"
        assert self.results > 0, "no result was checked"


def seed():
    return int(os.environ.get("IOL_SEED", "1"))


@cocotb.test()
async def heights(dut):
    """Every height of both layouts, max* and max-log, back to back."""
    bench = FoldBench(dut, seed())
    await bench.start()
    items = []
    for table_mode in (0, 1):
        for height in range(1, FOLD_HEIGHT + 1):
            if not table_mode and 2 * height > CFG.max_qam_log2:
                continue
            symbols = table_symbols(height) if table_mode else square_symbols(height)
            for max_log in (0, 1):
                for _ in range(3):
                    items.append(bench.single_slot(table_mode, height, max_log, symbols))
    # Shuffle the same slots so that every height meets every other
    shuffled = list(items)
    bench.rng.shuffle(shuffled)
    await bench.run(items + shuffled, "heights")
    bench.finish()


@cocotb.test()
async def breakpoints(dut):
    """d = |x - y| at, just below and just above every segment start and the end."""
    bench = FoldBench(dut, seed())
    await bench.start()
    distances = {0, 1, numerics.MAXSTAR_END - 1, numerics.MAXSTAR_END, numerics.MAXSTAR_END + 1}
    for start in numerics.MAXSTAR_BREAK:
        distances.update({start - 1, start, start + 1} - {-1})
    distances = sorted(distances)
    items = []
    # Table height 2: bit 0 folds (l0, l1) and (l2, l3), bit 1 (l0, l2) and (l1, l3)
    for max_log in (0, 1):
        for index in range(0, len(distances), 2):
            leaves = []
            for group in range(table_symbols(2)):
                d0 = distances[(index + group) % len(distances)]
                d1 = distances[(index + group + 1) % len(distances)]
                base = bench.rng.randint(-(1 << 20), 1 << 20)
                sign = 1 if group % 2 else -1
                leaves += [base, base - sign * d0, base + d1, base + d1 + sign * d0]
            items.append(bench.single_slot(1, 2, max_log, table_symbols(2), leaves))
    # Square height 2 puts the same distances on the first level of each axis
    for max_log in (0, 1):
        for d in distances:
            leaves = []
            for group in range(2 * square_symbols(2)):
                base = bench.rng.randint(-(1 << 24), 1 << 24)
                leaves += [base, base + d, base - d, base]
            items.append(bench.single_slot(0, 2, max_log, square_symbols(2), leaves))
    await bench.run(items, "breakpoints")
    bench.finish()


@cocotb.test()
async def extremes(dut):
    """Leaves at the most positive and most negative documented values."""
    bench = FoldBench(dut, seed())
    await bench.start()
    items = []
    patterns = [
        lambda i: LEAF_BOUND,
        lambda i: -LEAF_BOUND,
        lambda i: LEAF_BOUND if i % 2 else -LEAF_BOUND,
        lambda i: -LEAF_BOUND if i % 3 else LEAF_BOUND,
        lambda i: LEAF_BOUND - (i % 5) * 37,
        lambda i: -LEAF_BOUND + (i % 7) * 41,
    ]
    for pattern in patterns:
        for max_log in (0, 1):
            for height in range(1, FOLD_HEIGHT + 1):
                leaves = [pattern(i) for i in range(SLICES)]
                items.append(bench.single_slot(0, height, max_log, square_symbols(height), leaves))
                items.append(bench.single_slot(1, height, max_log, table_symbols(height), leaves[:POINTS]))
            for pass_log2 in (1, 2):
                passes = [[pattern(i + 64 * p) for i in range(POINTS)] for p in range(1 << pass_log2)]
                items.append(bench.multi_symbol(pass_log2, max_log, passes))
    await bench.run(items, "extremes")
    bench.finish()


@cocotb.test()
async def random_single(dut):
    """Random single-pass slots with random gaps."""
    bench = FoldBench(dut, seed())
    await bench.start()
    items = []
    for _ in range(600):
        table_mode = bench.rng.randint(0, 1)
        top = FOLD_HEIGHT if table_mode else CFG.max_qam_log2 // 2
        items.append(bench.single_slot(table_mode, bench.rng.randint(1, top)))
        if bench.rng.random() < 0.2:
            items.extend([None] * bench.rng.randint(1, 3))
    await bench.run(items, "random_single")
    bench.finish()


@cocotb.test()
async def multi_pass(dut):
    """Two- and four-pass symbols back to back, alone and mixed."""
    bench = FoldBench(dut, seed())
    await bench.start()
    items = []
    for pass_log2 in (1, 2):
        for max_log in (0, 1):
            items += [bench.multi_symbol(pass_log2, max_log) for _ in range(6)]
    for _ in range(60):
        items.append(bench.multi_symbol(bench.rng.randint(1, 2)))
        if bench.rng.random() < 0.15:
            items.append(None)
    await bench.run(items, "multi_pass")
    bench.finish()


@cocotb.test()
async def mixed(dut):
    """Single-pass slots and multi-pass symbols in random order."""
    bench = FoldBench(dut, seed())
    await bench.start()
    items = []
    for _ in range(500):
        choice = bench.rng.random()
        if choice < 0.3:
            items.append(bench.multi_symbol(bench.rng.randint(1, 2)))
        else:
            table_mode = bench.rng.randint(0, 1)
            top = FOLD_HEIGHT if table_mode else CFG.max_qam_log2 // 2
            items.append(bench.single_slot(table_mode, bench.rng.randint(1, top)))
        if bench.rng.random() < 0.1:
            items.append(None)
    await bench.run(items, "mixed")
    bench.finish()


@cocotb.test()
async def reset_in_traffic(dut):
    """A reset drops every result in flight, and traffic resumes right after it."""
    bench = FoldBench(dut, seed())
    await bench.start()
    for round_index in range(4):
        for _ in range(bench.rng.randint(3, 12)):
            if bench.rng.random() < 0.3:
                unit = bench.multi_symbol(bench.rng.randint(1, 2))
            else:
                unit = bench.single_slot(bench.rng.randint(0, 1), bench.rng.randint(1, 6))
            multi = unit[0].tag["pass_log2"] != 0
            if not multi and bench.last_multi_cycle is not None:
                while bench.cycle - bench.last_multi_cycle <= SINGLE_AFTER_MULTI_GAP:
                    await bench.step()
            first_cycle = bench.cycle
            for slot in unit:
                await bench.step(slot)
            if multi:
                bench.last_multi_cycle = bench.cycle - 1
                bench.expect_multi(unit, bench.cycle - 1)
            else:
                bench.expect_single(unit[0], first_cycle)

        # Drop what is in flight, then check that nothing comes out
        dut.rst_ni.value = 0
        bench.expected.clear()
        bench.last_multi_cycle = None
        for _ in range(bench.rng.randint(1, 3)):
            await bench.step()
        dut.rst_ni.value = 1
        dut._log.info("reset_in_traffic: reset %d released in cycle %d", round_index, bench.cycle)
    await bench.run(
        [bench.single_slot(bench.rng.randint(0, 1), bench.rng.randint(1, 6)) for _ in range(20)],
        "reset_in_traffic",
    )
    bench.finish()
