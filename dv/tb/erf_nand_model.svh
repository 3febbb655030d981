// NAND die model: per-cell threshold voltages and the integer read rule

typedef bit [35:0] erf_page_key;  // {channel, die, plane, block, wordline}
typedef bit [23:0] erf_block_key;  // {channel, die, plane, block}

typedef enum int {
  ERF_DIE_OK,
  ERF_DIE_FAIL,  // every read answers fail status
  ERF_DIE_ZERO   // every read returns all zeros
} erf_die_mode_e;

class erf_nand_model;
  localparam int OFFSET_UNIT = 10;
  localparam int DISTURB_CEIL = 0;
  int n;
  int levels[8] = '{0, 0, 850, 1550, 2250, 2950, 3650, 4350};
  shortint images[erf_page_key][];
  int block_reads[erf_block_key];
  int die_disturb_reads[int];  // reads per disturb step, 0 for none
  int die_disturb_step[int];
  erf_die_mode_e die_mode[int];
  bit stuck[int][int];  // die index -> bitline -> value read
  int missing_reads;

  function new(int z);
    n = 144 * z;
  endfunction

  static function erf_page_key page_key(bit [3:0] chan, bit [2:0] die, bit plane, bit [15:0] block, bit [11:0] wl);
    return {chan, die, plane, block, wl};
  endfunction

  static function erf_block_key block_key_of(erf_page_key key);
    return key[35:12];
  endfunction

  function bit load_image(erf_page_key key, string path);
    int fd, value, count;
    shortint image[];
    fd = $fopen(path, "r");
    if (fd == 0) begin
      erf_log::error($sformatf("cannot open voltage image %s", path));
      return 0;
    end
    image = new[n];
    count = 0;
    while (count < n && $fscanf(
        fd, "%h", value
    ) == 1) begin
      image[count] = shortint'(value[15:0]);
      count++;
    end
    $fclose(fd);
    if (count != n) begin
      erf_log::error($sformatf("voltage image %s has %0d cells, expected %0d", path, count, n));
      return 0;
    end
    images[key] = image;
    return 1;
  endfunction

  function int threshold(int level, byte offset);
    return levels[level] + OFFSET_UNIT * int'(offset);
  endfunction

  // Senses a whole page and returns 0 where the die answers fail status. A page read counts the
  // page's thresholds at or below the voltage and reads 1 when that count is even. A level sense
  // reads 1 below its one threshold.
  function bit sense(erf_page_key key, bit level_sense, int level, int page_type, byte offsets[4], ref bit cells[]);
    erf_block_key bkey = block_key_of(key);
    int die_index = {key[35:32], key[31:29]};
    int reads_before;
    int shift;
    int page_levels[$];
    cells = new[n];

    if (die_mode.exists(die_index) && die_mode[die_index] == ERF_DIE_FAIL) return 0;
    if (die_mode.exists(die_index) && die_mode[die_index] == ERF_DIE_ZERO) return 1;
    if (!images.exists(key)) begin
      missing_reads++;
      return 0;
    end

    reads_before = block_reads.exists(bkey) ? block_reads[bkey] : 0;
    block_reads[bkey] = reads_before + 1;
    if (!level_sense && page_type > 2 || level_sense && (level < 1 || level > 7)) return 0;
    shift = 0;
    if (die_disturb_reads.exists(die_index) && die_disturb_reads[die_index] > 0)
      shift = die_disturb_step[die_index] * (reads_before / die_disturb_reads[die_index]);

    case (page_type)
      0: page_levels = '{1, 5};
      1: page_levels = '{2, 4, 6};
      default: page_levels = '{3, 7};
    endcase

    for (int i = 0; i < n; i++) begin
      int voltage = int'(images[key][i]);
      if (voltage < DISTURB_CEIL) voltage += shift;
      if (level_sense) begin
        cells[i] = voltage < threshold(level, offsets[0]);
      end else begin
        int above = 0;
        foreach (page_levels[k]) if (voltage >= threshold(page_levels[k], offsets[k])) above++;
        cells[i] = (above % 2) == 0;
      end
      if (stuck.exists(die_index) && stuck[die_index].exists(i)) cells[i] = stuck[die_index][i];
    end
    return 1;
  endfunction
endclass
