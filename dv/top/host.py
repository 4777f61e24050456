"""Host driver: registers, rings, descriptors, block tables and completion records."""

import struct
from dataclasses import dataclass, field

import numpy as np
import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

import cover
import local_host
from model import chunk as chunk_model
from model import engine, fp8, local, numerics
from model.engine import Expected, Sequence, Table
from tb_env import cycle, ROW_BYTES

# Register map
REG_ID = 0x0000
REG_VERSION = 0x0004
REG_CTRL = 0x0008
REG_STATUS = 0x000C
REG_EPOCH = 0x0010
REG_KV_BASE_LO = 0x0014
REG_KV_BASE_HI = 0x0018
REG_PAGE_CFG = 0x001C
REG_NUM_LAYERS = 0x0020
REG_POOL_LOCAL_SIZE = 0x0024
REG_POOL_GLOBAL_SIZE = 0x0028
REG_POOL_LOCAL_FREE = 0x002C
REG_POOL_GLOBAL_FREE = 0x0030
REG_POOL_LOCAL_COMMITTED = 0x0034
REG_MAX_CHUNK = 0x0038
REG_ERR_STATUS = 0x0040
REG_ERR_ENABLE = 0x0044
REG_ERR_LOG0 = 0x0048
REG_ERR_LOG1 = 0x004C
REG_RING_BASE = 0x0100
REG_RING_STRIDE = 0x0040
RING_SQ_BASE_LO = 0x00
RING_SQ_BASE_HI = 0x04
RING_SIZE = 0x08
RING_SQ_TAIL = 0x0C
RING_SQ_HEAD = 0x10
RING_CQ_BASE_LO = 0x14
RING_CQ_BASE_HI = 0x18
RING_CQ_HEAD = 0x1C
RING_CQ_TAIL = 0x20
RING_CTRL = 0x24
RING_STATUS = 0x28
REG_LAYER_BASE = 0x1000
REG_LAYER_STRIDE = 0x10
REG_SCALE_BASE = 0x2000
ID_VALUE = 0x41524E42

CTRL_ENABLE = 1 << 0
CTRL_POOL_INIT = 1 << 1
STATUS_POOL_READY = 1 << 0
STATUS_INIT_BUSY = 1 << 1
STATUS_COMMIT_BUSY = 1 << 2
STATUS_IDLE = 1 << 3

# Memory layout of the testbench
SQ_AREA = 0x0010_0000
CQ_AREA = 0x0020_0000
RING_AREA_STRIDE = 0x4_0000
BT_AREA = 0x0040_0000
BT_SEQ_STRIDE = 0x1_0000
BUFFER_AREA = 0x0100_0000
BUFFER_END = 0x0200_0000
KV_BASE = 0x0200_0000
PAGE_BYTES = 16 << 10
GUARD_BYTES = 64
GUARD_FILL = 0xEE
OUTPUT_FILL = 0xFF
BF16_NAN = b"\xc0\x7f"

DESC_BYTES = 64
REC_BYTES = 32


def ring_reg(ring, offset):
    return REG_RING_BASE + REG_RING_STRIDE * ring + offset


def descriptor(opcode, tag=0, seq=0, seq2=0, arg=0, heads=0, layer=0, kv_head=0, addrs=(0, 0, 0, 0), chunk=0):
    head = struct.pack("<BBBBIHHI", opcode, heads, layer, kv_head, tag, seq, seq2, arg)
    return head + struct.pack("<QQQQ", *addrs) + struct.pack("<H", chunk) + bytes(14)


@dataclass
class Record:
    status: int
    opcode: int
    flags: int
    ring: int
    tag: int
    seq: int
    epoch: int
    arg: int
    pages_read: int
    pages_new: int
    pages_freed: int

    @classmethod
    def decode(cls, data):
        fields = struct.unpack("<BBBBIHHIIHH", data[:24])
        return cls(*fields)


@dataclass
class Submission:
    ring: int
    tag: int
    expected: Expected
    doorbell_cycle: int = 0
    job: dict = field(default_factory=dict)
    record: Record | None = None
    record_cycle: int = 0


