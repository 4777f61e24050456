"""Unit tests of the merge unit: pass rows, empty lanes, errors, ABORT and record order."""

import cocotb
from cocotb.triggers import FallingEdge

from mrg_env import FP32_ONE, LANES, ST_ABORTED, ST_OK, ST_READ_ERR, Env, Job, fp32


async def setup(dut, seed):
    env = Env(dut, seed)
    await env.start()
    return env


def check_records(env, jobs, statuses):
    records = env.records()
    assert len(records) == len(jobs), f"{len(records)} records for {len(jobs)} jobs"
    assert env.hz_done == len(jobs), f"{env.hz_done} job reports to hz for {len(jobs)} jobs"
    for job, record, status in zip(jobs, records, statuses):
        assert record["tag"] == job.tag, f"record tag 0x{record['tag']:x}, expected job {job.slot}"
        assert record["status"] == status, f"job {job.slot}: status 0x{record['status']:02x}, expected 0x{status:02x}"
        assert record["arg"] == job.pos, f"job {job.slot}: record position {record['arg']}"
        assert record["pages_read"] == job.pages_read, f"job {job.slot}: pages_read {record['pages_read']}"
    return records


def check_outputs(env, expected):
    """expected: list of (job, rows) that must be written; nothing else may be."""
    beats = env.output_beats()
    carried = {}
    for job, rows in expected:
        carried[job.slot] = env.check_rows(job, rows, beats)
    assert not beats, f"{len(beats)} output beats outside the expected rows, first at 0x{min(beats):x}"
    return carried


def pass_rows(job, nums):
    rows = []
    for num in nums:
        row0, count, _ = job.passes[num]
        rows.extend(range(row0, row0 + count))
    return rows


@cocotb.test()
async def test_chunk_rows(dut):
    """Chunks across position pages and one-token jobs: every row at out_addr + 256*row, exactly, one record each."""
    env = await setup(dut, 1)
    jobs = [
        Job(3, pos=30, chunk=5, heads=4, out_addr=0x1_0700),
        Job(4, pos=100, chunk=20, heads=3, out_addr=0x2_0F00),
        Job(5, pos=7, chunk=1, heads=12, out_addr=0x3_0000),
        Job(6, pos=63, chunk=0, heads=8, out_addr=0x3_8000),
        Job(7, pos=1000, chunk=40, heads=16, out_addr=0x4_0100),
    ]
    for job in jobs:
        dut._log.info("job %d: t=%d C=%d H=%d, passes %s", job.slot, job.pos, job.chunk, job.heads, [(r, n) for r, n, _ in job.passes])
    await env.run(jobs)
    carried = check_outputs(env, [(job, range((job.chunk or 1) * job.heads)) for job in jobs])
    records = check_records(env, jobs, [ST_OK] * len(jobs))
    for job, record in zip(jobs, records):
        last_b = max(burst["b"] for burst in carried[job.slot])
        assert record["aw"] > last_b, f"job {job.slot}: record at cycle {record['aw']} before output response at {last_b}"
    dut._log.info("rows, bursts and records of %d jobs checked", len(jobs))


@cocotb.test()
async def test_lane_empty(dut):
    """Partials of lanes marked empty are not merged, whatever their maximum and sum hold."""
    env = await setup(dut, 2)
    job = Job(1, pos=0, chunk=2, heads=4, out_addr=0x5_0000)
    garbage_sum = fp32(1000.0)
    nan_sum = 0x7FC0_0000
    garbage_max = 0x7000
    half = fp32(0.5)
    first_empty = 0b0010_1010
    second_empty = 0b1000_0000
    first_sums = [garbage_sum if first_empty >> k & 1 else (FP32_ONE if k == 7 else half) for k in range(LANES)]
    second_sums = [nan_sum if second_empty >> k & 1 else (FP32_ONE if first_empty >> k & 1 else half) for k in range(LANES)]
    first_max = [garbage_max if first_empty >> k & 1 else 0 for k in range(LANES)]
    second_max = [garbage_max if second_empty >> k & 1 else 0 for k in range(LANES)]
    job.tokens[0] = [
        (0xFF, [nan_sum] * LANES, [garbage_max] * LANES),
        (first_empty, first_sums, first_max),
        (second_empty, second_sums, second_max),
    ]
    await env.run([job])
    check_outputs(env, [(job, range(8))])
    check_records(env, [job], [ST_OK])
    dut._log.info("empty lanes left out of the merge")


