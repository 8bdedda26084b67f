"""Dirty SLC sets and a full memory write queue, so that dirty victims wait for room."""

import cocotb
from cocotb.triggers import ClockCycles

from lib.steps import best_effort_line, shared_line
from lib.traffic import IoTraffic
from model.encodings import tagged_line

SLC_SETS = 256
SLC_WAYS = 8
WRITE_QUEUE_LINES = 64
IO_LINES = 64


def set_line(slc_set, index):
    return shared_line(slc_set + SLC_SETS * index)


async def dirty_sets(env, owners, tag):
    """Every way of each cluster's sets taken unique, stored and written back."""

    async def dirty(cluster, sets):
        agent = env.clusters[cluster]
        for slc_set in sets:
            for way in range(SLC_WAYS):
                line = set_line(slc_set, way)
                await agent.read_unique(line, store=tagged_line(tag + cluster, way, line))
                await agent.write_back(line)

    for task in [cocotb.start_soon(dirty(cluster, sets)) for cluster, sets in owners.items()]:
        await task


class QueueFlood:
    """Whole-line writes of some AXI ports into a region that never allocates,
    with DRAM answering writes at write_limit, until the write queue is full."""

    def __init__(self, env, ports, seed, write_limit):
        self.env = env
        self.traffic = [IoTraffic(env, port, [best_effort_line(256 * port + index) for index in range(IO_LINES)],
                                  seed + port, workers=16, write_share=1.0) for port in ports]
        self.write_limit = write_limit
        self.tasks = []

    async def start(self):
        env = self.env
        env.dram.write_limit = self.write_limit
        env.dram.slowest = True
        self.tasks = [cocotb.start_soon(traffic.run(env.cycle + 100_000)) for traffic in self.traffic]
        queue = env.dut.u_dut.u_core.u_mem_port
        for _ in range(4000):
            await ClockCycles(env.clock, 1)
            if int(queue.wq_count_q.value) == WRITE_QUEUE_LINES:
                return
        env.fail("the AXI writes never filled the memory write queue")

    async def stop(self):
        for traffic in self.traffic:
            traffic.stopped = True
        for task in self.tasks:
            await task
        self.env.dram.slowest = False
