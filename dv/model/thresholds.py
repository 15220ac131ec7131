"""Threshold multipliers for a job geometry and a design false-alarm probability."""

import math

import numpy as np
from scipy import optimize, special

from anm_model import (EST_CA, EST_CC, EST_CMLD, EST_CMLD2D, EST_GO, EST_OS,
                       EST_OS2D, EST_SO, EST_WCA, TENTRY_MAX, WORD_MAX, os_rank)

T_LIMIT = TENTRY_MAX / 65536.0
POOL_DRAWS = 200000


def to_entry(multiplier):
    """UQ8.16 code, rounded up, clamped to 24 bits."""
    if not math.isfinite(multiplier):
        return TENTRY_MAX
    return min(TENTRY_MAX, max(0, math.ceil(multiplier * 65536.0 - 1e-9)))


def solve(pfa_of, target):
    """T with pfa_of(T) = target, pfa_of decreasing. Clamped to the UQ8.16 range."""
    if pfa_of(T_LIMIT) > target:
        return T_LIMIT * 2
    low = 1e-9
    if pfa_of(low) < target:
        return 0.0
    # Cancellation can leave a far tail at zero or just below it
    return optimize.brentq(lambda t: math.log(max(pfa_of(t), 1e-300)) - math.log(target),
                           low, T_LIMIT, xtol=1e-10, rtol=1e-12, maxiter=200)


# Every entry is the UQ8.16 multiplier T that gives the design probability for
# the window shape behind its table index, with unit-mean exponential cells and a
# look that declares when CUT >= T*Z/m. The false-alarm probability is then the
# Laplace transform phi of Z at T/m. For the sums of weighted exponentials (CA,
# WCA, OS, CMLD) phi is a product of (1 + alpha*s)^-k terms. A pooled CUT is a
# sum of L exponentials, so P = E[Q(L, t*Z)] = sum_{j<L} t^j/j! (-1)^j phi^(j)(t),
# which we take from the derivatives of log phi.

def gamma_mix_log_derivatives(terms, s, order):
    """Derivatives 1..order of log phi(s) for Z = sum of k_i Gamma(1) cells
    scaled by alpha_i: terms = [(alpha, k), ...]."""
    out = []
    for j in range(1, order + 1):
        total = 0.0
        for alpha, count in terms:
            total += -count * (-1) ** (j - 1) * math.factorial(j - 1) * alpha ** j \
                / (1.0 + alpha * s) ** j
        out.append(total)
    return out


def gamma_mix_log_phi(terms, s):
    return sum(-count * math.log1p(alpha * s) for alpha, count in terms)


def truncated_log_phi(c, s):
    """log of E[exp(-s X)] for X exponential with unit mean truncated at c.

    CC is indexed by the survivor count n, and given n survivors they are
    independent exponentials truncated at the censor level, so P = phi(T/n)^n.
    """
    if not math.isfinite(c):
        return -math.log1p(s)
    return (math.log(-math.expm1(-(1.0 + s) * c)) - math.log1p(s)
            - math.log(-math.expm1(-c)))


def truncated_log_derivatives(c, s, order):
    out = []
    w = 0.0 if not math.isfinite(c) else math.exp(-(1.0 + s) * c)
    cc = 0.0 if not math.isfinite(c) else c
    h = [cc * w / (1 - w), -cc ** 2 * w / (1 - w) ** 2,
         cc ** 3 * w * (1 + w) / (1 - w) ** 3]
    for j in range(1, order + 1):
        log_term = -(-1) ** (j - 1) * math.factorial(j - 1) / (1.0 + s) ** j
        out.append(h[j - 1] + log_term)
    return out


def pfa_laplace(t, looks, log_phi_at, derivs_at):
    """sum_{j<L} t^j/j! (-1)^j d^j/dt^j phi(t), phi already raised to its power."""
    lp = log_phi_at(t)
    g = derivs_at(t, max(looks - 1, 1)) + [0.0, 0.0, 0.0]
    g1, g2, g3 = g[0], g[1], g[2]
    moments = [1.0, -g1, g2 + g1 * g1, -(g3 + 3 * g1 * g2 + g1 ** 3)]
    total = sum(t ** j / math.factorial(j) * moments[j] for j in range(looks))
    return math.exp(lp) * total


