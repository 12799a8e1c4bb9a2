"""Protograph EXIT thresholds and the protograph search of the shipped codes."""

import numpy as np

# Search settings per rate: rows, information columns, largest multiplicity,
# smallest punctured degree, whether the parity columns after the punctured
# one are held to a degree-2 chain, and hill-climb steps
SEARCHES = {
    "r12": (5, 4, 2, 5, True, 200),
    "r23": (5, 8, 1, 3, False, 150),
    "r45": (3, 8, 2, 5, False, 250),
}

# Protograph EXIT analysis (ten Brink's J-function fit)
J_H1, J_H2, J_H3 = 0.3073, 0.8935, 1.1064


def j_func(sigma):
    sigma = np.maximum(sigma, 0.0)
    return (1 - 2.0 ** (-J_H1 * sigma ** (2 * J_H2))) ** J_H3


def j_inverse(info):
    info = np.clip(info, 1e-12, 1 - 1e-12)
    return (-1 / J_H1 * np.log2(1 - info ** (1 / J_H3))) ** (1 / (2 * J_H2))


def pexit_converges(proto, punct, ebn0_db, iterations=400):
    proto = np.array(proto, dtype=float)
    rows, cols = proto.shape
    rate = (cols - rows) / (cols - len(punct))
    channel = 8 * rate * 10 ** (ebn0_db / 10) * np.ones(cols)
    channel[list(punct)] = 0
    edge = proto > 0
    check_to_var = np.zeros((rows, cols))
    for _ in range(iterations):
        sq = j_inverse(check_to_var) ** 2
        total = (proto * sq).sum(0) + channel
        var_to_check = np.where(edge, j_func(np.sqrt(np.maximum(total[None, :] - sq, 0))), 0)
        sq = j_inverse(1 - var_to_check) ** 2
        total = (proto * sq).sum(1)
        check_to_var = np.where(edge, 1 - j_func(np.sqrt(np.maximum(total[:, None] - sq, 0))), 0)
        app = j_func(np.sqrt((proto * j_inverse(check_to_var) ** 2).sum(0) + channel))
        if app.min() > 1 - 1e-6:
            return True
    return False


def pexit_threshold(proto, punct, low=-1.0, high=4.0):
    """Eb/N0 threshold in dB, to about 0.0003 dB."""
    if not pexit_converges(proto, punct, high):
        return None
    for _ in range(14):
        mid = (low + high) / 2
        if pexit_converges(proto, punct, mid):
            high = mid
        else:
            low = mid
    return high


def search_one(args):
    """Hill climb from one random start over one protograph structure."""
    rows, kb, max_mult, min_punct, chain, seed, steps = args
    rng = np.random.default_rng(seed + (100 if chain else 0))
    cols = kb + rows
    proto = np.zeros((rows, cols), dtype=int)
    free = np.zeros((rows, cols), dtype=bool)
    free[:, :kb] = True
    for i in range(rows):
        proto[i, kb + i] = 1
        if chain:
            if 0 < i < rows - 1:
                proto[i + 1, kb + i] = 1
        else:
            free[i, kb:kb + i] = True
    if chain:
        free[1:, kb] = True
    proto[free] = rng.integers(0, max_mult + 1, free.sum())
    if chain:
        proto[1:, kb] = max_mult

    def score(candidate):
        degrees = candidate.sum(0)
        if (degrees[:kb] < 2).any() or degrees[kb] < min_punct:
            return 99.0
        value = pexit_threshold(candidate, [kb])
        return 99.0 if value is None else value

    best = score(proto)
    places = np.argwhere(free)
    for _ in range(steps):
        trial = proto.copy()
        i, j = places[rng.integers(len(places))]
        trial[i, j] = rng.integers(0, max_mult + 1)
        if rng.random() < 0.3:
            i, j = places[rng.integers(len(places))]
            trial[i, j] = rng.integers(0, max_mult + 1)
        value = score(trial)
        if value <= best:
            proto, best = trial, value
    return best, proto


def search(name, starts=8):
    from multiprocessing import Pool

    rows, kb, max_mult, min_punct, chain, steps = SEARCHES[name]
    jobs = [(rows, kb, max_mult, min_punct, chain, seed, steps) for seed in range(starts)]
    with Pool(min(starts, 8)) as pool:
        results = sorted(pool.map(search_one, jobs), key=lambda item: item[0])
    for value, proto in results[:3]:
        print("threshold %.3f dB, %d edges" % (value, proto.sum()))
        print(proto)
