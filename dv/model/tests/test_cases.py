# ---------------------------------------------------------------------------
# test_cases.py : generated case files match the model
# ---------------------------------------------------------------------------
import json
import pathlib

from tmg_model import cases

CASES = pathlib.Path(__file__).resolve().parents[2] / "tests" / "cases"


def test_generated_files_are_current(tmp_path):
    cases.main(["--out", str(tmp_path)])
    for name in ("decode_corner.json", "uci_corner.json"):
        assert (CASES / name).read_text() == (tmp_path / name).read_text(), name


def test_corner_cases_cover_the_required_outcomes():
    decode = {case["name"]: case for case in
              json.loads((CASES / "decode_corner.json").read_text())["cases"]}
    killed = decode["kill_at_first_crc"]["expected"]
    assert killed["early_stop"] and not killed["found"]
    assert [event["kind"] for event in killed["trace"]].count("kill") == 1
    last = killed["trace"][-1]
    assert last["paths"] and all(path[4] == 0 for path in last["paths"])
    assert last["killed"] == [path[0] for path in last["paths"]]
    saturated = decode["repetition_saturated"]["expected"]
    assert set(abs(v) for v in saturated["slot"]) == {31}
    assert decode["all_zero"]["expected"]["empty"]
    assert decode["empty_pbch"]["expected"]["empty"]
    assert "found" not in decode["empty_pbch"]["expected"]
    assert decode["noisy_n512_l8"]["expected"]["found"]
    assert decode["boundary_e96"]["expected"]["found"]
