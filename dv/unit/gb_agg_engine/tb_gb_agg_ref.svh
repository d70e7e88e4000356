// HASH (the join's finalizer and its inverse)
function automatic logic [63:0] tb_hash(logic [63:0] key);
  logic [63:0] h;
  h = key;
  h = h ^ (h >> 33);
  h = h * 64'hff51afd7ed558ccd;
  h = h ^ (h >> 33);
  h = h * 64'hc4ceb9fe1a85ec53;
  h = h ^ (h >> 33);
  return h;
endfunction

function automatic logic [63:0] tb_unhash(logic [63:0] hash);
  logic [63:0] h;
  h = hash;
  h = h ^ (h >> 33);
  h = h * 64'h9cb4b2f8129337db;
  h = h ^ (h >> 33);
  h = h * 64'h4f74430c22a54005;
  h = h ^ (h >> 33);
  return h;
endfunction

function automatic int unsigned tb_index(logic [63:0] key, int unsigned log2_buckets);
  return int'((tb_hash(key) >> IndexLsb) & ((64'd1 << log2_buckets) - 1));
endfunction

// A fresh key whose home bucket is index
function automatic logic [63:0] tb_key_at(int unsigned index, int unsigned log2_buckets);
  logic [63:0] h;
  h = {$urandom, $urandom};
  for (int unsigned b = 0; b < log2_buckets; b++) h[IndexLsb+b] = index[b];
  return tb_unhash(h);
endfunction

// Values that separate signed from unsigned order and carry into the SUM extension
function automatic logic [63:0] tb_value();
  case ($urandom_range(9))
    0: return 64'h0;
    1: return 64'hffff_ffff_ffff_ffff;
    2: return 64'h8000_0000_0000_0000;
    3: return 64'h7fff_ffff_ffff_ffff;
    4: return 64'(-$urandom_range(1000));
    5: return 64'($urandom_range(1000));
    6: return {1'b1, 31'($urandom), $urandom};
    default: return {$urandom, $urandom};
  endcase
endfunction

function automatic string tb_field_name(avh_gb_field_t field);
  return $sformatf("%s%s", field.fn.name(), field.signed_value ? "/s" : "/u");
endfunction

