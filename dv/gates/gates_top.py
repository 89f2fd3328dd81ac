# Gate-level tests of the smallest build

import cocotb
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import ClockCycles, FallingEdge, Timer
from iol_model.constellations import quantize_table
from top_builds import build_modes, mode_symbols, random_format, random_priors
from top_directed import example_shift

from tb.env import CLOCK_NS, TopEnv
from tb.flows import compare_codes, install_table, model_codes, program, run_jobs, score, square
from tb.frames import prior_frame, sym_frame
from tb.stimulus import full_bank, mixed_symbols

CONTROL_OUTPUTS = (
    "s_axis_sym_tready",
    "s_axis_prior_tready",
    "m_axis_llr_tvalid",
    "m_axis_llr_tlast",
    "pready",
    "pslverr",
    "irq",
)

DATA_INPUTS = (
    "s_axis_sym_tdata",
    "s_axis_sym_tkeep",
    "s_axis_sym_tlast",
    "s_axis_sym_tuser",
    "s_axis_prior_tdata",
    "s_axis_prior_tkeep",
    "s_axis_prior_tlast",
    "paddr",
    "pwdata",
    "pstrb",
)

# Keep the frame sets short, because the netlist runs at about one clock
# cycle per second in Icarus
FRAMES_PER_MODE = 2
WARM_UP_FRAMES = 6
RESET_CYCLES = 8
SETTLE_CYCLES = 4


def unknown_outputs(dut):
    return [name for name in CONTROL_OUTPUTS if not set(str(getattr(dut, name).value)) <= {"0", "1"}]


class KnownOutputs:
    """Samples the control outputs at every falling edge from the end of reset on.

    The check starts at the last falling edge that still sees rst_ni low, so
    that the state in which reset ends is included.
    """

    def __init__(self, dut, log):
        self.dut = dut
        self.log = log
        self.edges = 0
        self.samples = 0
        self.failures = []
        cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.dut
        previous = None
        released = False
        while True:
            await FallingEdge(dut.clk)
            self.edges += 1
            unknown = unknown_outputs(dut)
            if not released and str(dut.rst_ni.value) == "1":
                released = True
                self._record(previous, "last cycle of reset")
            if released:
                self._record((self.edges, unknown), "after reset")
            previous = (self.edges, unknown)

    def _record(self, sample, when):
        if sample is None:
            self.failures.append((None, ["no sample while reset was held"]))
            return
        edge, unknown = sample
        self.samples += 1
        if unknown:
            if len(self.failures) < 8:
                self.log.error("known: %s unknown at falling edge %d (%s)", ", ".join(unknown), edge, when)
            self.failures.append((edge, unknown))

    def check(self, minimum):
        self.log.info("known: %d samples of %d control outputs checked", self.samples, len(CONTROL_OUTPUTS))
        assert self.samples >= minimum, f"only {self.samples} samples after reset, expected at least {minimum}"
        assert not self.failures, (
            f"{len(self.failures)} samples with unknown control outputs, first {self.failures[:4]}"
        )


def zero_inputs(dut):
    for name in DATA_INPUTS:
        getattr(dut, name).value = Immediate(0)


