import filecmp
import os
import subprocess
import sys
import tempfile
import unittest

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))


def differences(expected, actual):
    """Files that differ or exist on one side only, compared recursively."""
    found = []
    compare = filecmp.dircmp(expected, actual)
    stack = [("", compare)]
    while stack:
        prefix, node = stack.pop()
        found += [os.path.join(prefix, name) for name in node.left_only + node.right_only]
        _, mismatch, errors = filecmp.cmpfiles(node.left, node.right, node.common_files, shallow=False)
        found += [os.path.join(prefix, name) for name in mismatch + errors]
        stack += [(os.path.join(prefix, name), child) for name, child in node.subdirs.items()]
    return found


class CommittedHardDecoderInputs(unittest.TestCase):
    """The committed core vectors and block cases are what their generators write today."""

    def run_generator(self, script, out):
        subprocess.run([sys.executable, os.path.join(ROOT, script), "--out", out], check=True,
                       stdout=subprocess.DEVNULL)

    def test_core_vectors(self):
        with tempfile.TemporaryDirectory() as out:
            self.run_generator("dv/unit/hd/erf_hd_core_vectors.py", out)
            for z in (64, 128, 256):
                name = f"vectors_c{z}"
                self.assertEqual(differences(os.path.join(ROOT, "dv", "unit", "hd", name), os.path.join(out, name)),
                                 [], name)

    def test_block_cases(self):
        with tempfile.TemporaryDirectory() as out:
            self.run_generator("dv/tests/hd_cases.py", out)
            cases = os.path.join(ROOT, "dv", "tests", "cases")
            written = sorted(os.listdir(out))
            self.assertEqual(written, sorted(name for name in os.listdir(cases) if name.startswith("hd_")))
            for name in written:
                self.assertEqual(differences(os.path.join(cases, name), os.path.join(out, name)), [], name)


if __name__ == "__main__":
    unittest.main()
