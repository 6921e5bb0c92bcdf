# ---------------------------------------------------------------------------
# bp_setup.py : chosen BP settings and descriptor fields for tests
# ---------------------------------------------------------------------------

from tmg_model import bp, codecon
from tmg_model.bp_target import SETTINGS as CHOSEN
from tmg_model.layout import TYPE_DCI, Descriptor

# Es/N0 in dB where the list-8 decoder reaches BLER 1e-3 for DCI K = 64, from
# the BP target's short run (QPSK, LLR bytes at scale 4)
THRESHOLD_DB = {216: -0.30, 864: -6.64}
TARGET_LLR_SCALE = 4.0


def bp_fields(settings=CHOSEN, **override):
    """Descriptor fields of a job with BP on."""
    fields = dict(bp_en=1, term=settings.term, bp_iter=settings.iter_cap,
                  bp_scale=settings.scale)
    unknown = set(override) - set(Descriptor.__dataclass_fields__)
    if unknown:
        raise ValueError(f"not descriptor fields: {sorted(unknown)}")
    fields.update(override)
    return fields


async def chosen_registers(fw, **override):
    """BP_SHIFT and the thresholds of the chosen set, with overrides."""
    values = dict(shift=CHOSEN.shift, stable=CHOSEN.stable, osc=CHOSEN.osc,
                  noprog=CHOSEN.noprog)
    values.update(override)
    await fw.set_bp(**values)


def bp_outcome(job, settings, target=None):
    """The BP pass of a job as the model runs it, before its descriptor is published;
    `target` is the QUANT_M value of a job in the adaptive mode."""
    desc = job.desc
    llr6, _, _ = job.recovered(target)
    job_type = codecon.JOB_DCI if desc.type == TYPE_DCI else codecon.JOB_PBCH
    tables = codecon.build_tables(job_type, desc.log2n, desc.K, desc.E)
    rntis = desc.job_rntis() if desc.type == TYPE_DCI else ()
    return bp.bp_decode(llr6, tables, rntis, settings=settings)
