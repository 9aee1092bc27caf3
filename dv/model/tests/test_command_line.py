import os
import random
import resource
import subprocess
import sys
from pathlib import Path

MODEL = Path(__file__).resolve().parents[1]
CASES = MODEL.parents[0] / "tests" / "cases"


def model(stimulus, expected):
    environment = dict(os.environ, PYTHONPATH=str(MODEL))
    return subprocess.run(
        [sys.executable, "-m", "mtmodel", str(stimulus), str(expected)],
        env=environment,
        capture_output=True,
        text=True,
    )


def records(path):
    return [line for line in path.read_text().splitlines() if not line.startswith("note")]


def test_basic_case(tmp_path):
    expected = tmp_path / "model_basic.exp"
    done = model(CASES / "model_basic.stim", expected)
    assert done.returncode == 0, done.stderr
    # Lock in 6; crossing 0 in 19, crossing 1 (input link reset) in 32; the links are still
    # searching, so both frames carry link error and zero sum (0x3 << 23). The token of
    # cycle 45 has no strobe, and its frame (109) falls after the end.
    assert records(expected) == [
        "read 24 0x0000 4d",
        "frame 83 018000a5 00000000 00000000 00000000",
        "frame 96 018001a5 00000000 00000000 00000000",
    ]


def test_malformed_record(tmp_path):
    stimulus = tmp_path / "bad.stim"
    stimulus.write_text("param MAX_LINKS 4\nreset 0 4\nstrobe 19 00 1 2 3\nend 50\n")
    expected = tmp_path / "bad.exp"
    expected.write_text("stale\n")
    done = model(stimulus, expected)
    assert done.returncode == 1
    assert "line 3" in done.stderr
    assert not expected.exists()


def test_open_outcome_is_refused(tmp_path):
    stimulus = tmp_path / "open.stim"
    # a read of COMMIT_STATUS one cycle after the arm lands
    stimulus.write_text(
        "reset 0 4\n"
        "i2c_write 30 0x0010 0x01\n"
        "i2c_read 31 0x0013\n"
        "end 100\n"
    )
    done = model(stimulus, tmp_path / "open.exp")
    assert done.returncode == 1
    assert "line 3" in done.stderr and "COMMIT_STATUS" in done.stderr


def test_long_run_is_fast(tmp_path):
    # 20,000 crossings of varied charge codes after a committed kernel set

    generator = random.Random(7)
    lines = ["param MAX_LINKS 13", "reset 0 4"]
    for n in range(-1, 20000):
        cycle = 6 + 13 * (n + 1)
        tag = (n % 3564) % 8 if n >= 0 else 3
        words = []
        for _ in range(12):
            codes = [generator.randrange(128) for _ in range(4)]
            word = (1 << 31) | (tag << 28)
            for position, code in enumerate(codes):
                word |= code << (21 - 7 * position)
            words.append(word)
        lines.append(f"strobe {cycle} 00 " + " ".join(f"{w:08x}" for w in words))
        if n in range(2, 20):
            # write 0x55 (+1 weights) into conv and dense weights, then commit on crossing 40
            address = {2: 0x0400, 3: 0x0401, 4: 0x0500, 5: 0x0501, 6: 0x0011, 7: 0x0010}.get(n)
            if address is not None:
                data = {0x0011: 40, 0x0010: 1}.get(address, 0x55)
                lines.append(f"i2c_write {cycle + 5 - 6} 0x{address:04x} 0x{data:02x}")
    last = 6 + 13 * 20000
    lines.append(f"end {last + 64}")
    stimulus = tmp_path / "long.stim"
    lines.sort(key=lambda line: -1 if line.startswith("param") else int(line.split()[1]))
    stimulus.write_text("\n".join(lines) + "\n")
    expected = tmp_path / "long.exp"
    # The model's own processor time, so that other jobs on a small machine
    # do not count against it
    before = resource.getrusage(resource.RUSAGE_CHILDREN)
    done = model(stimulus, expected)
    after = resource.getrusage(resource.RUSAGE_CHILDREN)
    elapsed = (after.ru_utime + after.ru_stime) - (before.ru_utime + before.ru_stime)
    assert done.returncode == 0, done.stderr
    frames = [line for line in records(expected) if line.startswith("frame")]
    assert len(frames) == 20000
    assert elapsed < 30, f"{elapsed:.1f} s"
    payloads = {line.split()[3] for line in frames[50:]}
    assert len(payloads) > 10