class Host:
    def __init__(self, env, global_size=64, local_size=64, ring_log2=6, bt_log2=8, seed=1, page_16k=True):
        self.env = env
        self.page_16k = page_16k
        self.page_bytes = PAGE_BYTES if page_16k else PAGE_BYTES // 2
        self.memory = env.memory
        self.log = env.log
        self.rng = np.random.default_rng(seed)
        self.model = engine.EngineModel(global_size, local_size, table_entries=1 << (bt_log2 - 2))
        self.global_size = global_size
        self.local_size = local_size
        self.ring_log2 = ring_log2
        self.bt_log2 = bt_log2
        self.sq_tail = [0] * 4
        self.cq_head = [0] * 4
        self.head_written = [0] * 4
        self.next_tag = 1
        self.buffer_next = BUFFER_AREA
        self.outstanding = {}
        self.done = []
        self.accuracy = numerics.Accuracy()
        self.errors_seen = 0
        self.confirmed = {}
        self.page_use = {}
        self.shared = set()

    # Register access
    async def write_reg(self, address, value):
        response = await self.env.axil.write(address, int(value & 0xFFFFFFFF).to_bytes(4, "little"))
        assert int(response.resp) == 0, f"register write 0x{address:04x} answered {response.resp}"

    async def read_reg(self, address):
        response = await self.env.axil.read(address, 4)
        assert int(response.resp) == 0, f"register read 0x{address:04x} answered {response.resp}"
        return int.from_bytes(response.data, "little")

    async def expect_reg(self, address, value, what):
        seen = await self.read_reg(address)
        assert seen == value, f"{what}: register 0x{address:04x} reads 0x{seen:x}, expected 0x{value:x}"

    # Memory helpers
    def buffer(self, size, align=256):
        address = (self.buffer_next + align - 1) // align * align
        self.buffer_next = address + size
        assert self.buffer_next <= BUFFER_END, "testbench buffer area exhausted"
        return address

    def bt_base(self, seq):
        return BT_AREA + seq * BT_SEQ_STRIDE

    def table_address(self, seq, layer, kv_head):
        return self.bt_base(seq) + ((layer * 16 + kv_head) << self.bt_log2)

    def page_address(self, page):
        return KV_BASE + page * self.page_bytes

    # Configuration
    async def configure(self, layers, num_layers=None, kv_heads=1, enable_errors=True):
        """Program the engine, initialize the pools and commit the layer table."""
        env = self.env
        await self.expect_reg(REG_ID, ID_VALUE, "ID")
        kv_bytes = (self.global_size + self.local_size) * self.page_bytes
        self.memory.write(KV_BASE, BF16_NAN * (kv_bytes // 2))
        self.memory.allow_writes("kv0", KV_BASE, KV_BASE + kv_bytes)
        self.memory.allow_writes("kv1", KV_BASE, KV_BASE + kv_bytes)
        self.memory.allow_writes("sys", BT_AREA, BUFFER_AREA)
        self.memory.allow_id("sys", "read", 1, BT_AREA, BUFFER_AREA)
        self.memory.allow_id("sys", "write", 0, BT_AREA, BUFFER_AREA)

        await self.write_reg(REG_KV_BASE_LO, KV_BASE & 0xFFFFFFFF)
        await self.write_reg(REG_KV_BASE_HI, KV_BASE >> 32)
        await self.write_reg(REG_PAGE_CFG, int(self.page_16k) | (self.bt_log2 << 8))
        await self.write_reg(REG_POOL_GLOBAL_SIZE, self.global_size)
        await self.write_reg(REG_POOL_LOCAL_SIZE, self.local_size)
        if enable_errors:
            await self.write_reg(REG_ERR_ENABLE, 0xFFFFFFFF)
        await self.write_reg(REG_CTRL, CTRL_POOL_INIT)
        for _ in range(400):
            status = await self.read_reg(REG_STATUS)
            if status & STATUS_POOL_READY and not status & STATUS_INIT_BUSY:
                break
            await ClockCycles(env.dut.clk_i, 20)
        else:
            raise AssertionError(f"pool initialization did not finish, STATUS 0x{status:x}")
        await self.write_reg(REG_CTRL, CTRL_ENABLE)
        await self.check_pools("after POOL_INIT")

        for layer, config in enumerate(layers):
            await self.write_layer(layer, config)
            for kv_head in range(config.kv_heads):
                self.model.write_scale(layer, kv_head, 1.0, 1.0)
                scale = REG_SCALE_BASE + 8 * (layer * 16 + kv_head)
                await self.write_reg(scale, numerics.fp32_bits(1.0))
                await self.write_reg(scale + 4, numerics.fp32_bits(1.0))
        count = len(layers) if num_layers is None else num_layers
        self.model.write_num_layers(count)
        await self.write_reg(REG_NUM_LAYERS, count)

        await self.setup_ring(0)
        await self.commit(0)

    async def write_layer(self, layer, config):
        """Write one layer entry into the shadow bank and read it back."""
        self.model.write_layer(layer, config)
        base = REG_LAYER_BASE + REG_LAYER_STRIDE * layer
        value = config.kind | config.fmt << 1 | config.kv_heads << 4 | config.sinks << 16
        await self.write_reg(base + 0x0, value)
        await self.write_reg(base + 0x4, config.window)
        await self.write_reg(base + 0x8, numerics.fp32_bits(config.sm_scale))
        await self.expect_reg(base + 0x0, value, f"LAYER_CFG of layer {layer} read back")
        await self.expect_reg(base + 0x8, numerics.fp32_bits(config.sm_scale), f"LAYER_SM_SCALE of layer {layer} read back")

    async def write_scale(self, layer, kv_head, k_scale, v_scale):
        """Write one scale entry into the shadow bank and read it back."""
        self.model.write_scale(layer, kv_head, k_scale, v_scale)
        address = REG_SCALE_BASE + 8 * (layer * 16 + kv_head)
        await self.write_reg(address, numerics.fp32_bits(k_scale))
        await self.write_reg(address + 4, numerics.fp32_bits(v_scale))
        await self.expect_reg(address, numerics.fp32_bits(k_scale), f"K_SCALE of ({layer}, {kv_head}) read back")
        await self.expect_reg(address + 4, numerics.fp32_bits(v_scale), f"V_SCALE of ({layer}, {kv_head}) read back")

    async def wait_commit_idle(self, limit=200):
        """Wait until the shadow refresh after a flip is done, so shadow writes are taken."""
        for _ in range(limit):
            status = await self.read_reg(REG_STATUS)
            if not status & STATUS_COMMIT_BUSY:
                return
            await ClockCycles(self.env.dut.clk_i, 10)
        raise AssertionError(f"COMMIT_BUSY still set, STATUS 0x{status:x}")

    async def setup_ring(self, ring, weight=1):
        sq = SQ_AREA + ring * RING_AREA_STRIDE
        cq = CQ_AREA + ring * RING_AREA_STRIDE
        size = 1 << self.ring_log2
        self.memory.write(sq, bytes(DESC_BYTES * size))
        self.memory.write(cq, bytes(REC_BYTES * size))
        self.memory.allow_writes("sys", cq, cq + REC_BYTES * size)
        self.memory.allow_id("sys", "read", 0, sq, sq + DESC_BYTES * size)
        self.memory.allow_id("sys", "write", 1, cq, cq + REC_BYTES * size)
        await self.write_reg(ring_reg(ring, RING_SQ_BASE_LO), sq)
        await self.write_reg(ring_reg(ring, RING_SQ_BASE_HI), 0)
        await self.write_reg(ring_reg(ring, RING_CQ_BASE_LO), cq)
        await self.write_reg(ring_reg(ring, RING_CQ_BASE_HI), 0)
        await self.write_reg(ring_reg(ring, RING_SIZE), self.ring_log2)
        await self.write_reg(ring_reg(ring, RING_CTRL), 2 | weight << 8)
        await self.write_reg(ring_reg(ring, RING_CTRL), 1 | weight << 8)
        self.sq_tail[ring] = 0
        self.cq_head[ring] = 0

    async def check_idle(self, rings=(0,)):
        """Every descriptor read and answered, and the engine idle."""
        for ring in rings:
            await self.expect_reg(ring_reg(ring, RING_SQ_HEAD), self.sq_tail[ring], f"SQ_HEAD of ring {ring} at the end")
            await self.expect_reg(ring_reg(ring, RING_CQ_TAIL), self.cq_head[ring], f"CQ_TAIL of ring {ring} at the end")
        status = await self.read_reg(REG_STATUS)
        assert status & STATUS_POOL_READY and status & STATUS_IDLE, f"STATUS 0x{status:x} at the end, expected POOL_READY and IDLE"
        assert not self.outstanding, f"{len(self.outstanding)} descriptors never completed"

    async def check_pools(self, when):
        await self.expect_reg(REG_POOL_GLOBAL_FREE, self.model.global_free, f"global free count {when}")
        await self.expect_reg(REG_POOL_LOCAL_FREE, self.model.local_free, f"local free count {when}")
        await self.expect_reg(REG_POOL_LOCAL_COMMITTED, self.model.local_committed, f"local committed {when}")

    # Submission
    def post(self, ring, desc, expected, job=None):
        size = 1 << self.ring_log2
        assert self.sq_tail[ring] - self.cq_head[ring] < size, "testbench overfilled its ring"
        slot = self.sq_tail[ring] % size
        self.memory.write(SQ_AREA + ring * RING_AREA_STRIDE + DESC_BYTES * slot, desc)
        self.sq_tail[ring] = (self.sq_tail[ring] + 1) & 0xFFFF
        tag = struct.unpack_from("<I", desc, 4)[0]
        submission = Submission(ring, tag, expected, job=job or {})
        self.outstanding[tag] = submission
        return submission

    async def doorbell(self, ring=0):
        start = cycle()
        await self.write_reg(ring_reg(ring, RING_SQ_TAIL), self.sq_tail[ring])
        for submission in self.outstanding.values():
            if submission.ring == ring and not submission.doorbell_cycle:
                submission.doorbell_cycle = start
        return start

    async def timed_doorbell(self, submission, ring=0):
        """Ring the doorbell of one job and return its latency to the record's last W beat and
        to the interrupt, counted from the cycle in which the doorbell write was accepted."""
        dut = self.env.dut
        accepted = {}

        async def watch():
            while "aw" not in accepted or "w" not in accepted:
                await RisingEdge(dut.clk_i)
                if int(dut.s_axil_awvalid.value) and int(dut.s_axil_awready.value):
                    accepted["aw"] = cycle()
                if int(dut.s_axil_wvalid.value) and int(dut.s_axil_wready.value):
                    accepted["w"] = cycle()

        watcher = cocotb.start_soon(watch())
        await self.doorbell(ring)
        await watcher
        begin = max(accepted["aw"], accepted["w"])
        await self.collect(ring, 1)
        return {"record": submission.record_cycle - begin, "irq": submission.irq_cycle - begin}

    def tag(self):
        self.next_tag += 1
        return self.next_tag

    def post_commit(self, ring=0):
        change = cover.epoch_change(self.model)
        expected = self.model.commit()
        tag = self.tag()
        expected.tag = tag
        return self.post(ring, descriptor(engine.OP_COMMIT, tag=tag), expected, {"epoch_change": change})

    def post_rejected_commit(self, ring=0):
        """Post a COMMIT whose shadow check must fail: no flip, and the model is left as it is."""
        tag = self.tag()
        expected = self.model.commit()
        assert expected.status == engine.ST_CONFIG_INVALID, "the reference model takes a COMMIT the test expects refused"
        expected.tag = tag
        return self.post(ring, descriptor(engine.OP_COMMIT, tag=tag), expected, {"kind": "rejected commit"})

    def post_control(self, opcode, seq, ring=0, arg=0, base=0, kind="control"):
        """Post a control command whose outcome the test decides after its record arrives."""
        tag = self.tag()
        placeholder = Expected(engine.ST_OK, opcode, seq=seq, arg=arg, tag=tag)
        job = {"kind": kind, "seq": seq, "length": arg}
        return self.post(ring, descriptor(opcode, tag=tag, seq=seq, arg=arg, addrs=(base, 0, 0, 0)), placeholder, job)

    async def commit(self, ring=0):
        submission = self.post_commit(ring)
        await self.doorbell(ring)
        await self.collect(ring, 1)
        await self.expect_reg(REG_EPOCH, self.model.epoch, "epoch after COMMIT")
        return submission

    def post_open(self, seq, length, ring=0, history=None):
        base = self.bt_base(seq)
        current = self.model.sequences.get(seq)
        if current is None or not current.open:
            self.memory.write(base, bytes(BT_SEQ_STRIDE))
            self.forget_pages(seq)
        expected = self.model.open(seq, base, length)
        tag = self.tag()
        expected.tag = tag
        job = {"kind": "open", "seq": seq, "length": length, "history": history}
        return self.post(ring, descriptor(engine.OP_OPEN, tag=tag, seq=seq, arg=length, addrs=(base, 0, 0, 0)), expected, job)

    def forget_pages(self, seq):
        """Drop the page IDs confirmed for an earlier opening of a sequence number that opens again.

        A stale confirmation would stop the model's predictions for the new
        tables from being swapped with the engine's choice of the same page.
        """
        for name in [name for name in self.confirmed if name[0] == seq]:
            del self.confirmed[name]

    def post_close(self, seq, ring=0):
        self.shared.discard(seq)
        expected = self.model.close(seq)
        tag = self.tag()
        expected.tag = tag
        return self.post(ring, descriptor(engine.OP_CLOSE, tag=tag, seq=seq), expected, {"kind": "close", "seq": seq})

    def post_job(self, seq, pos, heads=1, layer=0, kv_head=0, ring=0, out=None, queries=None, key=None, value=None):
        """Make queries and the new K and V, post the job and predict its outcome."""
        tag = self.tag()
        if queries is None:
            queries = self.rng.standard_normal((heads, numerics.HEAD_DIM))
        queries = numerics.to_bf16(queries).astype(np.float64)
        if key is None:
            key = self.rng.standard_normal(numerics.HEAD_DIM)
        if value is None:
            value = self.rng.standard_normal(numerics.HEAD_DIM)
        key = numerics.to_bf16(key).astype(np.float64)
        value = numerics.to_bf16(value).astype(np.float64)
        q_address = self.buffer(max(heads, 1) * 256)
        k_address = self.buffer(256)
        v_address = self.buffer(256)
        out_bytes = max(heads, 1) * 256
        if out is None:
            out = self.buffer(out_bytes + 2 * GUARD_BYTES) + GUARD_BYTES
            self.memory.write(out - GUARD_BYTES, bytes([GUARD_FILL]) * GUARD_BYTES)
            self.memory.write(out + out_bytes, bytes([GUARD_FILL]) * GUARD_BYTES)
        self.memory.write(q_address, numerics.bf16_bytes(queries))
        self.memory.write(k_address, numerics.bf16_bytes(key))
        self.memory.write(v_address, numerics.bf16_bytes(value))
        self.memory.write(out, bytes([OUTPUT_FILL]) * out_bytes)
        self.memory.allow_writes("sys", out, out + out_bytes)
        self.memory.allow_id("sys", "write", 1, out, out + out_bytes)
        self.memory.allow_id("sys", "read", 3, q_address, q_address + heads * 256)
        self.memory.allow_id("sys", "read", 2, k_address, k_address + 256)
        self.memory.allow_id("sys", "read", 2, v_address, v_address + 256)
        expected = self.model.job(seq, layer, kv_head, pos, heads, tag, key, value)
        job = {
            "kind": "job",
            "seq": seq,
            "layer": layer,
            "kv_head": kv_head,
            "pos": pos,
            "heads": heads,
            "queries": queries,
            "key": key,
            "value": value,
            "out": out,
            "out_bytes": out_bytes,
            "q_address": q_address,
            "rows": fp8.row_format(self.model, layer, kv_head) if expected.status == engine.ST_OK else None,
            "layer_config": self.model.layers.get(layer),
        }
        if expected.status == engine.ST_OK:
            job["reference"], job["max_v"] = self.model.job_output(seq, layer, kv_head, pos, queries)
            # Note the tail page while it is known, for a check made after the sequence has closed
            if self.model.layers[layer].kind == 1:
                local_host.note_job(self, job)
            elif pos % engine.TOKENS_PER_PAGE:
                job["page"] = self.model.sequences[seq].tables[(layer, kv_head)].pages[pos // engine.TOKENS_PER_PAGE]
        desc = descriptor(
            engine.OP_JOB,
            tag=tag,
            seq=seq,
            arg=pos,
            heads=heads,
            layer=layer,
            kv_head=kv_head,
            addrs=(q_address, k_address, v_address, out),
        )
        return self.post(ring, desc, expected, job)

    def post_chunk(self, seq, pos, chunk, heads=1, layer=0, kv_head=0, ring=0, queries=None, keys=None, values=None,
                   shared=None, chunk_field=None, check_stored=True):
        """Post a job of C tokens at pos and predict it on the model.

        queries are C*H rows (row j = i*H + h), keys and values C rows, each
        drawn at random when not given and rounded to BF16. chunk_field is
        what descriptor bytes 48 and 49 hold (C when not given). With
        check_stored the record check also compares the whole table and
        every stored row of it with the model, so a test that posts several
        chunks of one table before collecting them turns it off.
        """
        tag = self.tag()
        length = chunk_model.chunk_length(chunk)
        rows = length * max(heads, 1)
        if queries is None:
            queries = self.rng.standard_normal((rows, numerics.HEAD_DIM))
        if keys is None:
            keys = self.rng.standard_normal((length, numerics.HEAD_DIM))
        if values is None:
            values = self.rng.standard_normal((length, numerics.HEAD_DIM))
        queries = numerics.to_bf16(queries).astype(np.float64).reshape(rows, numerics.HEAD_DIM)
        keys = numerics.to_bf16(keys).astype(np.float64).reshape(length, numerics.HEAD_DIM)
        values = numerics.to_bf16(values).astype(np.float64).reshape(length, numerics.HEAD_DIM)

        # Queries, new K and V, and the output between its guards
        q_address = self.buffer(rows * ROW_BYTES)
        k_address = self.buffer(length * ROW_BYTES)
        v_address = self.buffer(length * ROW_BYTES)
        out_bytes = rows * ROW_BYTES
        out = self.buffer(out_bytes + 2 * GUARD_BYTES) + GUARD_BYTES
        self.memory.write(out - GUARD_BYTES, bytes([GUARD_FILL]) * GUARD_BYTES)
        self.memory.write(out + out_bytes, bytes([GUARD_FILL]) * GUARD_BYTES)
        self.memory.write(q_address, numerics.bf16_bytes(queries))
        self.memory.write(k_address, numerics.bf16_bytes(keys))
        self.memory.write(v_address, numerics.bf16_bytes(values))
        self.memory.write(out, bytes([OUTPUT_FILL]) * out_bytes)
        self.memory.allow_writes("sys", out, out + out_bytes)
        self.memory.allow_id("sys", "write", 1, out, out + out_bytes)
        self.memory.allow_id("sys", "read", 3, q_address, q_address + rows * ROW_BYTES)
        self.memory.allow_id("sys", "read", 2, k_address, k_address + length * ROW_BYTES)
        self.memory.allow_id("sys", "read", 2, v_address, v_address + length * ROW_BYTES)

        if shared is None:
            shared = seq in self.shared
        result = self.model.chunk(seq, layer, kv_head, pos, chunk, heads, tag, keys, values, queries, shared)
        expected = result.expected
        job = {
            "kind": "chunk",
            "seq": seq,
            "layer": layer,
            "kv_head": kv_head,
            "pos": pos,
            "chunk": length,
            "heads": heads,
            "queries": queries,
            "keys": keys,
            "values": values,
            "out": out,
            "out_bytes": out_bytes,
            "q_address": q_address,
            "k_address": k_address,
            "v_address": v_address,
            "layer_config": self.model.layers.get(layer),
            "result": result,
            "check_stored": check_stored and expected.status == engine.ST_OK,
        }
        if expected.status == engine.ST_OK:
            job["reference"] = result.reference
            job["max_v"] = result.max_v
        if result.copy is not None:
            job["copy_source"] = result.copy[0]
        field_value = length if chunk_field is None else chunk_field
        desc = descriptor(
            engine.OP_JOB,
            tag=tag,
            seq=seq,
            arg=pos,
            heads=heads,
            layer=layer,
            kv_head=kv_head,
            addrs=(q_address, k_address, v_address, out),
            chunk=field_value,
        )
        self.log.info(
            "post chunk tag %d: seq %d table (%d, %d) t=%d C=%d H=%d, %d passes, expected %s read %s new %s freed %s",
            tag, seq, layer, kv_head, pos, length, heads, len(result.passes), engine.status_name(expected.status),
            expected.pages_read, expected.pages_new, expected.pages_freed,
        )
        return self.post(ring, desc, expected, job)

    def expect_chunk_failure(self, submission, status, lost=()):
        """Turn a posted chunk into one that fails after its block-table stage (see chunk.fail)."""
        job = submission.job
        chunk_model.fail(self.model, job["result"], job["seq"], job["layer"], job["kv_head"], job["pos"], job["chunk"],
                         status, lost)
        job.pop("reference", None)
        job["check_stored"] = False
        submission.expected = job["result"].expected

    def check_chunk(self, submission):
        """Output rows of a chunk against the model, its guards, and its table and rows when asked."""
        job = submission.job
        expected = submission.expected
        out, out_bytes, heads = job["out"], job["out_bytes"], job["heads"]
        name = f"chunk tag {submission.tag} seq {job['seq']} t {job['pos']} C {job['chunk']} H {heads}"
        guard = bytes([GUARD_FILL]) * GUARD_BYTES
        data = self.memory.read(out - GUARD_BYTES, out_bytes + 2 * GUARD_BYTES)
        assert data[:GUARD_BYTES] == guard, f"{name}: guard bytes before the output changed"
        assert data[-GUARD_BYTES:] == guard, f"{name}: guard bytes after the output changed"
        # A failed job's output is unspecified, but stays inside its rows
        if expected.status in (engine.ST_READ_ERR, engine.ST_WRITE_ERR, engine.ST_ABORTED):
            self.check_output_writes(name, out, out_bytes, None)
            return
        self.check_output_writes(name, out, out_bytes, expected.status == engine.ST_OK)
        if expected.status != engine.ST_OK:
            assert data[GUARD_BYTES:-GUARD_BYTES] == bytes([OUTPUT_FILL]) * out_bytes, f"{name}: output written on error"
            return
        got = numerics.bf16_from_bytes(data[GUARD_BYTES:-GUARD_BYTES]).reshape(-1, numerics.HEAD_DIM)
        worst = 0.0
        for offset in range(job["chunk"]):
            rows = slice(offset * heads, (offset + 1) * heads)
            error = self.accuracy.add(f"{name} token {offset}", got[rows], job["reference"][rows], job["max_v"][offset])
            worst = max(worst, error)
        assert worst <= numerics.Accuracy.WORST_LIMIT, f"{name}: output off by {worst:.1f} ulp, worst {self.accuracy.worst_where}"
        self.log.info("%s: %d output rows within %.2f ulp", name, job["chunk"] * heads, worst)
        sequence = self.model.sequences.get(job["seq"])
        if job.get("check_stored") and sequence is not None and sequence.open:
            self.check_stored(job["seq"], (job["layer"], job["kv_head"]), name)

    def check_stored(self, seq, key, when=""):
        """The table in memory and every row the model holds in its mapped pages, value for value.

        Page IDs are learnt from the table. Rows are compared as stored:
        BF16 or E4M3 bytes decoded, NaN matching NaN and the sign of zero kept.
        Returns the number of rows compared.
        """
        table = self.model.sequences[seq].tables[key]
        where = f"{when + ': ' if when else ''}seq {seq} table {key}"
        if hasattr(table, "sinks"):
            local_host.check_table(self, seq, key, when)
        else:
            for lpage in sorted(table.pages):
                self.bind_entry(seq, key, lpage)
            for lpage in range(self.model.table_entries):
                if lpage not in table.pages:
                    entry = self.read_entry(seq, key, lpage)
                    assert not entry >> 31, f"{where}: entry {lpage} is valid (0x{entry:08x}) but maps no page in the model"
        rows = fp8.row_format(self.model, *key)
        compared = 0
        for pos in sorted(table.keys):
            lpage = pos // engine.TOKENS_PER_PAGE
            if hasattr(table, "sinks") and pos < table.sink_count:
                page = table.sinks.get(lpage)
            else:
                page = table.pages.get(lpage)
            if page is None:
                continue
            base = self.page_address(page)
            row = pos % engine.TOKENS_PER_PAGE
            for address, want, what in (
                (rows.k_address(base, row), table.keys[pos], "K"),
                (rows.v_address(base, row), table.values[pos], "V"),
            ):
                raw = self.memory.read(address, rows.row_bytes)
                seen = fp8.decode(np.frombuffer(raw, dtype=np.uint8)) if rows.fmt else numerics.bf16_from_bytes(raw)
                same = np.array_equal(seen, want, equal_nan=True) and np.array_equal(np.signbit(seen), np.signbit(want))
                if not same:
                    bad = int(np.argmax(~((seen == want) | (np.isnan(seen) & np.isnan(want)))))
                    raise AssertionError(
                        f"{where}: {what} row of t={pos} in page {page} row {row} differs at element {bad}: "
                        f"{seen[bad]!r} against {want[bad]!r}"
                    )
            compared += 1
        return compared

    def expect_failure(self, submission, status):
        """Turn a posted job into one that ends with a read or write error."""
        job = submission.job
        expected = self.model.fail_job(job["seq"], job["layer"], job["kv_head"], job["pos"], status)
        expected.tag = submission.tag
        submission.expected = expected
        job.pop("reference", None)

    def post_raw(self, opcode, seq=0, ring=0):
        tag = self.tag()
        expected = Expected(engine.ST_OK if opcode == engine.OP_NOP else engine.ST_BAD_OPCODE, opcode, seq=seq)
        expected.tag = tag
        expected.epoch = self.model.epoch
        return self.post(ring, descriptor(opcode, tag=tag, seq=seq), expected, {"kind": f"opcode {opcode}"})

    # FORK and shared pages
    def fork_status(self, parent, child):
        """Outcome of a FORK from the model's state, checked in the specified order."""
        model = self.model
        if parent > 255 or child > 255 or parent == child:
            return engine.ST_BAD_PARAM
        source = model.sequences.get(parent)
        target = model.sequences.get(child)
        if source is None or not source.open or (target is not None and target.open):
            return engine.ST_SEQ_STATE
        if source.faulted:
            return engine.ST_SEQ_FAULTED
        if model.local_committed + local.reservation(model) > local.local_capacity(model):
            return engine.ST_RETRY
        return engine.ST_OK

    def fork_in_model(self, parent, child, unreadable=()):
        """Mirror a FORK that passed its checks and return the references it adds.

        The child maps every page of the parent, headers as they are, and takes
        its own reservation. unreadable holds (key, entry) pairs of the parent
        whose read fails; each is left 0 in the child and adds no reference.
        """
        model = self.model
        source = model.sequences[parent]
        copy = Sequence(base=self.bt_base(child))
        added = 0
        for key, table in source.tables.items():
            if hasattr(table, "sinks"):
                copied = local.LocalTable(
                    pages=dict(table.pages), keys=dict(table.keys), values=dict(table.values), sinks=dict(table.sinks),
                    ring_len=table.ring_len, newest=table.newest, sink_count=table.sink_count, window=table.window,
                )
                named = [(lpage, copied.pages, lpage, local.ring_entry(lpage, table.ring_len)) for lpage in table.pages]
                named += [(("sink", index), copied.sinks, index, local.SINK_ENTRY + index) for index in table.sinks]
            else:
                copied = Table(pages=dict(table.pages), keys=dict(table.keys), values=dict(table.values))
                named = [(lpage, copied.pages, lpage, lpage) for lpage in table.pages]
            for name, store, index, entry in named:
                if (key, entry) in unreadable:
                    del store[index]
                    continue
                page = store[index]
                pool = model.global_pool if model.global_pool.owns(page) else model.local_pool
                pool.count[page] += 1
                self.confirmed[(child, key, name)] = page
                added += 1
            copy.tables[key] = copied
        if hasattr(source, "reserved"):
            copy.reserved = local.reservation(model)
            model.local_committed += copy.reserved
        copy.faulted = bool(unreadable)
        model.sequences[child] = copy
        self.shared.update((parent, child))
        return added

    def table_image(self, seq, key):
        """The words that the model expects in one block table in memory."""
        table = self.model.sequences[seq].tables[key]
        words = [0] * (1 << (self.bt_log2 - 2))

        def entry(lpage, page):
            return 1 << 31 | (lpage & local.LPAGE_MASK) << 17 | page

        if hasattr(table, "sinks"):
            words[local.HEADER_ENTRY] = local.header_word(table.ring_len, table.newest)
            for index, page in table.sinks.items():
                words[local.SINK_ENTRY + index] = entry(index, page)
            for lpage, page in table.pages.items():
                words[local.ring_entry(lpage, table.ring_len)] = entry(lpage, page)
        else:
            for lpage, page in table.pages.items():
                words[lpage] = entry(lpage, page)
        return words

    def predict_fork(self, submission, parent, child, unreadable=()):
        """Give a posted FORK its expected record and, when it opens the child, mirror it in the model.

        The parent's page IDs must be known (no job of it unchecked), because
        the child's tables are compared with them when the record is checked.
        """
        status = self.fork_status(parent, child)
        expected = Expected(status, engine.OP_FORK, seq=parent, epoch=self.model.epoch, tag=submission.tag)
        expected.pages_read, expected.pages_new, expected.pages_freed = 0, 0, 0
        if status == engine.ST_OK:
            self.forget_pages(child)
            expected.pages_new = self.fork_in_model(parent, child, unreadable)
            if unreadable:
                expected.status = engine.ST_READ_ERR
            submission.job["images"] = {key: self.table_image(child, key) for key in self.model.sequences[child].tables}
        submission.expected = expected
        submission.job.update({"kind": "fork", "seq": parent, "child": child})
        return expected

    def post_fork(self, parent, child, ring=0, clear=True, unreadable=()):
        """Post a FORK with its outcome predicted; the tables of a child that is not open are cleared first."""
        base = self.bt_base(child)
        if clear:
            self.memory.write(base, bytes(BT_SEQ_STRIDE))
        tag = self.tag()
        placeholder = Expected(engine.ST_OK, engine.OP_FORK, seq=parent, tag=tag)
        desc = descriptor(engine.OP_FORK, tag=tag, seq=parent, seq2=child, addrs=(base, 0, 0, 0))
        submission = self.post(ring, desc, placeholder, {"kind": "fork", "seq": parent, "child": child})
        self.predict_fork(submission, parent, child, unreadable)
        return submission

    def check_fork(self, submission, name):
        """The child's tables in memory against the parent's as the FORK found them."""
        child = submission.job["child"]
        for key, image in submission.job.get("images", {}).items():
            raw = self.memory.read(self.table_address(child, *key), 1 << self.bt_log2)
            seen = list(struct.unpack(f"<{len(raw) // 4}I", raw))
            wrong = [f"entry {index}: 0x{got:08x}, expected 0x{want:08x}" for index, (got, want) in enumerate(zip(seen, image)) if got != want]
            assert not wrong, f"{name}: child {child} table {key} differs from the parent's: {'; '.join(wrong[:4])}"
        self.log.info("%s: child %d has the parent's %d tables, %d references added", name, child, len(submission.job.get("images", {})), submission.record.pages_new)

    def page_references(self):
        """Tables that map each page, over every open sequence of the model."""
        references = {}
        for page in self.model.mapped_pages():
            references[page] = references.get(page, 0) + 1
        return references

    def check_references(self, when):
        """A page mapped by several tables holds one reference per table in the model."""
        model = self.model
        for page, tables in self.page_references().items():
            pool = model.global_pool if model.global_pool.owns(page) else model.local_pool
            count = pool.count.get(page)
            assert count is not None and count + 1 == tables, (
                f"{when}: page {page} is mapped by {tables} tables, the model counts {None if count is None else count + 1} references"
            )

    # Completion
    async def collect(self, ring, count, check=True):
        """Consume count records of a ring, each only after irq_ring has risen."""
        dut = self.env.dut
        size = 1 << self.ring_log2
        cq = CQ_AREA + ring * RING_AREA_STRIDE
        taken = []
        while len(taken) < count:
            while not int(dut.irq_ring.value) >> ring & 1:
                await dut.irq_ring.value_change
            irq_cycle = self.env.irq_rise.get(ring, cycle())
            irq_fresh = irq_cycle > self.head_written[ring]
            tail = await self.read_reg(ring_reg(ring, RING_CQ_TAIL))
            tail_cycle = cycle()
            pending = (tail - self.cq_head[ring]) & 0xFFFF
            assert 0 < pending <= size, f"ring {ring}: irq high with CQ_TAIL {tail} and head {self.cq_head[ring]}"
            first = irq_fresh
            while self.cq_head[ring] != tail:
                index = self.cq_head[ring]
                address = cq + REC_BYTES * (index % size)
                written = self.memory.record_writes.get(address)
                assert written is not None, f"ring {ring}: record {index} announced but never written"
                assert written[1] <= tail_cycle, (
                    f"ring {ring}: CQ_TAIL passed record {index} at cycle {tail_cycle} before its B at {written[1]}"
                )
                if first:
                    assert written[1] < irq_cycle, (
                        f"ring {ring}: irq rose at cycle {irq_cycle} before the B of record {index} at {written[1]}"
                    )
                first = False
                raw = self.memory.read(address, REC_BYTES)
                record = Record.decode(raw)
                assert raw[24:] == bytes(8), f"ring {ring}: record {index} reserved bytes not 0: {raw[24:].hex()}"
                assert record.flags >> 1 == 0, f"ring {ring}: record {index} flags 0x{record.flags:x}"
                phase = (index >> self.ring_log2) & 1
                assert record.flags & 1 == phase, f"ring {ring}: record {index} phase {record.flags & 1}, expected {phase}"
                assert record.ring == ring, f"record {index} names ring {record.ring}, expected {ring}"
                submission = self.outstanding.pop(record.tag, None)
                assert submission is not None, f"ring {ring}: record {index} has unknown tag {record.tag}: {record}"
                self.log.info(
                    "ring %d record %d: tag %d %s %s at cycle %d",
                    ring,
                    index,
                    record.tag,
                    submission.job.get("kind", "commit"),
                    engine.status_name(record.status),
                    written[1],
                )
                submission.record = record
                submission.record_cycle = written[0]
                submission.irq_cycle = irq_cycle
                if check:
                    await self.check(submission)
                taken.append(submission)
                self.done.append(submission)
                self.cq_head[ring] = (index + 1) & 0xFFFF
            await self.write_reg(ring_reg(ring, RING_CQ_HEAD), self.cq_head[ring])
            self.head_written[ring] = cycle()
            tail = await self.read_reg(ring_reg(ring, RING_CQ_TAIL))
            # A record of a submission still outstanding may land in the wait and raise the interrupt again
            owed = any(submission.ring == ring for submission in self.outstanding.values())
            if tail == self.cq_head[ring] and not owed:
                await ClockCycles(dut.clk_i, 4)
                irq_high = int(dut.irq_ring.value) >> ring & 1
                # A record that lands meanwhile raises the level again, so judge it only if CQ_TAIL stayed put
                if irq_high and await self.read_reg(ring_reg(ring, RING_CQ_TAIL)) == self.cq_head[ring]:
                    raise AssertionError(f"ring {ring}: irq still high with nothing pending")
        return taken

    async def check(self, submission):
        record = submission.record
        expected = submission.expected
        name = f"tag {submission.tag} ({submission.job.get('kind', 'commit')})"
        assert record.status == expected.status, (
            f"{name}: status {engine.status_name(record.status)}, expected {engine.status_name(expected.status)}"
        )
        assert record.opcode == expected.opcode, f"{name}: opcode {record.opcode}, expected {expected.opcode}"
        assert record.tag == submission.tag, f"{name}: tag {record.tag}"
        assert record.seq == expected.seq, f"{name}: seq {record.seq}, expected {expected.seq}"
        assert record.epoch == expected.epoch, f"{name}: epoch {record.epoch}, expected {expected.epoch}"
        assert record.arg == expected.arg, f"{name}: arg {record.arg}, expected {expected.arg}"
        # A job that fails after its block-table stage counts its pages as for ST_OK, but for pages_read
        if expected.status in (engine.ST_READ_ERR, engine.ST_WRITE_ERR) and expected.opcode == engine.OP_JOB:
            for field_name in ("pages_new", "pages_freed"):
                want = getattr(expected, field_name)
                if want is not None:
                    seen = getattr(record, field_name)
                    assert seen == want, f"{name}: {field_name} {seen}, expected {want}"
        # A chunk's output and pages say more about a fault than its page counts do
        if submission.job.get("kind") == "chunk":
            self.check_chunk(submission)
        if expected.status == engine.ST_OK:
            for field_name in ("pages_read", "pages_new", "pages_freed"):
                want = getattr(expected, field_name)
                if want is not None:
                    seen = getattr(record, field_name)
                    assert seen == want, f"{name}: {field_name} {seen}, expected {want}"
        if expected.status not in (engine.ST_OK, engine.ST_RETRY, engine.ST_ABORTED):
            status = await self.read_reg(REG_ERR_STATUS)
            assert status >> expected.status & 1, f"{name}: ERR_STATUS 0x{status:x} lacks bit {expected.status}"
            assert int(self.env.dut.irq_error.value) == 1, f"{name}: irq_error low after an enabled error"
            self.errors_seen += 1
            if self.errors_seen == 1:
                log0 = await self.read_reg(REG_ERR_LOG0)
                log1 = await self.read_reg(REG_ERR_LOG1)
                want = 1 << 31 | submission.ring << 24 | (record.seq & 0xFF) << 16 | record.opcode << 8 | record.status
                assert log0 == want, f"{name}: ERR_LOG0 0x{log0:08x}, expected 0x{want:08x}"
                assert log1 == submission.tag, f"{name}: ERR_LOG1 0x{log1:x}, expected the tag 0x{submission.tag:x}"
        counts = (record.pages_read, record.pages_new, record.pages_freed)
        if expected.opcode == engine.OP_FORK:
            # A FORK carries the references it added, also when it fails on a read of the parent's table
            added = expected.pages_new or 0
            assert counts == (0, added, 0), f"{name}: page counts {counts}, expected (0, {added}, 0)"
        elif expected.opcode not in (engine.OP_JOB, engine.OP_OPEN, engine.OP_CLOSE, engine.OP_ABORT):
            assert counts == (0, 0, 0), f"{name}: page counts {counts} on a record that carries none"
        kind = submission.job.get("kind")
        if kind == "open" and expected.status == engine.ST_OK:
            self.read_back_tables(submission.job["seq"], submission.job["length"], submission.job.get("history"))
        if kind == "close" and expected.status == engine.ST_OK:
            for layer in range(self.model.num_layers):
                for kv_head in range(self.model.layers[layer].kv_heads):
                    address = self.table_address(submission.job["seq"], layer, kv_head)
                    table = self.memory.read(address, 1 << self.bt_log2)
                    assert table == bytes(len(table)), f"{name}: table ({layer}, {kv_head}) not cleared by CLOSE"
        if kind == "fork" and expected.status in (engine.ST_OK, engine.ST_READ_ERR):
            self.check_fork(submission, name)
        if kind == "job":
            self.check_job(submission)
        cover.sample(record, submission.job)

    def read_entry(self, seq, key, lpage):
        address = self.table_address(seq, *key) + 4 * lpage
        return struct.unpack("<I", self.memory.read(address, 4))[0]

    def bind_entry(self, seq, key, lpage):
        entry = self.read_entry(seq, key, lpage)
        valid, lpage_low, page = entry >> 31, (entry >> 17) & 0x3FFF, entry & 0x1FFFF
        if not valid:
            address = self.table_address(seq, *key) + 4 * lpage
            writes = [
                f"{port} 0x{low:x}-0x{high:x} B at cycle {b_cycle}"
                for port, low, high, _, _, b_cycle, _ in self.memory.writes
                if low <= address < high
            ]
            pending = [f"0x{low:x}-0x{high:x}" for low, high in self.memory.pending_writes if low <= address < high]
            raise AssertionError(
                f"seq {seq} table {key} entry {lpage} is invalid (0x{entry:08x}) at cycle {cycle()}; "
                f"writes to it: {writes or 'none'}; still waiting for B: {pending or 'none'}"
            )
        assert lpage_low == lpage & 0x3FFF, f"seq {seq} table {key} entry {lpage} names logical page {lpage_low}"
        # After a POOL_RESIZE the model relabels page IDs across both pools instead
        if not getattr(self.model, "loose", False):
            self.swap_prediction(seq, key, lpage, page)
        self.model.bind_page(seq, key, lpage, page)
        self.confirmed[(seq, key, lpage)] = page
        return page

    def swap_prediction(self, seq, key, lpage, page):
        """Give the engine's page to this entry when another table only holds it by prediction.

        Allocations of jobs on different rings may be served in either order, so
        two predicted IDs can come back swapped. The other entry takes this
        entry's prediction and must match the engine when it is checked in turn.
        """
        table = self.model.sequences[seq].tables[key]
        predicted = table.pages[lpage]
        if predicted == page:
            return
        # Sink entries of local tables hold global pages too
        for other_name, other_store, other_index in local_host.stores(self.model):
            if other_store[other_index] != page or other_name == (seq, key, lpage):
                continue
            if self.confirmed.get(other_name) == page:
                return
            other_store[other_index] = predicted
            table.pages[lpage] = page
            self.log.info(
                "page %d went to seq %d table %s page %d ahead of %s; predictions swapped", page, seq, key, lpage, other_name,
            )
            return

    def read_back_tables(self, seq, length, history=None):
        """Learn the pages OPEN mapped, then write the prompt's K and V into them.

        history(rng, length) may supply the K and V rows; they are rounded to BF16.
        """
        sequence = self.model.sequences[seq]
        pages_each = -(-length // engine.TOKENS_PER_PAGE)
        for key in sequence.tables:
            if hasattr(sequence.tables[key], "sinks"):
                local_host.read_back_table(self, seq, key, length, history)
                continue
            for lpage in range(pages_each):
                self.bind_entry(seq, key, lpage)
            # A table that the prompt fills has no entry past it
            if pages_each < self.model.table_entries:
                entry = self.read_entry(seq, key, pages_each)
                assert not entry >> 31, f"seq {seq} table {key} entry {pages_each} valid past the prompt"
            if history is None:
                keys = self.rng.standard_normal((length, numerics.HEAD_DIM))
                values = self.rng.standard_normal((length, numerics.HEAD_DIM))
            else:
                keys, values = history(self.rng, length)
            rows = fp8.row_format(self.model, *key)
            for pos in range(length):
                page = sequence.tables[key].pages[pos // engine.TOKENS_PER_PAGE]
                row = pos % engine.TOKENS_PER_PAGE
                base = self.page_address(page)
                k_bytes, k_stored = rows.store(keys[pos], "k")
                v_bytes, v_stored = rows.store(values[pos], "v")
                self.memory.write(rows.k_address(base, row), k_bytes)
                self.memory.write(rows.v_address(base, row), v_bytes)
                self.model.fill_history(seq, key, pos, k_stored, v_stored)
        self.check_references(f"after the OPEN of seq {seq}")

    def check_job(self, submission):
        job = submission.job
        expected = submission.expected
        out, out_bytes = job["out"], job["out_bytes"]
        name = f"job tag {submission.tag} seq {job['seq']} t {job['pos']} heads {job['heads']}"
        guard = bytes([GUARD_FILL]) * GUARD_BYTES
        data = self.memory.read(out - GUARD_BYTES, out_bytes + 2 * GUARD_BYTES)
        if expected.status == engine.ST_WRITE_ERR:
            self.check_output_writes(name, out, out_bytes, None)
            return
        self.check_output_writes(name, out, out_bytes, expected.status == engine.ST_OK)
        if expected.status != engine.ST_OK:
            assert data[GUARD_BYTES:-GUARD_BYTES] == bytes([OUTPUT_FILL]) * out_bytes, f"{name}: output written on error"
            return
        if data[:GUARD_BYTES] != guard and job.get("guards", True):
            raise AssertionError(f"{name}: guard bytes before the output changed")
        if data[-GUARD_BYTES:] != guard and job.get("guards", True):
            raise AssertionError(f"{name}: guard bytes after the output changed")
        got = numerics.bf16_from_bytes(data[GUARD_BYTES:-GUARD_BYTES]).reshape(job["heads"], numerics.HEAD_DIM)
        worst = self.accuracy.add(name, got, job["reference"], job["max_v"])
        assert worst <= numerics.Accuracy.WORST_LIMIT, f"{name}: output off by {worst:.1f} ulp, worst {self.accuracy.worst_where}"

        # Appended row and its gate, unless the page may already serve another sequence
        if job.get("row_unchecked"):
            return
        key = (job["layer"], job["kv_head"])
        pos = job["pos"]
        lpage = pos // engine.TOKENS_PER_PAGE
        sequence = self.model.sequences.get(job["seq"])
        if job.get("local"):
            page = local_host.job_page(self, job)
            if page is None:
                return
        elif sequence is not None and sequence.open:
            page = self.bind_entry(job["seq"], key, lpage)
        else:
            page = job.get("page")
            assert page is not None, f"{name}: sequence closed before the check and the tail page is not known"
        row = pos % engine.TOKENS_PER_PAGE
        rows = job.get("rows") or fp8.RowFormat(0)
        row_bytes = rows.row_bytes
        k_row = rows.k_address(self.page_address(page), row)
        v_row = rows.v_address(self.page_address(page), row)
        for address, data, what in ((k_row, rows.store(job["key"], "k")[0], "K"), (v_row, rows.store(job["value"], "v")[0], "V")):
            seen = self.memory.read(address, row_bytes)
            assert seen == data, f"{name}: {what} row not appended as expected: {seen.hex()} against {data.hex()}"
        # A job held behind a control command cannot read before that command's record
        window_start = max(submission.doorbell_cycle, job.get("not_before", 0))
        for row_address, what in ((k_row, "K"), (v_row, "V")):
            b_cycle = None
            for port, low, high, aw_cycle, _, b_done, resp in self.memory.writes:
                if port.startswith("kv") and low <= row_address < high and aw_cycle >= submission.doorbell_cycle:
                    b_cycle, append_cycle = b_done, aw_cycle
            assert b_cycle is not None, f"{name}: no {what} append write seen"
            # The previous owner of a reused page may read it until the first append of its new use
            if expected.pages_new and what == "K":
                self.page_use[page] = append_cycle
            start = max(window_start, self.page_use.get(page, 0), self.use_start(job, page, rows, append_cycle))
            for ar_cycle, port, low, high in self.memory.ar_log:
                # The previous job may read an FP8 pair whose odd row is still dead, before this append starts
                dead_pair = rows.fmt and row % 2 and high == row_address + row_bytes and ar_cycle < append_cycle
                if dead_pair:
                    continue
                if start <= ar_cycle < b_cycle and low < row_address + row_bytes and row_address < high:
                    raise AssertionError(
                        f"{name}: {port} read 0x{low:x}-0x{high:x} at cycle {ar_cycle} covers the {what} row "
                        f"of token {pos} before its B at cycle {b_cycle}"
                    )

    def use_start(self, job, page, rows, append_cycle):
        """Cycle of the first append of the page's current use, or an earlier one when an OPEN started it.

        A chunk of the same table can map the page after this job's doorbell,
        and the page's previous owner may read it until then. The use starts
        with its first row, row 0 or the row of S in a ring page, whose last K
        write before this job's append is the first of the use (or its copy).
        """
        pos = job["pos"]
        config = self.model.layers[job["layer"]]
        first = pos - pos % engine.TOKENS_PER_PAGE
        if config.kind == 1 and pos >= config.sinks:
            first = max(first, config.sinks)
        address = rows.k_address(self.page_address(page), first % engine.TOKENS_PER_PAGE)
        starts = [
            aw for port, low, high, aw, *_ in self.memory.writes
            if port == "kv0" and low <= address < high and aw <= append_cycle
        ]
        return max(starts, default=0)

    def check_output_writes(self, name, out, out_bytes, expect_written):
        """Every byte of the output written exactly once, by writes inside it."""
        written = 0
        for port, low, high, *_ in self.memory.writes:
            if port != "sys" or high <= out or low >= out + out_bytes:
                continue
            assert out <= low and high <= out + out_bytes, (
                f"{name}: write 0x{low:x}-0x{high:x} crosses the output 0x{out:x}+{out_bytes}"
            )
            written += high - low
        if expect_written is None:
            return
        want = out_bytes if expect_written else 0
        assert written == want, f"{name}: {written} output bytes written, expected {want}"


async def finish(env, host, rings=(0,)):
    """End-of-test checks: idle engine, pool counters, conservation, accuracy, scoreboard."""
    await host.check_idle(rings)
    await host.check_pools("at the end")
    # A page shared by several tables counts once, with one reference per table
    host.check_references("at the end")
    mapped = list(host.page_references())
    in_global = [page for page in mapped if host.model.global_pool.owns(page)]
    assert len(in_global) + host.model.global_free == host.global_size, "global pages lost or duplicated in the model"
    assert len(mapped) - len(in_global) + host.model.local_free == host.local_size, "local pages lost or duplicated in the model"
    if host.accuracy.count:
        env.log.info(host.accuracy.summary())
        host.accuracy.check()
    env.scoreboard.check()
    cover.report(env.log)

