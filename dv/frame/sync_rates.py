#!/usr/bin/env python3
"""Miss and false-hit rates of the relative sync threshold, and the time to frame lock.

The rates at the reset threshold are computed from the exact binomial distribution of the
data symbols under the correlator, with Gaussian noise. A simulation of the integer rule of
frame sync (rounded soft symbols, power, the level E and the exact compare) at lower
thresholds, where false hits are frequent enough to count, checks the computation.

The time to frame lock follows from the same rates and the frame's CRC failure rate. A
simulation of the candidate and confirmation rules on decoded frames checks it where
misses and failing frames are both frequent.
"""
import argparse
import math
import sys

import numpy as np

SYNC_WORD = 0xC10C53D1C96ECD5F
SYNC_LEN = 64
FRAME_BITS = 112
RESET_THRESH = 0x999A
RESET_WINDOW = 4
EPOCH_LENGTHS = (250, 2500, 10000)
LOCK_CHECK_ESN0 = 3.0
LOCK_CHECK_EPOCH = 250


def q_function(x):
    return 0.5 * math.erfc(x / math.sqrt(2.0))


def sync_signs():
    return np.array([1 - 2 * ((SYNC_WORD >> (SYNC_LEN - 1 - i)) & 1) for i in range(SYNC_LEN)])


def threshold(thresh, esn0_db):
    """Threshold on C in units of the symbol amplitude, with the mean power as the level."""
    esn0 = 10.0 ** (esn0_db / 10.0)
    sigma2 = 1.0 / (2.0 * esn0)
    return thresh / 65536.0 * SYNC_LEN * math.sqrt(1.0 + 2.0 * sigma2), math.sqrt(sigma2)


def exceed(level, mean, sd):
    return q_function((level - mean) / sd) + q_function((level + mean) / sd)


def false_hit_data(thresh, esn0_db, known=0, known_sum=0):
    """Probability that a window of random data (with a known part) passes either polarity."""
    level, sigma = threshold(thresh, esn0_db)
    sd = math.sqrt(SYNC_LEN) * sigma
    random = SYNC_LEN - known
    total = 0.0
    for agree in range(random + 1):
        weight = math.comb(random, agree) / 2.0 ** random
        total += weight * exceed(level, known_sum + 2 * agree - random, sd)
    return total


def miss(thresh, esn0_db):
    level, sigma = threshold(thresh, esn0_db)
    return 1.0 - q_function((level - SYNC_LEN) / (math.sqrt(SYNC_LEN) * sigma))


def worst_overlap(thresh, esn0_db):
    """Worst position where part of the sync word lies under the correlator."""
    signs = sync_signs()
    worst = 0.0
    for shift in range(1, SYNC_LEN):
        partial = int(np.dot(signs[shift:], signs[:SYNC_LEN - shift]))
        worst = max(worst, false_hit_data(thresh, esn0_db, SYNC_LEN - shift, partial))
    return worst


def stronger_than_sync(esn0_db):
    """Probability that a position of random data correlates more strongly than a sync word.

    A candidate waiting for its confirmation is replaced by such a hit, and a false candidate
    ahead of the sync word is not replaced by it. Both lose the epoch.
    """
    _, sigma = threshold(0, esn0_db)
    spread = math.sqrt(2.0 * SYNC_LEN) * sigma
    total = 0.0
    for agree in range(SYNC_LEN + 1):
        weight = math.comb(SYNC_LEN, agree) / 2.0 ** SYNC_LEN
        mean = 2 * agree - SYNC_LEN
        total += weight * (q_function((SYNC_LEN - mean) / spread)
                           + q_function((SYNC_LEN + mean) / spread))
    return total


def frame_failure(esn0_db):
    """Probability that one of a frame's 112 hard decisions is wrong, so its CRC fails."""
    bit_error = q_function(math.sqrt(2.0 * 10.0 ** (esn0_db / 10.0)))
    return bit_error, 1.0 - (1.0 - bit_error) ** FRAME_BITS


