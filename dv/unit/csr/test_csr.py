"""Unit tests of the register unit at its reduced layout configuration."""

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

# CFG_LAYOUT_CSR of the package
LAYERS = 16
HEADS = 8
MAX_CHUNK = 256

CLOCK_NS = 10
WAIT_CYCLES = 500

REG_NUM_LAYERS = 0x020
REG_EPOCH = 0x010
REG_ID = 0x000
REG_MAX_CHUNK = 0x038
ID_VALUE = 0x41524E42

OP_COMMIT = 0x07
ST_OK = 0x00
ST_CONFIG_INVALID = 0x08

FMT_FP8 = 1


def layer_addr(layer, offset=0):
    return 0x1000 + 0x10 * layer + offset


def scale_addr(layer, head, upper=False):
    return 0x2000 + 8 * (16 * layer + head) + (4 if upper else 0)


def layer_cfg_word(kv_heads, fmt=FMT_FP8, kind=0, sinks=0):
    return kind | (fmt << 1) | (kv_heads << 4) | (sinks << 16)


def expect(cond, text):
    if not cond:
        raise AssertionError(text)


class Csr:
    def __init__(self, dut):
        self.dut = dut

    async def start(self):
        dut = self.dut
        for name in (
            "aw_valid_i", "aw_addr_i", "w_valid_i", "w_data_i", "w_strb_i", "b_ready_i",
            "ar_valid_i", "ar_addr_i", "r_ready_i", "commit_req_valid_i", "commit_opcode_i",
            "commit_any_open_i", "commit_go_valid_i", "commit_go_flip_i", "snap_req_valid_i",
            "snap_layer_i", "snap_head_i", "lcfg_req_valid_i", "lcfg_layer_i",
        ):
            getattr(dut, name).value = 0
        dut.rst_ni.value = 0
        cocotb.start_soon(Clock(dut.clk_i, CLOCK_NS, unit="ns", impl="gpi").start())
        for _ in range(5):
            await RisingEdge(dut.clk_i)
        await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        for _ in range(3):
            await RisingEdge(dut.clk_i)
        await FallingEdge(dut.clk_i)

    async def wait_for(self, name, text):
        """Wait until an output is high, within the cycle limit; returns in the read-only phase."""
        for _ in range(WAIT_CYCLES):
            await ReadOnly()
            if int(getattr(self.dut, name).value):
                return
            await FallingEdge(self.dut.clk_i)
        raise AssertionError(f"{text}: {name} stayed low for {WAIT_CYCLES} cycles")

    async def write(self, addr, data, strb=0xF):
        dut = self.dut
        dut.aw_valid_i.value = 1
        dut.aw_addr_i.value = addr
        dut.w_valid_i.value = 1
        dut.w_data_i.value = data
        dut.w_strb_i.value = strb
        dut.b_ready_i.value = 1
        aw_done = w_done = False
        for _ in range(WAIT_CYCLES):
            await ReadOnly()
            aw_take = int(dut.aw_valid_i.value) and int(dut.aw_ready_o.value)
            w_take = int(dut.w_valid_i.value) and int(dut.w_ready_o.value)
            await FallingEdge(dut.clk_i)
            if aw_take:
                aw_done = True
                dut.aw_valid_i.value = 0
            if w_take:
                w_done = True
                dut.w_valid_i.value = 0
            if aw_done and w_done:
                break
        expect(aw_done and w_done, f"write 0x{addr:04x} not accepted")
        await self.wait_for("b_valid_o", f"write 0x{addr:04x}")
        expect(int(dut.b_resp_o.value) == 0, f"write 0x{addr:04x} did not respond OKAY")
        await FallingEdge(dut.clk_i)
        dut.b_ready_i.value = 0

    async def read(self, addr):
        dut = self.dut
        dut.ar_valid_i.value = 1
        dut.ar_addr_i.value = addr
        dut.r_ready_i.value = 1
        await self.wait_for("ar_ready_o", f"read 0x{addr:04x}")
        await FallingEdge(dut.clk_i)
        dut.ar_valid_i.value = 0
        await self.wait_for("r_valid_o", f"read 0x{addr:04x}")
        data = int(dut.r_data_o.value)
        expect(int(dut.r_resp_o.value) == 0, f"read 0x{addr:04x} did not respond OKAY")
        await FallingEdge(dut.clk_i)
        dut.r_ready_i.value = 0
        return data

    async def commit(self):
        """One COMMIT through the handshake; returns its status and epoch."""
        dut = self.dut
        dut.commit_opcode_i.value = OP_COMMIT
        dut.commit_any_open_i.value = 0
        dut.commit_req_valid_i.value = 1
        await self.wait_for("commit_req_ready_o", "commit")
        await FallingEdge(dut.clk_i)
        dut.commit_req_valid_i.value = 0
        await self.wait_for("commit_rsp_valid_o", "commit response")
        status = int(dut.commit_status_o.value)
        epoch = int(dut.commit_epoch_o.value)
        expect(int(dut.commit_hold_o.value) == 0, "commit of global layers was held")
        await FallingEdge(dut.clk_i)
        return status, epoch

    async def snapshot(self, layer, head):
        dut = self.dut
        dut.snap_layer_i.value = layer
        dut.snap_head_i.value = head
        dut.snap_req_valid_i.value = 1
        await self.wait_for("snap_req_ready_o", "snapshot")
        await FallingEdge(dut.clk_i)
        dut.snap_req_valid_i.value = 0
        await self.wait_for("snap_rsp_valid_o", "snapshot response")
        result = {
            "layer_ok": int(dut.snap_layer_ok_o.value),
            "head_ok": int(dut.snap_head_ok_o.value),
            "kv_heads": int(dut.snap_kv_heads_o.value),
            "sm_scale": int(dut.snap_sm_scale_o.value),
            # The scale table is not reset, so an entry never written reads X
            "k_scale": str(dut.snap_k_scale_o.value),
        }
        await FallingEdge(dut.clk_i)
        return result

    async def layer_lookup(self, layer):
        dut = self.dut
        dut.lcfg_layer_i.value = layer
        dut.lcfg_req_valid_i.value = 1
        await self.wait_for("lcfg_req_ready_o", "layer look-up")
        await FallingEdge(dut.clk_i)
        dut.lcfg_req_valid_i.value = 0
        await self.wait_for("lcfg_rsp_valid_o", "layer look-up response")
        result = (int(dut.lcfg_kv_heads_o.value), int(dut.lcfg_sm_scale_o.value))
        await FallingEdge(dut.clk_i)
        return result


