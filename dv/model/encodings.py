"""Encodings and sizes of the home node, as the package defines them."""

from enum import IntEnum

LINE_BYTES = 64
BEAT_BYTES = 16
BEATS_PER_LINE = 4
LINE_SHIFT = 6
ADDR_BITS = 40
LINE_ADDR_BITS = ADDR_BITS - LINE_SHIFT
REGION_GRANULE_SHIFT = 12

NUM_CLUSTERS = 4
NUM_IO_PORTS = 4
FIRST_IO_REQUESTER = 4
MAINT_REQUESTER = 8
NUM_REQUESTERS = 9
NUM_REGIONS = 16
NUM_ENTRIES = 16

FILTER_WAYS = 8
SLC_WAYS = 8
NUM_SLOTS = 32
SLOT_CYCLES = 8
FRAME_CYCLES = NUM_SLOTS * SLOT_CYCLES
SLOT_IDLE = 15

TXN_ID_COUNT = 64
SNOOP_ID_COUNT = 32


class State(IntEnum):
    I = 0
    SC = 1
    UC = 2
    SD = 3
    UD = 4
    UCE = 5


UNIQUE_STATES = (State.UC, State.UD, State.UCE)
DIRTY_STATES = (State.SD, State.UD)
VALID_DATA_STATES = (State.SC, State.UC, State.SD, State.UD)


class Err(IntEnum):
    OKAY = 0
    DATA = 1
    NON_DATA = 2
    DECODE = 3


class Req(IntEnum):
    READ_SHARED = 0
    READ_UNIQUE = 1
    CLEAN_UNIQUE = 2
    MAKE_UNIQUE = 3
    WRITE_BACK_FULL = 4
    WRITE_CLEAN_FULL = 5
    EVICT = 6
    CLEAN_SHARED = 7
    CLEAN_INVALID = 8
    MAKE_INVALID = 9
    CLEAN_OUTER = 10
    CLEAN_PHYSICAL = 11


# Classes answered with four data beats (or one error response)
DATA_REQUESTS = (Req.READ_SHARED, Req.READ_UNIQUE)
# Classes acknowledged with CompAck
COMPACK_REQUESTS = (Req.READ_SHARED, Req.READ_UNIQUE, Req.CLEAN_UNIQUE, Req.MAKE_UNIQUE)
# Cache maintenance, answered with one dataless response
CLEAN_REQUESTS = (Req.CLEAN_SHARED, Req.CLEAN_INVALID, Req.MAKE_INVALID, Req.CLEAN_OUTER, Req.CLEAN_PHYSICAL)
# Classes that carry a line of write data
WRITE_REQUESTS = (Req.WRITE_BACK_FULL, Req.WRITE_CLEAN_FULL)


class Snp(IntEnum):
    SHARED = 0
    UNIQUE = 1
    CLEAN_INVALID = 2


INVALIDATING_SNOOPS = (Snp.UNIQUE, Snp.CLEAN_INVALID)


class RspKind(IntEnum):
    SNOOP = 0
    COMPACK = 1


class DatKind(IntEnum):
    WRITE = 0
    SNOOP = 1


class AxiResp(IntEnum):
    OKAY = 0
    EXOKAY = 1
    SLVERR = 2
    DECERR = 3


AXI_USER_SNOOP_BIT = 0
AXI_CACHE_MODIFIABLE_BIT = 1


def line_of(address):
    return address >> LINE_SHIFT


def address_of(line):
    return line << LINE_SHIFT


def requester_of_io_port(port):
    return FIRST_IO_REQUESTER + port


def reset_slot_owner(slot):
    """Owner of a slot in the reset schedule table of the hn build."""
    if slot == NUM_SLOTS - 1:
        return MAINT_REQUESTER
    if slot % 2 == 0:
        return (slot >> 1) & 3
    return FIRST_IO_REQUESTER + ((slot >> 1) & 3)


def initial_line(line):
    """DRAM content before any write: one 64-bit word per 8 bytes, tagged with the line."""
    words = [(0xD7 << 56) | ((line & 0xFFFFFFFFF) << 16) | (0xA0 + index) for index in range(8)]
    return b"".join(word.to_bytes(8, "little") for word in words)


def tagged_line(writer, sequence, line):
    """A line value that no other writer, sequence or line produces."""
    words = [((writer & 0xFF) << 56) | ((sequence & 0xFFFFFF) << 32) | ((line & 0xFFFFFF) << 8) | index
             for index in range(8)]
    return b"".join(word.to_bytes(8, "little") for word in words)


def merge(old, new, strobe):
    """Bytes of new where the 64-bit strobe mask is set, old elsewhere."""
    return bytes(new[i] if (strobe >> i) & 1 else old[i] for i in range(len(old)))
