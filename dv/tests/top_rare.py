# Rare cases under backpressure

import cocotb

from iol_model.config import Profile
from iol_model.constellations import table_points

from tb import builds, regs
from tb.env import TopEnv
from tb.flows import load_table, program, score, square
from tb.frames import LLRS_PER_BEAT, prior_frame, random_pauses, sym_frame
from tb.stimulus import channel_symbols, mixed_symbols
from top_banks import perturbed, table_write_checked


def frame_starts(env, after=-1):
    """(cycle, tuser) of every frame whose first beat was accepted after a cycle."""
    starts = []
    starting = True
    for beat in env.sym_beats:
        if starting and beat.cycle > after:
            starts.append((beat.cycle, beat.user))
        starting = beat.last
    return starts


def last_write(env, address):
    """Monitor cycle of the latest completed write to an address."""
    cycle, written, _, _, _ = env.apb_writes[-1]
    assert written == address, f"last APB write went to 0x{written:04x}, not 0x{address:04x}"
    return cycle


def hold_output(env):
    env.llr.clear_pause_generator()
    env.llr.pause = True


def release_output(env, probability):
    env.llr.pause = False
    env.llr.set_pause_generator(random_pauses(env.rng, probability))


async def wait_sym_quiet(env, quiet=24, limit=4000):
    """Wait until the symbol stream has taken no beat for a number of cycles."""
    taken = len(env.sym_beats)
    idle = 0
    for _ in range(limit):
        await env.clocks(1)
        if len(env.sym_beats) == taken:
            idle += 1
            if idle >= quiet:
                return
        else:
            taken = len(env.sym_beats)
            idle = 0
    raise AssertionError(f"symbol stream still moving after {limit} cycles")


async def wait_not_pending(env, limit=400):
    for _ in range(limit):
        bank = await env.regs.read(regs.BANK)
        if not bank & regs.BANK_PENDING:
            return bank
    raise AssertionError(f"BANK.PENDING still set after {limit} reads (BANK 0x{bank:02x})")


# Output FIFO two-beat push


def last_slot_straddles(count, bits, per_slot, lanes):
    """True when a frame's last slot completes one LLR beat and flushes the next.

    The frame is sent as full beats and one last beat of count % lanes
    symbols (or lanes), which the ingress cuts into slots of per_slot.
    """
    last_beat = count % lanes or lanes
    last_slot = last_beat % per_slot or per_slot
    llrs = count * bits
    before = (llrs - last_slot * bits) % LLRS_PER_BEAT
    return before + last_slot * bits > LLRS_PER_BEAT


def unambiguous_slots(count, per_slot, lanes):
    """The last beat splits into slots the same way whatever order the ingress takes."""
    last_beat = count % lanes or lanes
    return last_beat <= per_slot or last_beat % per_slot == 0


def straddling_sizes(profile, cfg, largest):
    per_slot, _ = profile.slots(cfg)
    return [
        count
        for count in range(1, largest + 1)
        if unambiguous_slots(count, per_slot, cfg.lanes)
        and last_slot_straddles(count, profile.bits, per_slot, cfg.lanes)
    ]


