// Unit test of erf_hd_frames and erf_hd_out together, with a model input, a model core and a random consumer
`include "erf_hd_defs.vh"

module erf_hd_frames_tb;

  parameter int CIRC = 64;
  parameter int FRAMES = 120;

  localparam int Z = CIRC;
  localparam int N = 144 * Z;
  localparam int K = 128 * Z;
  localparam int IN_BEATS = 9 * Z / 16;
  localparam int OUT_BEATS = Z / 2;
  localparam int GROUPS = 9 * Z / 64;
  localparam int GROUP_W = $clog2(GROUPS);
  localparam int SYND_W = 16 * Z;
  localparam int BEAT_BITS = 256;
  localparam int WORD_BITS = 1024;
  localparam logic [31:0] POLY = 32'h82F63B78;

  // frame kinds
  localparam int KIND_DECODE = 0;
  localparam int KIND_CLEAN = 1;
  localparam int KIND_ERASED = 2;
  localparam int KIND_ALL_ZERO = 3;
  localparam int KIND_SHORT = 4;
  localparam int KIND_LONG = 5;
  localparam int KIND_KINDS = 6;

  logic clk;
  logic rst;

  // input side
  logic fill_free;
  logic fill_wr_en;
  logic [GROUP_W-1:0] fill_wr_word;
  logic [1:0] fill_wr_bank;
  logic [BEAT_BITS-1:0] fill_wr_data;
  logic hand_valid;
  logic hand_ready;
  logic [`ERF_HD_HAND_W-1:0] hand_record;
  logic [SYND_W-1:0] hand_syndrome;

  // core side
  logic core_idle;
  logic core_start;
  logic [SYND_W-1:0] core_syndrome;
  logic [4:0] core_cap;
  logic core_rd_en;
  logic [GROUP_W-1:0] core_rd_word;
  logic [WORD_BITS-1:0] core_rd_dec;
  logic [WORD_BITS-1:0] core_rd_rec;
  logic core_wr_en;
  logic [GROUP_W-1:0] core_wr_word;
  logic [WORD_BITS-1:0] core_wr_dec;
  logic core_done;
  logic [4:0] core_iterations;
  logic [1:0] core_stop;
  logic core_zero;
  logic [12:0] core_weight;

  // between the units
  logic drain_valid;
  logic drain_ready;
  logic [`ERF_HD_DRAIN_W-1:0] drain_record;
  logic [3:0] out_rd_en;
  logic [4*GROUP_W-1:0] out_rd_word;
  logic [WORD_BITS-1:0] out_rd_dec;
  logic [WORD_BITS-1:0] out_rd_rec;
  logic drain_release;
  logic ev_leave;
  logic [2:0] ev_outcome;
  logic [4:0] ev_iterations;
  logic [2:0] frames_inside;

  // output
  logic [BEAT_BITS-1:0] m_cw_tdata;
  logic m_cw_tvalid;
  logic m_cw_tready;
  logic m_cw_tlast;
  logic [128:0] m_cw_tuser;

  erf_hd_frames #(
      .CIRC(CIRC)
  ) u_frames (
      .clk            (clk),
      .rst            (rst),
      .fill_free      (fill_free),
      .fill_wr_en     (fill_wr_en),
      .fill_wr_word   (fill_wr_word),
      .fill_wr_bank   (fill_wr_bank),
      .fill_wr_data   (fill_wr_data),
      .hand_valid     (hand_valid),
      .hand_ready     (hand_ready),
      .hand_record    (hand_record),
      .hand_syndrome  (hand_syndrome),
      .core_idle      (core_idle),
      .core_start     (core_start),
      .core_syndrome  (core_syndrome),
      .core_cap       (core_cap),
      .core_rd_en     (core_rd_en),
      .core_rd_word   (core_rd_word),
      .core_rd_dec    (core_rd_dec),
      .core_rd_rec    (core_rd_rec),
      .core_wr_en     (core_wr_en),
      .core_wr_word   (core_wr_word),
      .core_wr_dec    (core_wr_dec),
      .core_done      (core_done),
      .core_iterations(core_iterations),
      .core_stop      (core_stop),
      .core_zero      (core_zero),
      .core_weight    (core_weight),
      .drain_valid    (drain_valid),
      .drain_ready    (drain_ready),
      .drain_record   (drain_record),
      .out_rd_en      (out_rd_en),
      .out_rd_word    (out_rd_word),
      .out_rd_dec     (out_rd_dec),
      .out_rd_rec     (out_rd_rec),
      .drain_release  (drain_release),
      .out_leave      (ev_leave),
      .frames_inside  (frames_inside)
  );

  erf_hd_out #(
      .CIRC(CIRC)
  ) u_out (
      .clk          (clk),
      .rst          (rst),
      .drain_valid  (drain_valid),
      .drain_ready  (drain_ready),
      .drain_record (drain_record),
      .out_rd_en    (out_rd_en),
      .out_rd_word  (out_rd_word),
      .out_rd_dec   (out_rd_dec),
      .out_rd_rec   (out_rd_rec),
      .drain_release(drain_release),
      .m_cw_tdata   (m_cw_tdata),
      .m_cw_tvalid  (m_cw_tvalid),
      .m_cw_tready  (m_cw_tready),
      .m_cw_tlast   (m_cw_tlast),
      .m_cw_tuser   (m_cw_tuser),
      .ev_leave     (ev_leave),
      .ev_outcome   (ev_outcome),
      .ev_iterations(ev_iterations)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // frames as the testbench knows them
  typedef logic [BEAT_BITS-1:0] beat_t;

  class frame_c;
    int index;
    int kind;
    logic [15:0] tag;
    int beats;
    logic length;
    logic erased;
    logic all_zero;
    logic [4:0] cap;
    logic [SYND_W-1:0] syndrome;
    int weight_in;
    logic enters;
    beat_t rec[];
    beat_t dec[];
    logic [4:0] iterations;
    logic [1:0] stop;
    logic zero;
    int weight_out;
    int core_cycles;
    int last_in_cycle;
    int hand_cycle;
    int start_cycle;
    int done_cycle;
  endclass

  frame_c frames[$];
  frame_c hand_queue[$];
  frame_c core_queue[$];
  frame_c out_queue[$];

  int errors;
  int cycle;
  int seed;
  int ready_percent;
  int gap_percent;
  bit tiny;
  int left;
  int outcome_seen[7];
  int expected_left;
  int resets;
  int unhanded;
  int joint_starts;
  int later_starts;
  int measured;
  int hand_to_start_min;
  int hand_to_start_max;
  int done_to_out_min;
  int done_to_out_max;
  int skip_to_out_min;
  int skip_to_out_max;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(input string message);
    errors++;
    if (errors <= 10) begin
      $display("ERROR at cycle %0d: %s", cycle, message);
    end
  endtask

  function automatic logic [31:0] crc32c(input logic [K-1:0] bits, input int count);
    logic [31:0] state;
    state = 32'hFFFFFFFF;
    for (int i = 0; i < count; i++) begin
      state = ((state[0] ^ bits[i]) != 1'b0) ? ((state >> 1) ^ POLY) : (state >> 1);
    end
    return ~state;
  endfunction

  function automatic bit chance(input int percent);
    return $urandom_range(99) < percent;
  endfunction

  function automatic beat_t random_beat();
    beat_t value;
    for (int w = 0; w < BEAT_BITS / 32; w++) begin
      value[w*32+:32] = $urandom;
    end
    return value;
  endfunction

  // Draws a frame. Decisions are drawn first, with a good CRC in most frames, and the received word is the
  // decisions with a few cells changed, so the counts and the CRC outcome are known from this side alone.
  function automatic frame_c make_frame(input int index);
    frame_c f = new();
    logic [K-1:0] info;
    int flips;
    f.index = index;
    f.kind  = $urandom_range(KIND_KINDS - 1);
    if (chance(40)) begin
      f.kind = KIND_DECODE;
    end
    if (tiny) begin
      f.kind = KIND_SHORT;
    end
    f.tag = $urandom;
    f.cap = $urandom_range(31, 1);
    f.beats = IN_BEATS;
    f.length = 1'b0;
    f.erased = (f.kind == KIND_ERASED);
    f.all_zero = (f.kind == KIND_ALL_ZERO);
    if (f.kind == KIND_SHORT) begin
      f.beats  = tiny ? $urandom_range(3, 1) : $urandom_range(IN_BEATS - 1, 1);
      f.length = 1'b1;
    end
    if (f.kind == KIND_LONG) begin
      f.beats  = $urandom_range(IN_BEATS + 9, IN_BEATS + 1);
      f.length = 1'b1;
    end

    f.dec = new[IN_BEATS];
    f.rec = new[IN_BEATS];
    for (int b = 0; b < IN_BEATS; b++) begin
      f.dec[b] = random_beat();
    end
    if (chance(80)) begin
      for (int b = 0; b < OUT_BEATS; b++) begin
        info[b*BEAT_BITS+:BEAT_BITS] = f.dec[b];
      end
      f.dec[OUT_BEATS-1][BEAT_BITS-32+:32] = crc32c(info, K - 32);
    end
    for (int b = 0; b < IN_BEATS; b++) begin
      f.rec[b] = f.dec[b];
    end

    // the syndrome, zero in clean frames
    f.syndrome = '0;
    if (f.kind != KIND_CLEAN) begin
      f.weight_in = $urandom_range(SYND_W / 8, 1);
      if ($urandom_range(9) == 0) begin
        f.weight_in = SYND_W;
      end
      for (int placed = 0; placed < f.weight_in;) begin
        int row = $urandom_range(SYND_W - 1);
        if (!f.syndrome[row]) begin
          f.syndrome[row] = 1'b1;
          placed++;
        end
      end
    end
    f.weight_in = $countones(f.syndrome);
    f.enters = !(f.length || f.erased || f.all_zero || f.weight_in == 0);

    // errors the core corrects, or that stay in a frame that skips it
    if (f.enters) begin
      flips = $urandom_range(40, 1);
      for (int e = 0; e < flips; e++) begin
        int position = $urandom_range(N - 1);
        f.rec[position/BEAT_BITS][position%BEAT_BITS] = ~f.rec[position/BEAT_BITS][position%BEAT_BITS];
      end
      f.zero = ($urandom_range(3) != 0);
      f.stop = f.zero ? `ERF_HD_STOP_ZERO : 2'($urandom_range(3, 2));
      f.iterations = $urandom_range(31, 1);
      f.weight_out = f.zero ? 0 : $urandom_range(SYND_W, 1);
      f.core_cycles = $urandom_range(80, 8);
    end else begin
      f.zero = (f.weight_in == 0);
      f.stop = `ERF_HD_STOP_NONE;
      f.iterations = 0;
      f.weight_out = f.weight_in;
      f.core_cycles = 0;
      // A frame that skips the core leaves with its received bits.
      for (int b = 0; b < IN_BEATS; b++) begin
        f.dec[b] = f.rec[b];
      end
    end
    return f;
  endfunction

  // waits until the previous packet has been handed over, or is taken at this edge
  task automatic wait_start();
    while (!fill_free || rst || !((unhanded == 0) || (unhanded == 1 && hand_valid && hand_ready))) begin
      @(negedge clk);
    end
  endtask

  // Input model. Like the input unit, it starts a packet no earlier than the cycle in which the packet before it is
  // handed over. A reset drops the packet being sent, even one whose last beat went in just before it.
  task automatic send_frame(input frame_c f);
    int epoch = resets;
    bit idle;
    for (int b = 0; b < f.beats; b++) begin
      if (b == 0) begin
        wait_start();
      end
      idle = chance(gap_percent);
      while (idle && !rst) begin
        @(negedge clk);
        idle = chance(gap_percent);
      end
      if (b == 0) begin
        wait_start();
      end
      if (rst || resets != epoch) begin
        return;
      end
      if (b < IN_BEATS) begin
        fill_wr_en   = 1'b1;
        fill_wr_word = GROUP_W'(b / 4);
        fill_wr_bank = 2'(b % 4);
        fill_wr_data = f.rec[b];
      end
      @(negedge clk);
      fill_wr_en = 1'b0;
    end
    if (rst || resets != epoch) begin
      return;
    end
    f.last_in_cycle = cycle - 1;
    hand_queue.push_back(f);
    unhanded++;
  endtask

  // A frame popped before a reset is dropped, even if the reset has ended by the time its handover is due.
  initial begin : handover
    int popped_in;
    hand_valid = 1'b0;
    forever begin
      frame_c f;
      @(negedge clk);
      if (rst || hand_queue.size() == 0) begin
        continue;
      end
      f = hand_queue.pop_front();
      popped_in = resets;
      repeat ($urandom_range(3, 0)) @(negedge clk);
      if (rst || resets != popped_in) begin
        continue;
      end
      hand_valid = 1'b1;
      hand_record = '0;
      hand_record[`ERF_HD_HAND_TAG] = f.tag;
      hand_record[`ERF_HD_HAND_BEATS] = f.beats[15:0];
      hand_record[`ERF_HD_HAND_LENGTH] = f.length;
      hand_record[`ERF_HD_HAND_ERASED] = f.erased;
      hand_record[`ERF_HD_HAND_ALL_ZERO] = f.all_zero;
      hand_record[`ERF_HD_HAND_CAP] = f.cap;
      hand_syndrome = f.syndrome;
      while (!hand_ready && !rst) begin
        @(negedge clk);
      end
      if (rst) begin
        hand_valid = 1'b0;
        continue;
      end
      unhanded--;
      f.hand_cycle = cycle;
      if (f.enters) begin
        core_queue.push_back(f);
      end
      out_queue.push_back(f);
      expected_left++;
      @(negedge clk);
      hand_valid = 1'b0;
      hand_syndrome = 'x;
    end
  end

  // core model: checks reads of the decode buffer, writes the final decisions, and reports
  task automatic core_read(input int word, input frame_c f, input logic after_write, input int epoch);
    logic [WORD_BITS-1:0] want_rec;
    logic [WORD_BITS-1:0] want_dec;
    for (int k = 0; k < 4; k++) begin
      want_rec[k*BEAT_BITS+:BEAT_BITS] = f.rec[word*4+k];
      want_dec[k*BEAT_BITS+:BEAT_BITS] = after_write ? f.dec[word*4+k] : f.rec[word*4+k];
    end
    core_rd_en   = 1'b1;
    core_rd_word = GROUP_W'(word);
    @(negedge clk);
    core_rd_en = 1'b0;
    @(negedge clk);
    if (rst || resets != epoch) begin
      return;
    end
    if (core_rd_rec !== want_rec) begin
      fail($sformatf("core read of received word %0d of tag %0h", word, f.tag));
    end
    if (core_rd_dec !== want_dec) begin
      fail($sformatf("core read of decision word %0d of tag %0h", word, f.tag));
    end
  endtask

  // The core model reads a word, writes every decision word, reads one back and reports after the frame's time.
  // A reset abandons the frame.
  task automatic core_job(input frame_c f);
    int epoch = resets;
    @(negedge clk);
    if (rst || resets != epoch) begin
      return;
    end
    core_idle = 1'b0;
    core_read($urandom_range(GROUPS - 1), f, 1'b0, epoch);
    for (int g = 0; g < GROUPS && !rst && resets == epoch; g++) begin
      core_wr_en   = 1'b1;
      core_wr_word = GROUP_W'(g);
      for (int k = 0; k < 4; k++) begin
        core_wr_dec[k*BEAT_BITS+:BEAT_BITS] = f.dec[g*4+k];
      end
      @(negedge clk);
    end
    core_wr_en = 1'b0;
    if (rst || resets != epoch) begin
      return;
    end
    core_read($urandom_range(GROUPS - 1), f, 1'b1, epoch);
    while (cycle - f.start_cycle < f.core_cycles && !rst && resets == epoch) begin
      @(negedge clk);
    end
    if (rst || resets != epoch) begin
      return;
    end
    core_done = 1'b1;
    core_iterations = f.iterations;
    core_stop = f.stop;
    core_zero = f.zero;
    core_weight = 13'(f.weight_out);
    f.core_cycles = cycle - f.start_cycle + 1;
    f.done_cycle = cycle;
    @(negedge clk);
    core_done = 1'b0;
  endtask

  initial begin : core
    core_idle  = 1'b1;
    core_rd_en = 1'b0;
    core_wr_en = 1'b0;
    core_done  = 1'b0;
    forever begin
      frame_c f;
      @(negedge clk);
      if (rst || !core_start) begin
        continue;
      end
      if (core_queue.size() == 0) begin
        fail("core started with no frame expected");
        continue;
      end
      f = core_queue.pop_front();
      f.start_cycle = cycle;
      if (core_syndrome !== f.syndrome || core_cap !== f.cap) begin
        fail($sformatf("core started on tag %0h with the wrong syndrome or cap", f.tag));
      end
      core_job(f);
      core_rd_en = 1'b0;
      core_wr_en = 1'b0;
      core_done  = 1'b0;
      core_idle  = 1'b1;
    end
  end

  // expected status record of a frame, from the specification's outcome rules
  function automatic logic [127:0] expected_status(input frame_c f, output beat_t beats_out[]);
    logic [127:0] status;
    logic [K-1:0] info;
    int up;
    int down;
    logic crc_good;
    logic [2:0] outcome;
    beats_out = new[OUT_BEATS];
    up = 0;
    down = 0;
    for (int b = 0; b < IN_BEATS; b++) begin
      beat_t d = (b < f.beats) ? f.dec[b] : '0;
      beat_t r = (b < f.beats) ? f.rec[b] : '0;
      up += $countones(d & ~r);
      down += $countones(~d & r);
      if (b < OUT_BEATS) begin
        beats_out[b] = d;
        info[b*BEAT_BITS+:BEAT_BITS] = d;
      end
    end
    crc_good = (crc32c(info, K - 32) == info[K-32+:32]);
    if (f.length) outcome = `ERF_HD_OUT_LENGTH;
    else if (f.erased) outcome = `ERF_HD_OUT_ERASED;
    else if (f.all_zero) outcome = `ERF_HD_OUT_ALL_ZERO;
    else if (!f.zero) outcome = `ERF_HD_OUT_UNCORR;
    else if (!crc_good) outcome = `ERF_HD_OUT_CRC;
    else if (f.enters) outcome = `ERF_HD_OUT_CORRECTED;
    else outcome = `ERF_HD_OUT_CLEAN;
    status = '0;
    status[`ERF_HD_REC_TAG] = f.tag;
    status[`ERF_HD_REC_OUTCOME] = outcome;
    status[`ERF_HD_REC_STOP] = f.stop;
    status[`ERF_HD_REC_ITER] = f.iterations;
    status[`ERF_HD_REC_WEIGHT_IN] = 13'(f.weight_in);
    status[`ERF_HD_REC_WEIGHT_OUT] = 13'(f.weight_out);
    status[`ERF_HD_REC_FLIPS_UP] = 16'(up);
    status[`ERF_HD_REC_FLIPS_DOWN] = 16'(down);
    status[`ERF_HD_REC_BEATS] = 16'(f.beats);
    return status;
  endfunction

  // consumer: random backpressure, compares every beat
  int out_beat;
  initial begin : consumer
    frame_c f;
    beat_t want[];
    logic [127:0] want_status;
    int first_cycle;
    int last_leave_cycle;
    m_cw_tready = 1'b0;
    last_leave_cycle = 0;
    out_beat = 0;
    f = null;
    forever begin
      @(negedge clk);
      m_cw_tready = chance(ready_percent);
      if (rst) begin
        out_beat = 0;
        continue;
      end
      if (!(m_cw_tvalid && m_cw_tready)) begin
        continue;
      end
      if (out_beat == 0) begin
        if (out_queue.size() == 0) begin
          fail("output beat with no frame expected");
          continue;
        end
        f = out_queue.pop_front();
        want_status = expected_status(f, want);
        first_cycle = cycle;
      end
      if (m_cw_tdata !== want[out_beat]) begin
        fail($sformatf("beat %0d of tag %0h differs", out_beat, f.tag));
      end
      if (m_cw_tuser[0] !== (out_beat == 0) || m_cw_tlast !== (out_beat == OUT_BEATS - 1)) begin
        fail($sformatf("flags of beat %0d of tag %0h", out_beat, f.tag));
      end
      if (out_beat == OUT_BEATS - 1) begin
        if (m_cw_tuser[128:1] !== want_status) begin
          fail($sformatf("status of tag %0h: got %h want %h", f.tag, m_cw_tuser[128:1], want_status));
        end
        outcome_seen[want_status[`ERF_HD_REC_OUTCOME]]++;
        left++;
        out_beat = 0;
      end else begin
        out_beat++;
      end
      // latency of this unit's part, for a frame that found the core and the output free
      if (out_beat == 1 && ready_percent == 100 && f.hand_cycle > last_leave_cycle) begin
        measured++;
        if (f.enters) begin
          hand_to_start_min = (f.start_cycle - f.hand_cycle < hand_to_start_min) ? f.start_cycle - f.hand_cycle :
              hand_to_start_min;
          hand_to_start_max = (f.start_cycle - f.hand_cycle > hand_to_start_max) ? f.start_cycle - f.hand_cycle :
              hand_to_start_max;
          done_to_out_min = (first_cycle - f.done_cycle < done_to_out_min) ? first_cycle - f.done_cycle :
              done_to_out_min;
          done_to_out_max = (first_cycle - f.done_cycle > done_to_out_max) ? first_cycle - f.done_cycle :
              done_to_out_max;
        end else begin
          skip_to_out_min = (first_cycle - f.hand_cycle < skip_to_out_min) ? first_cycle - f.hand_cycle :
              skip_to_out_min;
          skip_to_out_max = (first_cycle - f.hand_cycle > skip_to_out_max) ? first_cycle - f.hand_cycle :
              skip_to_out_max;
        end
      end
      if (out_beat == 0) begin
        last_leave_cycle = cycle;
      end
    end
  end

  // With the consumer always ready, a packet's beats follow each other with no gap.
  logic in_packet;
  always @(negedge clk) begin
    if (rst) begin
      in_packet <= 1'b0;
    end else if (ready_percent == 100) begin
      if (in_packet && !m_cw_tvalid) begin
        fail("gap inside a packet with the consumer always ready");
      end
      if (m_cw_tvalid && m_cw_tready) begin
        in_packet <= !m_cw_tlast;
      end
    end
  end

  // A frame waiting at the drain when the previous one is released starts on the very next beat.
  int   back_to_back;
  logic follow_expected;
  always @(negedge clk) begin
    if (rst) begin
      follow_expected <= 1'b0;
    end else begin
      if (drain_release && drain_valid && ready_percent == 100) begin
        follow_expected <= 1'b1;
      end
      if (follow_expected && m_cw_tvalid && m_cw_tready && m_cw_tlast) begin
        follow_expected <= 1'b0;
        back_to_back++;
        fork
          begin
            @(negedge clk);
            if (!m_cw_tvalid || !m_cw_tuser[0]) begin
              fail("next packet did not follow the last beat at once");
            end
          end
        join_none
      end
    end
  end

  // starts in the cycle of the previous packet's handover, as the input unit makes them at line rate
  always @(posedge clk) begin
    if (!rst && fill_wr_en && fill_wr_word == 0 && fill_wr_bank == 0 && hand_valid && hand_ready) begin
      joint_starts++;
    end else if (!rst && fill_wr_en && fill_wr_word == 0 && fill_wr_bank == 0) begin
      later_starts++;
    end
  end

  // frames inside, counted from the start write to the accepted last beat
  int inside_model;
  always @(posedge clk) begin
    if (rst) begin
      inside_model <= 0;
    end else begin
      inside_model <= inside_model + ((fill_wr_en && fill_wr_word == 0 && fill_wr_bank == 0) ? 1 : 0) -
          ((m_cw_tvalid && m_cw_tready && m_cw_tlast) ? 1 : 0);
    end
  end

  always @(negedge clk) begin
    if (!rst && frames_inside !== 3'(inside_model) && frames_inside !== 3'(inside_model + 1)) begin
      fail($sformatf("frames inside %0d, expected %0d", frames_inside, inside_model));
    end
  end

  task automatic run_phase(input int count, input int ready, input int gaps, input logic with_reset);
    ready_percent = ready;
    gap_percent   = gaps;
    if (with_reset) begin
      fork
        begin
          // Reset is changed just after a rising edge, so every process sees it alike at the next falling one.
          repeat ($urandom_range(count * IN_BEATS, IN_BEATS)) @(negedge clk);
          @(posedge clk);
          rst <= 1'b1;
          resets++;
          // frames inside are dropped, and so is a packet half out
          expected_left -= out_queue.size();
          if (out_beat != 0) begin
            expected_left--;
          end
          hand_queue.delete();
          unhanded = 0;
          core_queue.delete();
          out_queue.delete();
          repeat ($urandom_range(3, 1)) @(posedge clk);
          rst <= 1'b0;
        end
      join_none
    end
    for (int i = 0; i < count; i++) begin
      frame_c f = make_frame(frames.size());
      frames.push_back(f);
      send_frame(f);
    end
    while (left < expected_left || hand_queue.size() != 0 || hand_valid) begin
      @(negedge clk);
    end
    repeat (8) @(negedge clk);
    while (left < expected_left || hand_queue.size() != 0 || hand_valid) begin
      @(negedge clk);
    end
  endtask

  initial begin
    // The simulator seeds $urandom from its own seed option, and +seed= replaces it.
    if ($value$plusargs("seed=%d", seed)) begin
      void'($urandom(seed));
    end
    errors = 0;
    cycle = 0;
    left = 0;
    measured = 0;
    expected_left = 0;
    resets = 0;
    unhanded = 0;
    joint_starts = 0;
    later_starts = 0;
    hand_to_start_min = 1 << 30;
    hand_to_start_max = -1;
    done_to_out_min = 1 << 30;
    done_to_out_max = -1;
    skip_to_out_min = 1 << 30;
    skip_to_out_max = -1;
    fill_wr_en = 1'b0;
    tiny = 1'b0;
    ready_percent = 100;
    gap_percent = 0;
    rst = 1'b1;
    repeat (4) @(negedge clk);
    rst = 1'b0;

    // line rate with an always ready consumer, then backpressure and gaps
    run_phase(FRAMES / 3, 100, 0, 1'b0);
    run_phase(FRAMES / 3, 60, 10, 1'b0);
    run_phase(FRAMES - 2 * (FRAMES / 3), 15, 0, 1'b0);

    // Packets of a few beats, so that starts often meet the previous handover and find the wait role busy.
    tiny = 1'b1;
    run_phase(40, 100, 0, 1'b0);
    tiny = 1'b0;
    for (int r = 0; r < 4; r++) begin
      run_phase(8, 50 + 25 * (r % 2), 5, 1'b1);
    end
    run_phase(6, 100, 0, 1'b0);
    repeat (20) @(negedge clk);

    if (frames_inside !== 0) begin
      fail($sformatf("%0d frames inside after the last left", frames_inside));
    end
    $display(
        "frames %0d, outcomes clean %0d corrected %0d uncorrectable %0d crc %0d erased %0d all-zero %0d length %0d",
        left, outcome_seen[0], outcome_seen[1], outcome_seen[2], outcome_seen[3], outcome_seen[4], outcome_seen[5],
        outcome_seen[6]);
    if (hand_to_start_max >= 0) begin
      $display("cycles from handover to core start %0d to %0d, core done to first beat %0d to %0d", hand_to_start_min,
               hand_to_start_max, done_to_out_min, done_to_out_max);
    end
    if (skip_to_out_max >= 0) begin
      $display("cycles from handover to first beat of a frame that skips the core %0d to %0d", skip_to_out_min,
               skip_to_out_max);
    end
    $display("frames timed with the core and the output free: %0d", measured);
    $display("resets in mid-traffic: %0d", resets);
    $display("back-to-back packets checked: %0d", back_to_back);
    $display("starts in the cycle of the previous handover %0d, later %0d", joint_starts, later_starts);
    if (errors == 0 && left == expected_left && left >= FRAMES && back_to_back > 0 && resets == 4 &&
        joint_starts > 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors, %0d of %0d frames left, %0d back-to-back, %0d resets, %0d joint starts",
               errors, left, expected_left, back_to_back, resets, joint_starts);
    end
    $finish;
  end

  initial begin
    #2000000;
    $display("TEST FAILED: time-out at cycle %0d", cycle);
    $finish;
  end

endmodule
