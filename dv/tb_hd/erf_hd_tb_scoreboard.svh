// In-order check of output beats against the model

class erf_hd_tb_scoreboard;
  erf_hd_tb_out_beat_t expected       [$];
  int                  next;
  int                  matched;
  int                  packets;
  int                  cut_packets;
  int                  beat_in_packet;
  int                  phase;
  int                  skipped;

  function new(erf_hd_tb_out_beat_t expected[$]);
    this.expected = expected;
  endfunction

  // field of the status record, by its low bit and width
  static function int field(logic [128:0] user, int low, int width);
    logic [127:0] record;
    record = user[128:1];
    return int'((record >> low) & ((128'd1 << width) - 1));
  endfunction

  static function string record_text(logic [128:0] user);
    string text;
    text = $sformatf("tag 0x%04h outcome %0d stop %0d", field(user, 0, 16), field(user, 16, 3), field(user, 19, 2));
    text = {text, $sformatf(" iterations %0d", field(user, 21, 5))};
    text = {text, $sformatf(" weight %0d->%0d", field(user, 32, 13), field(user, 48, 13))};
    text = {text, $sformatf(" up %0d down %0d", field(user, 64, 16), field(user, 80, 16))};
    text = {text, $sformatf(" beats %0d", field(user, 96, 16))};
    return text;
  endfunction

  // Expected beats of earlier phases that have not come out were dropped by the reset.
  function void reset(int new_phase);
    if (beat_in_packet != 0) cut_packets++;
    beat_in_packet = 0;
    phase = new_phase;
    while (next < expected.size() && expected[next].phase < phase) begin
      next++;
      skipped++;
    end
  endfunction

  function void got(erf_hd_tb_out_beat_t beat);
    erf_hd_tb_out_beat_t want;
    string where;
    if (beat.phase != phase) begin
      erf_hd_tb_log::error($sformatf("output beat of phase %0d seen in phase %0d", beat.phase, phase));
      return;
    end
    if (next >= expected.size() || expected[next].phase != phase) begin
      erf_hd_tb_log::error($sformatf(
                           "unexpected output beat %0d of packet %0d in phase %0d (tlast %0b, %s)",
                           beat_in_packet,
                           packets,
                           phase,
                           beat.last,
                           record_text(
                               beat.user
                           )
                           ));
      return;
    end
    want  = expected[next];
    where = $sformatf("output packet %0d beat %0d (expected line %0d)", packets, beat_in_packet, next);
    erf_hd_tb_log::check(beat.last === want.last, $sformatf("%s: TLAST %b, expected %b", where, beat.last, want.last));
    erf_hd_tb_log::check(beat.user[0] === want.user[0], $sformatf(
                         "%s: first-beat flag %b, expected %b", where, beat.user[0], want.user[0]));
    if (beat.user[128:1] !== want.user[128:1]) begin
      erf_hd_tb_log::error($sformatf(
                           "%s: status record\n    seen     %s (0x%033h)\n    expected %s (0x%033h)",
                           where,
                           record_text(
                               beat.user
                           ),
                           beat.user,
                           record_text(
                               want.user
                           ),
                           want.user
                           ));
    end
    if (beat.data !== want.data) begin
      erf_hd_tb_log::error($sformatf(
                           "%s: TDATA differs in %0d bits\n    seen     %064h\n    expected %064h",
                           where,
                           $countones(
                               beat.data ^ want.data
                           ),
                           beat.data,
                           want.data
                           ));
    end
    erf_hd_tb_log::checks++;
    next++;
    matched++;
    beat_in_packet++;
    if (want.last) begin
      packets++;
      beat_in_packet = 0;
    end
  endfunction

  // beats of the current phase still expected
  function int outstanding();
    int count = 0;
    for (int i = next; i < expected.size(); i++) if (expected[i].phase == phase) count++;
    return count;
  endfunction

  function void final_check();
    erf_hd_tb_log::check(
        outstanding() == 0, $sformatf(
        "%0d expected output beats of the last phase never came out (first is line %0d)", outstanding(), next));
    erf_hd_tb_log::check(next == expected.size(), $sformatf(
                         "expected lines %0d onwards belong to a later phase than the last reset", next));
  endfunction
endclass
