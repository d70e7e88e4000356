// HBM pseudo-channel model behind one AXI4 port
class avh_tb_hbm_port;
  typedef struct {
    tb_addr_t        addr;
    longint unsigned ready_at;
    bit [1:0]        resp;
    bit [1023:0]     data;
    int              beat;
    int              beats;
  } read_t;

  typedef struct {
    tb_addr_t        addr;
    bit [1023:0]     data;
    bit [127:0]      strb;
    longint unsigned ready_at;
    bit [1:0]        resp;
    bit              applied;
  } write_t;

  typedef struct {
    bit [5:0] id;
    tb_addr_t addr;
    int       beats;
  } aw_t;

  typedef struct {
    bit [1023:0] data;
    bit [127:0]  strb;
    int          beats;
  } burst_t;

  typedef struct {
    tb_addr_t        addr;
    longint unsigned cycle;
    bit [1:0]        resp;
  } read_sent_t;

  // Cycles with no VALID raised and nothing outstanding
  typedef struct {
    longint          first;
    longint          last;       // -1 while the port is still idle
    longint unsigned ar_reads;   // ar_count during the run
    longint unsigned ovf_reads;  // ar_ovf_count during the run
  } idle_run_t;

  // Error response as first presented
  typedef struct {
    tb_addr_t        addr;
    bit              write;
    bit [1:0]        resp;
    longint unsigned cycle;
  } error_sent_t;

  int unsigned              port;
  bit                       hold_r;       // no read beat presented, so that reads can be released together
  bit                       hold_r_errors;  // the same for reads that will answer with an error
  longint unsigned          ok_release_at;  // first cycle a read answering OKAY may start
  longint unsigned          err_release_at; // first cycle a read answering with an error may start
  virtual avh_tb_axi_if     vif;
  avh_tb_memory             mem;
  avh_tb_mem_knobs          knobs;

  read_t                    rd_q[64][$];
  write_t                   wr_q[64][$];
  aw_t                      aw_q[$];
  burst_t                   w_q[$];
  burst_t                   w_cur;
  int                       w_beats;
  int                       rd_total;
  int                       wr_total;
  longint unsigned          aw_accepted;
  longint unsigned          w_bursts;
  longint unsigned          b_done;
  int                       r_open_id;

  // Previous cycle, for the stability checks
  bit                       ar_wait;
  bit                       aw_wait;
  bit                       w_wait;
  avh_pkg::avh_axi_ax_t     ar_prev;
  avh_pkg::avh_axi_ax_t     aw_prev;
  avh_pkg::avh_axi_w_t      w_prev;

  // Statistics
  int                       peak_reads;
  int                       peak_writes;
  longint unsigned          reads_done;
  longint unsigned          writes_done;
  int                       reads_now;
  int                       writes_now;
  longint unsigned          read_errors_sent;
  longint unsigned          ar_count;      // never cleared, for the BUCKET_READS check
  longint unsigned          ar_ovf_count;  // of them, reads in the overflow region
  tb_addr_t                 ovf_base;
  tb_addr_t                 ovf_limit;
  tb_addr_t                 table_base;
  longint unsigned          table_bytes;
  bit                       regions_known;  // set with the job's regions, so each access is checked
  longint unsigned          write_errors_sent;
  error_sent_t              errors_sent[$];
  bit                       log_reads;      // first beat of every read into reads_sent
  read_sent_t               reads_sent[$];
  bit                       log_idle;       // idle runs into idle_runs
  idle_run_t                idle_runs[$];
  bit                       idle_now;
  longint unsigned          aw_count;       // never cleared
  longint unsigned          rlast_count;    // never cleared
  longint unsigned          rlast_ovf_count;
  longint unsigned          w_beat_count;   // never cleared
  longint unsigned          order_errors;   // bucket rule violations seen with bucket_bursts

  // A pseudo-channel reaches only its own table and overflow region
  function void check_region(string channel, tb_addr_t addr);
    if (!regions_known) return;
    if (addr >= table_base && addr < table_base + tb_addr_t'(table_bytes)) return;
    if (addr >= ovf_base && addr < ovf_limit) return;
    tb_error($sformatf("%s: %s address %h outside the table [%h, +%0h) and the overflow region [%h, %h) of this port",
                       name(), channel, addr, table_base, table_bytes, ovf_base, ovf_limit));
  endfunction

  function new(int unsigned port, virtual avh_tb_axi_if vif, avh_tb_memory mem, avh_tb_mem_knobs knobs);
    this.port = port;
    this.vif = vif;
    this.mem = mem;
    this.knobs = knobs;
    clear();
  endfunction

  function void clear();
    foreach (rd_q[i]) rd_q[i].delete();
    foreach (wr_q[i]) wr_q[i].delete();
    aw_q.delete();
    w_q.delete();
    w_beats = 0;
    rd_total = 0;
    wr_total = 0;
    aw_accepted = 0;
    w_bursts = 0;
    b_done = 0;
    r_open_id = -1;
    ar_wait = 0;
    aw_wait = 0;
    w_wait = 0;
    reads_now = 0;
    writes_now = 0;
    idle_now = 0;
  endfunction

  function bit busy();
    return (rd_total != 0) || (wr_total != 0) || (aw_q.size() != 0) || (w_q.size() != 0) || (w_beats != 0);
  endfunction

  function int unsigned latency();
    return $urandom_range(knobs.lat_max, knobs.lat_min);
  endfunction

  function string name();
    return $sformatf("port %0d", port);
  endfunction

  function void check_ax(string kind, avh_pkg::avh_axi_ax_t ax);
    if (knobs.bucket_bursts) begin
      check_bucket_ax(kind, ax);
      return;
    end
    if (ax.len != 8'd1 || ax.size != 3'd5 || ax.burst != 2'b01 || ax.addr[5:0] != 6'd0 ||
        ax.cache != 4'd0 || ax.prot != 3'd0)
      tb_error($sformatf("%s %s: addr %h len %0d size %0d burst %0d cache %0d prot %0d, expected a 64-byte aligned INCR burst of len 1 size 5 cache 0 prot 0",
                         name(), kind, ax.addr, ax.len, ax.size, ax.burst, ax.cache, ax.prot));
  endfunction

  // BUCKET BURSTS
  // Reads move a whole 128-byte bucket, writes a span of its 32-byte beats
  static function tb_addr_t bucket_of(tb_addr_t addr);
    return {addr[33:7], 7'd0};
  endfunction

  function void check_bucket_ax(string kind, avh_pkg::avh_axi_ax_t ax);
    bit bad;
    bad = ax.size != 3'd5 || ax.burst != 2'b01 || ax.cache != 4'd0 || ax.prot != 3'd0 || ax.addr[4:0] != 5'd0 ||
          int'(ax.id) >= knobs.id_limit;
    if (kind == "AR") bad |= ax.len != 8'd3 || ax.addr[6:5] != 2'd0;
    else bad |= int'(ax.addr[6:5]) + int'(ax.len) > 3;
    if (bad)
      tb_error($sformatf("%s %s: addr %h len %0d size %0d burst %0d cache %0d prot %0d id %0d, expected INCR size 5 cache 0 prot 0 inside one 128-byte bucket (reads len 3 from its start), ID below %0d",
                         name(), kind, ax.addr, ax.len, ax.size, ax.burst, ax.cache, ax.prot, ax.id, knobs.id_limit));
  endfunction

  // Writes to a bucket that have no B response yet, and the ID of the first
  function int pending_writes(tb_addr_t bucket, output int id);
    int count;
    count = 0;
    id = -1;
    foreach (aw_q[i]) begin
      if (bucket_of(aw_q[i].addr) == bucket) begin
        if (count == 0) id = aw_q[i].id;
        count++;
      end
    end
    for (int i = 0; i < 64; i++) begin
      for (int j = 0; j < wr_q[i].size(); j++) begin
        if (bucket_of(wr_q[i][j].addr) == bucket) begin
          if (count == 0) id = i;
          count++;
        end
      end
    end
    return count;
  endfunction

  function void check_bucket_order(string kind, avh_pkg::avh_axi_ax_t ax);
    int id;
    int count;
    count = pending_writes(bucket_of(ax.addr), id);
    if (count == 0) return;
    if (kind == "AR") begin
      order_errors++;
      tb_error($sformatf("%s: read of bucket %h issued while %0d write(s) to it wait for B", name(),
                         bucket_of(ax.addr), count));
    end else if (id != int'(ax.id)) begin
      order_errors++;
      tb_error($sformatf("%s: write of bucket %h with ID %0d while a write with ID %0d to it waits for B", name(),
                         bucket_of(ax.addr), ax.id, id));
    end
  endfunction

  // Writes of one ID taken and not yet answered
  function int writes_of(bit [5:0] id);
    int count;
    count = wr_q[id].size();
    foreach (aw_q[i]) if (aw_q[i].id == id) count++;
    return count;
  endfunction

  function bit [1023:0] read_bucket(tb_addr_t addr);
    return {mem.read_line(bucket_of(addr) + 64), mem.read_line(bucket_of(addr))};
  endfunction

  function void write_bucket(tb_addr_t addr, bit [1023:0] data, bit [127:0] strb);
    for (int half = 0; half < 2; half++)
      if (strb[64*half+:64] != '0) mem.write_line(bucket_of(addr) + 64 * half, data[512*half+:512], strb[64*half+:64]);
  endfunction

  task run();
    avh_pkg::avh_axi_req_t req;
    avh_pkg::avh_axi_rsp_t rsp;
    forever begin
      @(posedge vif.clk);
      req = vif.req;
      rsp = vif.rsp;
      if (!vif.rst_n) begin
        if (req.ar_valid === 1'b1 || req.aw_valid === 1'b1 || req.w_valid === 1'b1)
          tb_error($sformatf("%s: VALID raised in reset", name()));
        clear();
        vif.rsp <= '0;
        continue;
      end
      if ($isunknown({req.ar_valid, req.aw_valid, req.w_valid, req.r_ready, req.b_ready}))
        tb_error($sformatf("%s: unknown VALID or READY", name()));
      sample(req, rsp);
      drive(req, rsp);
      if (log_idle) note_idle(req);
    end
  endtask

  // IDLE RUNS
  function void note_idle(avh_pkg::avh_axi_req_t req);
    bit        idle;
    idle_run_t run;
    idle = !busy() && !req.ar_valid && !req.aw_valid && !req.w_valid;
    if (idle && !idle_now) begin
      run.first = longint'(tb_cycle);
      run.last = -1;
      run.ar_reads = ar_count;
      run.ovf_reads = ar_ovf_count;
      idle_runs.push_back(run);
    end else if (!idle && idle_now && idle_runs.size() != 0) begin
      idle_runs[$].last = longint'(tb_cycle) - 1;
    end
    idle_now = idle;
  endfunction

  function void sample(avh_pkg::avh_axi_req_t req, avh_pkg::avh_axi_rsp_t rsp);
    longint unsigned aw_started;
    longint unsigned w_started;
    int              id;

    // STABILITY
    if (knobs.bucket_bursts && req.ar_valid && !ar_wait) check_bucket_order("AR", req.ar);
    if (ar_wait && (!req.ar_valid || req.ar != ar_prev))
      tb_error($sformatf("%s: ARVALID dropped or AR changed before ARREADY (was %h)", name(), ar_prev.addr));
    if (aw_wait && (!req.aw_valid || req.aw != aw_prev))
      tb_error($sformatf("%s: AWVALID dropped or AW changed before AWREADY (was %h)", name(), aw_prev.addr));
    if (w_wait && (!req.w_valid || req.w != w_prev))
      tb_error($sformatf("%s: WVALID dropped or W changed before WREADY", name()));
    ar_wait = req.ar_valid && !rsp.ar_ready;
    aw_wait = req.aw_valid && !rsp.aw_ready;
    w_wait = req.w_valid && !rsp.w_ready;
    ar_prev = req.ar;
    aw_prev = req.aw;
    w_prev = req.w;

    // OUTSTANDING
    reads_now = rd_total + int'(req.ar_valid);
    aw_started = aw_accepted + longint'(req.aw_valid);
    w_started = w_bursts + longint'((w_beats != 0) || req.w_valid);
    writes_now = int'(((aw_started > w_started) ? aw_started : w_started) - b_done);
    if (reads_now > peak_reads) peak_reads = reads_now;
    if (writes_now > peak_writes) peak_writes = writes_now;
    if (reads_now > int'(knobs.max_reads))
      tb_error($sformatf("%s: %0d reads outstanding, limit %0d", name(), reads_now, knobs.max_reads));
    if (writes_now > int'(knobs.max_writes))
      tb_error($sformatf("%s: %0d writes outstanding, limit %0d", name(), writes_now, knobs.max_writes));

    // AR
    if (req.ar_valid && rsp.ar_ready) begin
      read_t rd;
      check_ax("AR", req.ar);
      check_region("AR", req.ar.addr);
      ar_count++;
      if (req.ar.addr >= ovf_base && req.ar.addr < ovf_limit) ar_ovf_count++;
      rd.addr = req.ar.addr;
      rd.ready_at = tb_cycle + latency();
      rd.resp = mem.read_resp(req.ar.addr);
      rd.data = '0;
      rd.beat = 0;
      rd.beats = knobs.bucket_bursts ? 4 : 2;
      rd_q[req.ar.id].push_back(rd);
      rd_total++;
    end

    // R
    if (rsp.r_valid && req.r_ready) begin
      id = rsp.r.id;
      if (rd_q[id].size() == 0) begin
        tb_error($sformatf("%s: R taken for ID %0d with nothing queued (model)", name(), id));
      end else if (rd_q[id][0].beat < rd_q[id][0].beats - 1) begin
        rd_q[id][0].beat++;
        r_open_id = id;
      end else begin
        rlast_count++;
        if (rd_q[id][0].addr >= ovf_base && rd_q[id][0].addr < ovf_limit) rlast_ovf_count++;
        void'(rd_q[id].pop_front());
        rd_total--;
        reads_done++;
        if (r_open_id == id) r_open_id = -1;
      end
    end

    // AW
    if (req.aw_valid && rsp.aw_ready) begin
      aw_t aw;
      check_ax("AW", req.aw);
      check_region("AW", req.aw.addr);
      if (knobs.bucket_bursts) check_bucket_order("AW", req.aw);
      if (knobs.max_writes_per_id != 0 && writes_of(req.aw.id) >= int'(knobs.max_writes_per_id))
        tb_error($sformatf("%s: write to %h with ID %0d while %0d writes with that ID wait for B, limit %0d", name(),
                           req.aw.addr, req.aw.id, writes_of(req.aw.id), knobs.max_writes_per_id));
      aw.id = req.aw.id;
      aw.addr = req.aw.addr;
      aw.beats = knobs.bucket_bursts ? int'(req.aw.len) + 1 : 2;
      aw_q.push_back(aw);
      aw_accepted++;
      aw_count++;
    end

    // W
    if (req.w_valid && rsp.w_ready && knobs.bucket_bursts) begin
      w_beat_count++;
      take_bucket_w(req.w);
    end else if (req.w_valid && rsp.w_ready) begin
      w_beat_count++;
      if (req.w.last != (w_beats == 1))
        tb_error($sformatf("%s: WLAST %0d on beat %0d of a two-beat burst", name(), req.w.last, w_beats));
      if (req.w.strb != '1) tb_error($sformatf("%s: WSTRB %h, expected all set", name(), req.w.strb));
      w_cur.data[256*w_beats+:256] = req.w.data;
      w_cur.strb[32*w_beats+:32] = req.w.strb;
      if (w_beats == 1) begin
        w_q.push_back(w_cur);
        w_bursts++;
        w_beats = 0;
      end else begin
        w_beats = 1;
      end
    end

    // B
    if (rsp.b_valid && req.b_ready) begin
      id = rsp.b.id;
      if (wr_q[id].size() == 0) begin
        tb_error($sformatf("%s: B taken for ID %0d with nothing queued (model)", name(), id));
      end else begin
        void'(wr_q[id].pop_front());
        wr_total--;
        b_done++;
        writes_done++;
      end
    end

    // Address and data meet in order
    while (aw_q.size() != 0 && w_q.size() != 0) begin
      aw_t    aw;
      burst_t burst;
      write_t wr;
      aw = aw_q.pop_front();
      burst = w_q.pop_front();
      wr.addr = aw.addr;
      wr.data = burst.data;
      wr.strb = burst.strb;
      wr.ready_at = tb_cycle + latency();
      wr.resp = mem.write_resp(aw.addr);
      if (knobs.bucket_bursts) begin
        if (burst.beats != aw.beats)
          tb_error($sformatf("%s: write to %h has %0d W beats, AWLEN says %0d", name(), aw.addr, burst.beats,
                             aw.beats));
        wr.data = burst.data << (256 * aw.addr[6:5]);
        wr.strb = burst.strb << (32 * aw.addr[6:5]);
        wr.resp = mem.write_resp(bucket_of(aw.addr));
      end
      wr.applied = 0;
      wr_q[aw.id].push_back(wr);
      wr_total++;
    end
  endfunction

  // A burst ends at WLAST, and its length is checked when it meets its AW. Every beat
  // carries a whole strobe or none, and the first and last beats of a span are written.
  function void take_bucket_w(avh_pkg::avh_axi_w_t w);
    if (w.strb != '1 && w.strb != '0)
      tb_error($sformatf("%s: WSTRB %h on beat %0d, expected all set or all clear", name(), w.strb, w_beats));
    if ((w_beats == 0 || w.last) && w.strb != '1)
      tb_error($sformatf("%s: WSTRB %h on the %s beat of a span, expected all set", name(), w.strb,
                         w_beats == 0 ? "first" : "last"));
    if (w_beats == 0) begin
      w_cur.data = '0;
      w_cur.strb = '0;
    end
    if (w_beats < 4) begin
      w_cur.data[256*w_beats+:256] = w.data;
      w_cur.strb[32*w_beats+:32] = w.strb;
    end else begin
      tb_error($sformatf("%s: W burst longer than four beats", name()));
    end
    w_beats++;
    if (w.last) begin
      w_cur.beats = w_beats;
      w_q.push_back(w_cur);
      w_bursts++;
      w_beats = 0;
    end
  endfunction

  function void log_error(tb_addr_t addr, bit write, bit [1:0] resp);
    error_sent_t e;
    e.addr = addr;
    e.write = write;
    e.resp = resp;
    e.cycle = tb_cycle;
    errors_sent.push_back(e);
  endfunction

  function bit held(bit [1:0] resp);
    if (resp == TbRespOkay) return tb_cycle < ok_release_at;
    return hold_r_errors || tb_cycle < err_release_at;
  endfunction

  // Any VALID raised this cycle
  function bit valid_raised();
    return vif.req.ar_valid === 1'b1 || vif.req.aw_valid === 1'b1 || vif.req.w_valid === 1'b1;
  endfunction

  function void drive(avh_pkg::avh_axi_req_t req, avh_pkg::avh_axi_rsp_t rsp);
    avh_pkg::avh_axi_rsp_t next;
    read_sent_t            sent;
    int                    pick;
    int                    count;

    next = rsp;
    next.ar_ready = !knobs.hold_ar && tb_chance(knobs.ar_ready_pct);
    next.aw_ready = !knobs.hold_aw && tb_chance(knobs.aw_ready_pct) && (!knobs.aw_wait_w || w_q.size() != 0);
    next.w_ready = !knobs.hold_w && tb_chance(knobs.w_ready_pct);

    // R: hold a beat not taken, else pick a ready ID
    if (!(rsp.r_valid && !req.r_ready)) begin
      next.r_valid = 1'b0;
      pick = -1;
      if (rd_total != 0 && !hold_r && tb_chance(knobs.r_valid_pct)) begin
        if (!knobs.interleave && r_open_id >= 0) begin
          pick = r_open_id;
        end else begin
          count = 0;
          for (int id = 0; id < 64; id++) begin
            if (rd_q[id].size() != 0 && rd_q[id][0].ready_at <= tb_cycle &&
                (rd_q[id][0].beat != 0 || !held(rd_q[id][0].resp))) begin
              count++;
              if (knobs.in_order) begin
                if (pick < 0 || rd_q[id][0].ready_at < rd_q[pick][0].ready_at) pick = id;
              end else if ($urandom_range(count - 1, 0) == 0) begin
                pick = id;
              end
            end
          end
        end
      end
      if (pick >= 0) begin
        if (rd_q[pick][0].beat == 0) begin
          if (knobs.bucket_bursts) rd_q[pick][0].data = read_bucket(rd_q[pick][0].addr);
          else rd_q[pick][0].data = mem.read_line(rd_q[pick][0].addr);
          if (rd_q[pick][0].resp != TbRespOkay) begin
            read_errors_sent++;
            log_error(rd_q[pick][0].addr, 1'b0, rd_q[pick][0].resp);
          end
          if (log_reads) begin
            sent.addr = rd_q[pick][0].addr;
            sent.cycle = tb_cycle;
            sent.resp = rd_q[pick][0].resp;
            reads_sent.push_back(sent);
          end
        end
        next.r_valid = 1'b1;
        next.r.id = 6'(pick);
        next.r.data = rd_q[pick][0].data[256*rd_q[pick][0].beat+:256];
        next.r.resp = rd_q[pick][0].resp;
        next.r.last = (rd_q[pick][0].beat == rd_q[pick][0].beats - 1);
      end
    end

    // B: hold a response not taken, else pick a ready ID; the write lands when its B is first sent
    if (!(rsp.b_valid && !req.b_ready)) begin
      next.b_valid = 1'b0;
      pick = -1;
      if (wr_total != 0 && tb_chance(knobs.b_valid_pct)) begin
        count = 0;
        for (int id = 0; id < 64; id++) begin
          if (wr_q[id].size() != 0 && wr_q[id][0].ready_at <= tb_cycle) begin
            count++;
            if (knobs.in_order) begin
              if (pick < 0 || wr_q[id][0].ready_at < wr_q[pick][0].ready_at) pick = id;
            end else if ($urandom_range(count - 1, 0) == 0) begin
              pick = id;
            end
          end
        end
      end
      if (pick >= 0) begin
        if (!wr_q[pick][0].applied) begin
          if (wr_q[pick][0].resp == TbRespOkay && knobs.bucket_bursts)
            write_bucket(wr_q[pick][0].addr, wr_q[pick][0].data, wr_q[pick][0].strb);
          else if (wr_q[pick][0].resp == TbRespOkay)
            mem.write_line(wr_q[pick][0].addr, wr_q[pick][0].data[511:0], wr_q[pick][0].strb[63:0]);
          else begin
            write_errors_sent++;
            log_error(wr_q[pick][0].addr, 1'b1, wr_q[pick][0].resp);
          end
          wr_q[pick][0].applied = 1'b1;
        end
        next.b_valid = 1'b1;
        next.b.id = 6'(pick);
        next.b.resp = wr_q[pick][0].resp;
      end
    end

    if (next !== rsp) vif.rsp <= next;
  endfunction
endclass
