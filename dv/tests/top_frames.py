# Frame boundaries, mode changes and empty frames

from dataclasses import replace

import cocotb

from tb import builds, regs
from tb.env import TopEnv
from tb.flows import program, score, square
from tb.frames import FULL_KEEP, Lane, SymBeat, SymFrame, empty_sym_frame, sym_frame
from tb.scoreboard import keep_for, llr_frames
from tb.stimulus import mixed_symbols

MODES = [
    square(2, shift_out=1),
    square(12),
    square(4, max_log=True, shift_out=-3),
    square(10, shift_out=0),
    square(6, max_log=True),
    square(8, shift_out=-1),
    square(12, max_log=True, shift_out=1),
    square(4),
]


def modes(cfg):
    """MODES with orders above the build's largest square order lowered to it."""
    return [replace(profile, order=builds.square_order(cfg, profile.order)) for profile in MODES]


async def program_modes(env):
    for index, profile in enumerate(modes(env.cfg)):
        await program(env, index, profile)


def mode_frames(env, count, sizes=(1, 24)):
    frames = []
    for _ in range(count):
        index = env.rng.randrange(len(MODES))
        symbols = mixed_symbols(env.rng, modes(env.cfg)[index].order, env.rng.randint(*sizes))
        frames.append(sym_frame(env.rng, symbols, index, env.lanes))
    return frames


@cocotb.test()
async def mode_changes_back_to_back(dut):
    """Frames that change M, max-log and s_out follow each other with no gap."""
    env = TopEnv(dut)
    await env.start()
    await program_modes(env)
    frames = mode_frames(env, 40)
    env.log.info("modes: %d back-to-back frames without backpressure", len(frames))
    env.send(frames)
    await score(env)

    env.backpressure(sym=0.2, llr=0.5)
    frames = mode_frames(env, 40, sizes=(1, 6))
    env.log.info("modes: %d short frames with backpressure", len(frames))
    env.send(frames)
    await score(env)


@cocotb.test()
async def empty_last_beats(dut):
    """Empty tlast beats after full and partial beats (design review R4)."""
    env = TopEnv(dut)
    await env.start()
    env.backpressure(sym=0.3, llr=0.3)
    await program_modes(env)
    frames = []
    for _ in range(24):
        index = env.rng.randrange(len(MODES))
        lanes = env.rng.randint(1, env.lanes)
        count = lanes * env.rng.randint(1, 4) - env.rng.choice((0, 0, lanes - 1))
        symbols = mixed_symbols(env.rng, modes(env.cfg)[index].order, max(1, count))
        frames.append(
            sym_frame(
                env.rng,
                symbols,
                index,
                env.lanes,
                per_beat=lanes,
                empty_beats=0.2,
                empty_tail=True,
            )
        )
    env.log.info("empty tail: %d frames ending in an empty tlast beat", len(frames))
    env.send(frames)
    await score(env)


@cocotb.test()
async def empty_tail_sequence(dut):
    """The largest square order: one symbol, an empty beat, an empty tlast beat, then the next frame."""
    env = TopEnv(dut)
    await env.start()
    env.backpressure(sym=0.2, llr=0.3)
    order = env.cfg.max_qam_log2
    profile = square(order)
    await program(env, 0, profile)
    rng = env.rng

    def empty(user):
        lanes = [Lane(rng.randint(-999, 999), rng.randint(-999, 999), rng.getrandbits(20), keep=0)
                 for _ in range(env.lanes)]
        return SymBeat(lanes, False, user)

    symbol = (1234, -2345, 800)
    first = [Lane(*symbol, keep=FULL_KEEP)] + [Lane(0, 0, 0, keep=0) for _ in range(env.lanes - 1)]
    beat_a = SymBeat(first, False, 0)
    beat_b = empty(5)
    beat_c = empty(6)
    beat_c.last = True
    following = sym_frame(rng, mixed_symbols(rng, order, 5), 0, env.lanes)
    env.send([SymFrame([beat_a, beat_b, beat_c]), following])
    await score(env)

    frames, _ = llr_frames(env.llr_beats, env.llr_width)
    assert len(frames) == 2, f"{len(frames)} output frames, expected 2"
    assert len(frames[0]) == 1 and frames[0][0].last, "the one-symbol frame is not one beat with tlast"
    assert frames[0][0].keep == keep_for(order, env.llr_width), f"tkeep 0x{frames[0][0].keep:x} for {order} LLRs"
    env.log.info("empty tail: the one-symbol frame gave one %d-LLR beat with tlast", order)


@cocotb.test()
async def empty_frames(dut):
    """A frame with no symbol gives no output and sets EMPTY_FRAME."""
    env = TopEnv(dut)
    await env.start()
    env.backpressure(sym=0.3, llr=0.3)
    await program_modes(env)
    await env.regs.write(regs.IRQ_ENABLE, regs.EMPTY_FRAME)

    frames = mode_frames(env, 3)
    env.send(frames)
    expectation = await score(env)
    assert not expectation.status & regs.EMPTY_FRAME
    assert not int(dut.irq.value), "irq high before any empty frame"

    frames = [empty_sym_frame(env.rng, env.rng.randrange(8), env.lanes, beats=env.rng.randint(1, 3))]
    frames += mode_frames(env, 2)
    frames += [empty_sym_frame(env.rng, 1, env.lanes), empty_sym_frame(env.rng, 2, env.lanes)]
    frames += mode_frames(env, 2)
    before = len(env.llr_beats)
    env.send(frames)
    expectation = await score(env)
    assert expectation.status & regs.EMPTY_FRAME, "the model has no EMPTY_FRAME event"
    produced = len(llr_frames(env.llr_beats[before:], env.llr_width)[0])
    assert produced == 4, f"{produced} output frames for 4 frames with symbols and 3 without"
    assert int(dut.irq.value), "irq low with EMPTY_FRAME set and enabled"

    await env.regs.write(regs.STATUS, regs.EMPTY_FRAME)
    remaining = expectation.status & ~regs.EMPTY_FRAME
    await env.regs.check(regs.STATUS, remaining, "STATUS after clearing EMPTY_FRAME")
    await env.clocks(2)
    assert not int(dut.irq.value), "irq still high after EMPTY_FRAME was cleared"
    env.log.info("empty frames: no output, EMPTY_FRAME set and cleared, irq followed it")


@cocotb.test()
async def profile_write_races(dut):
    """PROFILE writes race frame starts, and each frame uses the value in place when its first beat was taken."""
    env = TopEnv(dut)
    await env.start()
    env.backpressure(sym=0.3, llr=0.2)
    choices = [
        square(builds.square_order(env.cfg, order), max_log=bool(order % 4), shift_out=shift)
        for order in (2, 4, 6, 8)
        for shift in (-2, 0)
    ]
    frames = []
    for _ in range(120):
        count = env.rng.randint(1, 6)
        symbols = mixed_symbols(env.rng, 2, count)
        frames.append(sym_frame(env.rng, symbols, env.rng.randrange(2), env.lanes))
    env.send(frames)
    writes = 0
    while not env.sym.idle():
        await env.regs.write(regs.profile_address(env.rng.randrange(2)), env.rng.choice(choices).word())
        writes += 1
    expectation = await score(env)
    write_cycles = {write[0] for write in env.apb_writes}
    same = sum(1 for frame in expectation.frames if frame.first_cycle in write_cycles)
    near = sum(1 for frame in expectation.frames if frame.first_cycle - 1 in write_cycles)
    env.log.info(
        "races: %d profile writes during %d frames, %d frames started in the cycle of a write and %d one cycle after",
        writes,
        len(frames),
        same,
        near,
    )
