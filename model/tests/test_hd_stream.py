import unittest

from erf_model import hd, hd_channel, hd_stream as st

Z = 64
BEATS = 36
TABLE = hd.table_words(hd.column_table(Z))


def enabled_block():
    block = st.Block(Z)
    for address, data in st.load_table(TABLE):
        if block.write(address, data):
            raise AssertionError(f"write {address:#x} refused")
    return block


def send(block, actions):
    for _, user, last, data in actions:
        block.beat(user, last, data)


class Framing(unittest.TestCase):
    def setUp(self):
        self.block = enabled_block()
        self.good, _ = hd_channel.frame(Z, 60, 0.002)

    def test_good_packet_and_output_beats(self):
        send(self.block, st.frame_beats(self.good, 0x55AA))
        (packet,) = self.block.outputs
        beats = packet.beats(Z)
        self.assertEqual(len(beats), 32)
        self.assertEqual(beats[0][0], 1)
        self.assertEqual([last for _, last, _ in beats], [0] * 31 + [1])
        self.assertEqual(hd.Record.unpack(beats[-1][0] >> 1), packet.record)
        self.assertTrue(all(user == 0 for user, _, _ in beats[1:-1]))
        self.assertEqual((packet.record.tag, packet.record.outcome), (0x55AA, hd.CORRECTED))

    def test_short_packet(self):
        send(self.block, st.frame_beats(self.good, 1, beats=10))
        (packet,) = self.block.outputs
        self.assertEqual((packet.record.outcome, packet.record.beats), (hd.LENGTH, 10))
        self.assertTrue((packet.info[:2560] == self.good[:2560]).all())
        self.assertFalse(packet.info[2560:].any())
        expected = self.good.copy()
        expected[2560:] = 0
        self.assertEqual(packet.record.weight_in, int(self.block.core.syndrome(expected).sum()))
        self.assertEqual(self.block.regs.err_cause, st.ERR_LENGTH)

    def test_long_packet(self):
        send(self.block, st.frame_beats(self.good, 2, beats=BEATS + 5))
        (packet,) = self.block.outputs
        self.assertEqual((packet.record.outcome, packet.record.beats), (hd.LENGTH, 41))
        self.assertEqual(self.block.regs.dropped, 5)
        self.assertTrue((packet.info == self.good[:128 * Z]).all())

    def test_full_length_without_tlast(self):
        send(self.block, st.frame_beats(self.good, 3, tlast=False))
        self.assertEqual(self.block.outputs, [])
        send(self.block, st.frame_beats(self.good, 4))
        first, second = self.block.outputs
        self.assertEqual((first.record.outcome, first.record.beats, first.record.tag), (hd.LENGTH, BEATS, 3))
        self.assertEqual((second.record.outcome, second.record.tag), (hd.CORRECTED, 4))

    def test_flag_before_tlast(self):
        beats = st.frame_beats(self.good, 5)[:20] + st.frame_beats(self.good, 6)
        send(self.block, beats)
        first, second = self.block.outputs
        self.assertEqual((first.record.outcome, first.record.beats), (hd.LENGTH, 20))
        self.assertEqual(second.record.outcome, hd.CORRECTED)

    def test_beats_outside_packet(self):
        stray = st.frame_beats(self.good, 7)[3:6]
        send(self.block, stray + st.frame_beats(self.good, 8) + stray)
        self.assertEqual(len(self.block.outputs), 1)
        self.assertEqual(self.block.regs.dropped, 6)
        self.assertEqual(self.block.regs.err_cause, 0)

    def test_tag_only_from_first_beat(self):
        send(self.block, st.frame_beats(self.good, 0x0102, junk=0xFFFF))
        self.assertEqual(self.block.outputs[0].record.tag, 0x0102)

    def test_reset_mid_packet(self):
        send(self.block, st.frame_beats(self.good, 9)[:12])
        self.block.reset()
        self.assertEqual(self.block.regs.enable, 0)
        self.assertEqual(self.block.write(st.CTRL, 1), 1)
        self.assertEqual(self.block.regs.err_cause, st.ERR_ENABLE)
        self.assertEqual(self.block.write(st.ERR_CAUSE, 0xF), 0)
        self.assertEqual(self.block.write(st.CODE_VALID, 1), 0)
        self.assertEqual(self.block.write(st.CTRL, 1), 0)
        send(self.block, st.frame_beats(self.good, 9)[12:] + st.frame_beats(self.good, 10))
        (packet,) = [p for p in self.block.outputs if p.phase == 1]
        self.assertEqual(packet.record.tag, 10)
        self.assertEqual(self.block.regs.dropped, BEATS - 12)


