"""Floating-point sum-product decoder and ideal channel LLRs."""

from dataclasses import dataclass

import numpy as np

from . import nand

LLR_LIMIT = 40.0


def _below(x, mean, sigma):
    """P(V < x) for a Gaussian voltage."""
    # SciPy is imported here, so that the commands that never call this run without it
    from scipy.special import erfc

    return 0.5 * erfc((mean - x) / (sigma * np.sqrt(2.0)))


def ideal_bin_llrs(page_type, center, delta, reads, pe_cycles=0, retention=0, coupling=0, neighbors=range(8)):
    """LLR of each bin for Gaussian states, log P(bin | 0) / P(bin | 1).

    The image holds rounded voltages, so a threshold T splits the continuous voltage at T - 0.5. Coupling is a
    mixture over the equally likely states of wordline + 1 given in neighbors, all eight by default.
    """
    offsets = nand.soft_offsets(center, delta, reads)
    cuts = sorted({nand.threshold(level, row[slot]) for row in offsets
                   for slot, level in enumerate(nand.PAGE_LEVELS[page_type])})
    edges = np.array([-np.inf] + [c - 0.5 for c in cuts] + [np.inf])
    probe = np.array([cuts[0] - 1] + cuts, dtype=np.int64)
    piece_bin = nand.soft_bins(probe, page_type, center, delta, reads)

    means = nand.state_means(retention)
    sigma = nand.sigmas(pe_cycles)
    bits = nand.STATE_BITS[:, page_type]
    likelihood = np.zeros((2, reads + 1))
    for neighbor in neighbors:
        for state in range(nand.STATES):
            mean = means[state] + coupling * neighbor
            mass = _below(edges[1:], mean, sigma[state]) - _below(edges[:-1], mean, sigma[state])
            np.add.at(likelihood[bits[state]], piece_bin, mass)
    likelihood = np.maximum(likelihood, 1e-300)
    return np.clip(np.log(likelihood[0] / likelihood[1]), -LLR_LIMIT, LLR_LIMIT)


@dataclass
class BpResult:
    converged: bool
    iterations: int
    decisions: np.ndarray


def decode(code, llr, limit=50):
    """Flooding sum-product; llr > 0 favors 0."""
    llr = np.asarray(llr, dtype=np.float64)
    index = code.cell_index()
    flat = index.reshape(-1)
    messages = np.zeros(index.shape)
    app = llr.copy()
    decisions = (app < 0).astype(np.uint8)
    if not code.syndrome(decisions).any():
        return BpResult(True, 0, decisions)
    for iteration in range(1, limit + 1):
        q = app[index] - messages
        t = np.tanh(np.clip(q, -LLR_LIMIT, LLR_LIMIT) / 2.0)
        magnitude = np.maximum(np.abs(t), 1e-300)
        negative = t < 0
        log_sum = np.log(magnitude).sum(axis=1, keepdims=True)
        sign = np.bitwise_xor.reduce(negative, axis=1, keepdims=True) ^ negative
        product = np.exp(log_sum - np.log(magnitude))
        product = np.minimum(product, 1.0 - 1e-15)
        messages = np.where(sign, -1.0, 1.0) * 2.0 * np.arctanh(product)
        app = llr + np.bincount(flat, weights=messages.reshape(-1), minlength=llr.size)
        decisions = (app < 0).astype(np.uint8)
        if not code.syndrome(decisions).any():
            return BpResult(True, iteration, decisions)
    return BpResult(False, limit, decisions)


def level_error(level, offset, pe_cycles=0, retention=0, coupling=0):
    """Probability that a cell of the two states around a read level senses on the wrong side of it."""
    means = nand.state_means(retention)
    sigma = nand.sigmas(pe_cycles)
    cut = nand.threshold(level, offset) - 0.5
    error = 0.0
    for neighbor in range(nand.STATES):
        error += 1.0 - _below(cut, means[level - 1] + coupling * neighbor, sigma[level - 1])
        error += _below(cut, means[level] + coupling * neighbor, sigma[level])
    return error / nand.STATES


def ideal_center(page_type, pe_cycles=0, retention=0, coupling=0, span=range(-80, 41)):
    """Offsets of the page type's levels that give the fewest raw errors for the given wear, retention and coupling."""
    center = [0, 0, 0, 0]
    for slot, level in enumerate(nand.PAGE_LEVELS[page_type]):
        center[slot] = min(span, key=lambda o: level_error(level, o, pe_cycles, retention, coupling))
    return center
