"""Cover points of the top-level test plan, sampled on every checked record."""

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


def sample(record, job):
    sample_record(record, job)
    if record.opcode == engine.OP_JOB and "heads" in job and "pos" in job:
        sample_job(record, job)
    if "change" in job:
        sample_resize(record, job)
    if "side" in job:
        sample_side(record, job)


def report(log, path="coverage.xml"):
    """Log every cover point and write the database next to the results."""
    coverage_db.report_coverage(log.info, bins=True)
    coverage_db.export_to_xml(filename=path)
