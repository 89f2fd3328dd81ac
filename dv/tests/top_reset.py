# Reset in mid-traffic and accesses right after it

from dataclasses import replace

import cocotb
from cocotb.triggers import FallingEdge

from iol_model.config import reset_profile

from tb import builds, regs
from tb.env import TopEnv
from tb.flows import check_before_reset, program, score, square
from tb.frames import prior_frame, sym_frame
from tb.stimulus import mixed_symbols

PROFILES = {1: square(6), 2: square(12, max_log=True), 3: square(4, shift_out=0)}


def for_build(cfg, profiles):
    """profiles with square orders above the build's largest lowered to it."""
    return {
        index: replace(profile, order=builds.square_order(cfg, profile.order))
        for index, profile in profiles.items()
    }


def traffic(env, count, users=4, profiles=PROFILES):
    """Symbol frames, and prior frames for those whose profile is iterative."""
    frames = []
    priors = []
    profiles = for_build(env.cfg, profiles)
    for _ in range(count):
        index = env.rng.randrange(users)
        profile = profiles.get(index, reset_profile(env.cfg))
        symbols = mixed_symbols(env.rng, profile.order, env.rng.randint(1, 30))
        frames.append(sym_frame(env.rng, symbols, index, env.lanes, mixed=True, later_users=users))
        if profile.iterative:
            codes = [env.rng.randint(-128, 127) for _ in range(len(symbols) * profile.bits)]
            priors.append(prior_frame(env.rng, codes))
    return frames, priors


async def reset_once(env, hold, priors=False):
    """Reset while a frame is in flight, with an APB read waiting in the reset."""
    dut = env.dut
    for _ in range(20000):
        await FallingEdge(dut.clk)
        if len(env.llr_beats) >= 6 and not env.sym.idle() and (not priors or not env.prior.idle()):
            break
    else:
        raise AssertionError("traffic never reached the point of the reset")

    # Hold every stream active through the reset, so each port has a transfer
    # waiting in the first cycle after it.
    env.backpressure()
    env.sym.clear()
    env.prior.clear()
    prior_waiting = not env.prior.idle()
    task = cocotb.start_soon(env.reset(cycles=hold))
    for _ in range(2):
        await FallingEdge(dut.clk)
    reset_cycle = env.resets[-1]
    assert not int(dut.rst_ni.value)
    read = cocotb.start_soon(env.regs.read(regs.ID))
    await task
    free = env.first_free_cycle
    waiting = bool(int(dut.s_axis_sym_tvalid.value))
    value = await read
    assert value == regs.ID_VALUE, f"ID read across the reset returned 0x{value:08x}"
    env.log.info(
        "reset: cycle %d, held %d cycles, the ID read waiting in it completed in cycle %d (first free cycle %d)",
        reset_cycle,
        hold,
        env.cycle,
        free,
    )
    for _ in range(16):
        await FallingEdge(dut.clk)
    after = [beat.cycle for beat in env.sym_beats if beat.cycle > reset_cycle]
    if waiting:
        assert after, "the symbol beat waiting through the reset was not taken"
        env.log.info("reset: waiting symbol beat taken in cycle %d (first free cycle %d)", after[0], free)
    if prior_waiting:
        taken = [beat.cycle for beat in env.prior_beats if beat.cycle > reset_cycle]
        env.log.info("reset: waiting prior beat %s", f"taken in cycle {taken[0]}" if taken else "not taken yet")
    return reset_cycle


@cocotb.test()
async def reset_mid_traffic(dut):
    """Reset during traffic with backpressure, then correct results from the first cycle on."""
    env = TopEnv(dut)
    await env.start()
    for index, profile in for_build(env.cfg, PROFILES).items():
        await program(env, index, profile)
    env.backpressure(sym=0.3, llr=0.4)
    env.send(*traffic(env, 30))

    reset_cycle = await reset_once(env, env.rng.randint(3, 10))
    check_before_reset(env, reset_cycle)

    # Profiles are back at their reset values, so PROFILE[1] is written again
    await env.regs.check(regs.profile_address(1), reset_profile(env.cfg).word(), "PROFILE[1] after reset")
    await env.regs.check(regs.LLR_COUNT, 0, "LLR_COUNT after reset")
    await program(env, 1, square(builds.square_order(env.cfg, 8)))
    env.backpressure(sym=0.3, llr=0.4)
    env.send(*traffic(env, 12))
    await score(env, start_cycle=reset_cycle + 1)

    # A second reset, shorter, then traffic again
    env.send(*traffic(env, 30))
    reset_cycle = await reset_once(env, 2)
    env.backpressure(sym=0.2, llr=0.2)
    env.send(*traffic(env, 8))
    await score(env, start_cycle=reset_cycle + 1)


ITERATIVE = {
    0: square(6, iterative=True),
    1: square(12, iterative=True, extrinsic=True),
    2: square(4, iterative=True, shift_in=1),
    3: square(8),
}


@cocotb.test()
async def reset_with_priors(dut):
    """Reset in the middle of iterative traffic, with a prior beat waiting through it."""
    env = TopEnv(dut)
    await env.start()
    for index, profile in for_build(env.cfg, ITERATIVE).items():
        await program(env, index, profile)
    env.backpressure(sym=0.3, prior=0.3, llr=0.4)
    env.send(*traffic(env, 30, profiles=ITERATIVE))
    reset_cycle = await reset_once(env, env.rng.randint(3, 10), priors=True)
    check_before_reset(env, reset_cycle)

    # After the reset every profile is the largest square order without
    # priors. The prior beats left from before the reset form the first prior
    # frame that the first iterative frame takes, whether the skid buffer has
    # already taken them or the source still holds some.
    while not env.sym.idle():
        await env.clocks(1)
        env.check_stall(2000, "symbol frame left from before the reset")
    left = not env.prior.idle() or any(beat.cycle > reset_cycle for beat in env.prior_beats)
    env.backpressure(sym=0.3, prior=0.3, llr=0.4)
    for index, profile in for_build(env.cfg, ITERATIVE).items():
        await program(env, index, profile)
    frames, priors = traffic(env, 12, profiles=ITERATIVE)
    if left:
        # The prior frame left from before the reset shifts the pairing by one,
        # so one more iterative frame takes the last prior frame.
        frames.append(sym_frame(env.rng, mixed_symbols(env.rng, 6, 5), 0, env.lanes))
    env.log.info("reset: %s prior frame left from before the reset", "one" if left else "no")
    env.send(frames, priors)
    await score(env, start_cycle=reset_cycle + 1)
