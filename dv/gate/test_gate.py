"""Gate-level top-level test: a global and a local job."""

import random
import time

import numpy as np
import cocotb

import local_host
from host import Host, finish
from model import engine
from model.engine import LayerConfig
from tb_env import Env, PortSettings, cycle

SEED = 5
SM_SCALE = 1.0 / np.sqrt(128.0)
GLOBAL_LAYER = LayerConfig(kind=0, fmt=0, kv_heads=1, sinks=0, window=1, sm_scale=SM_SCALE)
LOCAL_LAYER = LayerConfig(kind=1, fmt=0, kv_heads=1, sinks=4, window=32, sm_scale=SM_SCALE)
SEQ = 1

# History that puts the job on the second page: the local job then reads the
# sink page and both ring pages of its window
HISTORY = 40
HEADS = 2
WATCHDOG_CYCLES = 40_000


@cocotb.test()
async def test_gate_global_and_local(dut):
    """OPEN with history, one job in a global and one in a local layer, CLOSE, on the netlist."""
    rng = random.Random(SEED)
    env = Env(dut, seed=SEED, sys=PortSettings(rng, (20, 40), (20, 40)), kv=PortSettings(rng, (20, 40), (20, 40)))
    started = time.monotonic()

    def progress(step):
        seconds = time.monotonic() - started
        env.log.info("%s: cycle %d, %.0f s, %.1f cycles/s", step, cycle(), seconds, cycle() / max(seconds, 1e-3))

    async def body():
        await env.reset()
        progress("reset done")
        host = Host(env, global_size=64, local_size=128, seed=SEED)
        await host.configure([GLOBAL_LAYER, LOCAL_LAYER])
        progress("pools initialized and layers committed")

        # Open with history in both layers
        opened = host.post_open(SEQ, HISTORY)
        assert opened.expected.status == engine.ST_OK, "the model refuses the OPEN, so the jobs would test nothing"
        await host.doorbell()
        await host.collect(0, 1)
        local_host.check_table(host, SEQ, (1, 0), "after OPEN")
        await host.check_pools("after OPEN")
        progress("OPEN checked")

        # Run one job in each layer
        jobs = [host.post_job(SEQ, HISTORY, heads=HEADS, layer=layer) for layer in (0, 1)]
        assert all(job.expected.status == engine.ST_OK for job in jobs), "the model predicts a failed job"
        await host.doorbell()
        done = await host.collect(0, 2)
        assert sorted(submission.job["layer"] for submission in done) == [0, 1], "records of both jobs expected"
        local_host.check_table(host, SEQ, (1, 0), "after the jobs")
        await host.check_pools("after the jobs")
        progress("both jobs checked against the model")

        # Close and check the end state
        host.post_close(SEQ)
        await host.doorbell()
        await host.collect(0, 1)
        await finish(env, host)
        assert host.accuracy.count > 0, "no output was compared with the model"
        progress("CLOSE and end checks done")

    await env.run(body(), WATCHDOG_CYCLES, "test_gate_global_and_local")