def pfa_mix(multiplier, terms, m, looks=1):
    """Z = sum of weighted exponentials (terms for the whole, pooled, Z), test
    CUT_sum >= T Z/m with CUT_sum a sum of `looks` exponentials."""
    t = multiplier / m
    return pfa_laplace(t, looks,
                       lambda s: gamma_mix_log_phi(terms, s),
                       lambda s, k: gamma_mix_log_derivatives(terms, s, k))


def pfa_censored(multiplier, survivors, clip, looks=1):
    t = multiplier / survivors
    return pfa_laplace(t, looks,
                       lambda s: survivors * truncated_log_phi(clip, s),
                       lambda s, k: [survivors * v for v in
                                     truncated_log_derivatives(clip, s, k)])


def pfa_ca(multiplier, cells):
    return (1.0 + multiplier / cells) ** (-cells)


def _half_term(multiplier, own, other, greater):
    """E[exp(-T X) F(X)] (greater) or E[exp(-T X) (1 - F(X))], X the mean of
    `own` cells and F the distribution of the mean of `other` cells."""
    log_scale = own * math.log(own)

    def term(j):
        return math.exp(j * math.log(other) - math.lgamma(j + 1) + log_scale
                        + math.lgamma(own + j) - math.lgamma(own)
                        - (own + j) * math.log(own + multiplier + other))

    if not greater:
        return sum(term(j) for j in range(other))

    # The whole series sums to (own/(own+T))^own. We add up its tail from
    # j = other instead of subtracting the head, which cancels to zero or
    # below for large windows and large T.
    ratio = other / (own + multiplier + other)
    tail = 0.0
    for j in range(other, other + 100000):
        value = term(j)
        tail += value
        if value <= tail * 1e-17 and (own + j) * ratio < j + 1:
            break
    return tail


def pfa_two_halves(multiplier, n1, n2, greatest):
    """GO (greatest) or SO of two used halves of n1 and n2 cells, as exact
    finite sums over the gamma distributions of the half means. With n1 = n2
    they reduce to the forms in Adaptive Cell-Averaging CFAR Radar Signal
    Detection, section 2.3-4 (checked in the unit tests)."""
    return (_half_term(multiplier, n1, n2, greatest)
            + _half_term(multiplier, n2, n1, greatest))


def pfa_go_so_equal(multiplier, half, greatest):
    """Equal halves (section 2.3-4 of the same report), T on the half mean."""
    tsum = multiplier / half
    so = 2.0 * sum(math.comb(half + k - 1, k) * (2.0 + tsum) ** (-(half + k))
                   for k in range(half))
    if greatest:
        return 2.0 * (1.0 + tsum) ** (-half) - so
    return so


def os_terms(n, rank):
    """The k'-th smallest of n cells is sum_i E_i/(n-i), which gives
    prod_{i<k'} (n-i)/(n-i+T) (Radar Detection in Interfering Target
    Environment, section 2.7, eq. 2.24)."""
    return [(1.0 / (n - i), 1) for i in range(rank)]


def cmld_terms(n, rank):
    """The sum of the k' smallest is sum_i (k'-i)/(n-i) * E_i by the normalized
    spacings of exponential order statistics."""
    return [((rank - i) / (n - i), 1) for i in range(rank)]


def pfa_clutter_map(multiplier, shift):
    """Nitzberg's steady-state product prod_{k>=0} 1/(1 + T w (1-w)^k), w = 2^-s.

    The map is a sum of past cells weighted w(1-w)^k, so the test CUT >= T*C on
    unit-mean exponentials has the Laplace transform of C at T as its rate. We
    stop once the remaining terms, about term/w in all, are below 1e-16.
    """
    weight = 2.0 ** -shift
    term = multiplier * weight
    log_total = 0.0
    while term > 1e-16 * weight:
        log_total -= math.log1p(term)
        term *= 1.0 - weight
    return math.exp(log_total)