def lock_chain(word_lost, frame_fail, epochs):
    """Probability that frame lock falls in each epoch after the start of hunt.

    word_lost is the chance that an epoch's sync word neither becomes the candidate in hunt
    nor confirms a waiting candidate. A candidate passes its CRC unless its frame fails, and
    then waits for the next sync word. A candidate that is not confirmed returns to hunt.
    Failure probabilities are carried instead of their complements to keep small ones exact.
    """
    hunt, waiting = 1.0, 0.0
    per_epoch = []
    remaining = []
    for _ in range(epochs):
        per_epoch.append(hunt * (1.0 - word_lost) * (1.0 - frame_fail)
                         + waiting * (1.0 - word_lost))
        hunt, waiting = (hunt + waiting) * word_lost, hunt * (1.0 - word_lost) * frame_fail
        remaining.append(hunt + waiting)
    return per_epoch, remaining


def word_lost(thresh, esn0_db, epoch_len):
    """A missed sync word, or a false hit stronger than it within the epoch."""
    stronger = -math.expm1(epoch_len * math.log1p(-stronger_than_sync(esn0_db)))
    lost = miss(thresh, esn0_db)
    return lost + stronger - lost * stronger


def noise_only(thresh):
    level = thresh / 65536.0 * SYNC_LEN * math.sqrt(2.0)
    return 2.0 * q_function(level / math.sqrt(SYNC_LEN))


def simulate(thresh, esn0_db, symbols, amplitude, rng):
    """The integer rule on random data: soft symbols, power, level E and the compare."""
    esn0 = 10.0 ** (esn0_db / 10.0)
    sigma = amplitude / math.sqrt(2.0 * esn0)
    data = rng.integers(0, 2, symbols) * 2 - 1
    i_part = amplitude * data + sigma * rng.standard_normal(symbols)
    q_part = sigma * rng.standard_normal(symbols)
    soft = np.clip(np.floor(i_part + 0.5), -2048, 2047).astype(np.int64)
    power = np.minimum(np.floor(i_part ** 2 + q_part ** 2 + 0.5), 2 ** 24 - 1).astype(np.int64)

    level = np.zeros(symbols, dtype=np.int64)
    total = 0
    for n in range(symbols):
        if n < SYNC_LEN:
            total = total + int(power[n])
        else:
            total = total - (total >> 6) + int(power[n])
        level[n] = total

    signs = sync_signs()[::-1]
    corr = np.convolve(soft, signs[::-1], mode="full")[SYNC_LEN - 1:symbols]
    hits = corr.astype(object) ** 2 * 2 ** 26 >= (thresh ** 2) * level[SYNC_LEN - 1:].astype(object)
    return int(np.count_nonzero(hits)), len(hits)


def crc16(bits):
    crc = 0xFFFF
    for bit in bits:
        crc = ((crc << 1) ^ 0x8005) & 0xFFFF if (crc >> 15) ^ bit else (crc << 1) & 0xFFFF
    return crc


def integer_hits(bits, thresh, esn0_db, amplitude, rng):
    """Soft symbols, level E and hits of the integer rule, one stream per row."""
    rows, symbols = bits.shape
    sigma = amplitude / math.sqrt(2.0 * 10.0 ** (esn0_db / 10.0))
    i_part = amplitude * (1 - 2 * bits) + sigma * rng.standard_normal(bits.shape)
    q_part = sigma * rng.standard_normal(bits.shape)
    soft = np.clip(np.floor(i_part + 0.5), -2048, 2047).astype(np.int64)
    power = np.minimum(np.floor(i_part ** 2 + q_part ** 2 + 0.5), 2 ** 24 - 1).astype(np.int64)

    level = np.zeros(bits.shape, dtype=np.int64)
    total = np.zeros(rows, dtype=np.int64)
    for n in range(symbols):
        total = total + power[:, n] if n < SYNC_LEN else total - (total >> 6) + power[:, n]
        level[:, n] = total

    # s_63 holds the first sync symbol and s_0 the newest
    signs = sync_signs()
    corr = np.zeros(bits.shape, dtype=np.int64)
    for i in range(SYNC_LEN):
        corr[:, SYNC_LEN - 1:] += signs[i] * soft[:, i:symbols - SYNC_LEN + 1 + i]
    hits = corr ** 2 * 2 ** 26 >= thresh ** 2 * level
    hits[:, :SYNC_LEN - 1] = False
    return soft, corr, hits