async def setup(dut):
    csr = Csr(dut)
    await csr.start()
    expect(await csr.read(REG_ID) == ID_VALUE, "ID does not read ARNB")
    dut._log.info("reset done, ID reads back")
    return csr


@cocotb.test()
async def test_layers_past_table(dut):
    """Layer entries at or past MAX_LAYERS read 0 and leave the entries they would alias alone."""
    csr = await setup(dut)
    for layer in (0, 5, LAYERS - 1):
        await csr.write(layer_addr(layer, 8), 0x1000 + layer)
    for layer in (LAYERS, LAYERS + 5, 2 * LAYERS - 1, 63):
        await csr.write(layer_addr(layer, 8), 0xDEAD_0000 + layer)
        await csr.write(layer_addr(layer, 0), layer_cfg_word(3))
        await csr.write(layer_addr(layer, 4), 0x40)
    dut._log.info("wrote sm_scale, cfg and window past the table")
    for layer in (LAYERS, LAYERS + 5, 2 * LAYERS - 1, 63):
        for offset in (0, 4, 8):
            value = await csr.read(layer_addr(layer, offset))
            expect(value == 0, f"layer {layer} +{offset} reads 0x{value:08x}, not 0")
    for layer in (0, 5, LAYERS - 1):
        value = await csr.read(layer_addr(layer, 8))
        expect(value == 0x1000 + layer, f"layer {layer} sm_scale reads 0x{value:08x}")
        value = await csr.read(layer_addr(layer, 0))
        expect(value == 0, f"layer {layer} cfg reads 0x{value:08x} after writes past the table")
    dut._log.info("layers past the table read 0, layers in it kept their values")


@cocotb.test()
async def test_scales_past_table(dut):
    """Scale entries of layers past MAX_LAYERS or heads past MAX_KV_HEADS read 0."""
    csr = await setup(dut)
    inside = [(2, 3), (0, 0), (LAYERS - 1, HEADS - 1)]
    outside = [(2, 3 + HEADS), (2 + LAYERS, 3), (63, 15), (LAYERS - 1, HEADS)]
    for index, (layer, head) in enumerate(inside):
        await csr.write(scale_addr(layer, head), 0x3F80_0000 + index)
        await csr.write(scale_addr(layer, head, upper=True), 0x4000_0000 + index)
    for layer, head in outside:
        await csr.write(scale_addr(layer, head), 0xBAD0_0000)
        await csr.write(scale_addr(layer, head, upper=True), 0xBAD1_0000)
    dut._log.info("wrote scale pairs inside and outside the table")
    for layer, head in outside:
        for upper in (False, True):
            value = await csr.read(scale_addr(layer, head, upper))
            expect(value == 0, f"scale {layer}/{head} upper={upper} reads 0x{value:08x}, not 0")
    for index, (layer, head) in enumerate(inside):
        value = await csr.read(scale_addr(layer, head))
        expect(value == 0x3F80_0000 + index, f"K_SCALE {layer}/{head} reads 0x{value:08x}")
        value = await csr.read(scale_addr(layer, head, upper=True))
        expect(value == 0x4000_0000 + index, f"V_SCALE {layer}/{head} reads 0x{value:08x}")
    dut._log.info("scales past the table read 0, scales in it kept their values")


