"""The stressed page set of the recovery targets: selection, case file and the static-program reference."""

import multiprocessing

import numpy as np

from . import bp, calib, cases, decoder, encode, flow, nand, regs

SET_SIZE = 300
BOUND_DELTA = 6
BOUND_READS = 7
BOUND_LIMIT = 50
HARD_LIMIT = 30
HARD_TABLE = [10, -10] + [0] * 14
WORDLINES = 32

# channel, die, block seed, P/E cycles, retention, coupling, disturb reads, disturb step
DIES = (
    (0, 1, 101, 4200, 25, 8, 40, 4),
    (3, 0, 102, 3800, 45, 6, 0, 0),
    (5, 2, 103, 4600, 15, 10, 64, 6),
    (8, 4, 104, 5000, 30, 8, 32, 3),
    (11, 6, 105, 4400, 35, 12, 0, 0),
    (14, 7, 106, 5400, 20, 6, 50, 5),
)

# static program: four vendor-style retry entries, then one 7-read soft decode around the last entry
STATIC_RETENTION = (15, 45, 60, 30)
STATIC_WEAR = 4500
STATIC_COUPLING = 8
STATIC_DELTA = 6


def die_entries(z):
    entries = []
    for channel, die, seed, pe, retention, coupling, disturb_reads, disturb_step in DIES:
        entries.append({"channel": channel, "die": die, "disturb_reads": disturb_reads, "disturb_step": disturb_step,
                        "blocks": [{"plane": 0, "block": 7, "seed": seed, "wordlines": WORDLINES,
                                    "programmed": WORDLINES, "pe_cycles": pe, "retention": retention,
                                    "coupling": coupling}]})
    return entries


def candidates():
    """Candidate pages in selection order: wordline by wordline, every die, every page type."""
    for wordline in range(WORDLINES):
        for index in range(len(DIES)):
            for page_type in range(3):
                yield index, wordline, page_type


_blocks = {}


def _block(z, index):
    key = (z, index)
    if key not in _blocks:
        channel, die, seed, pe, retention, coupling, _, _ = DIES[index]
        params = nand.BlockParams(seed=seed, wordlines=WORDLINES, programmed=WORDLINES, pe_cycles=pe,
                                  retention=retention, coupling=coupling)
        _blocks[key] = nand.build_block(z, params, (channel, die, 0, 7))
    return _blocks[key]


def judge(z, candidate):
    """'hard' when hard decoding at the default thresholds succeeds, 'bound' when the floating-point decoder fails
    on ideal 7-read soft input, otherwise 'selected'. The page is read as programmed, before any read disturb."""
    index, wordline, page_type = candidate
    _, _, _, pe, retention, coupling, _, _ = DIES[index]
    block = _block(z, index)
    word = block.codewords[(wordline, page_type)]
    cells = block.images[wordline].astype(np.int64)
    code = encode.encoder(z).code
    hard = nand.page_read(cells, page_type, [0, 0, 0, 0])
    result = decoder.decode(code, HARD_TABLE, hard, limit=HARD_LIMIT)
    if result.converged and (result.decisions == word).all():
        return "hard"
    center = bp.ideal_center(page_type, pe, retention, coupling)
    bins = nand.soft_bins(cells, page_type, center, BOUND_DELTA, BOUND_READS)
    llr = bp.ideal_bin_llrs(page_type, center, BOUND_DELTA, BOUND_READS, pe, retention, coupling)
    bound = bp.decode(code, llr[bins], limit=BOUND_LIMIT)
    if bound.converged and (bound.decisions == word).all():
        return "selected"
    return "bound"


def _judge_task(arguments):
    return judge(*arguments)


def select(z, size=SET_SIZE, workers=2):
    """The first `size` candidates that pass, and counts of every verdict."""
    encode.encoder(z)
    chosen, verdicts = [], {"hard": 0, "bound": 0, "selected": 0}
    order = list(candidates())
    with multiprocessing.Pool(workers) as pool:
        for candidate, verdict in zip(order, pool.imap(_judge_task, [(z, c) for c in order], chunksize=4)):
            verdicts[verdict] += 1
            if verdict == "selected":
                chosen.append(candidate)
            if len(chosen) == size:
                pool.terminate()
                break
    if len(chosen) < size:
        raise RuntimeError(f"only {len(chosen)} pages qualify among {len(order)} candidates")
    verdicts["candidates"] = sum(verdicts.values())
    return chosen, verdicts


# static program

