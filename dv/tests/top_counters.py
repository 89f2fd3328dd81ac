# Counters, status and interrupt

import cocotb

from iol_model import stream

from tb import builds, regs
from tb.env import TopEnv
from tb.expect import COUNTER_NAMES
from tb.flows import program, score, square
from tb.frames import empty_sym_frame, prior_frame, sym_frame
from tb.stimulus import mixed_symbols

STATUS_BITS = (regs.EMPTY_FRAME, regs.PRIOR_SHORT, regs.PRIOR_LONG, regs.LLR_SATURATED)


async def raise_events(env):
    """Traffic that sets EMPTY_FRAME, PRIOR_SHORT, PRIOR_LONG and LLR_SATURATED."""
    profile = square(4, iterative=True)
    plain = builds.square_order(env.cfg, 8)
    await program(env, 1, profile)
    await program(env, 2, square(plain))
    symbols = [(30000, -30000, (1 << 20) - 1)] + mixed_symbols(env.rng, 4, 7)
    frames = [
        empty_sym_frame(env.rng, 2, env.lanes),
        sym_frame(env.rng, symbols, 1, env.lanes),
        sym_frame(env.rng, mixed_symbols(env.rng, 4, 6), 1, env.lanes),
        sym_frame(env.rng, mixed_symbols(env.rng, plain, 9), 2, env.lanes),
    ]
    priors = [
        prior_frame(env.rng, [5] * (len(symbols) * 4), "short", 3),
        prior_frame(env.rng, [-5] * 24, "long", 9),
    ]
    env.send(frames, priors)
    return await score(env)


@cocotb.test()
async def status_and_irq(dut):
    """Each STATUS bit sets on its event, clears on a write of 1, and drives irq through its enable."""
    env = TopEnv(dut)
    await env.start()
    env.backpressure(sym=0.2, prior=0.2, llr=0.2)
    expectation = await raise_events(env)
    status = await env.regs.read(regs.STATUS)
    wanted = sum(STATUS_BITS)
    assert status == wanted, f"STATUS 0x{status:02x}, expected 0x{wanted:02x}"

    for enable in range(32):
        await env.regs.write(regs.IRQ_ENABLE, enable)
        await env.regs.check(regs.IRQ_ENABLE, enable, "IRQ_ENABLE")
        await env.clocks(1)
        assert int(dut.irq.value) == bool(status & enable), f"irq {int(dut.irq.value)} with enable 0x{enable:02x}"
    env.log.info("irq: followed all 32 enable masks with STATUS 0x%02x", status)

    await env.regs.write(regs.IRQ_ENABLE, 0x1F)
    for bit in STATUS_BITS:
        await env.regs.write(regs.STATUS, bit)
        status &= ~bit
        await env.regs.check(regs.STATUS, status, f"STATUS after clearing 0x{bit:02x}")
        await env.clocks(1)
        assert int(dut.irq.value) == bool(status), f"irq {int(dut.irq.value)} with STATUS 0x{status:02x}"
    env.log.info("status: every bit cleared by a write of 1, irq low at the end")
    assert expectation.status == wanted


@cocotb.test()
async def counters_clear_and_count(dut):
    """Counters match the model, clear on a write, and count every LLR and frame around a racing write."""
    env = TopEnv(dut)
    await env.start()
    env.backpressure(sym=0.2, prior=0.2, llr=0.3)
    await raise_events(env)
    for address in (regs.LLR_COUNT, regs.SAT_COUNT, regs.FRAME_COUNT):
        await env.regs.write(address, env.rng.getrandbits(32) | 1)
        await env.regs.check(address, 0, f"counter 0x{address:03x} after a write")
    env.log.info("counters: cleared by writes")

    # Counts restart from zero and follow the model
    order = builds.square_order(env.cfg, 10)
    frames = [sym_frame(env.rng, mixed_symbols(env.rng, order, env.rng.randint(1, 20)), 3, env.lanes) for _ in range(6)]
    await program(env, 3, square(order))
    env.send(frames)
    await score(env)

    # A write to LLR_COUNT and FRAME_COUNT while beats leave: the counters
    # hold exactly the LLRs and frames sent from the cycle of the write on.
    start = len(env.llr_beats)
    frames = [sym_frame(env.rng, mixed_symbols(env.rng, order, env.rng.randint(5, 40)), 3, env.lanes) for _ in range(10)]
    env.send(frames)
    while len(env.llr_beats) < start + 8:
        await env.clocks(1)
    written = {}
    for address in (regs.LLR_COUNT, regs.FRAME_COUNT):
        written[address] = await env.regs.write(address, 0)
    expectation = await score(env, registers=False)
    counts = [beat.count for beat in stream.output_beats(expectation.results)]
    beats = env.llr_beats
    assert len(counts) == len(beats)
    # The counters may see a beat a fixed few cycles after its handshake, so
    # the count must equal the beats from one cut at most three cycles
    # before the write, the same cut for both counters.
    cuts = {}
    for delay in range(4):
        llrs = sum(count for beat, count in zip(beats, counts) if beat.cycle >= written[regs.LLR_COUNT] - delay)
        frames_sent = sum(1 for beat in beats if beat.last and beat.cycle >= written[regs.FRAME_COUNT] - delay)
        cuts[delay] = (llrs, frames_sent)
    got = (await env.regs.read(regs.LLR_COUNT), await env.regs.read(regs.FRAME_COUNT))
    matching = [delay for delay, value in cuts.items() if value == got]
    assert matching, f"LLR_COUNT and FRAME_COUNT {got} after racing clears match no cut of the output: {cuts}"
    env.log.info(
        "counters: %d LLRs and %d frames after the racing clears, a cut %s cycles before the write",
        got[0],
        got[1],
        " or ".join(str(delay) for delay in matching),
    )


@cocotb.test()
async def counters_saturate(dut):
    """Counters preloaded near 0xFFFFFFFF stop at the maximum and read back as the model's count added."""
    env = TopEnv(dut)
    await env.start()
    env.backpressure(sym=0.2, prior=0.2, llr=0.3)
    maximum = (1 << 32) - 1
    # Preload the three counters (LLR, saturated, frame order in the register)
    bases = {"LLR_COUNT": maximum - 40, "SAT_COUNT": maximum - 3, "FRAME_COUNT": maximum - 9}
    order = ("LLR_COUNT", "SAT_COUNT", "FRAME_COUNT")
    packed = sum(bases[name] << (32 * index) for index, name in enumerate(order))
    dut.u_regs.count_q.value = packed
    await env.clocks(2)
    for address, name in COUNTER_NAMES.items():
        await env.regs.check(address, bases[name], f"{name} after the preload")
    env.log.info("counters: preloaded just below 0xFFFFFFFF")

    # Run traffic with saturated LLRs and check the sums stop at the maximum
    await program(env, 3, square(builds.square_order(env.cfg, 6)))
    symbols = [(30000, -30000, (1 << 20) - 1)] * 6 + mixed_symbols(env.rng, 6, 20)
    frames = [sym_frame(env.rng, symbols, 3, env.lanes) for _ in range(4)]
    env.send(frames)
    expectation = await score(env, registers=False)
    for address, name in COUNTER_NAMES.items():
        counted = expectation.counters[name]
        assert counted > 0, f"model counted no {name} events"
        wanted = min(bases[name] + counted, maximum)
        await env.regs.check(address, wanted, f"{name} after {counted} events")
        env.log.info("counters: %s %d events on %d gives 0x%08x", name, counted, bases[name], wanted)
    assert expectation.counters["LLR_COUNT"] > 40 and expectation.counters["SAT_COUNT"] > 3
