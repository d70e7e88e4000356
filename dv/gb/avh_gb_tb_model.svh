// Job descriptor: functions, epoch and the regions of every channel
class avh_gb_tb_job;
  int unsigned log2_buckets = 6;
  bit [15:0]   epoch = 16'd1;
  int unsigned fn_a = GbTbFnSum;
  bit          signed_a;
  int unsigned fn_b = GbTbFnNone;
  bit          signed_b;
  int unsigned channels = TbMaxChannels;
  tb_addr_t    table_base[TbMaxChannels];
  tb_addr_t    ovf_base[TbMaxChannels];
  tb_addr_t    ovf_limit[TbMaxChannels];

  function longint unsigned table_bytes();
    return longint'(GbTbBucketBytes) << log2_buckets;
  endfunction

  function longint unsigned ovf_buckets(int unsigned c);
    return (ovf_limit[c] - ovf_base[c]) / GbTbBucketBytes;
  endfunction

  // Table and overflow region of each channel side by side from start, 4 KiB apart
  function void place(int unsigned channels, int unsigned ovf_buckets, tb_addr_t start = 0);
    tb_addr_t        addr;
    longint unsigned span;
    this.channels = channels;
    span = table_bytes() + longint'(ovf_buckets) * GbTbBucketBytes;
    span = (span + 4095) & ~longint'(4095);
    addr = start;
    for (int c = 0; c < TbMaxChannels; c++) begin
      table_base[c] = addr;
      ovf_base[c] = addr + tb_addr_t'(table_bytes());
      ovf_limit[c] = ovf_base[c] + tb_addr_t'(longint'(ovf_buckets) * GbTbBucketBytes);
      if (c < channels) addr += tb_addr_t'(span + 4096);
    end
  endfunction

  function bit [31:0] job_word();
    bit [31:0] word;
    word = '0;
    word[4:0] = 5'(log2_buckets);
    word[10:8] = 3'(fn_a);
    word[11] = signed_a;
    word[14:12] = 3'(fn_b);
    word[15] = signed_b;
    return word;
  endfunction

  function string text();
    return $sformatf("log2_buckets %0d epoch %h A %s B %s", log2_buckets, epoch, gb_fn_name(fn_a, signed_a),
                     gb_fn_name(fn_b, signed_b));
  endfunction
endclass

// Reference model: every group's count and aggregates, and the job counters
class avh_gb_tb_model;
  typedef struct {
    bit [47:0] count;
    bit [71:0] a;
    bit [71:0] b;
  } group_t;

  group_t          groups[bit [63:0]];
  int unsigned     fn_a;
  bit              signed_a;
  int unsigned     fn_b;
  bit              signed_b;
  int unsigned     channels;
  int unsigned     log2_buckets;
  longint unsigned accepted;
  longint unsigned applied;
  longint unsigned dropped;
  longint unsigned batches;

  function void begin_job(avh_gb_tb_job job);
    groups.delete();
    fn_a = job.fn_a;
    signed_a = job.signed_a;
    fn_b = job.fn_b;
    signed_b = job.signed_b;
    channels = job.channels;
    log2_buckets = job.log2_buckets;
    accepted = 0;
    applied = 0;
    dropped = 0;
    batches = 0;
  endfunction

  static function bit [71:0] extend(bit [63:0] value, bit is_signed);
    return {{8{is_signed & value[63]}}, value};
  endfunction

  static function bit below(bit [63:0] x, bit [63:0] y, bit is_signed);
    if (is_signed) return $signed(x) < $signed(y);
    return x < y;
  endfunction

  static function bit [71:0] first_value(int unsigned fn, bit is_signed, bit [63:0] value);
    case (fn)
      GbTbFnSum: return extend(value, is_signed);
      GbTbFnMin, GbTbFnMax: return {8'h00, value};
      default: return '0;
    endcase
  endfunction

  static function bit [71:0] next_value(int unsigned fn, bit is_signed, bit [71:0] field, bit [63:0] value);
    case (fn)
      GbTbFnSum: return field + extend(value, is_signed);
      GbTbFnMin: return below(value, field[63:0], is_signed) ? {8'h00, value} : field;
      GbTbFnMax: return below(field[63:0], value, is_signed) ? {8'h00, value} : field;
      default: return '0;
    endcase
  endfunction

  // Tuple taken and applied
  function void apply(bit [63:0] key, bit [63:0] value);
    accepted++;
    applied++;
    if (!groups.exists(key)) begin
      group_t g;
      g.count = 48'd1;
      g.a = first_value(fn_a, signed_a, value);
      g.b = first_value(fn_b, signed_b, value);
      groups[key] = g;
      return;
    end
    groups[key].count = groups[key].count + 48'd1;
    groups[key].a = next_value(fn_a, signed_a, groups[key].a, value);
    groups[key].b = next_value(fn_b, signed_b, groups[key].b, value);
  endfunction

  // Group found in memory before the job, not counted as applied
  function void plant(bit [63:0] key, bit [47:0] count, bit [71:0] a, bit [71:0] b);
    group_t g;
    g.count = count;
    g.a = a;
    g.b = b;
    groups[key] = g;
  endfunction

  function void batch_closed();
    batches++;
  endfunction

  function bit has(bit [63:0] key);
    return groups.exists(key);
  endfunction

  function bit [255:0] record(bit [63:0] key);
    group_t g;
    g = groups[key];
    return {g.b[63:0], g.a[63:0], g.b[71:64], g.a[71:64], g.count, key};
  endfunction

  function longint unsigned group_count();
    return groups.num();
  endfunction

  // Distinct home buckets of the groups, a lower bound on reads and writes
  function longint unsigned home_buckets();
    bit seen[bit [63:0]];
    foreach (groups[key]) seen[{32'(tb_channel_of(key, channels)), 32'(tb_index_of(key, log2_buckets))}] = 1;
    return seen.num();
  endfunction
endclass