@cocotb.test()
async def fifo_two_beat_push(dut):
    """Frames whose last slot completes one LLR beat and flushes another, under random backpressure."""
    env = TopEnv(dut)
    await env.start()
    cfg = env.cfg
    profiles = {
        0: square(builds.square_order(cfg, 6)),
        1: square(builds.square_order(cfg, 10), iterative=True, extrinsic=True),
        2: square(builds.square_order(cfg, 12), max_log=True),
        3: square(builds.square_order(cfg, 10), shift_out=-1),
    }
    for index, profile in profiles.items():
        await program(env, index, profile)
    sizes = {index: straddling_sizes(profile, cfg, 40) for index, profile in profiles.items()}
    for index, choices in sizes.items():
        assert choices, f"no frame length up to 40 makes profile {index} straddle"
        env.log.info("two beats: profile %d straddles at %s", index, choices[:12])
    env.backpressure(sym=0.15, prior=0.2, llr=0.4)

    # Send frames in batches so that the output FIFO sees every fill level
    frames = 0
    straddling = 0
    for batch in range(6):
        sym_frames = []
        prior_frames = []
        for _ in range(25):
            index = env.rng.choice(list(profiles))
            profile = profiles[index]
            per_slot, _ = profile.slots(cfg)
            if env.rng.random() < 0.85:
                count = env.rng.choice(sizes[index])
            else:
                count = env.rng.randint(1, 40)
                while not unambiguous_slots(count, per_slot, env.lanes):
                    count -= 1
            symbols = mixed_symbols(env.rng, profile.bits, count)
            sym_frames.append(sym_frame(env.rng, symbols, index, env.lanes))
            if profile.iterative:
                codes = [env.rng.randint(-128, 127) for _ in range(count * profile.bits)]
                prior_frames.append(prior_frame(env.rng, codes))
            frames += 1
            straddling += last_slot_straddles(count, profile.bits, per_slot, env.lanes)
        env.send(sym_frames, prior_frames)
        await env.wait_inputs()
        env.log.info("two beats: batch %d sent, %d of %d frames straddle so far", batch, straddling, frames)
    expectation = await score(env)

    # Count straddling frames again from what the ports accepted
    seen = 0
    for result in expectation.results:
        per_slot, _ = result.profile.slots(cfg)
        seen += last_slot_straddles(result.symbols, result.profile.bits, per_slot, env.lanes)
    total = len(expectation.results)
    env.log.info("two beats: %d of %d frames end with a slot across two beats", seen, total)
    assert seen == straddling, f"{seen} straddling frames accepted, {straddling} sent"
    assert seen >= 100, f"only {seen} frames end with a two-beat slot"


# MATCH swap


def table_frames(env, codes, users, largest=12):
    points = table_points(codes)
    return [
        sym_frame(env.rng, channel_symbols(env.rng, points, env.rng.randint(1, largest)), user, env.lanes)
        for user in users
    ]


@cocotb.test()
async def match_swap_rounds(dut):
    """Rounds of MATCH swaps, each skipped by frames of other profiles and taken by the first of its own."""
    env = TopEnv(dut)
    await env.start()
    rng = env.rng
    codes = perturbed(rng, "16psk")
    active = (await env.regs.read(regs.BANK)) & regs.BANK_ACTIVE
    await load_table(env, active ^ 1, codes)
    await env.regs.write(regs.SWAP, regs.SWAP_REQUEST)
    await wait_not_pending(env)
    variants = (
        Profile(order=4, table=True),
        Profile(order=4, table=True, max_log=True),
        Profile(order=3, table=True),
        Profile(order=4, table=True, shift_out=-1),
    )
    for index, profile in enumerate(variants):
        await program(env, index, profile)
    env.backpressure(sym=0.2, llr=0.4)

    matched = 0
    skipped = 0
    held = 0
    for round_number in range(30):
        bank = await wait_not_pending(env)
        old = bank & regs.BANK_ACTIVE
        codes = perturbed(rng, ("16qam", "16psk")[round_number % 2])
        await load_table(env, old ^ 1, codes)
        target = rng.randrange(len(variants))
        others = [index for index in range(len(variants)) if index != target]

        # Lead with frames of other profiles so that the request lands first
        users = [rng.choice(others) for _ in range(rng.randint(3, 7))]
        users += [target] + [rng.randrange(len(variants)) for _ in range(rng.randint(1, 3))]
        env.send(table_frames(env, codes, users))
        await env.clocks(rng.randint(0, 8))
        request_word = regs.SWAP_REQUEST | regs.SWAP_MATCH | target << regs.SWAP_PROFILE_SHIFT
        await env.regs.write(regs.SWAP, request_word)
        request = last_write(env, regs.SWAP)

        # Check that the old bank stays active until a matching frame starts
        bank = await env.regs.read(regs.BANK)
        if not any(user == target for _, user in frame_starts(env, request)):
            assert bank & regs.BANK_ACTIVE == old and bank & regs.BANK_PENDING, (
                f"round {round_number}: BANK 0x{bank:02x} before any profile {target} frame started"
            )
            held += 1
        await table_write_checked(env, old ^ 1, rng.randrange(16), rng.random() < 0.5, rng.getrandbits(22))
        await env.wait_inputs()

        starts = frame_starts(env, request)
        if not any(user == target for _, user in starts):
            env.send(table_frames(env, codes, [target]))
            await env.wait_inputs()
            starts = frame_starts(env, request)
        first = next(number for number, (_, user) in enumerate(starts) if user == target)
        skipped += first
        matched += 1
        bank = await wait_not_pending(env)
        assert bank & regs.BANK_ACTIVE == old ^ 1, (
            f"round {round_number}: BANK 0x{bank:02x} after the profile {target} frame, "
            f"bank {old} still active"
        )
        env.log.info(
            "match: round %d, profile %d, %d frames skipped before it, bank %d active",
            round_number,
            target,
            first,
            old ^ 1,
        )

    await score(env)
    env.log.info(
        "match: %d swaps taken, %d frame starts skipped, %d checked while held", matched, skipped, held
    )
    assert skipped >= 45, f"only {skipped} frames started while a MATCH swap waited"
    assert held >= 10, f"BANK was read before the matching frame in only {held} rounds"