@cocotb.test()
async def reset_from_x(dut):
    """The design leaves reset from X with every control output known, and they stay known under traffic."""
    zero_inputs(dut)
    env = TopEnv(dut)
    unknown = unknown_outputs(dut)
    env.log.info("known: before reset, unknown outputs %s", ", ".join(unknown) or "none")

    # Assert reset before the first clock edge
    await Timer(CLOCK_NS / 2, unit="ns")
    dut.rst_ni.value = 1
    await Timer(CLOCK_NS / 4, unit="ns")
    dut.rst_ni.value = 0
    await Timer(CLOCK_NS, unit="ns")

    # Check the outputs while reset is held and before any edge
    # The stream drivers stop on an X at their first edge, so an output left
    # unknown by reset is reported here by name instead.
    unknown = unknown_outputs(dut)
    assert not unknown, f"{', '.join(unknown)} unknown while reset is held"
    env.log.info("known: every control output known while reset is held")

    # Release reset and watch every cycle from its end
    watch = KnownOutputs(dut, env.log)
    cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start(start_high=False))
    await ClockCycles(dut.clk, RESET_CYCLES)
    await Timer(CLOCK_NS / 4, unit="ns")
    dut.rst_ni.value = 1
    env.log.info("reset: released in cycle %d", env.cycle)
    await ClockCycles(dut.clk, SETTLE_CYCLES, rising=False)
    watch.check(minimum=SETTLE_CYCLES)
    await env.wait_ready()

    # Run iterative, extrinsic and max-log frames under backpressure
    profiles = [
        square(4, iterative=True, extrinsic=True),
        square(6, max_log=True, shift_out=-1),
        square(2, iterative=True),
    ]
    for index, profile in enumerate(profiles):
        await program(env, index, profile)
    sym_frames = []
    prior_frames = []
    for number in range(WARM_UP_FRAMES):
        index = number % len(profiles)
        profile = profiles[index]
        count = env.rng.randint(1, 8)
        sym_frames.append(sym_frame(env.rng, mixed_symbols(env.rng, profile.order, count), index, env.lanes))
        if profile.iterative:
            prior_frames.append(prior_frame(env.rng, random_priors(env.rng, count * profile.bits)))
    env.backpressure(sym=0.3, prior=0.3, llr=0.4)
    env.log.info("traffic: %d frames, %d with priors", len(sym_frames), len(prior_frames))
    env.send(sym_frames, prior_frames)
    await score(env)
    watch.check(minimum=100)


@cocotb.test()
async def example_16qam(dut):
    """The 16-QAM example of "Soft demapping" (section Example)."""
    zero_inputs(dut)
    env = TopEnv(dut)
    watch = KnownOutputs(dut, env.log)
    await env.start()

    # Program the example at an LSB where it does not saturate
    env.backpressure(0.3, 0.0, 0.3)
    document = [6.4962, -1.6772, -2.5340, -5.5463]
    shift_out = example_shift(env.llr_width, document)
    profile = square(4, shift_out=shift_out)
    await program(env, 1, profile)

    # Send z = 0.5 - 0.2j with w = 10 and compare
    symbol = (round(0.5 * 4096), round(-0.2 * 4096), 10 * 16)
    (codes,) = await run_jobs(env, [(1, profile, [symbol])])
    env.log.info("example: got %s, document %s at LSB 2^%d", codes[0].tolist(), document, shift_out)
    for bit, value in enumerate(document):
        scaled = value / 2.0**shift_out
        assert abs(codes[0][bit] - scaled) <= 1, f"bit {bit}: code {codes[0][bit]} is more than 1 LSB from {scaled:.3f}"
    compare_codes(env, codes, model_codes(profile, [symbol], env.llr_width), "example")
    watch.check(minimum=20)


@cocotb.test()
async def random_frames(dut):
    """Random frames over every mode of the build, with priors and backpressure on all streams."""
    zero_inputs(dut)
    env = TopEnv(dut)
    watch = KnownOutputs(dut, env.log)
    await env.start()

    # Load a full table bank and program every mode
    rng = env.rng
    name, points = full_bank(env.cfg.table_depth)
    codes = quantize_table(points)
    await install_table(env, codes)
    modes = build_modes(env.cfg)
    batch = [random_format(rng, mode) for mode in modes]
    for index, profile in enumerate(batch):
        await program(env, index, profile)

    # Draw the frames and shuffle them
    pairs = []
    for index, profile in enumerate(batch):
        for _ in range(FRAMES_PER_MODE):
            count = rng.randint(1, 8 if profile.passes == 1 else 4)
            symbols = mode_symbols(rng, profile, codes, count)
            frame = sym_frame(rng, symbols, index, env.lanes, empty_beats=0.1)
            priors = prior_frame(rng, random_priors(rng, count * profile.bits)) if profile.iterative else None
            pairs.append((frame, priors))
    rng.shuffle(pairs)
    sym_frames = [frame for frame, _ in pairs]
    prior_frames = [priors for _, priors in pairs if priors is not None]

    # Send under backpressure and score
    env.backpressure(sym=0.3, prior=0.3, llr=0.4)
    env.log.info(
        "traffic: %d frames over %d modes, table %s, %d prior frames",
        len(sym_frames),
        len(batch),
        name,
        len(prior_frames),
    )
    env.send(sym_frames, prior_frames)
    await score(env)
    watch.check(minimum=100)

