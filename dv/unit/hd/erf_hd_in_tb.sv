// Unit test of erf_hd_in with the column table: framing, fill writes, records and arrival syndromes against the model
`include "erf_hd_defs.vh"

module erf_hd_in_tb;

  parameter int CIRC = 64;

  localparam int Z = CIRC;
  localparam int SHIFT_W = $clog2(Z);
  localparam int ENTRY_W = 4 + SHIFT_W;
  localparam int IN_BEATS = 9 * Z / 16;
  localparam int BEAT_W = $clog2(IN_BEATS);
  localparam int GROUPS = 9 * Z / 64;
  localparam int GROUP_W = $clog2(GROUPS);
  localparam int GROUP_ENTRIES = 4096 / Z;
  localparam int BEAT_ENTRIES = 1024 / Z;
  localparam int SYND_W = 16 * Z;
  localparam int HAND_W = `ERF_HD_HAND_W;
  localparam int MAX_CYCLES = 200000;

  logic clk;
  logic rst;
  logic enable;
  logic [4:0] iter_cap;
  logic [15:0] erased_limit;
  logic [15:0] zero_limit;
  logic s_cw_tvalid;
  logic s_cw_tready;
  logic [255:0] s_cw_tdata;
  logic s_cw_tlast;
  logic [16:0] s_cw_tuser;
  logic [BEAT_W-1:0] in_beat;
  logic [BEAT_ENTRIES*ENTRY_W-1:0] in_entries;
  logic fill_free;
  logic fill_wr_en;
  logic [GROUP_W-1:0] fill_wr_word;
  logic [1:0] fill_wr_bank;
  logic [255:0] fill_wr_data;
  logic hand_valid;
  logic hand_ready;
  logic [HAND_W-1:0] hand_record;
  logic [SYND_W-1:0] hand_syndrome;
  logic packet_open;
  logic ev_dropped;
  logic ev_length;
  logic col_wr_en;
  logic [9:0] col_wr_index;
  logic [11:0] col_wr_entry;
  logic [GROUP_W-1:0] core_group;
  logic [GROUP_ENTRIES*ENTRY_W-1:0] core_entries;
  logic [11:0] rd_entry;

  erf_hd_coltab #(
      .CIRC(CIRC)
  ) u_coltab (
      .clk         (clk),
      .wr_en       (col_wr_en),
      .wr_index    (col_wr_index),
      .wr_entry    (col_wr_entry),
      .rd_index    (10'd0),
      .rd_entry    (rd_entry),
      .core_group  (core_group),
      .core_entries(core_entries),
      .in_beat     (in_beat),
      .in_entries  (in_entries)
  );

  erf_hd_in #(
      .CIRC(CIRC)
  ) u_dut (
      .clk          (clk),
      .rst          (rst),
      .enable       (enable),
      .iter_cap     (iter_cap),
      .erased_limit (erased_limit),
      .zero_limit   (zero_limit),
      .s_cw_tvalid  (s_cw_tvalid),
      .s_cw_tready  (s_cw_tready),
      .s_cw_tdata   (s_cw_tdata),
      .s_cw_tlast   (s_cw_tlast),
      .s_cw_tuser   (s_cw_tuser),
      .in_beat      (in_beat),
      .in_entries   (in_entries),
      .fill_free    (fill_free),
      .fill_wr_en   (fill_wr_en),
      .fill_wr_word (fill_wr_word),
      .fill_wr_bank (fill_wr_bank),
      .fill_wr_data (fill_wr_data),
      .hand_valid   (hand_valid),
      .hand_ready   (hand_ready),
      .hand_record  (hand_record),
      .hand_syndrome(hand_syndrome),
      .packet_open  (packet_open),
      .ev_dropped   (ev_dropped),
      .ev_length    (ev_length)
  );

  initial clk = 1'b0;
  always #1 clk = !clk;

  // expected values
  logic [11:0] table_words[576];
  int beat_count;
  int hand_count;
  int write_count;
  int dropped_expected;
  int length_expected;
  int beat_gap[$];
  int beat_enable_gap[$];
  int beat_enable[$];
  int beat_phase[$];
  logic beat_flag[$];
  logic beat_last[$];
  logic [15:0] beat_tag[$];
  logic [4:0] beat_cap[$];
  logic [15:0] beat_erased[$];
  logic [15:0] beat_zero[$];
  int beat_hold[$];
  logic [255:0] beat_data[$];
  logic [HAND_W-1:0] hand_expected[$];
  logic [SYND_W-1:0] syndrome_expected[$];
  int hold_expected[$];
  logic [GROUP_W+1:0] where_expected[$];
  logic [255:0] data_expected[$];

  int errors;
  int hands_seen;
  int writes_seen;
  int dropped_seen;
  int length_seen;
  int line_rate_stalls;
  int phase;
  int handed;
  int started;
  int wait_timer;
  int hold_queue[$];

  task automatic fail(input string message);
    errors++;
    if (errors <= 10) $display("ERROR: %s", message);
  endtask

  task automatic load_vectors(input string folder);
    int file;
    int status;
    int gap, enable_gap, enable_beat, beat_phase_value, flag, last, cap, hold;
    logic [15:0] tag, erased, zero;
    logic [255:0] data;
    logic [ 15:0] beats;
    int length, erased_class, zero_class;
    logic [SYND_W-1:0] syndrome;
    int word, bank;
    $readmemh({folder, "/table.hex"}, table_words);
    file   = $fopen({folder, "/counts.txt"}, "r");
    status = $fscanf(file, "%d %d %d %d %d", beat_count, hand_count, write_count, dropped_expected, length_expected);
    $fclose(file);
    file = $fopen({folder, "/beats.txt"}, "r");
    for (int b = 0; b < beat_count; b++) begin
      status = $fscanf(
          file,
          "%d %d %d %d %d %d %h %d %h %h %d %h",
          gap,
          enable_gap,
          enable_beat,
          beat_phase_value,
          flag,
          last,
          tag,
          cap,
          erased,
          zero,
          hold,
          data
      );
      beat_gap.push_back(gap);
      beat_enable_gap.push_back(enable_gap);
      beat_enable.push_back(enable_beat);
      beat_phase.push_back(beat_phase_value);
      beat_flag.push_back(flag[0]);
      beat_last.push_back(last[0]);
      beat_tag.push_back(tag);
      beat_cap.push_back(cap[4:0]);
      beat_erased.push_back(erased);
      beat_zero.push_back(zero);
      beat_hold.push_back(hold);
      beat_data.push_back(data);
      if (flag != 0) hold_queue.push_back(hold);
    end
    $fclose(file);
    file = $fopen({folder, "/hands.txt"}, "r");
    for (int h = 0; h < hand_count; h++) begin
      logic [HAND_W-1:0] record;
      status = $fscanf(file, "%h %h %d %d %d %d %h", tag, beats, length, erased_class, zero_class, cap, syndrome);
      record = '0;
      record[`ERF_HD_HAND_TAG] = tag;
      record[`ERF_HD_HAND_BEATS] = beats;
      record[`ERF_HD_HAND_LENGTH] = length[0];
      record[`ERF_HD_HAND_ERASED] = erased_class[0];
      record[`ERF_HD_HAND_ALL_ZERO] = zero_class[0];
      record[`ERF_HD_HAND_CAP] = cap[4:0];
      hand_expected.push_back(record);
      syndrome_expected.push_back(syndrome);
    end
    $fclose(file);
    file = $fopen({folder, "/writes.txt"}, "r");
    for (int w = 0; w < write_count; w++) begin
      status = $fscanf(file, "%d %d %h", word, bank, data);
      where_expected.push_back({word[GROUP_W-1:0], bank[1:0]});
      data_expected.push_back(data);
    end
    $fclose(file);
  endtask

  // Frame buffer stand-in with the frame buffers' handover rules: the wait role is free again a packet's hold cycles
  // after it took the packet, and hand_ready needs a started packet.
  assign hand_ready = (wait_timer == 0) && (started > handed);
  assign fill_free  = (started - handed) < 2;

  always @(posedge clk) begin
    if (rst) begin
      started <= 0;
      handed <= 0;
      wait_timer <= 0;
    end else begin
      if (fill_wr_en && fill_wr_word == '0 && fill_wr_bank == 2'd0) started <= started + 1;
      if (hand_valid && hand_ready) begin
        handed <= handed + 1;
        wait_timer <= 1 + ((hands_seen < hold_queue.size()) ? hold_queue[hands_seen] : 0);
      end else if (wait_timer > 0) begin
        wait_timer <= wait_timer - 1;
      end
    end
  end

  // monitors
  always @(posedge clk) begin
    if (!rst) begin
      if (hand_valid && hand_ready) begin
        if (hands_seen >= hand_expected.size()) begin
          fail("handover with no packet expected");
        end else begin
          if (hand_record !== hand_expected[hands_seen]) begin
            fail($sformatf("handover %0d record %h, expected %h", hands_seen, hand_record, hand_expected[hands_seen]));
          end
          if (hand_syndrome !== syndrome_expected[hands_seen]) begin
            fail($sformatf("handover %0d arrival syndrome differs from the model", hands_seen));
          end
        end
        hands_seen <= hands_seen + 1;
      end
      if (fill_wr_en) begin
        if (writes_seen >= data_expected.size()) begin
          fail("fill write with no beat expected");
        end else if ({fill_wr_word, fill_wr_bank} !== where_expected[writes_seen] ||
                     fill_wr_data !== data_expected[writes_seen]) begin
          fail($sformatf("fill write %0d at word %0d bank %0d differs", writes_seen, fill_wr_word, fill_wr_bank));
        end
        writes_seen <= writes_seen + 1;
      end
      if (ev_dropped) dropped_seen <= dropped_seen + 1;
      if (ev_length) length_seen <= length_seen + 1;
      if (phase == 1 && s_cw_tvalid && !s_cw_tready) line_rate_stalls <= line_rate_stalls + 1;
    end
  end

  // settings that no packet should sample
  task automatic scramble_settings();
    iter_cap = 5'($urandom_range(31, 1));
    erased_limit = 16'hFFFF;
    zero_limit = 16'hFFFF;
  endtask

  initial begin
    string folder;
    string command;
    int seed;
    int status;
    int cycles;

    errors = 0;
    hands_seen = 0;
    writes_seen = 0;
    dropped_seen = 0;
    length_seen = 0;
    line_rate_stalls = 0;
    phase = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = $urandom_range(999999, 1);
    folder  = $sformatf("build/hd_in/c%0d-seed%0d", CIRC, seed);
    command = $sformatf("python3 dv/unit/hd/erf_hd_in_vectors.py --circ %0d --seed %0d --out %s", CIRC, seed, folder);
    $display("vectors: %s", command);
    status = $system(command);
    if (status != 0) begin
      $display("TEST FAILED: vector generation exited with %0d", status);
      $fatal(1, "vector generation failed");
    end
    load_vectors(folder);

    rst = 1'b1;
    enable = 1'b0;
    s_cw_tvalid = 1'b0;
    s_cw_tlast = 1'b0;
    s_cw_tuser = '0;
    s_cw_tdata = '0;
    col_wr_en = 1'b0;
    col_wr_index = '0;
    col_wr_entry = '0;
    core_group = '0;
    scramble_settings();

    // column table
    for (int e = 0; e < 576; e++) begin
      @(negedge clk);
      col_wr_en = 1'b1;
      col_wr_index = 10'(e);
      col_wr_entry = table_words[e];
    end
    @(negedge clk);
    col_wr_en = 1'b0;
    repeat (3) @(negedge clk);

    // stray beats are offered during reset and must not be taken
    s_cw_tvalid = 1'b1;
    s_cw_tdata  = beat_data[0];
    repeat (2) @(negedge clk);
    if (s_cw_tready) fail("ready during reset");
    rst = 1'b0;
    s_cw_tvalid = 1'b0;

    cycles = 0;
    for (int b = 0; b < beat_count; b++) begin
      phase = beat_phase[b];
      s_cw_tvalid = 1'b0;
      enable = beat_enable_gap[b][0];
      for (int g = 0; g < beat_gap[b]; g++) begin
        scramble_settings();
        @(negedge clk);
      end
      enable = beat_enable[b][0];
      s_cw_tvalid = 1'b1;
      s_cw_tdata = beat_data[b];
      s_cw_tlast = beat_last[b];
      s_cw_tuser = {beat_tag[b], beat_flag[b]};
      if (beat_flag[b]) begin
        iter_cap = beat_cap[b];
        erased_limit = beat_erased[b];
        zero_limit = beat_zero[b];
      end else begin
        scramble_settings();
      end
      @(posedge clk);
      while (!s_cw_tready) begin
        cycles++;
        if (cycles > MAX_CYCLES) begin
          $display("TEST FAILED: input stalled at beat %0d", b);
          $finish;
        end
        @(posedge clk);
      end
      @(negedge clk);
    end
    s_cw_tvalid = 1'b0;
    enable = 1'b1;
    scramble_settings();

    // drain
    cycles = 0;
    while ((hands_seen < hand_count) && cycles < 2000) begin
      @(negedge clk);
      cycles++;
    end
    repeat (4) @(negedge clk);

    if (hands_seen != hand_count) fail($sformatf("%0d handovers, expected %0d", hands_seen, hand_count));
    if (writes_seen != write_count) fail($sformatf("%0d fill writes, expected %0d", writes_seen, write_count));
    if (dropped_seen != dropped_expected) fail($sformatf("%0d dropped, expected %0d", dropped_seen, dropped_expected));
    if (length_seen != length_expected)
      fail($sformatf("%0d length events, expected %0d", length_seen, length_expected));
    if (line_rate_stalls != 0) fail($sformatf("%0d stalled cycles between back-to-back packets", line_rate_stalls));
    if (packet_open) fail("packet still open at the end");

    $display("erf_hd_in_tb: CIRC %0d seed %0d, %0d beats, %0d handovers, %0d writes, %0d dropped", CIRC, seed,
             beat_count, hands_seen, writes_seen, dropped_seen);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
