// Directed sweep of a probe read error against a chain error of another probe, counting every report.
module tb_probe_err_pair;
  import avh_pkg::*;

  localparam avh_cfg_t Cfg = AvhCfgFormal;
  localparam string TestName = "tb_probe_err_pair";
  localparam int unsigned Entries = Cfg.entries;
  localparam int unsigned EntW = $clog2(Entries);
  localparam longint WatchdogCycles = 200_000;
  localparam int Latency = 6;  // every read but the failing one
  localparam int FirstOffset = -Latency;
  localparam int LastOffset = 24;
  localparam int RoundCycles = 400;
  localparam int ChainIndex = 3;
  localparam int FailIndex = 9;

  typedef logic [BucketW-1:0] bucket_t;
  typedef logic [AxiAddrW-1:0] addr_t;

  // CLOCK, RESET, WATCHDOG
  logic   clk = 1'b0;
  logic   rst_n = 1'b1;
  longint cycle = 0;

  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $error("%s: watchdog after %0d cycles", TestName, cycle);
      $fatal;
    end
  end

  int offset;

  task automatic fail(input string what);
    $error("%s: offset %0d cycle %0d: %s", TestName, offset, cycle, what);
    $fatal;
  endtask

  // DUT
  logic                         active = 1'b0;
  logic                         phase_start = 1'b0;
  avh_chan_cfg_t                chan_cfg = '0;
  logic                         in_valid = 1'b0;
  avh_entry_t                   in_entry = '0;
  logic                         in_ready;
  avh_axi_req_t                 axi_req;
  avh_axi_rsp_t                 axi_rsp = '0;
  avh_bram_req_t                bram_req           [BucketBeats];
  logic          [AxiDataW-1:0] bram_rdata         [BucketBeats];
  logic                         res_valid;
  avh_result_t                  res_data;
  logic                         idle;
  avh_events_t                  events;
  avh_err_t                     err;

  avh_probe_engine #(
      .Cfg(Cfg)
  ) u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .active     (active),
      .phase_start(phase_start),
      .stop       (1'b0),
      .join_type  (JoinInner),
      .epoch      (EpochW'(1)),
      .chan_cfg   (chan_cfg),
      .in_valid   (in_valid),
      .in_entry   (in_entry),
      .in_ready   (in_ready),
      .axi_req    (axi_req),
      .axi_rsp    (axi_rsp),
      .bram_req   (bram_req),
      .bram_rdata (bram_rdata),
      .res_valid  (res_valid),
      .res_data   (res_data),
      .res_ready  (1'b1),
      .idle       (idle),
      .events     (events),
      .err        (err)
  );

  for (genvar beat = 0; beat < BucketBeats; beat++) begin : g_bucket_ram
    avh_ram_1p #(
        .Depth(Entries),
        .Width(AxiDataW)
    ) u_ram (
        .clk  (clk),
        .en   (bram_req[beat].en),
        .we   (bram_req[beat].we),
        .addr (bram_req[beat].addr[EntW-1:0]),
        .wdata(bram_req[beat].wdata),
        .rdata(bram_rdata[beat])
    );
  end

  // TABLE
  // The overflow region holds one bucket, so the chain of ChainIndex hops once
  // to it and its next pointer is a chain error. The home bucket of
  // FailIndex answers with SLVERR.
  localparam addr_t TableBase = addr_t'(64'h1_0000_0000);
  localparam addr_t OvfBase = addr_t'(64'h2_0000_0000);

  function automatic addr_t home_addr(input int index);
    return TableBase + addr_t'(index) * BucketBytes;
  endfunction

  function automatic bucket_t linked_bucket(input addr_t next);
    avh_bucket_t b;
    b = '0;
    b.hdr.epoch = EpochW'(1);
    b.hdr.next_valid = 1'b1;
    b.hdr.next = next;
    return b;
  endfunction

  bucket_t mem[addr_t];

  // MEMORY MODEL
  // Reads are answered in due order, two beats each. The failing read is held
  // until the overflow read of the chain arrives and is then due Latency plus
  // offset cycles after it, so the offset moves the read error against the
  // chain error.
  typedef struct {
    int     id;
    addr_t  addr;
    int     beat;
    longint due;   // -1 while held
  } read_t;

  read_t  reads                                                 [$];
  int     current;  // read whose beat is presented, -1 for none
  longint ovf_ar_cycle;

  always @(posedge clk) begin
    if (!rst_n) begin
      reads.delete();
      current = -1;
      ovf_ar_cycle = -1;
      axi_rsp <= '0;
    end else begin
      axi_rsp.ar_ready <= 1'b1;

      if (axi_req.ar_valid && axi_rsp.ar_ready) begin
        read_t rd;
        rd.id   = int'(axi_req.ar.id[EntW-1:0]);
        rd.addr = axi_req.ar.addr;
        rd.beat = 0;
        rd.due  = (rd.addr == home_addr(FailIndex)) ? -1 : cycle + longint'(Latency);
        if (rd.addr == OvfBase) ovf_ar_cycle = cycle;
        reads.push_back(rd);
      end

      foreach (reads[i]) begin
        if (reads[i].due < 0 && ovf_ar_cycle >= 0) begin
          reads[i].due = ovf_ar_cycle + longint'(Latency) + longint'(offset);
        end
      end

      if (axi_rsp.r_valid && axi_req.r_ready) begin
        if (reads[current].beat == 1) begin
          reads.delete(current);
          current = -1;
        end else begin
          reads[current].beat = 1;
        end
      end

      if (!axi_rsp.r_valid || axi_req.r_ready) begin
        axi_rsp.r_valid <= 1'b0;
        if (current < 0) begin
          foreach (reads[i]) begin
            if (reads[i].due >= 0 && reads[i].due <= cycle &&
                (current < 0 || reads[i].due < reads[current].due)) begin
              current = i;
            end
          end
        end
        if (current >= 0) begin
          read_t   rd;
          bucket_t b;
          rd = reads[current];
          b  = mem.exists(rd.addr) ? mem[rd.addr] : '0;
          axi_rsp.r_valid <= 1'b1;
          axi_rsp.r.id    <= AxiIdW'(rd.id);
          axi_rsp.r.data  <= b[rd.beat*AxiDataW+:AxiDataW];
          axi_rsp.r.last  <= (rd.beat == 1);
          axi_rsp.r.resp  <= (rd.addr == home_addr(FailIndex)) ? AxiRespSlvErr : AxiRespOkay;
        end
      end
    end
  end

  // ERROR REPORTS
  // Reports are counted at the port, with one more for every extra error.
  // The errors themselves are counted where the engine raises them.
  int reports;
  int read_reports;
  int chain_reports;
  int extra_reports;
  int read_errors;
  int chain_errors;

  always @(posedge clk) begin
    if (!rst_n) begin
      reports       = 0;
      read_reports  = 0;
      chain_reports = 0;
      extra_reports = 0;
      read_errors   = 0;
      chain_errors  = 0;
    end else begin
      read_errors += int'(u_dut.r_err);
      chain_errors += int'(u_dut.chain_err);
      if (err.valid) begin
        reports += 1 + int'(err.extra);
        extra_reports += int'(err.extra != '0);
        if (err.code == ErrReadSlv && err.addr == home_addr(FailIndex)) begin
          read_reports++;
          if (err.extra > 2'd1) fail($sformatf("%0d extra errors with the read error", err.extra));
        end else if (err.code == ErrChain && err.addr == home_addr(ChainIndex)) begin
          chain_reports++;
          if (err.extra != '0) fail("extra errors with the chain error");
        end else begin
          fail($sformatf("unexpected error code %0d addr %h", err.code, err.addr));
        end
      end
    end
  end

  // ROUNDS
  function automatic avh_entry_t probe(input int index, input bit batch_end);
    avh_entry_t e;
    e = '0;
    e.key = {$urandom, $urandom};
    e.payload = {$urandom, $urandom};
    e.index = IndexW'(index);
    e.batch_end = batch_end;
    return e;
  endfunction

  task automatic send(input avh_entry_t e);
    @(negedge clk);
    in_entry = e;
    in_valid = 1'b1;
    while (!in_ready) @(negedge clk);
    @(negedge clk);
    in_valid = 1'b0;
  endtask

  int same_cycle_rounds = 0;
  int chain_first_rounds = 0;
  int chain_lost_rounds = 0;

  task automatic run_round();
    @(negedge clk);
    rst_n  = 1'b0;
    active = 1'b0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    active      = 1'b1;
    phase_start = 1'b1;
    @(negedge clk);
    phase_start = 1'b0;
    repeat (4) @(negedge clk);

    send(probe(ChainIndex, 1'b0));
    send(probe(FailIndex, 1'b1));
    repeat (RoundCycles) @(posedge clk);

    // One read fails, so the engine must raise exactly one read error. The
    // chain error is raised unless the read error has halted the walk first.
    if (read_errors != 1) fail($sformatf("%0d read errors raised, 1 expected", read_errors));
    if (chain_errors > 1) fail($sformatf("%0d chain errors raised", chain_errors));
    if (reports != read_errors + chain_errors) begin
      fail($sformatf("%0d errors reported, %0d raised", reports, read_errors + chain_errors));
    end
    if (read_reports != 1) fail($sformatf("read error reported %0d times", read_reports));
    if (chain_reports + extra_reports != chain_errors) begin
      fail($sformatf(
           "chain error reported %0d times alone and %0d times as an extra, raised %0d",
           chain_reports,
           extra_reports,
           chain_errors
           ));
    end

    same_cycle_rounds += int'(extra_reports != 0);
    chain_first_rounds += int'(chain_reports != 0);
    chain_lost_rounds += int'(chain_errors == 0);
    $display("%s: offset %0d reports %0d (chain alone %0d, as extra %0d)", TestName, offset,
             reports, chain_reports, extra_reports);
  endtask

  initial begin
    rst_n = 1'b0;
    mem[home_addr(ChainIndex)] = linked_bucket(OvfBase);
    mem[OvfBase] = linked_bucket(OvfBase + addr_t'(BucketBytes));
    chan_cfg.table_base = TableBase;
    chan_cfg.ovf_base = OvfBase;
    chan_cfg.ovf_limit = OvfBase + addr_t'(BucketBytes);

    for (offset = FirstOffset; offset <= LastOffset; offset++) begin
      run_round();
    end

    // The sweep must meet the read error in the cycle of the chain error, and
    // on either side of it
    $display("%s: rounds with both in one report %0d, chain error first %0d, chain error lost %0d",
             TestName, same_cycle_rounds, chain_first_rounds, chain_lost_rounds);
    if (same_cycle_rounds == 0) fail("no round raised both errors in one cycle");
    if (chain_first_rounds == 0) fail("no round raised the chain error first");
    if (chain_lost_rounds == 0) fail("no round halted the walk before the chain error");
    $display("PASS %s", TestName);
    $finish;
  end

endmodule