def static_tables():
    """Offset sets 1 to 4 and the LLR tables for 3, 5 and 7 reads, from the erfc model of a typical die."""
    sets = {}
    for number, retention in enumerate(STATIC_RETENTION, start=1):
        sets[str(number)] = {str(page_type): bp.ideal_center(page_type, STATIC_WEAR, retention, STATIC_COUPLING)
                             for page_type in range(3)}
    center = bp.ideal_center(nand.MIDDLE, STATIC_WEAR, STATIC_RETENTION[-1], STATIC_COUPLING)
    tables = {}
    for table, reads in ((1, 3), (2, 5), (3, 7)):
        nats = bp.ideal_bin_llrs(nand.MIDDLE, center, STATIC_DELTA, reads, STATIC_WEAR, STATIC_RETENTION[-1],
                                 STATIC_COUPLING)
        tables[str(table)] = calib.llr_from_nats(nats)
    return sets, tables


STATIC_PROGRAM = [{"op": "hard", "fail": 1, "iter": 20, "oset": 1},
                  {"op": "hard", "fail": 2, "iter": 20, "oset": 2},
                  {"op": "hard", "fail": 3, "iter": 20, "oset": 3},
                  {"op": "hard", "fail": 4, "iter": 20, "oset": 4},
                  {"op": "soft", "fail": 16, "iter": 30, "llr": 3, "reads": 7, "delta": STATIC_DELTA}]

# adaptive program: retry-state offsets, a 1-3-5-7 ladder, calibration, then a sweep and a fresh soft read
ADAPTIVE_PROGRAM = [{"op": "hard", "fail": 1, "iter": 20, "adaptive": 1},
                    {"op": "soft", "fail": 2, "iter": 20, "llr": 1, "reads": 3, "extend": 1, "delta": STATIC_DELTA},
                    {"op": "soft", "fail": 3, "iter": 20, "llr": 2, "reads": 5, "extend": 1, "delta": STATIC_DELTA},
                    {"op": "soft", "fail": 4, "iter": 30, "llr": 3, "reads": 7, "extend": 1, "delta": STATIC_DELTA},
                    {"op": "calibrate", "fail": 5, "iter": 30, "llr": 7},
                    {"op": "sweep", "fail": 6, "mask": 7, "sweep_step": 4},
                    {"op": "soft", "fail": 7, "iter": 30, "llr": 3, "reads": 7, "delta": STATIC_DELTA},
                    {"op": "calibrate", "fail": 16, "iter": 30, "llr": 7}]


def set_case(z, chosen, verdicts, program=0):
    """Case description of the set; jobs run one at a time with the given program."""
    sets, tables = static_tables()
    jobs = []
    for tag, (index, wordline, page_type) in enumerate(chosen):
        channel, die = DIES[index][:2]
        jobs.append({"tag": tag, "program": program, "channel": channel, "die": die, "plane": 0,
                     "page_type": page_type, "block": 7, "wordline": wordline, "deadline": 50000000, "budget": 63,
                     "dram": hex(0x100000 + tag * 16 * z)})
    return {
        "description": (f"Stressed set of the recovery targets: {len(chosen)} pages of {len(DIES)} dies where hard "
                        f"decoding at the default thresholds fails and the floating-point decoder corrects ideal "
                        f"7-read soft input. {verdicts['candidates']} candidates were judged: "
                        f"{verdicts['hard']} decoded hard, {verdicts['bound']} failed the bound."),
        "circ": z,
        "measure": True,
        "selection": verdicts,
        "programs": {"0": STATIC_PROGRAM, "1": ADAPTIVE_PROGRAM},
        "registers": {"TABLE_VALID": "0x3f"},
        "offset_sets": sets,
        "llr_tables": tables,
        "dies": die_entries(z),
        "jobs": jobs,
    }


# reference run

def reference(description, limit=None, program=None):
    """Run the case's jobs through the flow model, optionally all with one program; returns one row per job."""
    z = int(description["circ"])
    registers = regs.Registers(z)
    for address, data in cases.apb_setup(description, z):
        registers.write(address, data)
    dies = flow.DieArray(z, description["dies"])
    engine = flow.Engine(z, registers, dies)
    rows = []
    for job in description["jobs"][:limit]:
        if program is not None:
            job = dict(job, program=program)
        (result,), _ = engine.feed(flow.job_beats(job))
        completion = result.completion
        good = result.dram is not None and result.dram[1] == dies.expected_page(job)
        summary = completion.summary()
        rows.append({"tag": completion.tag, "outcome": summary["outcome"], "reason": summary["reason"], "good": good,
                     "reads": completion.reads, "decodes": completion.decodes})
    return rows


def report(rows):
    recovered = [row for row in rows if row["outcome"] == "corrected" and row["good"]]
    reads = sorted(row["reads"] for row in recovered)
    median = float(np.median(reads)) if reads else None
    return {"pages": len(rows), "recovered": len(recovered), "median_reads": median,
            "read_histogram": {str(k): reads.count(k) for k in sorted(set(reads))},
            "missed": [row["tag"] for row in rows if row not in recovered]}