class Registers(unittest.TestCase):
    def test_settings_sampled_at_first_beat(self):
        block = enabled_block()
        received, _ = hd_channel.frame(Z, 61, 0.004)
        beats = st.frame_beats(received, 1)
        send(block, beats[:3])
        block.write(st.ITER_CAP, 1)
        send(block, beats[3:])
        send(block, beats)
        first, second = block.outputs
        self.assertGreater(first.record.iterations, 1)
        self.assertEqual(second.record.iterations, 1)

    def test_table_rules(self):
        block = enabled_block()
        self.assertEqual(block.write(st.SCHEDULE, 3), 1)
        self.assertEqual(block.regs.err_cause, st.ERR_TABLE)
        self.assertEqual(block.write(st.ITER_CAP, 0), 1)
        self.assertEqual(block.write(st.ID, 0), 1)
        self.assertEqual(block.regs.err_cause, st.ERR_TABLE | st.ERR_ACCESS)
        self.assertEqual(block.irq, 1)
        block.write(st.ERR_MASK, 0xF)
        self.assertEqual(block.irq, 0)
        block.write(st.CTRL, 0)
        self.assertEqual(block.write(st.COLUMN + 4, 0x3FF), 0)
        self.assertEqual(block.read(st.COLUMN + 4)[0], 0x33F)
        self.assertEqual(block.regs.code_valid, 0)
        self.assertEqual(block.read(st.BUILD)[0], 64 | (6 << 12) | (9 << 16))

    def test_statistics_and_sync(self):
        block = enabled_block()
        word, _ = hd_channel.frame(Z, 62, 0.0)
        send(block, st.frame_beats(word, 1))
        with self.assertRaises(st.StimulusError):
            block.write(st.STAT_CLEAR, 1)
        block.sync()
        self.assertEqual(block.read(st.STAT_OUTCOME)[0], 1)
        block.write(st.STAT_CLEAR, 1)
        self.assertEqual(block.read(st.STAT_OUTCOME)[0], 0)

    def test_run_writes_files(self):
        received, _ = hd_channel.frame(Z, 63, 0.002)
        actions = [("apb", address, data) for address, data in st.load_table(TABLE)]
        actions += st.frame_beats(received, 7) + [("check", [st.STAT_OUTCOME + 4, st.STAT_DROPPED])]
        block, stimulus, expected, summary = st.run(Z, actions)
        self.assertEqual(len(expected), 32)
        self.assertEqual(stimulus[-3:], ["read 0044 00000001 ffffffff", "read 006c 00000000 ffffffff", "irq 0"])
        self.assertEqual(st.parse_stimulus(stimulus)[-1], ("sync",))
        again = st.run(Z, st.parse_stimulus(stimulus))
        self.assertEqual(again[2], expected)


class CommandLine(unittest.TestCase):
    def test_decode_and_stream(self):
        import contextlib
        import io
        import os
        import tempfile
        from erf_model import __main__ as cli
        text = io.StringIO()
        with contextlib.redirect_stdout(text):
            cli.main(["hd", "decode", "--circ", "64", "--ber", "0.002", "--seed", "3"])
        self.assertIn("corrected", text.getvalue())
        self.assertIn("right True", text.getvalue())

        received, _ = hd_channel.frame(Z, 64, 0.002)
        actions = [("apb", address, data) for address, data in st.load_table(TABLE)]
        _, stimulus, expected, _ = st.run(Z, actions + st.frame_beats(received, 9))
        with tempfile.TemporaryDirectory() as folder:
            path = os.path.join(folder, "stimulus.txt")
            with open(path, "w") as handle:
                handle.write("circ 64\n" + "\n".join(stimulus) + "\n")
            with contextlib.redirect_stdout(io.StringIO()):
                cli.main(["hd", "stream", path, "--out", folder])
            with open(os.path.join(folder, "expected.txt")) as handle:
                self.assertEqual(handle.read().splitlines()[1:], expected)


if __name__ == "__main__":
    unittest.main()