@cocotb.test()
async def test_num_layers_limit(dut):
    """COMMIT refuses NUM_LAYERS above MAX_LAYERS and KV_HEADS above MAX_KV_HEADS."""
    csr = await setup(dut)
    for layer in range(LAYERS):
        await csr.write(layer_addr(layer, 0), layer_cfg_word(2))
        await csr.write(layer_addr(layer, 8), 0x3E00_0000 + layer)
    for layer in range(LAYERS):
        for head in range(2):
            await csr.write(scale_addr(layer, head), 0x3F00_0000 + 16 * layer + head)

    await csr.write(REG_NUM_LAYERS, LAYERS + 1)
    value = await csr.read(REG_NUM_LAYERS)
    expect(value == LAYERS + 1, f"NUM_LAYERS reads {value}, not the {LAYERS + 1} written")
    status, epoch = await csr.commit()
    expect(status == ST_CONFIG_INVALID, f"NUM_LAYERS {LAYERS + 1} committed with status {status}")
    expect(epoch == 0 and int(dut.epoch_o.value) == 0, "a refused COMMIT changed the epoch")
    expect(int(dut.num_layers_o.value) == 0, "a refused COMMIT changed the active layer count")
    dut._log.info("NUM_LAYERS %d refused", LAYERS + 1)

    await csr.write(REG_NUM_LAYERS, LAYERS)
    await csr.write(layer_addr(0, 0), layer_cfg_word(HEADS + 1))
    status, epoch = await csr.commit()
    expect(status == ST_CONFIG_INVALID, f"KV_HEADS {HEADS + 1} committed with status {status}")
    dut._log.info("KV_HEADS %d refused", HEADS + 1)

    await csr.write(layer_addr(0, 0), layer_cfg_word(HEADS))
    status, epoch = await csr.commit()
    expect(status == ST_OK and epoch == 1, f"valid COMMIT gave status {status}, epoch {epoch}")
    expect(int(dut.num_layers_o.value) == LAYERS, "active layer count is not MAX_LAYERS")
    value = await csr.read(REG_EPOCH)
    expect(value == 1, f"EPOCH reads {value} after the first flip")
    dut._log.info("NUM_LAYERS %d committed at epoch 1", LAYERS)

    # Every layer is global, so a sequence needs one page per KV head of every layer
    await csr.wait_for("seq_need_valid_o", "sequence need")
    need = int(dut.seq_need_global_heads_o.value)
    await FallingEdge(dut.clk_i)
    expect(need == HEADS + 2 * (LAYERS - 1), f"global heads summed to {need}")
    dut._log.info("need sum over %d layers: %d global heads", LAYERS, need)

    snap = await csr.snapshot(LAYERS - 1, 1)
    expect(snap["layer_ok"] == 1 and snap["head_ok"] == 1, f"last layer snapshot {snap}")
    expect(snap["kv_heads"] == 2, f"last layer snapshot {snap}")
    expect(snap["sm_scale"] == 0x3E00_0000 + LAYERS - 1, f"last layer snapshot {snap}")
    expect(int(snap["k_scale"], 2) == 0x3F00_0000 + 16 * (LAYERS - 1) + 1, f"last layer {snap}")
    snap = await csr.snapshot(LAYERS - 1, 2)
    expect(snap["layer_ok"] == 1 and snap["head_ok"] == 0, f"head past KV_HEADS {snap}")
    snap = await csr.snapshot(LAYERS + 1, 0)
    expect(snap["layer_ok"] == 0 and snap["head_ok"] == 0, f"layer past the table {snap}")
    expect(snap["kv_heads"] == 0 and snap["sm_scale"] == 0, f"layer past the table {snap}")
    dut._log.info("snapshots inside and past the table checked")

    kv_heads, sm_scale = await csr.layer_lookup(3)
    expect(kv_heads == 2 and sm_scale == 0x3E00_0003, f"look-up of layer 3: {kv_heads}, {sm_scale:x}")
    kv_heads, sm_scale = await csr.layer_lookup(LAYERS + 3)
    expect(kv_heads == 0 and sm_scale == 0, f"look-up past the table: {kv_heads}, {sm_scale:x}")
    dut._log.info("layer look-ups inside and past the table checked")


@cocotb.test()
async def test_max_chunk(dut):
    """MAX_CHUNK reads the configured chunk limit and ignores writes."""
    csr = await setup(dut)
    value = await csr.read(REG_MAX_CHUNK)
    expect(value == MAX_CHUNK, f"MAX_CHUNK reads {value}, not {MAX_CHUNK}")
    dut._log.info("MAX_CHUNK reads %d", value)
    await csr.write(REG_MAX_CHUNK, 0x0000_0011)
    value = await csr.read(REG_MAX_CHUNK)
    expect(value == MAX_CHUNK, f"MAX_CHUNK reads {value} after a write of 17")
    value = await csr.read(REG_EPOCH)
    expect(value == 0, f"EPOCH reads {value} after a write to MAX_CHUNK")
    dut._log.info("MAX_CHUNK kept its value through a write")
