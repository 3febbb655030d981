// Stimulus and expected output of one model case

typedef enum {
  STEP_APB,
  STEP_BEAT,
  STEP_SYNC,
  STEP_READ,
  STEP_IRQ,
  STEP_RESET
} erf_hd_tb_step_kind_e;

typedef struct {
  erf_hd_tb_step_kind_e kind;
  bit [15:0]            address;
  bit [31:0]            data;
  bit [31:0]            mask;
  bit                   error;
  bit [16:0]            user;
  bit                   last;
  bit [255:0]           beat;
} erf_hd_tb_step_t;

typedef struct {
  int           phase;
  logic         last;
  logic [128:0] user;
  logic [255:0] data;
} erf_hd_tb_out_beat_t;

class erf_hd_tb_case;
  string               folder;
  int                  circ;
  erf_hd_tb_step_t     steps   [$];
  erf_hd_tb_out_beat_t expected[$];

  function new(string folder);
    this.folder = folder;
    circ = 0;
  endfunction

  static function bit skip(string line);
    if (line.len() < 2) return 1;
    return line.substr(0, 1) == "//";
  endfunction

  // Returns 0 when a file is missing or holds a line it does not know.
  function bit load();
    int fd;
    string line;
    string word;
    erf_hd_tb_step_t step;
    erf_hd_tb_out_beat_t out;
    int count;
    int number;

    fd = $fopen({folder, "/stimulus.txt"}, "r");
    if (fd == 0) begin
      erf_hd_tb_log::error({"cannot open ", folder, "/stimulus.txt"});
      return 0;
    end
    while (!$feof(
        fd
    )) begin
      line = "";
      void'($fgets(line, fd));
      if (skip(line)) continue;
      void'($sscanf(line, "%s", word));
      step.kind = STEP_SYNC;
      step.address = '0;
      step.data = '0;
      step.mask = '0;
      step.error = 1'b0;
      step.user = '0;
      step.last = 1'b0;
      step.beat = '0;
      if (word == "circ") begin
        count = $sscanf(line, "circ %d", circ);
      end else if (word == "apb") begin
        step.kind = STEP_APB;
        count = $sscanf(line, "apb %h %h %d", step.address, step.data, number);
        step.error = number[0];
        steps.push_back(step);
      end else if (word == "beat") begin
        step.kind = STEP_BEAT;
        count = $sscanf(line, "beat %h %d %h", step.user, number, step.beat);
        step.last = number[0];
        steps.push_back(step);
      end else if (word == "sync") begin
        step.kind = STEP_SYNC;
        steps.push_back(step);
      end else if (word == "read") begin
        step.kind = STEP_READ;
        count = $sscanf(line, "read %h %h %h", step.address, step.data, step.mask);
        steps.push_back(step);
      end else if (word == "irq") begin
        step.kind = STEP_IRQ;
        count = $sscanf(line, "irq %d", number);
        step.data = number;
        steps.push_back(step);
      end else if (word == "reset") begin
        step.kind = STEP_RESET;
        steps.push_back(step);
      end else begin
        erf_hd_tb_log::error({"unknown stimulus line: ", line});
        $fclose(fd);
        return 0;
      end
    end
    $fclose(fd);

    fd = $fopen({folder, "/expected.txt"}, "r");
    if (fd == 0) begin
      erf_hd_tb_log::error({"cannot open ", folder, "/expected.txt"});
      return 0;
    end
    while (!$feof(
        fd
    )) begin
      line = "";
      void'($fgets(line, fd));
      if (skip(line)) continue;
      count = $sscanf(line, "out %d %d %h %h", out.phase, number, out.user, out.data);
      if (count != 4) begin
        erf_hd_tb_log::error({"bad expected line: ", line});
        $fclose(fd);
        return 0;
      end
      out.last = number[0];
      expected.push_back(out);
    end
    $fclose(fd);

    if (circ == 0 || steps.size() == 0) begin
      erf_hd_tb_log::error({folder, " holds no circ line or no steps"});
      return 0;
    end
    return 1;
  endfunction

  function int beats();
    int total = 0;
    foreach (steps[i]) if (steps[i].kind == STEP_BEAT) total++;
    return total;
  endfunction
endclass