def clutter_entry(pfa, shift):
    """24-bit Tc code of the clutter test for a design false-alarm rate."""
    return to_entry(solve(lambda t: pfa_clutter_map(t, shift), pfa))


# Window shapes

def window_shapes(job):
    """Distinct (nU, nV) over the CUT positions of the job's range. Blanked
    columns can shorten either arm to any length, so with blanking on every
    pair up to Tr is possible."""
    if job.blanking:
        return [(a, b) for a in range(job.tr + 1) for b in range(job.tr + 1)]
    shapes = set()
    for r in range(job.range):
        lo = max(r - job.gr - job.tr, 0)
        hi = r - job.gr - 1
        n_lead = max(0, hi - lo + 1)
        lo = r + job.gr + 1
        hi = min(r + job.gr + job.tr, job.range - 1)
        n_lag = max(0, hi - lo + 1)
        shapes.add((n_lead, n_lag))
    return sorted(shapes)


def go_so_used(job, n_lead, n_lag):
    n1 = n_lead + job.td
    n2 = n_lag + job.td
    use1, use2 = n1 > 0, n2 > 0
    if job.est == EST_SO:
        use1 = use1 and n_lead == job.tr
        use2 = use2 and n_lag == job.tr
    return n1, n2, use1, use2


def clip_level(job, noise_mean):
    if job.censor >= WORD_MAX or noise_mean is None:
        return math.inf
    return (job.censor + 0.5) / noise_mean


def shape_pfa(job, n_lead, n_lag, looks):
    """Index and false-alarm function of one window shape (None: no decision).
    looks > 1 gives the pooled index and function."""
    est = job.est
    n1 = n_lead + job.td
    n2 = n_lag + job.td
    if est == EST_CA and n1 + n2 == 0:
        return 0, None
    if est == EST_CA:
        return looks * (n1 + n2), lambda t: pfa_mix(
            t, [(1.0, looks * (n1 + n2))], looks * (n1 + n2), looks)
    if est == EST_WCA:
        a, b = job.wa / 16384.0, job.wb / 16384.0
        if not ((a > 0 and n1 > 0) or (b > 0 and n2 > 0)):
            return looks * (64 + n1 - n2), None
        terms = [(a, looks * n1), (b, looks * n2)]
        return looks * (64 + n1 - n2), lambda t: pfa_mix(
            t, terms, looks * (n1 + n2), looks)
    if est in (EST_OS, EST_CMLD, EST_OS2D, EST_CMLD2D):
        # The 2D forms rank the Doppler words with the range words
        td = job.td if est in (EST_OS2D, EST_CMLD2D) else 0
        n = n_lead + n_lag + 2 * td
        if n == 0:
            return 0, None
        rank = int(os_rank(job.osk, n, job.tr, td))
        if est in (EST_OS, EST_OS2D):
            terms = [(alpha, looks) for alpha, _ in os_terms(n, rank)]
            m = looks
        else:
            terms = [(alpha, looks) for alpha, _ in cmld_terms(n, rank)]
            m = looks * rank
        return looks * n, lambda t: pfa_mix(t, terms, m, looks)
    if est in (EST_GO, EST_SO):
        n1, n2, use1, use2 = go_so_used(job, n_lead, n_lag)
        index = looks * (n1 + n2)
        if not (use1 or use2):
            return index, None
        if looks > 1:
            return index, pooled_go_so(job, n1, n2, use1, use2, looks)
        if use1 and use2:
            return index, lambda t: pfa_two_halves(t, n1, n2, est == EST_GO)
        cells = n1 if use1 else n2
        return index, lambda t: pfa_ca(t, cells)
    raise ValueError("estimator %d has no table" % est)


