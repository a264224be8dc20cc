# Cover points of the test plan, sampled from the reference model

import os

from cocotb_coverage.coverage import CoverPoint, coverage_db

# Rows of the home transition tables, as the model names them
ROWS = [
    ("ReadShared", "I"), ("ReadShared", "S{}"), ("ReadShared", "S{X}"), ("ReadShared", "E{B}"),
    ("ReadShared", "O{X}"), ("ReadShared", "M"),
    ("ReadUnique", "I"), ("ReadUnique", "S{}"), ("ReadUnique", "S{X}"), ("ReadUnique", "S{X} with R"),
    ("ReadUnique", "E{B}"), ("ReadUnique", "O{X}"), ("ReadUnique", "M"),
    ("CleanUnique", "S{X} with R"), ("CleanUnique", "O{X} with R"), ("CleanUnique", "O{X}"),
    ("CleanUnique", "E{B}"),
    ("WriteBack", "E{R}"), ("EvictClean", "E{R}"), ("EvictClean", "S{X} with R"), ("EvictClean", "O{X} with R"),
    ("CleanShared", "I"), ("CleanShared", "S{X}"), ("CleanShared", "E{B}"), ("CleanShared", "E{R}"),
    ("CleanShared", "O{X}"), ("CleanShared", "M"),
    ("CleanInvalid", "I"), ("CleanInvalid", "S{}"), ("CleanInvalid", "S{X}"), ("CleanInvalid", "E{B}"),
    ("CleanInvalid", "E{R}"), ("CleanInvalid", "O{X}"), ("CleanInvalid", "M"),
    ("MakeInvalid", "I"), ("MakeInvalid", "S{X}"), ("MakeInvalid", "E{B}"), ("MakeInvalid", "O{X}"),
    ("MakeInvalid", "M"),
    ("Stash", "I"), ("Stash", "S{X}"), ("Stash", "E{B}"), ("Stash", "O{X}"), ("Stash", "M"),
    ("Atomic", "I"), ("Atomic", "S{}"), ("Atomic", "S{X}"), ("Atomic", "S{X} with R"), ("Atomic", "E{B}"),
    ("Atomic", "E{R}"), ("Atomic", "O{X}"), ("Atomic", "O{X} with R"), ("Atomic", "M"),
]

# Operations and sizes of atomics that wrote their line
ATOMIC_OPS = [("Atomic op", name, f"{count} bytes") for name in ("SWAP", "ADD", "AND", "OR", "XOR", "MIN", "MAX",
                                                                "MINU", "MAXU") for count in (4, 8)]

# Atomics answered with the error flag, at decode or with AtomicData
ATOMIC_ERRORS = [("Atomic error", reason) for reason in (
    "reserved operation", "reserved size", "misaligned offset", "AMO_EN = 0", "fenced miss", "AXI read error",
    "poisoned fill", "data error, clean line", "data error, dirty line")]

# Races and outcomes that are order-free or depend on a hart's situation
OUTCOMES = [
    ("SnpSharedFwd", "forwarded, owner keeps S"), ("SnpSharedFwd", "forwarded from the writeback buffer"),
    ("SnpSharedFwd", "owner had no copy"), ("SnpUniqueFwd", "forwarded"), ("SnpUniqueFwd", "owner had no copy"),
    ("WriteBack", "E{B}", "stale"), ("WriteBack", "O{X}", "stale"), ("WriteBack", "I", "stale"),
    ("EvictClean", "E{B}", "stale"),
    ("CleanUnique", "O{X}", "as ReadUnique, hit"), ("CleanUnique", "E{B}", "forward"),
    ("eviction", "S{X}"), ("eviction", "E{B}"), ("eviction", "O{X}"), ("eviction", "M"),
    ("eviction", "dirty data returned"),
    ("CleanShared on E{B}", "SnpRespData(S, dirty)"), ("CleanShared on E{B}", "SnpResp(S)"),
    ("CleanShared on E{B}", "SnpRespData(I, dirty)"), ("CleanInvalid snoop", "SnpRespData(I, dirty)"),
    ("StashOffer", "accepted"), ("StashOffer", "declined"),
    ("MaskUpdate", "applied"), ("MaskUpdate", "zero"), ("RetryAck", "ReadShared"), ("RetryAck", "MaskUpdate"),
    ("CreditGrant",), ("CompData", "read error"), ("axi", "write error"),
    ("RetryAck", "Atomic"), ("Atomic", "operand later than the line"), ("Atomic", "operand later than a failed fill"),
    ("Atomic", "requester snooped"), ("Atomic", "DataPull while the line is held"),
    ("Atomic snoop", "SnpRespData(I, dirty)"),
] + ATOMIC_OPS + ATOMIC_ERRORS


@CoverPoint("apl.model.rows", xf=lambda key: key[:2], bins=ROWS)
def _sample_row(key):
    pass


@CoverPoint("apl.model.outcomes", xf=lambda key: key, bins=OUTCOMES)
def _sample_outcome(key):
    pass


def sample(model):
    """Feed every row and outcome that the model saw into the coverage database"""
    for key in model.coverage:
        if key[:2] in ROWS and len(key) == 2:
            _sample_row(key)
        if key in OUTCOMES:
            _sample_outcome(key)


def export(name):
    # The runner collects these files from the test's run folder
    path = os.path.join(os.getcwd(), f"coverage_{name}.yml")
    coverage_db.export_to_yaml(filename=path)
    return path
