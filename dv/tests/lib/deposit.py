"""Counter registers started near their top through the hierarchy, for saturation tests."""

from cocotb.triggers import FallingEdge

MONITOR = "u_dut.u_core.u_regs.u_monitor"
MAINT_REGS = "u_dut.u_core.u_maint.u_regs"

# Register arrays by name in the register map: (block, flop, element width).
# Element i of a packed array sits at bits [width*i +: width].
COUNTERS = {
    "OVER_COUNT": (MONITOR, "over_count_q", 16),
    "EVENTS": (MONITOR, "event_count_q", 32),
    "MAINT_LINES": (MAINT_REGS, "lines_q", 32),
    "MAINT_ERRORS": (MAINT_REGS, "errors_q", 32),
}

# Order of the event counters in the register map
EVENT_INDEX = {"FILTER_HITS": 0, "SNOOPS_SENT": 1, "BACK_INVALS": 2, "RECLAIMED_SLOTS": 3, "IDLE_SLOTS": 4}


def handle(dut, path):
    node = dut
    for name in path.split("."):
        node = getattr(node, name)
    return node


async def deposit(env, name, index, value, now=False):
    """Write one element of a counter flop at a falling edge. This is a
    white-box start: the rest of the test only looks at pins and registers,
    and the caller reads the register back over APB to show the value
    landed where the register map expects it. With now set the caller is
    already at a falling edge."""
    block, flop, width = COUNTERS[name]
    signal = handle(env.dut, f"{block}.{flop}")
    if not now:
        await FallingEdge(env.clock)
    if len(signal) < width * (index + 1):
        env.fail(f"{block}.{flop} has {len(signal)} bits, too few for element {index} of {width}")
    mask = ((1 << width) - 1) << (width * index)
    current = int(signal.value)
    signal.value = (current & ~mask) | ((value << (width * index)) & mask)