def pooled_go_so(job, n1, n2, use1, use2, looks):
    """Pooled GO and SO by conditional Monte Carlo: seeded draws of the per-look
    half sums, the exact gamma tail of the pooled CUT averaged over them."""
    rng = np.random.default_rng(1 + 1000 * n1 + n2)
    half1 = rng.gamma(max(n1, 1), size=(POOL_DRAWS, looks))
    half2 = rng.gamma(max(n2, 1), size=(POOL_DRAWS, looks))
    if use1 and use2:
        pick1 = half1 * n2 >= half2 * n1
        if job.est == EST_SO:
            pick1 = half1 * n2 <= half2 * n1
    else:
        pick1 = np.full(half1.shape, use1)
    z = np.where(pick1, half1, half2).sum(axis=1)
    m = np.where(pick1, n1, n2).sum(axis=1)
    ratio = z / m

    def pfa(multiplier):
        return float(np.mean(special.gammaincc(looks, multiplier * ratio)))
    return pfa


def row_entries(job, pfa, noise_mean=None):
    """Per-look row: {index: entry} for every index the geometry can produce."""
    entries = {}
    if job.est == EST_CC:
        clip = clip_level(job, noise_mean)
        top = max(a + b for a, b in window_shapes(job)) + 2 * job.td
        for n in range(1, top + 1):
            entries[n] = to_entry(solve(lambda t: pfa_censored(t, n, clip), pfa))
        entries[0] = TENTRY_MAX
        return entries
    for n_lead, n_lag in window_shapes(job):
        index, function = shape_pfa(job, n_lead, n_lag, 1)
        entry = TENTRY_MAX if function is None else to_entry(solve(function, pfa))
        # GO and SO shapes that share an index with blanking on take the
        # larger entry, so no shape exceeds the design rate
        entries[index] = max(entry, entries.get(index, 0))
    return entries


def pooled_entries(job, pfa, noise_mean=None):
    """Pooled region: {n_pool: entry} for the job's look count."""
    looks = job.looks
    entries = {}
    if job.est == EST_CC:
        clip = clip_level(job, noise_mean)
        top = looks * (max(a + b for a, b in window_shapes(job)) + 2 * job.td)
        for n in range(1, top + 1):
            entries[n] = to_entry(solve(
                lambda t: pfa_censored(t, n, clip, looks), pfa))
        entries[0] = TENTRY_MAX
        return entries
    if job.blanking and job.est == EST_CA:
        # the looks' windows differ, so every pooled count can occur
        top = looks * (2 * job.tr + 2 * job.td)
        for n in range(1, top + 1):
            entries[n] = to_entry(solve(
                lambda t: pfa_mix(t, [(1.0, n)], n, looks), pfa))
        entries[0] = TENTRY_MAX
        return entries
    for n_lead, n_lag in window_shapes(job):
        index, function = shape_pfa(job, n_lead, n_lag, looks)
        entries[index] = TENTRY_MAX if function is None else to_entry(solve(function, pfa))
    return entries


def main():
    import argparse
    from anm_model import EST_NAMES, Job
    parser = argparse.ArgumentParser(description="Print a threshold row.")
    parser.add_argument("--est", default="CA")
    parser.add_argument("--range", type=int, default=64)
    parser.add_argument("--tr", type=int, default=8)
    parser.add_argument("--gr", type=int, default=1)
    parser.add_argument("--td", type=int, default=0)
    parser.add_argument("--gd", type=int, default=0)
    parser.add_argument("--osk", type=int, default=12)
    parser.add_argument("--looks", type=int, default=1)
    parser.add_argument("--pooled", action="store_true")
    parser.add_argument("--pfa", type=float, default=1e-4)
    args = parser.parse_args()
    job = Job(est=EST_NAMES[args.est.upper()], range=args.range, tr=args.tr,
              gr=args.gr, td=args.td, gd=args.gd, osk=args.osk,
              looks=args.looks)
    entries = (pooled_entries if args.pooled else row_entries)(job, args.pfa)
    for index in sorted(entries):
        print("%3d %06X %9.4f" % (index, entries[index], entries[index] / 65536.0))


if __name__ == "__main__":
    main()
