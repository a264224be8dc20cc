# Mesh messages and flit packing

from .params import P

REQ = "req"
SNP = "snp"
RSPI = "rspi"
DATI = "dati"
RSPO = "rspo"
DATO = "dato"

INBOUND = (REQ, RSPI, DATI)
OUTBOUND = (SNP, RSPO, DATO)

_PREFIX = {REQ: "REQF", SNP: "SNPF", RSPI: "RSPIF", DATI: "DATIF", RSPO: "RSPOF", DATO: "DATOF"}
_WIDTH = {REQ: "REQ_FLIT_W", SNP: "SNP_FLIT_W", RSPI: "RSPI_FLIT_W", DATI: "DATI_FLIT_W",
          RSPO: "RSPO_FLIT_W", DATO: "DATO_FLIT_W"}


def _fields(channel):
    prefix = _PREFIX[channel] + "_"
    lsbs = sorted((value, key[len(prefix):-4].lower()) for key, value in P.__dict__.items()
                  if key.startswith(prefix) and key.endswith("_LSB"))
    width = getattr(P, _WIDTH[channel])
    fields = []
    for index, (lsb, name) in enumerate(lsbs):
        msb = lsbs[index + 1][0] if index + 1 < len(lsbs) else width
        fields.append((name, lsb, msb - lsb))
    return width, tuple(fields)


FIELDS = {channel: _fields(channel) for channel in _PREFIX}

# Opcodes
RD_SHARED = P.REQ_READ_SHARED
RD_UNIQUE = P.REQ_READ_UNIQUE
CLEAN_UNIQUE = P.REQ_CLEAN_UNIQUE
WRITE_BACK = P.REQ_WRITE_BACK
EVICT_CLEAN = P.REQ_EVICT_CLEAN
CLEAN_SHARED = P.REQ_CLEAN_SHARED
CLEAN_INVALID = P.REQ_CLEAN_INVALID
MAKE_INVALID = P.REQ_MAKE_INVALID
STASH = P.REQ_STASH
MASK_UPDATE = P.REQ_MASK_UPDATE
ATOMIC = P.REQ_ATOMIC

SNP_SHARED_FWD = P.SNP_SHARED_FWD
SNP_UNIQUE_FWD = P.SNP_UNIQUE_FWD
SNP_INVALID = P.SNP_INVALID
SNP_CLEAN = P.SNP_CLEAN
SNP_MAKE_INVALID = P.SNP_MAKE_INVALID
SNP_STASH_OFFER = P.SNP_STASH_OFFER

SNP_RESP = P.RSPI_SNP_RESP
COMP_ACK = P.RSPI_COMP_ACK
STASH_ACCEPT = P.RSPI_STASH_ACCEPT
STASH_DECLINE = P.RSPI_STASH_DECLINE

SNP_RESP_DATA = P.DATI_SNP_RESP_DATA
WRITE_DATA = P.DATI_WRITE_DATA

COMP = P.RSPO_COMP
DATA_PULL = P.RSPO_DATA_PULL
RETRY_ACK = P.RSPO_RETRY_ACK
CREDIT_GRANT = P.RSPO_CREDIT_GRANT

COMP_DATA = P.DATO_COMP_DATA
ATOMIC_DATA = P.DATO_ATOMIC_DATA

# Atomic operations and sizes
AMO_SWAP = P.AMO_SWAP
AMO_ADD = P.AMO_ADD
AMO_AND = P.AMO_AND
AMO_OR = P.AMO_OR
AMO_XOR = P.AMO_XOR
AMO_MIN = P.AMO_MIN
AMO_MAX = P.AMO_MAX
AMO_MINU = P.AMO_MINU
AMO_MAXU = P.AMO_MAXU
AMO_SIZE_4 = P.AMO_SIZE_4
AMO_SIZE_8 = P.AMO_SIZE_8

AMO_OP_NAMES = {AMO_SWAP: "SWAP", AMO_ADD: "ADD", AMO_AND: "AND", AMO_OR: "OR", AMO_XOR: "XOR", AMO_MIN: "MIN",
                AMO_MAX: "MAX", AMO_MINU: "MINU", AMO_MAXU: "MAXU"}