// REFERENCE MODEL
class tb_gb_ref;
  avh_gb_job_t job;
  longint unsigned count[logic [KeyW-1:0]];
  logic [SumW-1:0] field_a[logic [KeyW-1:0]];
  logic [SumW-1:0] field_b[logic [KeyW-1:0]];
  logic [ValueW-1:0] low_s[logic [KeyW-1:0]];  // value range of each key, for runs with drops
  logic [ValueW-1:0] high_s[logic [KeyW-1:0]];
  logic [ValueW-1:0] low_u[logic [KeyW-1:0]];
  logic [ValueW-1:0] high_u[logic [KeyW-1:0]];
  longint unsigned accepted;

  function void clear(avh_gb_job_t new_job);
    job = new_job;
    count.delete();
    field_a.delete();
    field_b.delete();
    low_s.delete();
    high_s.delete();
    low_u.delete();
    high_u.delete();
    accepted = 0;
  endfunction

  static function logic [SumW-1:0] extend(logic [ValueW-1:0] value, bit signed_value);
    return signed_value ? {{SumExtW{value[ValueW-1]}}, value} : {{SumExtW{1'b0}}, value};
  endfunction

  static function bit less(logic [ValueW-1:0] x, logic [ValueW-1:0] y, bit signed_value);
    return signed_value ? ($signed(x) < $signed(y)) : (x < y);
  endfunction

  static function logic [SumW-1:0] update(avh_gb_field_t field, bit fresh, logic [SumW-1:0] old,
                                          logic [ValueW-1:0] value);
    case (field.fn)
      FnSum: return fresh ? extend(value, field.signed_value) :
          old + extend(value, field.signed_value);
      FnMin: return (fresh || less(value, old[ValueW-1:0], field.signed_value)) ?
          {{SumExtW{1'b0}}, value} : old;
      FnMax: return (fresh || less(old[ValueW-1:0], value, field.signed_value)) ?
          {{SumExtW{1'b0}}, value} : old;
      default: return '0;
    endcase
  endfunction

  function void take(logic [KeyW-1:0] key, logic [ValueW-1:0] value);
    bit fresh;
    fresh = !count.exists(key);
    accepted++;
    count[key] = fresh ? 1 : count[key] + 1;
    field_a[key] = update(job.field_a, fresh, fresh ? '0 : field_a[key], value);
    field_b[key] = update(job.field_b, fresh, fresh ? '0 : field_b[key], value);
    if (fresh) begin
      low_s[key]  = value;
      high_s[key] = value;
      low_u[key]  = value;
      high_u[key] = value;
    end else begin
      if (less(value, low_s[key], 1)) low_s[key] = value;
      if (less(high_s[key], value, 1)) high_s[key] = value;
      if (less(value, low_u[key], 0)) low_u[key] = value;
      if (less(high_u[key], value, 0)) high_u[key] = value;
    end
  endfunction

  // A field seen after some of the key's tuples were dropped
  function string plausible(logic [KeyW-1:0] key, avh_gb_field_t field, logic [SumW-1:0] seen);
    logic [ValueW-1:0] low;
    logic [ValueW-1:0] high;
    low  = field.signed_value ? low_s[key] : low_u[key];
    high = field.signed_value ? high_s[key] : high_u[key];
    case (field.fn)
      FnNone: if (seen != '0) return "field of function none not zero";
      FnMin, FnMax: begin
        if (seen[SumW-1:ValueW] != '0) return "extension of MIN or MAX not zero";
        if (less(seen[ValueW-1:0], low, field.signed_value) ||
            less(high, seen[ValueW-1:0], field.signed_value)) begin
          return $sformatf("%h outside the values sent, %h to %h", seen[ValueW-1:0], low, high);
        end
      end
      default: ;
    endcase
    return "";
  endfunction
endclass

// TABLE CHECKER
typedef struct {
  int unsigned     groups;
  longint unsigned total;
  int unsigned     overflow_used;
  int unsigned     longest_chain;
} table_stats_t;

typedef enum {
  CheckExact,    // every key present with its reference fields
  CheckPresent,  // keys present are exact, a key may be missing (all its tuples dropped)
  CheckPartial   // a key may be missing or short of tuples (stop, error)
} check_e;

// The chain of index skip is left out, its buckets captured by a write error
function automatic void tb_check_table(tb_gb_mem mem, tb_gb_ref model, avh_chan_cfg_t cfg,
                                       logic [AxiAddrW-1:0] bump, check_e mode, int skip,
                                       ref string problems[$], output table_stats_t stats);
  bit found[logic [KeyW-1:0]];
  bit linked[bucket_addr_t];
  int unsigned log2_buckets;
  int unsigned ovf_buckets;
  log2_buckets = model.job.log2_buckets;
  ovf_buckets  = int'((cfg.ovf_limit - cfg.ovf_base) >> GbBucketAddrLsb);
  stats        = '{default: 0};

  for (int unsigned index = 0; index < (1 << log2_buckets); index++) begin
    bucket_addr_t   bucket;
    avh_gb_bucket_t image;
    int unsigned    hops;
    if (int'(index) == skip) continue;
    bucket = bucket_addr_t'((cfg.table_base >> GbBucketAddrLsb) + index);
    image  = mem.peek(bucket);
    if (image.hdr.epoch != model.job.epoch) continue;
    hops = 0;
    forever begin
      string where;
      where = $sformatf("index %0d bucket %h", index, {bucket, 7'd0});
      if (hops > 0 && image.hdr.epoch != model.job.epoch) begin
        problems.push_back($sformatf("%s: linked bucket has epoch %h", where, image.hdr.epoch));
        break;
      end
      if (image.hdr.reserved_lo != '0 || image.hdr.reserved_hi != '0) begin
        problems.push_back($sformatf("%s: reserved header bits set", where));
      end
      for (int j = 0; j < int'(image.hdr.count); j++) begin
        avh_gb_slot_t slot;
        logic [KeyW-1:0] key;
        slot = image.slot[j];
        key  = slot.key;
        stats.groups++;
        stats.total += slot.count;
        if (tb_index(key, log2_buckets) != index) begin
          problems.push_back($sformatf("%s slot %0d: key %h of index %0d", where, j, key,
                                       tb_index(key, log2_buckets)));
        end
        if (found.exists(key)) begin
          problems.push_back($sformatf("%s slot %0d: key %h a second time", where, j, key));
          continue;
        end
        found[key] = 1;
        if (!model.count.exists(key)) begin
          problems.push_back($sformatf("%s slot %0d: key %h never sent", where, j, key));
          continue;
        end
        if (mode != CheckPartial) begin
          if (slot.count != GroupCountW'(model.count[key]) ||
              {slot.a_ext, slot.a} != model.field_a[key] || {slot.b_ext, slot.b} != model.field_b[key])
          begin
            problems.push_back($sformatf(
                               "%s slot %0d key %h: count %0d A %h B %h, expected %0d A %h B %h",
                               where, j, key, slot.count, {slot.a_ext, slot.a},
                               {slot.b_ext, slot.b}, model.count[key], model.field_a[key],
                               model.field_b[key]));
          end
        end else begin
          string why;
          if (slot.count == 0 || slot.count > model.count[key]) begin
            problems.push_back($sformatf("%s slot %0d key %h: count %0d of %0d sent", where, j,
                                         key, slot.count, model.count[key]));
          end
          why = model.plausible(key, model.job.field_a, {slot.a_ext, slot.a});
          if (why != "") problems.push_back($sformatf("%s slot %0d key %h: A %s", where, j, key,
                                                      why));
          why = model.plausible(key, model.job.field_b, {slot.b_ext, slot.b});
          if (why != "") problems.push_back($sformatf("%s slot %0d key %h: B %s", where, j, key,
                                                      why));
        end
      end
      if (!image.hdr.next_valid) break;
      if (image.hdr.count != GbSlots) begin
        problems.push_back($sformatf("%s: next valid with %0d slots in use", where,
                                     image.hdr.count));
      end
      if (image.hdr.next < cfg.ovf_base || image.hdr.next >= bump ||
          image.hdr.next[GbBucketAddrLsb-1:0] != '0) begin
        problems.push_back($sformatf("%s: next %h outside the buckets taken [%h, %h)", where,
                                     image.hdr.next, cfg.ovf_base, bump));
        break;
      end
      bucket = image.hdr.next[AxiAddrW-1:GbBucketAddrLsb];
      if (linked.exists(bucket)) begin
        problems.push_back($sformatf("%s: overflow bucket %h linked twice", where,
                                     image.hdr.next));
        break;
      end
      linked[bucket] = 1;
      hops++;
      if (hops > stats.longest_chain) stats.longest_chain = hops;
      if (hops > ovf_buckets) begin
        problems.push_back($sformatf("%s: chain longer than the overflow region", where));
        break;
      end
      image = mem.peek(bucket);
    end
  end
  stats.overflow_used = linked.size();

  if (bump < cfg.ovf_base || bump > cfg.ovf_limit || bump[GbBucketAddrLsb-1:0] != '0) begin
    problems.push_back($sformatf("bump %h outside [%h, %h]", bump, cfg.ovf_base, cfg.ovf_limit));
  end else if (skip < 0 && linked.size() != int'((bump - cfg.ovf_base) >> GbBucketAddrLsb)) begin
    problems.push_back($sformatf("%0d overflow buckets linked, bump %h has taken %0d",
                                 linked.size(), bump, (bump - cfg.ovf_base) >> GbBucketAddrLsb));
  end
  if (mode == CheckExact) begin
    foreach (model.count[key]) begin
      if (!found.exists(key)) begin
        problems.push_back($sformatf("key %h (index %0d, %0d tuples) not in its chain", key,
                                     tb_index(key, log2_buckets), model.count[key]));
      end
    end
  end
endfunction