# Table write to a busy bank


async def refused_write(env, bank, entry, quadrature, value):
    """A table write bracketed by BANK reads. Returns (hit, refused).

    It hits the busy case when both reads show the other bank active and
    this bank busy, and then it must be refused.
    """
    busy = regs.BANK_BUSY1 if bank else regs.BANK_BUSY0
    before = await env.regs.read(regs.BANK)
    await env.regs.master.write(regs.table_address(bank, entry, quadrature), regs.table_word(value))
    refused = bool(int(env.dut.pslverr.value))
    after = await env.regs.read(regs.BANK)
    hit = bool(before & after & busy) and (before & regs.BANK_ACTIVE) == (after & regs.BANK_ACTIVE) != bank
    if hit:
        assert refused, (
            f"write to busy bank {bank} accepted, BANK 0x{before:02x} before and 0x{after:02x} after"
        )
    if before & after & regs.BANK_PENDING:
        assert refused, f"table write accepted while a swap is pending, BANK 0x{before:02x}"
    return hit, refused


@cocotb.test()
async def table_refused_busy_bank(dut):
    """Table writes to the old bank while its frames wait for credits are refused and change nothing."""
    env = TopEnv(dut)
    await env.start()
    rng = env.rng
    codes = {}
    active = (await env.regs.read(regs.BANK)) & regs.BANK_ACTIVE
    codes[active ^ 1] = perturbed(rng, "16psk")
    await load_table(env, active ^ 1, codes[active ^ 1])
    await env.regs.write(regs.SWAP, regs.SWAP_REQUEST)
    await wait_not_pending(env)
    await program(env, 0, Profile(order=4, table=True))
    await program(env, 1, Profile(order=4, table=True, max_log=True))
    env.backpressure(sym=0.1, llr=0.4)

    hits = 0
    rounds_hit = 0
    for round_number in range(12):
        bank = await wait_not_pending(env)
        old = bank & regs.BANK_ACTIVE
        codes[old ^ 1] = perturbed(rng, ("16qam", "16psk")[round_number % 2])
        await load_table(env, old ^ 1, codes[old ^ 1])

        # Stall the output until frames bound to the active bank back up into the ingress
        users = [rng.randrange(2) for _ in range(rng.randint(50, 70))]
        env.send(table_frames(env, codes[old], users, largest=env.lanes))
        await env.clocks(rng.randint(10, 40))
        hold_output(env)
        await wait_sym_quiet(env)
        backed_up = not env.sym.idle()

        # Swap, and if the swap waits for a frame start, let one frame in
        await env.regs.write(regs.SWAP, regs.SWAP_REQUEST)
        request = last_write(env, regs.SWAP)
        bank = await env.regs.read(regs.BANK)
        at_once = bank & regs.BANK_ACTIVE != old
        if not at_once:
            release_output(env, 0.4)
            while not frame_starts(env, request):
                await env.clocks(1)
            hold_output(env)
            await env.clocks(4)

        # Hammer the old bank while it is busy
        targets = []
        round_hits = 0
        for _ in range(8):
            entry = rng.randrange(16)
            quadrature = rng.random() < 0.5
            hit, refused = await refused_write(env, old, entry, quadrature, rng.getrandbits(22))
            round_hits += hit
            if refused:
                targets.append((entry, quadrature))
        hits += round_hits
        rounds_hit += bool(round_hits)
        bank = await env.regs.read(regs.BANK)
        env.log.info(
            "busy bank: round %d, ingress backed up %s, swap at once %s, "
            "%d refused writes to busy bank %d, BANK 0x%02x",
            round_number,
            backed_up,
            at_once,
            round_hits,
            old,
            bank,
        )

        # Drain, then the refused entries must read back as loaded
        release_output(env, 0.4)
        await env.wait_inputs()
        await wait_not_pending(env)
        for entry, quadrature in targets:
            value = regs.sign_extend(await env.regs.read(regs.table_address(old, entry, quadrature)), 32)
            want = int(codes[old][entry][int(quadrature)])
            word = "Q" if quadrature else "I"
            assert value == want, f"bank {old} entry {entry} {word} reads {value}, loaded {want}"

    await score(env)
    env.log.info("busy bank: %d refused writes to a busy bank in %d of 12 rounds", hits, rounds_hit)
    assert hits >= 60, f"only {hits} writes met a busy inactive bank"


