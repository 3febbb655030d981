"""Small engine set-ups shared by the flow tests."""

import numpy as np

from erf_model import cases, flow, nand, regs

DIE = {"channel": 0, "die": 0, "blocks": [{"plane": 0, "block": 0, "seed": 3, "wordlines": 4, "programmed": 3,
                                           "pe_cycles": 2500, "retention": 25, "coupling": 8}]}


def block_of(case, index=0):
    die = case["dies"][0]
    params = nand.BlockParams.from_dict(die["blocks"][index])
    address = (die["channel"], die["die"], die["blocks"][index].get("plane", 0), die["blocks"][index]["block"])
    return nand.build_block(case.get("circ", 64), params, address)


def job(**fields):
    values = {"tag": 1, "program": 0, "channel": 0, "die": 0, "plane": 0, "page_type": 1, "block": 0, "wordline": 1,
              "deadline": 1000000, "budget": 63, "dram": 0x10000}
    values.update(fields)
    return values


def case(programs, jobs, **extra):
    description = {"circ": 64, "programs": programs, "dies": [DIE], "jobs": jobs}
    description.update(extra)
    return description


def run(description, faults=None):
    """Run the jobs of a case one at a time; returns the results and the context of each job."""
    z = description.get("circ", 64)
    description = cases.expand(description)
    registers = cases.registers_for(description, z)
    for address, data in cases.apb_setup(description, z):
        registers.write(address, data)
    engine = flow.Engine(z, registers, flow.DieArray(z, description["dies"]), faults)
    results, contexts = [], []
    for item in description["jobs"]:
        if "apb" in item:
            for address, data in item["apb"]:
                registers.write(address, data)
            continue
        produced, _ = engine.feed(flow.job_beats(item))
        results += produced
        contexts.append(engine.last_context)
    return results, contexts


def reads_of(result):
    return [flow.parse_descriptor(address, offsets) for address, offsets in result.reads]


def trace_names(completion):
    names = {v: k for k, v in flow.RESULT.items()}
    return [(step, names[code]) for step, code in reversed(completion.trace)]


def voltage(description, wordline, index=0):
    return block_of(description, index).images[wordline].astype(np.int64)
