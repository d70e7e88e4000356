// Expected outcome of one batch
class avh_tb_batch;
  int unsigned     seq;
  int unsigned     phase;
  int unsigned     join_type;
  longint unsigned probe_count;
  longint unsigned match_count;
  longint unsigned emitted_count;
  int unsigned     remaining[bit [127:0]];  // records still due, by value
  longint unsigned outstanding;
  bit              marker_seen;
  bit              closed;                  // its TLAST beat has been queued
  longint unsigned slack;                   // build tuples on a bucket whose read may fail
  bit              absent_record[bit [127:0]];  // records of probes the Bloom filter marks absent

  function new(int unsigned seq, int unsigned phase, int unsigned join_type);
    this.seq = seq;
    this.phase = phase;
    this.join_type = join_type;
  endfunction

  function void expect_record(bit [127:0] record);
    if (remaining.exists(record)) remaining[record]++;
    else remaining[record] = 1;
    outstanding++;
    emitted_count++;
  endfunction
endclass

// Transaction-level reference model: joins computed as multisets
class avh_tb_model;
  typedef bit [63:0] payload_q_t[$];

  payload_q_t build_map[bit [63:0]];  // key -> build payloads
  tb_tuple_t  build_list[$];

  // Bloom filter image and the options of the current phase
  bit [63:0]  bloom_words[bit [13:0]];
  bit         build_bloom;  // build tuples set filter bits
  bit         probe_bloom;  // probes test the filter
  bit         probe_pred;
  bit [31:0]  pred_lo;
  bit [31:0]  pred_hi;

  // Job counters since the last start
  longint unsigned accepted;
  longint unsigned filtered;
  longint unsigned bloom_absent;
  longint unsigned inserted;
  longint unsigned probes;
  longint unsigned match_total;
  longint unsigned emitted;
  longint unsigned batches;

  function void clear_table();
    build_map.delete();
    build_list.delete();
  endfunction

  function void clear_counters();
    accepted = 0;
    filtered = 0;
    bloom_absent = 0;
    inserted = 0;
    probes = 0;
    match_total = 0;
    emitted = 0;
    batches = 0;
  endfunction

  function void clear_bloom();
    bloom_words.delete();
  endfunction

  function void bloom_set(bit [63:0] key);
    bit [13:0] word;
    word = tb_bloom_word(key);
    if (bloom_words.exists(word)) bloom_words[word] |= tb_bloom_mask(key);
    else bloom_words[word] = tb_bloom_mask(key);
  endfunction

  // All three bits set
  function bit bloom_present(bit [63:0] key);
    bit [13:0] word;
    bit [63:0] mask;
    word = tb_bloom_word(key);
    mask = tb_bloom_mask(key);
    return bloom_words.exists(word) && ((bloom_words[word] & mask) == mask);
  endfunction

  function bit pred_keeps(bit [63:0] payload);
    return !probe_pred || (payload[31:0] >= pred_lo && payload[31:0] <= pred_hi);
  endfunction

  function int unsigned matches_of(bit [63:0] key);
    return build_map.exists(key) ? build_map[key].size() : 0;
  endfunction

  function void insert(tb_tuple_t t);
    build_map[t.key].push_back(t.payload);
    build_list.push_back(t);
  endfunction

  // Records for one probe tuple: bits 63:0 first, 127:64 second
  function void records_of(tb_tuple_t probe, int unsigned join_type, ref bit [127:0] records[$]);
    int unsigned m;
    m = matches_of(probe.key);
    case (join_type)
      TbJoinInner: begin
        if (m != 0) begin
          payload_q_t payloads;
          payloads = build_map[probe.key];
          foreach (payloads[i]) records.push_back({probe.payload, payloads[i]});
        end
      end
      TbJoinSemi: if (m != 0) records.push_back({probe.payload, probe.key});
      TbJoinAnti: if (m == 0) records.push_back({probe.payload, probe.key});
      default: ;
    endcase
  endfunction

  function avh_tb_batch build_batch(int unsigned seq, int unsigned join_type, tb_tuple_t tuples[$]);
    avh_tb_batch batch;
    batch = new(seq, TbPhaseBuild, join_type);
    foreach (tuples[i]) begin
      insert(tuples[i]);
      if (build_bloom) bloom_set(tuples[i].key);
    end
    batch.probe_count = tuples.size();
    accepted += tuples.size();
    inserted += tuples.size();
    batches++;
    return batch;
  endfunction

  function avh_tb_batch probe_batch(int unsigned seq, int unsigned join_type, tb_tuple_t tuples[$]);
    avh_tb_batch batch;
    bit [127:0]  records[$];
    longint unsigned kept;
    bit          absent;
    batch = new(seq, TbPhaseProbe, join_type);
    kept = 0;
    foreach (tuples[i]) begin
      if (!pred_keeps(tuples[i].payload)) begin
        filtered++;
        continue;
      end
      kept++;
      absent = probe_bloom && !bloom_present(tuples[i].key);
      if (absent) begin
        bloom_absent++;
        if (matches_of(tuples[i].key) != 0)
          tb_error($sformatf("model: build key %h absent from the model's own filter", tuples[i].key));
      end
      batch.match_count += matches_of(tuples[i].key);
      records.delete();
      records_of(tuples[i], join_type, records);
      foreach (records[r]) begin
        batch.expect_record(records[r]);
        if (absent) batch.absent_record[records[r]] = 1;
      end
    end
    batch.probe_count = kept;
    accepted += tuples.size();
    probes += kept;
    match_total += batch.match_count;
    emitted += batch.emitted_count;
    batches++;
    return batch;
  endfunction
endclass
