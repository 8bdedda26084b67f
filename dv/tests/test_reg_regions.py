"""Region registers: match bounds, the upper address bits, the lowest match and the host mask."""

import cocotb

from lib.apb_access import ApbPins
from lib.axi_bursts import BurstPort
from lib.env import Env
from lib.registers import REGION
from model.axi_burst import INCR, Burst
from model.encodings import AxiResp, Err, Req, line_of

STRIDE = 0x20
GRANULE = 4096
HIGH_BASE = 0x12_3450_0000
LOW_BASE = 0x0010_0000


async def program(apb, index, base, limit, hosts, enable=True):
    offset = REGION + STRIDE * index
    await apb.write(offset, 0)
    await apb.write(offset + 0x04, base & 0xFFFF_F000)
    await apb.write(offset + 0x08, base >> 32)
    await apb.write(offset + 0x0C, limit & 0xFFFF_F000)
    await apb.write(offset + 0x10, limit >> 32)
    control = int(enable) | (1 << 1) | (1 << 2) | (0xFF << 8) | (hosts << 16)
    await apb.write(offset, control)


@cocotb.test()
async def test_reg_regions(dut):
    """Each probe is one cluster ReadShared or one AXI read, and its error
    is worked out here from the region registers as written."""
    env = Env(dut, seed=1021, watchdog=60_000)
    await env.init()
    apb = ApbPins(env, env.seed)
    env.track_model = False
    drivers = [BurstPort(env, port) for port in env.ports]
    probes = []

    async def probe(cluster, address, expected, what):
        line = line_of(address)
        txn = await env.clusters[cluster].run_request(Req.READ_SHARED, line)
        probes.append((what, txn.err.name))
        if txn.err != expected:
            env.fail(f"{what}: cluster {cluster} read of {address:#x} answered {txn.err.name}, expected "
                     f"{expected.name}")
        if txn.err == Err.OKAY:
            env.clusters[cluster].silent_evict(line)

    async def axi_probe(port, address, expected, what):
        record = await drivers[port].read(Burst(address, 4, 4, INCR))
        probes.append((what, record.responses[0]))
        if record.responses != [int(expected)] * 4:
            env.fail(f"{what}: AXI port {port} read of {address:#x} answered {record.responses}")

    # One granule above 4 GiB: its first and last line match, the lines beside it do not
    await program(apb, 7, HIGH_BASE, HIGH_BASE, 0x1FF)
    await probe(0, HIGH_BASE, Err.OKAY, "first line of a one-granule region above 4 GiB")
    await probe(0, HIGH_BASE + GRANULE - 64, Err.OKAY, "last line of the granule")
    await probe(0, HIGH_BASE + GRANULE, Err.DECODE, "line after the granule")
    await probe(0, HIGH_BASE - 64, Err.DECODE, "line before the granule")
    await probe(0, HIGH_BASE & 0xFFFF_FFFF, Err.DECODE, "same low bits below 4 GiB")
    await axi_probe(0, HIGH_BASE + 0x40, AxiResp.OKAY, "AXI read above 4 GiB")
    await axi_probe(0, (HIGH_BASE ^ (1 << 39)) + 0x40, AxiResp.DECERR, "AXI read with address bit 39 flipped")

    # Base above limit matches nothing
    await program(apb, 8, LOW_BASE + 4 * GRANULE, LOW_BASE, 0x1FF)
    await probe(1, LOW_BASE + 2 * GRANULE, Err.DECODE, "region with base above limit")

    # Overlap: the lowest-numbered enabled match wins, host mask included
    await program(apb, 2, LOW_BASE, LOW_BASE + 3 * GRANULE, 0x001)
    await program(apb, 5, LOW_BASE, LOW_BASE + 7 * GRANULE, 0x1FF)
    await probe(0, LOW_BASE + GRANULE, Err.OKAY, "cluster 0 in the host mask of the lower region")
    await probe(1, LOW_BASE + GRANULE, Err.NON_DATA, "cluster 1 outside the lower region, inside the higher")
    await axi_probe(1, LOW_BASE + GRANULE, AxiResp.SLVERR, "AXI port 1 outside the lower region")
    await probe(1, LOW_BASE + 5 * GRANULE, Err.OKAY, "cluster 1 past the lower region's limit")

    # Disabling the lower region hands the range to the higher one
    await apb.write(REGION + STRIDE * 2, 0x001 << 16)
    await probe(1, LOW_BASE + GRANULE, Err.OKAY, "cluster 1 with the lower region disabled")
    await axi_probe(1, LOW_BASE + GRANULE, AxiResp.OKAY, "AXI port 1 with the lower region disabled")

    # The host mask bit of each requester on its own
    await program(apb, 1, LOW_BASE + 8 * GRANULE, LOW_BASE + 8 * GRANULE, 0x1FF)
    for requester in range(8):
        await program(apb, 1, LOW_BASE + 8 * GRANULE, LOW_BASE + 8 * GRANULE, 1 << requester)
        address = LOW_BASE + 8 * GRANULE + 64 * requester
        for cluster in range(4):
            await probe(cluster, address, Err.OKAY if cluster == requester else Err.NON_DATA,
                        f"host mask {1 << requester:#x}, cluster {cluster}")
        for port in range(4):
            await axi_probe(port, address, AxiResp.OKAY if 4 + port == requester else AxiResp.SLVERR,
                            f"host mask {1 << requester:#x}, AXI port {port}")
    env.log.info(f"{len(probes)} region probes")
    env.finish()

