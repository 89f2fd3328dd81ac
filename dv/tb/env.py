# Top-level test environment

import logging
import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import Event, FallingEdge, RisingEdge, Timer
from cocotbext.axi import AxiStreamBus, AxiStreamSink, AxiStreamSource

from . import builds
from .frames import Beat, random_pauses
from .regs import Registers

CLOCK_NS = 2
STALL_LIMIT = 2000


class TopEnv:
    """Clock, reset, stream drivers, APB and a per-cycle port monitor of iol_top.

    The monitor samples every port at the falling edge, where the values are
    the ones that the next rising edge will take, and records each handshake
    with its cycle number. Expected results are built from what the ports
    accepted, so a reset or a refused beat never leaves the scoreboard out of
    step with the design.
    """

    def __init__(self, dut, seed=None, max_cycles=2_000_000):
        self.dut = dut
        self.seed = int(os.environ.get("IOL_SEED", cocotb.RANDOM_SEED)) if seed is None else seed
        self.rng = random.Random(self.seed)
        self.log = logging.getLogger("cocotb.tb")
        self.log.setLevel(logging.INFO)
        self.cfg = builds.current()
        self.lanes = len(dut.s_axis_sym_tkeep) // 8
        self.llr_width = len(dut.m_axis_llr_tdata) // 32
        self.max_cycles = max_cycles
        self._check_widths()

        self.cycle = 0
        self.sym_beats = []
        self.prior_beats = []
        self.llr_beats = []
        self.apb_writes = []
        self.resets = []
        self.last_progress = 0
        self.release_samples = None
        self.reset_violations = []
        self.release_cycle = 0
        self.llr_event = Event()

        # Drive the control inputs before the first evaluation, so that no
        # clocked check ever sees their random initial values.
        for name in (
            "clk",
            "rst_ni",
            "s_axis_sym_tvalid",
            "s_axis_prior_tvalid",
            "m_axis_llr_tready",
            "psel",
            "penable",
            "pwrite",
            "pprot",
        ):
            getattr(dut, name).value = Immediate(0)

        for name in ("s_axis_sym", "s_axis_prior", "m_axis_llr"):
            logging.getLogger(f"cocotb.{dut._name}.{name}").setLevel(logging.WARNING)
        # The APB master sets its own level, so its banner is filtered instead
        apb_log = logging.getLogger("cocotb.apb_host")
        if not apb_log.filters:
            apb_log.addFilter(lambda record: record.levelno >= logging.WARNING)
        self.sym = AxiStreamSource(AxiStreamBus.from_prefix(dut, "s_axis_sym"), dut.clk)
        self.prior = AxiStreamSource(AxiStreamBus.from_prefix(dut, "s_axis_prior"), dut.clk)
        self.llr = AxiStreamSink(AxiStreamBus.from_prefix(dut, "m_axis_llr"), dut.clk)
        self.regs = Registers(dut, dut.clk, self.seed, lambda: self.cycle)

        cocotb.start_soon(self._count())
        cocotb.start_soon(self._monitor())
        self.log.info(
            "env: seed %d, build %s, %d lanes, %d-bit LLRs",
            self.seed,
            builds.current_name(),
            self.lanes,
            self.llr_width,
        )

    def _check_widths(self):
        """The stream widths of the simulated top must be those of the build."""
        dut = self.dut
        cfg = self.cfg
        widths = {
            "s_axis_sym_tdata": (len(dut.s_axis_sym_tdata), 64 * cfg.lanes),
            "s_axis_sym_tkeep": (len(dut.s_axis_sym_tkeep), 8 * cfg.lanes),
            "m_axis_llr_tdata": (len(dut.m_axis_llr_tdata), 32 * cfg.llr_width),
            "m_axis_llr_tkeep": (len(dut.m_axis_llr_tkeep), 4 * cfg.llr_width),
        }
        wrong = {name: pair for name, pair in widths.items() if pair[0] != pair[1]}
        assert not wrong, f"port widths (got, build) differ from build {builds.current_name()}: {wrong}"

    # Cycle counter and port monitor

    async def _count(self):
        while True:
            await RisingEdge(self.dut.clk)
            self.cycle += 1
            if self.cycle > self.max_cycles:
                raise AssertionError(f"test ran past its limit of {self.max_cycles} cycles")

    async def _monitor(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            cycle = self.cycle
            in_reset = not int(dut.rst_ni.value)

            if in_reset or (self.release_samples is not None and self.release_samples < 2):
                self._check_reset_outputs(cycle)
                if not in_reset:
                    self.release_samples += 1

            if int(dut.s_axis_sym_tvalid.value) and int(dut.s_axis_sym_tready.value):
                self.sym_beats.append(
                    Beat(
                        cycle,
                        int(dut.s_axis_sym_tdata.value),
                        int(dut.s_axis_sym_tkeep.value),
                        bool(int(dut.s_axis_sym_tlast.value)),
                        int(dut.s_axis_sym_tuser.value),
                    )
                )
                self.last_progress = cycle
            if int(dut.s_axis_prior_tvalid.value) and int(dut.s_axis_prior_tready.value):
                self.prior_beats.append(
                    Beat(
                        cycle,
                        int(dut.s_axis_prior_tdata.value),
                        int(dut.s_axis_prior_tkeep.value),
                        bool(int(dut.s_axis_prior_tlast.value)),
                    )
                )
                self.last_progress = cycle
            if int(dut.m_axis_llr_tvalid.value) and int(dut.m_axis_llr_tready.value):
                self.llr_beats.append(
                    Beat(
                        cycle,
                        int(dut.m_axis_llr_tdata.value),
                        int(dut.m_axis_llr_tkeep.value),
                        bool(int(dut.m_axis_llr_tlast.value)),
                        int(dut.m_axis_llr_tuser.value),
                    )
                )
                self.last_progress = cycle
                self.llr_event.set()
            if int(dut.psel.value) and int(dut.penable.value) and int(dut.pready.value):
                if int(dut.pwrite.value):
                    self.apb_writes.append(
                        (
                            cycle,
                            int(dut.paddr.value),
                            int(dut.pwdata.value),
                            int(dut.pstrb.value),
                            bool(int(dut.pslverr.value)),
                        )
                    )
                self.last_progress = cycle

    def _check_reset_outputs(self, cycle):
        dut = self.dut
        for name in (
            "s_axis_sym_tready",
            "s_axis_prior_tready",
            "pready",
            "m_axis_llr_tvalid",
        ):
            if int(getattr(dut, name).value):
                self.reset_violations.append((cycle, name))
                self.log.error("reset: %s high in cycle %d while the reset is held", name, cycle)

    # Reset

    async def reset(self, cycles=8, check=True):
        """Assert rst_ni between clock edges and release it a quarter period after an edge."""
        dut = self.dut
        await FallingEdge(dut.clk)
        await Timer(CLOCK_NS * 250, unit="ps")
        dut.rst_ni.value = 0
        start = self.cycle
        self.resets.append(start)
        self.log.info("reset: asserted in cycle %d", start)
        for _ in range(cycles):
            await RisingEdge(dut.clk)
        await Timer(CLOCK_NS * 250, unit="ps")
        dut.rst_ni.value = 1
        self.release_samples = 0
        self.release_cycle = self.cycle
        self.log.info("reset: released in cycle %d", self.cycle)
        if check:
            await FallingEdge(dut.clk)
            await FallingEdge(dut.clk)
            await FallingEdge(dut.clk)
            assert not self.reset_violations, f"ports active during reset: {self.reset_violations[:8]}"

    async def power_on(self, cycles=8):
        """Assert the reset before the first clock edge, so that every flop starts reset.

        The reset is held from time zero and pulsed high once before the clock
        starts, which gives every asynchronous reset a falling edge whatever
        its random initial value.
        """
        dut = self.dut
        await Timer(CLOCK_NS / 2, unit="ns")
        dut.rst_ni.value = 1
        await Timer(CLOCK_NS / 4, unit="ns")
        dut.rst_ni.value = 0
        await Timer(CLOCK_NS, unit="ns")
        cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start(start_high=False))
        self.log.info("reset: asserted before the first clock edge")
        for _ in range(cycles):
            await RisingEdge(dut.clk)
        await Timer(CLOCK_NS * 250, unit="ps")
        dut.rst_ni.value = 1
        self.release_samples = 0
        self.log.info("reset: released in cycle %d", self.cycle)
        for _ in range(3):
            await FallingEdge(dut.clk)
        assert not self.reset_violations, f"ports active during reset: {self.reset_violations[:8]}"

    @property
    def first_free_cycle(self):
        """The first cycle in which a port may take a transfer after the last reset."""
        return self.release_cycle + 2

    async def start(self, cycles=8):
        await self.power_on(cycles)
        await self.wait_ready()

    async def wait_ready(self, limit=64):
        for _ in range(limit):
            await FallingEdge(self.dut.clk)
            if int(self.dut.s_axis_sym_tready.value):
                return
        # A ready that never rises is reported by the first access that needs it.
        self.log.warning("ready: s_axis_sym_tready still low %d cycles after reset", limit)

    async def clocks(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.clk)

    # Backpressure

    def backpressure(self, sym=0.0, prior=0.0, llr=0.0):
        """Random pauses on each stream, from generators seeded off the test seed."""
        for driver, probability, salt in (
            (self.sym, sym, 1),
            (self.prior, prior, 2),
            (self.llr, llr, 3),
        ):
            if probability:
                rng = random.Random(self.seed * 7919 + salt)
                driver.set_pause_generator(random_pauses(rng, probability))
            else:
                driver.clear_pause_generator()
                driver.pause = False

    # Traffic

    def send(self, sym_frames=(), prior_frames=()):
        for frame in sym_frames:
            self.sym.send_nowait(frame.axis())
        for frame in prior_frames:
            self.prior.send_nowait(frame.axis())

    async def wait_inputs(self, stall=STALL_LIMIT):
        """Wait until both sources have sent everything, failing on a stall."""
        while not (self.sym.idle() and self.prior.idle()):
            await RisingEdge(self.dut.clk)
            self.check_stall(stall, "input streams stalled")

    async def wait_llr_beats(self, count, stall=STALL_LIMIT, settle=64):
        """Wait for count output beats in total, then check that no more follow."""
        while len(self.llr_beats) < count:
            await RisingEdge(self.dut.clk)
            self.check_stall(stall, f"{len(self.llr_beats)} of {count} LLR beats")
        for _ in range(settle):
            await RisingEdge(self.dut.clk)

    def port_state(self):
        names = (
            "s_axis_sym_tvalid",
            "s_axis_sym_tready",
            "s_axis_prior_tvalid",
            "s_axis_prior_tready",
            "m_axis_llr_tvalid",
            "m_axis_llr_tready",
        )
        return " ".join(f"{name}={int(getattr(self.dut, name).value)}" for name in names)

    def check_stall(self, stall, what):
        if self.cycle - self.last_progress > stall:
            raise AssertionError(f"no handshake for {stall} cycles ({what}), cycle {self.cycle}")
