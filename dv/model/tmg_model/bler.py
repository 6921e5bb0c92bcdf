# ---------------------------------------------------------------------------
# bler.py : DCI BLER of the fixed and float decoders
# ---------------------------------------------------------------------------
"""Block error rate of DCI on QPSK over AWGN for the bit-exact list decoder
and the floating-point reference, and the SNR gap between them at a target
BLER. Run ``python3 -m tmg_model.bler --help`` from dv/model.
"""

import argparse
import sys

import numpy as np

from . import chains, channel, codecon, construct, ratematch, ratercv, scl_fixed, scl_float

RNTI = 0x4601


def point(A, E, es_n0_db, codewords, list_size, rng, scale, float_metric):
    """(fixed BLER, float BLER) at one Es/N0, same noise for both decoders."""
    K = A + 24
    N = construct.select_n(K, E, construct.N_MAX_DOWNLINK)
    code = chains.dci_code(A, E)
    tables = codecon.build_tables(codecon.JOB_DCI, N.bit_length() - 1, K, E)
    payload = rng.integers(0, 2, (codewords, A)).astype(np.uint8)
    bits = chains.dci_encode(payload, RNTI, E)
    llr = channel.qpsk_llr(bits, es_n0_db, rng)

    slot, empty = ratercv.recover(channel.quantize(llr, scale).astype(np.int64), K, N)
    fixed = scl_fixed.decode_scl_batch(slot, tables, list_size, [RNTI])
    fixed_ok = fixed.found & ~empty & (fixed.payload == payload).all(axis=1)

    reference = scl_float.scl_decode(ratematch.rate_recover(llr, K, N), code, list_size,
                                     metric=float_metric)
    chosen = scl_float.select_dci(reference, [RNTI])
    float_ok = chosen.found & (chosen.block[:, :A] == payload).all(axis=1)
    return 1.0 - fixed_ok.mean(), 1.0 - float_ok.mean()


def crossing(snrs, rates, target, floor=0.0):
    """Es/N0 where the BLER curve crosses target, log-linear between points.

    A point without errors is taken at floor (half an error), so that it does
    not pull the crossing to the next SNR.
    """
    rates = [max(rate, floor) for rate in rates]
    for i in range(len(snrs) - 1):
        high, low = rates[i], rates[i + 1]
        if high >= target > low:
            if low <= 0.0:
                return snrs[i + 1]
            fraction = (np.log10(high) - np.log10(target)) / (np.log10(high) - np.log10(low))
            return snrs[i] + fraction * (snrs[i + 1] - snrs[i])
    return None


def sweep(A, E, snrs, codewords, list_size=8, seed=1, scale=channel.LLR_SCALE,
          float_metric=scl_float.EXACT, target=1e-2):
    rng = np.random.default_rng(seed)
    rows = [point(A, E, snr, codewords, list_size, rng, scale, float_metric) for snr in snrs]
    fixed = [row[0] for row in rows]
    reference = [row[1] for row in rows]
    floor = 0.5 / codewords
    fixed_at = crossing(snrs, fixed, target, floor)
    float_at = crossing(snrs, reference, target, floor)
    gap = None if fixed_at is None or float_at is None else fixed_at - float_at
    return {"snr": list(snrs), "fixed": fixed, "float": reference,
            "fixed_at": fixed_at, "float_at": float_at, "gap": gap}


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__.split("\n")[0])
    parser.add_argument("--payload", type=int, default=40, help="A, payload bits")
    parser.add_argument("--e", type=int, default=216, help="rate-matched bits")
    parser.add_argument("--snr", type=float, nargs="+", required=True, help="Es/N0 in dB")
    parser.add_argument("--codewords", type=int, default=4000)
    parser.add_argument("--list", type=int, default=8)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--scale", type=float, default=channel.LLR_SCALE)
    parser.add_argument("--float-metric", default=scl_float.EXACT,
                        choices=[scl_float.EXACT, scl_float.MIN_SUM])
    parser.add_argument("--max-gap", type=float, default=None,
                        help="fail unless the gap at BLER 1e-2 is at most this (dB)")
    args = parser.parse_args(argv)

    result = sweep(args.payload, args.e, args.snr, args.codewords, args.list, args.seed,
                   args.scale, args.float_metric)
    print(f"DCI A={args.payload} K={args.payload + 24} E={args.e} L={args.list} "
          f"codewords={args.codewords} scale={args.scale} reference={args.float_metric}")
    print(f"{'Es/N0 dB':>9}  {'fixed BLER':>10}  {'float BLER':>10}")
    for snr, fixed, reference in zip(result["snr"], result["fixed"], result["float"]):
        print(f"{snr:9.2f}  {fixed:10.4f}  {reference:10.4f}")
    print(f"BLER 1e-2 at: fixed {result['fixed_at']}, float {result['float_at']}, "
          f"gap {result['gap']}")
    if args.max_gap is not None:
        if result["gap"] is None:
            print("gap not measured: a curve does not cross 1e-2 in the swept range")
            return 1
        if result["gap"] > args.max_gap:
            print(f"target missed: gap {result['gap']:.2f} dB above {args.max_gap} dB")
            return 1
        return 0
    return 0


if __name__ == "__main__":
    sys.exit(main())