@cocotb.test()
async def test_chunk_error_drain(dut):
    """A chunk's pass error withholds the output of that pass and the rest; every bank is still taken and released."""
    env = await setup(dut, 3)
    failed_end = Job(2, pos=0, chunk=4, heads=8, out_addr=0x6_0000)
    failed_end.end_status[1] = ST_READ_ERR
    after = Job(9, pos=5, chunk=1, heads=8, out_addr=0x7_0000)
    failed_bank = Job(8, pos=40, chunk=3, heads=8, out_addr=0x8_0000)
    failed_bank.bank_status[2] = ST_READ_ERR
    jobs = [failed_end, after, failed_bank]
    await env.run(jobs)
    banks = sum(len(job.passes) for job in jobs)
    assert env.releases == banks, f"{env.releases} banks released of {banks}"
    check_outputs(env, [(failed_end, pass_rows(failed_end, [0])), (after, range(8)), (failed_bank, pass_rows(failed_bank, [0, 1]))])
    check_records(env, jobs, [ST_READ_ERR, ST_OK, ST_READ_ERR])
    dut._log.info("failed passes drained without output, %d banks released", env.releases)


@cocotb.test()
async def test_chunk_abort(dut):
    """ABORT during a chunk withholds the output of the passes that remain, which still drain."""
    env = await setup(dut, 4)
    job = Job(9, pos=0, chunk=3, heads=8, out_addr=0x9_0000)
    later = Job(10, pos=0, chunk=2, heads=8, out_addr=0xA_0000)

    async def cancel_after_first(this, num):
        if this is job and num == 1:
            while env.releases < 1:
                await FallingEdge(dut.clk_i)
            dut.cancel_i.value = 1 << job.slot
            dut._log.info("cancel of slot %d raised at cycle %d", job.slot, env.cycle)
        if this is later and num == 0:
            dut.cancel_i.value = 0

    await env.run([job, later], before=cancel_after_first)
    assert env.releases == 5, f"{env.releases} banks released of 5"
    check_outputs(env, [(job, pass_rows(job, [0])), (later, range(16))])
    check_records(env, [job, later], [ST_ABORTED, ST_OK])
    dut._log.info("aborted chunk drained, the next job written whole")


@cocotb.test()
async def test_one_token_rules(dut):
    """One-token jobs: a second-pass error writes nothing at all, an append error withholds the output."""
    env = await setup(dut, 5)
    second_fails = Job(10, pos=3, chunk=1, heads=12, out_addr=0xB_0000)
    second_fails.end_status[1] = ST_READ_ERR
    append_fails = Job(11, pos=40, chunk=1, heads=4, out_addr=0xC_0000)
    append_fails.app_status = ST_READ_ERR
    whole = Job(12, pos=41, chunk=1, heads=12, out_addr=0xD_0000)
    jobs = [second_fails, append_fails, whole]
    await env.run(jobs)
    check_outputs(env, [(whole, range(12))])
    check_records(env, jobs, [ST_READ_ERR, ST_READ_ERR, ST_OK])
    dut._log.info("one-token failures wrote no output")


@cocotb.test()
async def test_record_waits(dut):
    """A chunk writes its passes before app's outcome arrives; its record waits for the outcome and every output response."""
    env = await setup(dut, 6)
    env.b_delay = (200, 300)
    job = Job(13, pos=0, chunk=3, heads=8, out_addr=0xE_0000)
    after = Job(14, pos=8, chunk=1, heads=8, out_addr=0xF_0000)

    async def app_late(this):
        if this is job:
            while env.releases < len(job.passes):
                await FallingEdge(dut.clk_i)
            for _ in range(100):
                await FallingEdge(dut.clk_i)
            dut._log.info("app outcome of the chunk sent at cycle %d", env.cycle)

    await env.run([job, after], app_wait=app_late)
    carried = check_outputs(env, [(job, range(24)), (after, range(8))])
    records = check_records(env, [job, after], [ST_OK, ST_OK])
    first_aw = min(burst["aw"] for burst in carried[job.slot])
    last_b = max(burst["b"] for burst in carried[job.slot])
    assert first_aw < env.app_sent[job.slot], f"chunk output started at {first_aw}, after app's outcome at {env.app_sent[job.slot]}"
    assert records[0]["aw"] > env.app_sent[job.slot], "chunk record before app's outcome"
    assert records[0]["aw"] > last_b, f"chunk record at {records[0]['aw']} before output response at {last_b}"
    dut._log.info("record at cycle %d after app's outcome at %d and the last response at %d", records[0]["aw"], env.app_sent[job.slot], last_b)
