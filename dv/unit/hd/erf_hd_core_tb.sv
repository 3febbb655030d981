`include "erf_hd_defs.vh"

// Unit test of erf_hd_core against the reference model's bit-flip core
module erf_hd_core_tb;

  parameter int CIRC = 64;

  localparam int Z = CIRC;
  localparam int GROUPS = 9 * Z / 64;
  localparam int GROUP_W = $clog2(GROUPS);
  localparam int SHIFT_W = $clog2(Z);
  localparam int ENTRY_W = 4 + SHIFT_W;
  localparam int GROUP_ENTRIES = 4096 / Z;
  localparam int SYND_W = 16 * Z;
  localparam int N = 144 * Z;
  localparam int LINES = N / 256;
  localparam int SYND_LINES = SYND_W / 256;
  localparam int BITS = 1024;
  localparam int MAX_STEPS = 31 * GROUPS;
  localparam int FRAME_TIMEOUT = MAX_STEPS + 200;

  logic clk;
  logic rst;

  logic [`ERF_HD_SCHED_W-1:0] schedule;
  logic core_idle;
  logic core_start;
  logic [SYND_W-1:0] core_syndrome;
  logic [4:0] core_cap;
  logic [GROUP_W-1:0] core_group;
  logic [GROUP_ENTRIES*ENTRY_W-1:0] core_entries;
  logic core_rd_en;
  logic [GROUP_W-1:0] core_rd_word;
  logic [BITS-1:0] core_rd_dec;
  logic [BITS-1:0] core_rd_rec;
  logic core_wr_en;
  logic [GROUP_W-1:0] core_wr_word;
  logic [BITS-1:0] core_wr_dec;
  logic core_done;
  logic [4:0] core_iterations;
  logic [1:0] core_stop;
  logic core_zero;
  logic [12:0] core_weight;

  erf_hd_core #(
      .CIRC(CIRC)
  ) u_dut (
      .clk            (clk),
      .rst            (rst),
      .schedule       (schedule),
      .core_idle      (core_idle),
      .core_start     (core_start),
      .core_syndrome  (core_syndrome),
      .core_cap       (core_cap),
      .core_group     (core_group),
      .core_entries   (core_entries),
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
      .core_weight    (core_weight)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // case vectors from the model
  string vector_dir;
  logic [11:0] tables[2][576];
  logic [11:0] table_load[576];
  logic [255:0] rx_lines[LINES];
  logic [255:0] syn_lines[SYND_LINES];
  logic [255:0] dec_lines[LINES];
  logic [31:0] trace[MAX_STEPS];

  int errors;
  int active_table;

  // column table, one registered read per cycle
  always @(posedge clk) begin
    for (int i = 0; i < GROUP_ENTRIES; i++) begin
      logic [11:0] word;
      word = tables[active_table][int'(core_group)*GROUP_ENTRIES+i];
      core_entries[i*ENTRY_W+:ENTRY_W] <= {word[11:8], word[SHIFT_W-1:0]};
    end
  end

  // decode buffer, reads two cycles after the address
  logic [BITS-1:0] dec_mem[GROUPS];
  logic [BITS-1:0] rec_mem[GROUPS];
  logic read_en_reg;
  logic [GROUP_W-1:0] read_word_reg;

  always @(posedge clk) begin
    read_en_reg   <= core_rd_en;
    read_word_reg <= core_rd_word;
    if (read_en_reg && int'(read_word_reg) < GROUPS) begin
      core_rd_dec <= dec_mem[read_word_reg];
      core_rd_rec <= rec_mem[read_word_reg];
    end else begin
      core_rd_dec <= 'x;
      core_rd_rec <= 'x;
    end
  end

  // commits against the model's trace of flips and syndrome weight per step
  logic watching;
  int   commits;
  int   case_steps;
  logic weight_due;
  int   weight_step;

  always @(posedge clk) begin
    weight_due <= 1'b0;
    // A commit in the first cycle of a reset belongs to the frame being dropped.
    if (core_wr_en && !rst) begin
      if (!watching) begin
        errors++;
        $error("commit of word %0d outside a case", core_wr_word);
      end else if (int'(core_wr_word) >= GROUPS) begin
        errors++;
        $error("commit of word %0d past the last group", core_wr_word);
      end else if (commits >= case_steps) begin
        errors++;
        $error("commit %0d where the model applies %0d steps", commits, case_steps);
      end else begin
        if (int'(core_wr_word) != commits % GROUPS) begin
          errors++;
          $error("commit %0d writes word %0d, step's group is %0d", commits, core_wr_word, commits % GROUPS);
        end
        if ($countones(dec_mem[core_wr_word] ^ core_wr_dec) != int'(trace[commits][31:16])) begin
          errors++;
          $error("step %0d flips %0d cells, model %0d", commits, $countones(dec_mem[core_wr_word] ^ core_wr_dec),
                 trace[commits][31:16]);
        end
        weight_due  <= 1'b1;
        weight_step <= commits;
      end
      dec_mem[core_wr_word] <= core_wr_dec;
      commits++;
    end
    // The core's syndrome register is read here only to place a mismatch at its step.
    if (weight_due && $countones(u_dut.u_synd.syndrome_reg) != int'(trace[weight_step][15:0])) begin
      errors++;
      $error("syndrome weight %0d after step %0d, model %0d", $countones(u_dut.u_synd.syndrome_reg), weight_step,
             trace[weight_step][15:0]);
    end
  end

  // nothing leaves the core during reset
  always @(posedge clk) begin
    if (rst && $past(rst) && (core_wr_en || core_rd_en || core_done || !core_idle)) begin
      errors++;
      $error("core active in reset");
    end
  end

  task automatic load_case(input int number, input int table_id);
    string prefix;
    prefix = $sformatf("%s/case%03d", vector_dir, number);
    for (int i = 0; i < MAX_STEPS; i++) trace[i] = 'x;
    $readmemh({prefix, "_rx.hex"}, rx_lines);
    $readmemh({prefix, "_syn.hex"}, syn_lines);
    $readmemh({prefix, "_dec.hex"}, dec_lines);
    $readmemh({prefix, "_trace.hex"}, trace);
    for (int g = 0; g < GROUPS; g++) begin
      for (int k = 0; k < 4; k++) begin
        rec_mem[g][256*k+:256] = rx_lines[4*g+k];
        dec_mem[g][256*k+:256] = rx_lines[4*g+k];
      end
    end
    active_table = table_id;
  endtask

  task automatic start_frame(input int cap);
    while (!core_idle) @(negedge clk);
    core_start = 1'b1;
    for (int i = 0; i < SYND_LINES; i++) core_syndrome[256*i+:256] = syn_lines[i];
    core_cap = 5'(cap);
    commits  = 0;
    watching = 1'b1;
    @(negedge clk);
    core_start = 1'b0;
    core_syndrome = 'x;
    core_cap = 'x;
  endtask

  task automatic finish_frame(input string name, input int exp_iterations, input int exp_stop, input int exp_weight,
                              input int exp_zero, output int pass);
    int waited;
    int case_errors;
    case_errors = errors;
    waited = 0;
    while (!core_done && waited < FRAME_TIMEOUT) begin
      @(negedge clk);
      waited++;
    end
    if (!core_done) begin
      errors++;
      $error("%s: no done after %0d cycles", name, waited);
    end else begin
      if (int'(core_iterations) != exp_iterations || int'(core_stop) != exp_stop || int'(core_weight) != exp_weight
          || int'(core_zero) != exp_zero) begin
        errors++;
        $error("%s: iterations %0d stop %0d weight %0d zero %0d, model %0d %0d %0d %0d", name, core_iterations,
               core_stop, core_weight, core_zero, exp_iterations, exp_stop, exp_weight, exp_zero);
      end
      @(negedge clk);
      if (core_done) begin
        errors++;
        $error("%s: done held for a second cycle", name);
      end
    end
    watching = 1'b0;
    if (commits != case_steps) begin
      errors++;
      $error("%s: %0d commits, model %0d steps", name, commits, case_steps);
    end
    for (int g = 0; g < GROUPS; g++) begin
      for (int k = 0; k < 4; k++) begin
        if (dec_mem[g][256*k+:256] !== dec_lines[4*g+k]) begin
          errors++;
          $error("%s: decisions of group %0d bank %0d differ from the model", name, g, k);
        end
      end
    end
    pass = (errors == case_errors) ? 1 : 0;
  endtask

  task automatic reset_for(input int cycles);
    rst = 1'b1;
    watching = 1'b0;
    repeat (cycles) @(negedge clk);
    rst = 1'b0;
  endtask

  int seed;
  int file;
  int count;
  int stale;
  int passed;
  int failed;
  int reset_case;
  int stops_seen[4];
  string line;

  initial begin
    int number;
    int table_id;
    int cap;
    logic [95:0] sched;
    int exp_iterations;
    int exp_stop;
    int exp_weight;
    int exp_zero;
    int steps;
    string name;
    int pass;
    int fields;

    // The simulator seeds $urandom from its own seed option, and +seed= replaces it.
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    if (!$value$plusargs("VECTORS=%s", vector_dir)) vector_dir = $sformatf("dv/unit/hd/vectors_c%0d", CIRC);
    errors = 0;
    passed = 0;
    failed = 0;
    watching = 1'b0;
    commits = 0;
    case_steps = 0;
    active_table = 0;
    core_start = 1'b0;
    core_syndrome = 'x;
    core_cap = 'x;
    schedule = `ERF_HD_SCHED_RESET;
    for (int t = 0; t < 2; t++) begin
      $readmemh($sformatf("%s/table%0d.hex", vector_dir, t), table_load);
      for (int e = 0; e < 576; e++) tables[t][e] = table_load[e];
    end

    rst = 1'b1;
    repeat (4) @(negedge clk);
    rst  = 1'b0;

    file = $fopen({vector_dir, "/index.txt"}, "r");
    if (file == 0) begin
      $display("TEST FAILED: no case index in %s", vector_dir);
      $finish;
    end
    count = -1;
    while (count < 0 && $fgets(
        line, file
    ) != 0) begin
      if (line.substr(0, 1) != "//") void'($sscanf(line, "%d %d", count, stale));
    end
    if (stale != `ERF_HD_STALE) begin
      $display("TEST FAILED: vectors made with a stale window of %0d, the design has %0d", stale, `ERF_HD_STALE);
      $finish;
    end
    reset_case = $urandom_range(count - 1);

    for (int c = 0; c < count; c++) begin
      if ($fgets(line, file) == 0) begin
        errors++;
        $error("index ends after %0d of %0d cases", c, count);
        break;
      end
      fields = $sscanf(
          line,
          "%d %d %d %h %d %d %d %d %d %s",
          number,
          table_id,
          cap,
          sched,
          exp_iterations,
          exp_stop,
          exp_weight,
          exp_zero,
          steps,
          name
      );
      if (fields != 10) begin
        errors++;
        $error("index line %0d unreadable: %s", c, line);
        continue;
      end
      load_case(number, table_id);
      schedule   = sched;
      case_steps = steps;
      repeat ($urandom_range(3)) @(negedge clk);

      // One case per run is cut by a reset and started again in the first cycle after it.
      if (c == reset_case) begin
        start_frame(cap);
        repeat ($urandom_range(steps + 12, 1)) @(negedge clk);
        reset_for($urandom_range(3, 1));
        load_case(number, table_id);
      end

      start_frame(cap);
      finish_frame(name, exp_iterations, exp_stop, exp_weight, exp_zero, pass);
      stops_seen[exp_stop]++;
      if (pass != 0) begin
        passed++;
      end else begin
        failed++;
        $display("case %0d %s failed", number, name);
      end
    end
    $fclose(file);

    if (stops_seen[1] == 0 || stops_seen[2] == 0 || stops_seen[3] == 0) begin
      errors++;
      $error("the cases miss a stop rule: zero %0d, no progress %0d, cap %0d", stops_seen[1], stops_seen[2],
             stops_seen[3]);
    end
    if (errors == 0 && passed == count) begin
      $display("TEST PASSED: %0d cases at CIRC %0d, reset in case %0d", passed, CIRC, reset_case);
    end else begin
      $display("TEST FAILED: %0d of %0d cases failed, %0d errors", failed, count, errors);
    end
    $finish;
  end

endmodule