def lock_time(soft, corr, hits, epoch_len, window):
    """Strobe at which the candidate and confirmation rules set frame lock, or None."""
    state = "hunt"
    start = 0
    magnitude = 0
    polarity = 0
    for strobe in np.flatnonzero(hits).tolist() + [None]:
        # the candidate's frame ends before this hit
        if state == "collect" and (strobe is None or strobe > start + FRAME_BITS):
            if start + FRAME_BITS >= len(soft):
                return None
            hard = [int(value < 0) ^ polarity
                    for value in soft[start + 1:start + FRAME_BITS + 1].tolist()]
            received = int("".join(str(bit) for bit in hard[96:]), 2)
            if crc16(hard[:96]) == received:
                return start + FRAME_BITS
            state = "wait"
        if strobe is None:
            return None
        strength = abs(int(corr[strobe]))

        # waiting: a hit in the window confirms, the window's end drops the candidate
        if state == "wait":
            count = strobe - start
            if max(epoch_len - window, 0) <= count <= epoch_len + window:
                return strobe
            if count > epoch_len + window:
                state = "hunt"

        # a hit in hunt, or a stronger one, is the new candidate
        if state == "hunt" or strength > magnitude:
            state = "collect"
            start = strobe
            magnitude = strength
            polarity = int(corr[strobe] < 0)
    return None