# Counter write against an increment


def beat_llr_counts(sizes, bits):
    counts = []
    for size in sizes:
        total = size * bits
        counts += [LLRS_PER_BEAT] * (total // LLRS_PER_BEAT)
        if total % LLRS_PER_BEAT:
            counts.append(total % LLRS_PER_BEAT)
    return counts


@cocotb.test()
async def counter_clear_races_count(dut):
    """Counter writes in cycles where the counter also counts keep exactly that cycle's count."""
    env = TopEnv(dut)
    await env.start()
    rng = env.rng
    profile = square(builds.square_order(env.cfg, 8))
    await program(env, 0, profile)
    env.backpressure(sym=0.05, llr=0.25)

    sizes = []
    llr_counts = []
    names = {regs.LLR_COUNT: "LLR_COUNT", regs.FRAME_COUNT: "FRAME_COUNT"}
    races = {address: 0 for address in names}
    writes = {address: 0 for address in names}
    for _ in range(160):
        # Keep short frames queued, so that most LLR beats also end a frame
        if env.sym.count() < 8:
            batch = [rng.randint(1, 8) for _ in range(40)]
            env.send([sym_frame(rng, mixed_symbols(rng, profile.bits, size), 0, env.lanes) for size in batch])
            sizes += batch
            llr_counts = beat_llr_counts(sizes, profile.bits)

        # Clear a counter while beats leave
        await env.clocks(rng.randint(0, 5))
        address = rng.choice(list(names))
        await env.regs.write(address, rng.getrandbits(32))
        written = last_write(env, address)
        writes[address] += 1
        previous = [beat for beat in env.llr_beats if beat.cycle == written - 1]
        if previous and (address == regs.LLR_COUNT or previous[0].last):
            races[address] += 1

        # Freeze the output and read the counter
        await env.clocks(rng.randint(0, 8))
        hold_output(env)
        await env.clocks(3)
        value = await env.regs.read(address)
        cuts = {}
        for offset in range(-1, 3):
            kept = [
                (count, beat)
                for count, beat in zip(llr_counts, env.llr_beats)
                if beat.cycle >= written - 1 + offset
            ]
            if address == regs.LLR_COUNT:
                cuts[offset] = sum(count for count, _ in kept)
            else:
                cuts[offset] = sum(beat.last for _, beat in kept)
        assert value == cuts[0], (
            f"{names[address]} {value} after a write in cycle {written}, expected {cuts[0]} "
            f"(handshakes from cycle {written - 1} on); other cuts {cuts}"
        )
        release_output(env, 0.25)

    await score(env, registers=False)
    env.log.info(
        "counter race: %s",
        ", ".join(f"{names[key]} {races[key]} of {writes[key]} writes raced" for key in names),
    )
    assert all(count >= 15 for count in races.values()), f"too few racing writes: {races}"
