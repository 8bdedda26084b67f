"""Random SLC and memory traffic with DRAM backpressure and error responses."""

import cocotb

from units.memory.bench import MemoryBench
from units.memory.dram import DramConfig
from units.memory.traffic import RandomTraffic, pick_lines

CYCLES = 6000


def backpressure(config, rng, level):
    ready = {"light": 0.9, "medium": 0.6, "heavy": 0.15}[level]
    config.aw_ready = ready if rng.random() < 0.7 else 1.0
    config.w_ready = ready if rng.random() < 0.7 else 1.0
    config.ar_ready = ready if rng.random() < 0.7 else 1.0
    config.r_valid = ready if rng.random() < 0.7 else 1.0
    config.b_valid = ready if rng.random() < 0.7 else 1.0


@cocotb.test()
async def random_traffic(dut):
    config = DramConfig(read_errors=0.05, write_errors=0.05)
    bench = MemoryBench(dut, config, limit=CYCLES + 8000)
    rng = bench.rng
    await bench.start()

    traffic = RandomTraffic(bench, pick_lines(bench, 12))
    traffic.prefill()
    await bench.until(lambda: not bench.slc_queue and bench.slc_item is None, 500)
    bench.generator = traffic

    # Phases of different DRAM backpressure and request mix
    end = bench.cycle + CYCLES
    while bench.cycle < end:
        backpressure(config, rng, rng.choice(["light", "medium", "heavy"]))
        config.interleave = rng.random() < 0.7
        traffic.slc_load = rng.choice([0.2, 0.5, 0.9])
        traffic.write_load = rng.choice([0.1, 0.3, 0.6])
        traffic.read_load = rng.choice([0.1, 0.3, 0.6])
        await bench.cycles(rng.randrange(100, 500))

    traffic.running = False
    backpressure(config, rng, "light")
    await bench.drain()
    bench.report()
    stats = bench.stats
    for name in ("reads_from_queue", "reads_from_dram", "read_errors", "write_b_errors",
                 "victims_drained", "SlcReadToEntry", "SlcWrite"):
        assert stats[name] > 0, f"no {name} in the run"
    assert bench.ready_drops["victim_ready"] > 0, "the write queue never filled"