AMO_SIZE_BYTES = {AMO_SIZE_4: 4, AMO_SIZE_8: 8}

GRANT_NONE = P.GRANT_NONE
GRANT_S = P.GRANT_S
GRANT_E = P.GRANT_E
GRANT_M = P.GRANT_M

RESP_I = P.RESP_I
RESP_S = P.RESP_S

OP_NAMES = {
    REQ: {RD_SHARED: "ReadShared", RD_UNIQUE: "ReadUnique", CLEAN_UNIQUE: "CleanUnique",
          WRITE_BACK: "WriteBack", EVICT_CLEAN: "EvictClean", CLEAN_SHARED: "CleanShared",
          CLEAN_INVALID: "CleanInvalid", MAKE_INVALID: "MakeInvalid", STASH: "Stash",
          MASK_UPDATE: "MaskUpdate", ATOMIC: "Atomic"},
    SNP: {SNP_SHARED_FWD: "SnpSharedFwd", SNP_UNIQUE_FWD: "SnpUniqueFwd", SNP_INVALID: "SnpInvalid",
          SNP_CLEAN: "SnpClean", SNP_MAKE_INVALID: "SnpMakeInvalid", SNP_STASH_OFFER: "StashOffer"},
    RSPI: {SNP_RESP: "SnpResp", COMP_ACK: "CompAck", STASH_ACCEPT: "StashAccept",
           STASH_DECLINE: "StashDecline"},
    DATI: {SNP_RESP_DATA: "SnpRespData", WRITE_DATA: "WriteData"},
    RSPO: {COMP: "Comp", DATA_PULL: "DataPull", RETRY_ACK: "RetryAck", CREDIT_GRANT: "CreditGrant"},
    DATO: {COMP_DATA: "CompData", ATOMIC_DATA: "AtomicData"},
}
GRANT_NAMES = {GRANT_NONE: "-", GRANT_S: "S", GRANT_E: "E", GRANT_M: "M"}

_ALL_FIELDS = sorted({name for width, fields in FIELDS.values() for name, _, _ in fields})


class Msg:
    """One mesh message; data flits carry one 256-bit beat"""

    __slots__ = tuple(_ALL_FIELDS) + ("ch", "slice", "cycle", "line_hint")

    def __init__(self, ch, **values):
        self.ch = ch
        for name in _ALL_FIELDS:
            setattr(self, name, 0)
        self.slice = None
        self.cycle = None
        self.line_hint = None
        for key, value in values.items():
            setattr(self, key, value)

    @property
    def name(self):
        return OP_NAMES[self.ch].get(self.op, f"op{self.op}")

    def __repr__(self):
        parts = [self.name]
        width, fields = FIELDS[self.ch]
        for field, _, _ in fields:
            if field in ("op",):
                continue
            if field.startswith("amo_") and not (self.ch == REQ and self.op == ATOMIC):
                continue
            value = getattr(self, field)
            if field == "data":
                parts.append(f"data={value & 0xFFFFFFFF:08x}..")
            elif field == "line":
                parts.append(f"line={value:#x}")
            elif field == "grant":
                parts.append(f"grant={GRANT_NAMES.get(value, value)}")
            else:
                parts.append(f"{field}={value}")
        if self.slice is not None:
            parts.append(f"slice={self.slice}")
        return "<" + " ".join(parts) + ">"


def pack(msg):
    width, fields = FIELDS[msg.ch]
    flit = 0
    for name, lsb, size in fields:
        value = getattr(msg, name)
        if value < 0 or value >> size:
            raise ValueError(f"{msg.ch}.{name}={value} does not fit {size} bits")
        flit |= value << lsb
    return flit


def unpack(ch, flit):
    width, fields = FIELDS[ch]
    msg = Msg(ch)
    for name, lsb, size in fields:
        setattr(msg, name, (flit >> lsb) & ((1 << size) - 1))
    return msg


# Full-line values are 512-bit integers, beat b carries bytes 32*b to 32*b+31
BEAT_BITS = P.DATA_W
BEAT_MASK = (1 << BEAT_BITS) - 1


def beat_of(value, beat):
    return (value >> (BEAT_BITS * beat)) & BEAT_MASK


def join_beats(beat0, beat1):
    return beat0 | (beat1 << BEAT_BITS)
