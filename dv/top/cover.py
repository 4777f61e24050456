"""Cover points of the top-level test plan."""

import atexit

from cocotb_coverage.coverage import CoverPoint, coverage_db

from model import engine

OPCODES = [engine.OP_JOB, engine.OP_OPEN, engine.OP_CLOSE, engine.OP_COMMIT]
STATUSES = [
    engine.ST_OK, engine.ST_RETRY, engine.ST_SEQ_NOT_OPEN, engine.ST_BAD_PARAM, engine.ST_BT_INVALID,
    engine.ST_READ_ERR, engine.ST_WRITE_ERR, engine.ST_CONFIG_INVALID, engine.ST_SEQ_FAULTED,
    engine.ST_SEQ_STATE, engine.ST_BAD_OPCODE,
]


def position_class(pos):
    if pos % 32 == 0:
        return "page start"
    if pos % 32 == 31:
        return "page end"
    return "mid page"


def pages_class(pages):
    if pages <= 1:
        return "one"
    if pages <= 4:
        return "two to four"
    if pages <= 16:
        return "five to sixteen"
    return "more"


@CoverPoint("top.record.opcode", xf=lambda rec, job: rec.opcode, bins=OPCODES)
@CoverPoint("top.record.status", xf=lambda rec, job: rec.status, bins=STATUSES)
@CoverPoint("top.record.ring", xf=lambda rec, job: rec.ring, bins=[0, 1, 2, 3])
def sample_record(rec, job):
    """Every record."""


@CoverPoint("top.job.heads", xf=lambda rec, job: job["heads"], bins=list(range(1, 17)))
@CoverPoint("top.job.position", xf=lambda rec, job: position_class(job["pos"]),
            bins=["page start", "page end", "mid page"])
