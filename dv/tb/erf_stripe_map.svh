// Stripe map as firmware last wrote it, for telling a job's member reads apart

class erf_stripe_map;
  localparam bit [15:0] GROUP_BASE = 16'h4000;
  localparam bit [15:0] MEMBER_BASE = 16'h5000;
  bit [8:0] group_words[128];
  bit [9:0] member_words[1024];
  int stripe_max;

  function new(int stripe_max);
    this.stripe_max = stripe_max;
  endfunction

  // accepted writes only
  function void written(bit [15:0] addr, bit [31:0] data);
    if (addr >= GROUP_BASE && addr < GROUP_BASE + 16'd512) group_words[(addr-GROUP_BASE)/4] = {data[8], 3'd0, data[4:0]};
    else if (addr >= MEMBER_BASE && addr < MEMBER_BASE + 16'd4096)
      member_words[(addr-MEMBER_BASE)/4] = {data[9:8], 1'b0, data[6:0]};
  endfunction

  // A die of the job's group other than the job's own die
  function bit is_member(bit [3:0] job_chan, bit [2:0] job_die, bit [3:0] chan, bit [2:0] die);
    bit [8:0] entry = group_words[{job_chan, job_die}];
    if (!entry[8] || {chan, die} == {job_chan, job_die}) return 0;
    for (int slot = 0; slot <= stripe_max; slot++) begin
      bit [9:0] word = member_words[entry[4:0]*32+slot];
      if (word[8] && word[3:0] == chan && word[6:4] == die) return 1;
    end
    return 0;
  endfunction
endclass
