# Random traffic at every square order against the bit-exact model

import cocotb

from tb.env import TopEnv
from tb.flows import program, score, square
from tb.frames import sym_frame
from tb.stimulus import mixed_symbols

ORDER_NAMES = {2: "qpsk", 4: "16qam", 6: "64qam", 8: "256qam", 10: "1024qam", 12: "4096qam"}


async def square_traffic(dut, order):
    env = TopEnv(dut)
    assert order <= env.cfg.max_qam_log2, f"order {order} is above the build's MaxQamLog2"
    await env.start()
    env.backpressure(sym=0.3, prior=0.3, llr=0.4)
    rng = env.rng
    profiles = [
        square(order),
        square(order, max_log=True, shift_out=rng.randint(-3, 1)),
        square(order, shift_out=rng.randint(-3, 1)),
        square(order, shift_out=1),
    ]
    for index, profile in enumerate(profiles):
        await program(env, index, profile)

    # Fixed lane counts first, then mixed tkeep patterns with empty beats
    frames = []
    for per_beat in range(1, env.lanes + 1):
        for _ in range(6):
            count = rng.randint(1, 40 * per_beat)
            frames.append(
                sym_frame(
                    rng,
                    mixed_symbols(rng, order, count),
                    rng.randrange(len(profiles)),
                    env.lanes,
                    per_beat=per_beat,
                    spread=True,
                    empty_beats=0.1,
                )
            )
    for _ in range(10):
        count = rng.randint(1, 120)
        frames.append(
            sym_frame(
                rng,
                mixed_symbols(rng, order, count),
                rng.randrange(len(profiles)),
                env.lanes,
                mixed=True,
                empty_beats=0.2,
                empty_tail=rng.random() < 0.3,
            )
        )
    rng.shuffle(frames)
    total = sum(len(frame.symbols) for frame in frames)
    env.log.info("square %s: %d frames, %d symbols", ORDER_NAMES[order], len(frames), total)
    env.send(frames)
    await score(env)


def _order_test(order):
    async def run(dut):
        await square_traffic(dut, order)

    name = f"square_{ORDER_NAMES[order]}"
    run.__name__ = name
    run.__qualname__ = name
    run.__doc__ = f"Random {ORDER_NAMES[order]} frames at every lane count with backpressure."
    return cocotb.test(name=name)(run)


for _order in ORDER_NAMES:
    globals()[f"square_{ORDER_NAMES[_order]}"] = _order_test(_order)