def simulate_lock(thresh, esn0_db, epoch_len, window, trials, epochs, rng):
    """Epoch of frame lock for each trial (0 before the first sync word, None for none) and
    the share of sync words that were hits."""
    lead = SYNC_LEN + epoch_len
    symbols = lead + epochs * epoch_len
    bits = rng.integers(0, 2, (trials, symbols))
    first_end = np.zeros(trials, dtype=np.int64)
    sync_ends = []
    sync_bits = [(SYNC_WORD >> (SYNC_LEN - 1 - i)) & 1 for i in range(SYNC_LEN)]
    for trial in range(trials):
        first_end[trial] = lead + int(rng.integers(0, epoch_len)) - 1
        for epoch in range(epochs):
            begin = first_end[trial] - SYNC_LEN + 1 + epoch * epoch_len
            if begin + SYNC_LEN + FRAME_BITS > symbols:
                break
            sync_ends.append((trial, begin + SYNC_LEN - 1))
            timecode = bits[trial, begin + SYNC_LEN:begin + SYNC_LEN + 96].tolist()
            crc = crc16(timecode)
            bits[trial, begin:begin + SYNC_LEN] = sync_bits
            bits[trial, begin + SYNC_LEN + 96:begin + SYNC_LEN + FRAME_BITS] = [
                (crc >> (15 - k)) & 1 for k in range(16)]
    soft, corr, hits = integer_hits(bits, thresh, esn0_db, 400.0, rng)
    found = [hits[trial, end] for trial, end in sync_ends]

    outcomes = []
    for trial in range(trials):
        strobe = lock_time(soft[trial], corr[trial], hits[trial], epoch_len, window)
        if strobe is None:
            outcomes.append(None)
        else:
            outcomes.append(max(0, (strobe - int(first_end[trial])) // epoch_len + 1))
    return outcomes, float(np.mean(found))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--esn0", type=float, default=6.0)
    parser.add_argument("--symbols", type=int, default=200000)
    parser.add_argument("--trials", type=int, default=1000)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    failed = False
    lock_failed = False

    print(f"reset threshold 0x{RESET_THRESH:04X} at Es/N0 {args.esn0} dB")
    p_miss = miss(RESET_THRESH, args.esn0)
    p_data = false_hit_data(RESET_THRESH, args.esn0)
    p_overlap = worst_overlap(RESET_THRESH, args.esn0)
    print(f"  missed sync word          {p_miss:.3e}")
    print(f"  false hit per position    {p_data:.3e}")
    for epoch_len in EPOCH_LENGTHS:
        per_epoch = 1.0 - (1.0 - p_data) ** epoch_len
        print(f"  false hit per epoch of {epoch_len:5d} {per_epoch:.3e}")
    print(f"  worst overlap position    {p_overlap:.3e}")
    print(f"  noise alone per position  {noise_only(RESET_THRESH):.3e}")

    # frame lock at the candidate's passing CRC or at the next sync word in its window
    bit_error, frame_fail = frame_failure(args.esn0)
    print(f"  hard bit error            {bit_error:.3e}")
    print(f"  frame failing its CRC     {frame_fail:.3e}")
    print(f"  data above the sync word  {stronger_than_sync(args.esn0):.3e}")
    for epoch_len in EPOCH_LENGTHS:
        lost = word_lost(RESET_THRESH, args.esn0, epoch_len)
        per_epoch, remaining = lock_chain(lost, frame_fail, 4)
        print(f"  epoch of {epoch_len:5d}: sync word lost {lost:.3e}, lock in the first epoch "
              f"{per_epoch[0]:.3e}, in the second {per_epoch[1]:.3e}")
        print("    no frame lock after " + ", ".join(
            f"{n + 1} epochs {left:.3e}" for n, left in enumerate(remaining)))
    for frames in (1, 2, 3, 4):
        print(f"  no passing CRC in {frames} frames {frame_fail ** frames:.3e}")

    # the computation against the integer rule where hits are countable
    for fraction in (0.35, 0.40, 0.45):
        thresh = round(fraction * 65536)
        hits, trials = simulate(thresh, args.esn0, args.symbols, 400.0, rng)
        expected = false_hit_data(thresh, args.esn0) * trials
        limit = 4.0 * math.sqrt(expected) + 0.1 * expected + 3.0
        ok = abs(hits - expected) <= limit
        failed |= not ok
        print(f"  threshold {fraction:.2f}: {hits} hits in {trials} positions, "
              f"computed {expected:.1f}, {'ok' if ok else 'MISMATCH'}")

    # The lock computation against the rules where misses and failing frames are frequent. It
    # takes the miss rate measured on the same streams, because the rate computed with the
    # level at its mean is too high here: the sync word's own noise lowers E when it lowers C.
    thresh = 0xC000
    outcomes, found = simulate_lock(thresh, LOCK_CHECK_ESN0, LOCK_CHECK_EPOCH, RESET_WINDOW,
                                    args.trials, 6, rng)
    stronger = -math.expm1(LOCK_CHECK_EPOCH * math.log1p(-stronger_than_sync(LOCK_CHECK_ESN0)))
    lost = (1.0 - found) + stronger - (1.0 - found) * stronger
    per_epoch, remaining = lock_chain(lost, frame_failure(LOCK_CHECK_ESN0)[1], 3)
    print(f"  lock rules at threshold 0x{thresh:04X}, {LOCK_CHECK_ESN0} dB, epochs of "
          f"{LOCK_CHECK_EPOCH}, {args.trials} trials: sync word missed {1.0 - found:.3e} "
          f"(computed {miss(thresh, LOCK_CHECK_ESN0):.3e}), lost {lost:.3e}")
    expected = [0.0] + per_epoch + [remaining[-1]]
    counts = [outcomes.count(epoch) for epoch in range(4)]
    counts.append(len(outcomes) - sum(counts))
    for epoch, (count, share) in enumerate(zip(counts, expected)):
        mean = share * args.trials
        limit = 4.0 * math.sqrt(mean) + 0.1 * mean + 3.0
        ok = abs(count - mean) <= limit
        lock_failed |= not ok
        label = "before the first sync word" if epoch == 0 else (
            f"in epoch {epoch}" if epoch < 4 else "later or never")
        print(f"    lock {label}: {count}, computed {mean:.1f}, {'ok' if ok else 'MISMATCH'}")

    if failed:
        sys.exit("the computed false-hit rate does not match the integer rule")
    if lock_failed:
        sys.exit("the computed time to frame lock does not match the lock rules")


if __name__ == "__main__":
    main()
