// Shared state of the behavioral AXI memory and its requesters
package tb_axi_pkg;

  typedef struct {
    longint lo;
    longint hi;
    bit write;
  } err_range_t;

  // Memory contents by beat address; unwritten beats read as pattern()
  logic [255:0] mem[longint];

  // Knobs, set by a testbench before traffic starts
  int unsigned latency_min = 0;
  int unsigned latency_max = 200;
  int unsigned b_extra = 0;
  int unsigned ready_pct = 70;
  int unsigned resp_gap_pct = 20;
  int unsigned rd_err_permille = 0;
  int unsigned wr_err_permille = 0;
  err_range_t err_ranges[$];

  function automatic longint unsigned mix(longint unsigned x);
    longint unsigned h;
    h = x * 64'h9E3779B97F4A7C15;
    h = h ^ (h >> 29);
    h = h * 64'hBF58476D1CE4E5B9;
    h = h ^ (h >> 32);
    return h;
  endfunction

  function automatic logic [255:0] pattern(longint beat_addr);
    logic [255:0] word;
    for (int i = 0; i < 4; i++) word[64*i+:64] = mix(longint'(beat_addr) * 4 + i + 1);
    return word;
  endfunction

  function automatic logic [255:0] read_beat(longint beat_addr);
    if (mem.exists(beat_addr)) return mem[beat_addr];
    return pattern(beat_addr);
  endfunction

  // SLVERR for a whole burst, decided by its start address so requesters can predict it
  function automatic bit burst_err(longint addr, bit write);
    foreach (err_ranges[i]) begin
      if (err_ranges[i].write == write && addr >= err_ranges[i].lo && addr < err_ranges[i].hi) return 1'b1;
    end
    if (write) return (mix(longint'(addr) ^ 64'h5A5A) % 1000) < wr_err_permille;
    return (mix(longint'(addr) ^ 64'hA5A5) % 1000) < rd_err_permille;
  endfunction

endpackage