@CoverPoint("top.job.pages", xf=lambda rec, job: pages_class(job["pos"] // 32 + 1),
            bins=["one", "two to four", "five to sixteen", "more"])
@CoverPoint("top.job.status", xf=lambda rec, job: rec.status,
            bins=[engine.ST_OK, engine.ST_RETRY, engine.ST_SEQ_NOT_OPEN, engine.ST_BAD_PARAM,
                  engine.ST_BT_INVALID, engine.ST_READ_ERR, engine.ST_WRITE_ERR, engine.ST_SEQ_FAULTED,
                  engine.ST_SEQ_STATE])
def sample_job(rec, job):
    """Every job record."""


@CoverPoint("top.resize.change", xf=lambda rec, job: job["change"],
            bins=["grow", "shrink", "window keeps R", "pool to local", "pool to global"])
@CoverPoint("top.resize.status", xf=lambda rec, job: rec.status, bins=[engine.ST_OK, engine.ST_RETRY])
def sample_resize(rec, job):
    """Every window COMMIT and POOL_RESIZE record."""


@CoverPoint("top.resize.job_side", xf=lambda rec, job: job["side"], bins=["old epoch", "new epoch"])
def sample_side(rec, job):
    """Every job that could run on either side of an epoch change."""


LAYER_CLASSES = [(kind, fmt) for kind in ("global", "local") for fmt in ("BF16", "FP8")]
WINDOW_CASES = ["t < S", "S <= t < S+W", "window start mid page", "window start on a page boundary"]

# Statuses that the specification's command sections give each control command
CONTROL_STATUSES = {
    "NOP": [engine.ST_OK],
    "OPEN": [engine.ST_OK, engine.ST_RETRY, engine.ST_BAD_PARAM, engine.ST_SEQ_STATE],
    "FORK": [engine.ST_OK, engine.ST_RETRY, engine.ST_BAD_PARAM, engine.ST_SEQ_STATE, engine.ST_SEQ_FAULTED,
             engine.ST_READ_ERR],
    "CLOSE": [engine.ST_OK, engine.ST_SEQ_STATE, engine.ST_READ_ERR],
    "ABORT": [engine.ST_OK, engine.ST_SEQ_STATE, engine.ST_READ_ERR],
    "POOL_RESIZE": [engine.ST_OK, engine.ST_RETRY],
    "COMMIT": [engine.ST_OK, engine.ST_RETRY, engine.ST_CONFIG_INVALID],
    "unknown": [engine.ST_BAD_OPCODE],
}
CONTROL_NAMES = {
    engine.OP_NOP: "NOP", engine.OP_OPEN: "OPEN", engine.OP_FORK: "FORK", engine.OP_CLOSE: "CLOSE",
    engine.OP_ABORT: "ABORT", engine.OP_POOL_RESIZE: "POOL_RESIZE", engine.OP_COMMIT: "COMMIT",
}
CONTROL_BINS = [(name, status) for name, statuses in CONTROL_STATUSES.items() for status in statuses]

EPOCH_CHANGES = ["configuration", "scale", "window grow", "window shrink", "window keeps R", "pool to local",
                 "pool to global"]

# Injected error responses by direction and target
ERROR_BINS = [("read", target) for target in ("descriptor", "block table", "new K or V", "query", "page",
                                              "copy source")] + \
             [("write", target) for target in ("block table", "record", "output", "append", "copy")]


def layer_class(config):
    return ("local" if config.kind else "global", "FP8" if config.fmt else "BF16")


def window_case(config, pos):
    """Where position t lies against the sinks and the window of a local layer."""
    if pos < config.sinks:
        return "t < S"
    if pos < config.sinks + config.window:
        return "S <= t < S+W"
    start = pos - config.window + 1
    return "window start on a page boundary" if start % engine.TOKENS_PER_PAGE == 0 else "window start mid page"


@CoverPoint("top.job.layer", xf=lambda rec, job: layer_class(job["layer_config"]), bins=LAYER_CLASSES)
def sample_layer(rec, job):
    """Every job record with ST_OK, by its layer's kind and format."""


@CoverPoint("top.local.window", xf=lambda rec, job: window_case(job["layer_config"], job["pos"]), bins=WINDOW_CASES)
def sample_window(rec, job):
    """Every local job record with ST_OK."""


@CoverPoint("top.control.status", xf=lambda rec: (CONTROL_NAMES.get(rec.opcode, "unknown"), rec.status),
            bins=CONTROL_BINS)
def sample_control(rec):
    """Every record of a command other than JOB."""


@CoverPoint("top.epoch.change", xf=lambda change: change, bins=EPOCH_CHANGES)
def sample_epoch_change(change):
    """Every epoch change that completed with ST_OK."""


@CoverPoint("top.cow.append", xf=lambda rec, job: job["shared_append"], bins=["copy", "in place"])
def sample_shared_append(rec, job):
    """Every job of a shared sequence into a partly filled page that completed with ST_OK."""


def chunk_class(length):
    if length in (1, 2, 31, 32, 33, 64, 256):
        return str(length)
    return "other"


CHUNK_BINS = ["1", "2", "31", "32", "33", "64", "256", "other"]


@CoverPoint("top.chunk.length", xf=lambda rec, job: chunk_class(job["chunk"]), bins=CHUNK_BINS)
@CoverPoint("top.chunk.heads", xf=lambda rec, job: job["heads"], bins=[1, 3, 4, 8, 9, 16])
@CoverPoint("top.chunk.layer", xf=lambda rec, job: layer_class(job["layer_config"]), bins=LAYER_CLASSES)
@CoverPoint("top.chunk.start", xf=lambda rec, job: position_class(job["pos"]) if job["pos"] else "t = 0",
            bins=["t = 0", "page start", "page end", "mid page"])
def sample_chunk(rec, job):
    """Every chunk record with ST_OK."""


@CoverPoint("top.late_page", xf=lambda fmt, above: ("FP8" if fmt else "BF16", "above" if above else "below"),
            bins=[(fmt, side) for fmt in ("BF16", "FP8") for side in ("above", "below")])
def sample_late_page(fmt, above):
    """A page that landed last with scores at least 2^7 above or below the running maximum."""


@CoverPoint("top.abort.in_flight", xf=lambda status: "cancelled" if status == engine.ST_ABORTED else "completed",
            bins=["cancelled", "completed"])
def sample_abort_in_flight(status):
    """Every job in flight at an ABORT, by how it ended."""


@CoverPoint("top.remap.other_layers", xf=lambda count: count > 0, bins=[True])
def sample_remap_other_layers(count):
    """Jobs of other layers that ran while REMAP_BUSY was set."""


@CoverPoint("top.error.injected", xf=lambda direction, target: (direction, target), bins=ERROR_BINS)
def sample_error(direction, target):
    """Every burst that an injected error range answered with SLVERR."""


def epoch_change(model):
    """The kind of change that a COMMIT of the model's shadow makes, taken before the COMMIT."""
    from model import resize

    def shape(table, count):
        return [(table[i].kind, table[i].fmt, table[i].kv_heads, table[i].sinks) for i in range(count)]

    if model.shadow_num_layers != model.num_layers or \
            shape(model.shadow, model.shadow_num_layers) != shape(model.layers, model.num_layers):
        return "configuration"
    changes = resize.window_changes(model)
    if changes:
        if any(new > old for old, new in changes.values()):
            return "window grow"
        if any(new < old for old, new in changes.values()):
            return "window shrink"
        return "window keeps R"
    scales = model.shadow_scales != model.scales or any(
        model.shadow[i].sm_scale != model.layers[i].sm_scale for i in range(model.num_layers))
    return "scale" if scales else "none"


def sample(record, job):
    sample_record(record, job)
    if record.opcode == engine.OP_JOB and "heads" in job and "pos" in job:
        sample_job(record, job)
    if record.opcode != engine.OP_JOB:
        sample_control(record)
    ok = record.status == engine.ST_OK
    if ok and record.opcode == engine.OP_JOB and job.get("layer_config") is not None:
        sample_layer(record, job)
        if job["layer_config"].kind == 1:
            sample_window(record, job)
    if ok and job.get("kind") == "chunk":
        sample_chunk(record, job)
    if ok and "shared_append" in job:
        sample_shared_append(record, job)
    if ok and record.opcode == engine.OP_COMMIT and job.get("epoch_change") not in (None, "none"):
        sample_epoch_change(job["epoch_change"])
    if ok and record.opcode == engine.OP_POOL_RESIZE:
        sample_epoch_change("pool to local" if record.arg >> 31 & 1 else "pool to global")
    if "change" in job:
        sample_resize(record, job)
    if "side" in job:
        sample_side(record, job)


def export(path="coverage.xml"):
    coverage_db.export_to_xml(filename=path)


def report(log, path="coverage.xml"):
    """Log every cover point and write the database next to the results."""
    coverage_db.report_coverage(log.info, bins=True)
    export(path)


# Write the database once more when the simulator ends, so that samples taken
# after the last test's report are kept too
atexit.register(export)
