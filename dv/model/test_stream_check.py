# Landshut-BF window-by-window check against the whole-log check

import os
import re
import subprocess
import sys
import tempfile

import lsbf_model as m
import test_model

HERE = os.path.dirname(os.path.abspath(__file__))


def run_check(folder, window=None):
    env = dict(os.environ)
    if window is not None:
        env["LSBF_CHECK_WINDOW"] = str(window)
    result = subprocess.run([sys.executable, os.path.join(HERE, "check.py"), folder],
                            capture_output=True, text=True, env=env)
    return result.returncode, result.stdout


def passed(text):
    return int(re.search(r"check: (\d+) passed", text).group(1))


def test_windows_give_the_whole_check():
    with tempfile.TemporaryDirectory() as folder:
        log = test_model.round_trip_log()
        log.measures = []
        m.write_log(folder, log)
        code, whole = run_check(folder)
        assert code == 0, whole
        code, windowed = run_check(folder, 96)
        assert code == 0, windowed
        assert "window by window" in windowed and "window 3," in windowed
        assert passed(windowed) == passed(whole), (whole, windowed)

        # A corrupted sample in a later window fails
        path = os.path.join(folder, "out.txt")
        lines = open(path).read().splitlines()
        words = lines[-5].split()
        words[4] = "%08x" % (int(words[4], 16) ^ 1)
        lines[-5] = " ".join(words)
        open(path, "w").write("\n".join(lines) + "\n")
        code, text = run_check(folder, 96)
        assert code == 1 and "tdata" in text, text

        # A missing line of in.txt fails
        m.write_log(folder, log)
        path = os.path.join(folder, "in.txt")
        lines = open(path).read().splitlines()
        del lines[300]
        open(path, "w").write("\n".join(lines) + "\n")
        code, text = run_check(folder, 96)
        assert code == 1 and "error" in text, text
