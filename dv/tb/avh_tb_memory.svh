// Timing and readiness knobs shared by every memory port
class avh_tb_mem_knobs;
  int unsigned lat_min = 100;
  int unsigned lat_max = 200;
  bit          interleave = 1'b1;   // read beats of different IDs interleaved
  bit          aw_wait_w = 1'b0;    // AWREADY only once the burst's W data is in
  int unsigned ar_ready_pct = 100;
  int unsigned aw_ready_pct = 100;
  int unsigned w_ready_pct = 100;
  int unsigned r_valid_pct = 100;
  int unsigned b_valid_pct = 100;
  bit          hold_ar = 1'b0;      // ARREADY forced low
  bit          hold_aw = 1'b0;      // AWREADY forced low
  bit          hold_w = 1'b0;       // WREADY forced low
  bit          bucket_bursts = 1'b0;  // 128-byte buckets in bursts of 32-byte beats, with WSTRB
  int unsigned id_limit = 64;       // IDs from 0 to id_limit - 1, with bucket_bursts
  bit          in_order = 1'b0;     // R and B picked oldest first, so that a job's timing repeats
  int unsigned max_reads = TbMaxOutstanding;   // outstanding on a port
  int unsigned max_writes = TbMaxOutstanding;
  int unsigned max_writes_per_id = 0;          // 0 for no limit

  function void set_random(int unsigned percent);
    ar_ready_pct = percent;
    aw_ready_pct = percent;
    w_ready_pct = percent;
    r_valid_pct = percent;
    b_valid_pct = percent;
  endfunction

  function void set_ready();
    set_random(100);
  endfunction

  function void release_holds();
    hold_ar = 0;
    hold_aw = 0;
    hold_w = 0;
  endfunction
endclass

// Sparse memory of 64-byte lines shared by all ports
class avh_tb_memory;
  typedef bit [27:0] line_t;

  typedef struct {
    tb_addr_t base;
    tb_addr_t limit;
  } region_t;

  bit [511:0] lines[line_t];
  region_t    zero_regions[$];
  bit [1:0]   read_error[line_t];
  bit [1:0]   write_error[line_t];
  int unsigned random_lines;

  static function line_t line_of(tb_addr_t addr);
    return line_t'(addr >> 6);
  endfunction

  function bit in_zero_region(tb_addr_t addr);
    foreach (zero_regions[i]) begin
      if (addr >= zero_regions[i].base && addr < zero_regions[i].limit) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Lines never written read as random data, stable once drawn
  function bit [511:0] read_line(tb_addr_t addr);
    line_t      line;
    bit [511:0] data;
    line = line_of(addr);
    if (lines.exists(line)) return lines[line];
    if (in_zero_region(addr)) return '0;
    for (int w = 0; w < 16; w++) data[32*w+:32] = $urandom();
    lines[line] = data;
    random_lines++;
    return data;
  endfunction

  function void write_line(tb_addr_t addr, bit [511:0] data, bit [63:0] strb);
    bit [511:0] old;
    line_t      line;
    line = line_of(addr);
    if (strb != '1) begin
      old = read_line(addr);
      for (int b = 0; b < 64; b++) if (!strb[b]) data[8*b+:8] = old[8*b+:8];
    end
    lines[line] = data;
  endfunction

  // Backdoor zero fill of [base, base + bytes)
  function void zero(tb_addr_t base, longint unsigned bytes);
    region_t region;
    line_t   line;
    line_t   last;
    region.base = base;
    region.limit = tb_addr_t'(base + bytes);
    zero_regions.push_back(region);
    line = line_of(base);
    last = line_of(tb_addr_t'(base + bytes - 1));
    // Simulators differ on next() from a key that is not in the array, so the
    // lines are found by walking whichever is shorter, the array or the range
    if (longint'(lines.num()) < longint'(last - line) + 1) begin
      line_t doomed[$];
      foreach (lines[key]) if (key >= line && key <= last) doomed.push_back(key);
      foreach (doomed[i]) lines.delete(doomed[i]);
    end else begin
      for (line_t key = line; key <= last; key++) if (lines.exists(key)) lines.delete(key);
    end
  endfunction

  function void clear_errors();
    read_error.delete();
    write_error.delete();
  endfunction

  function void inject_read_error(tb_addr_t addr, bit [1:0] resp);
    read_error[line_of(addr)] = resp;
  endfunction

  function void inject_write_error(tb_addr_t addr, bit [1:0] resp);
    write_error[line_of(addr)] = resp;
  endfunction

  function bit [1:0] read_resp(tb_addr_t addr);
    line_t line;
    line = line_of(addr);
    return read_error.exists(line) ? read_error[line] : TbRespOkay;
  endfunction

  function bit [1:0] write_resp(tb_addr_t addr);
    line_t line;
    line = line_of(addr);
    return write_error.exists(line) ? write_error[line] : TbRespOkay;
  endfunction
endclass
